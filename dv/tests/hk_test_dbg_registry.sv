// Hickory-AXI test registry of the debug-manager and snapshot tests: maps a +HK_TEST name to its
// test class (consulted by hk_test_registry for the names it does not know).
class hk_test_dbg_registry;
  static function string names();
    return "dbg_rw dbg_err snap_hung snap_live";
  endfunction

  static function hk_test_base create(string name);
    hk_test_dbg_rw t0;
    hk_test_dbg_err t1;
    hk_test_snap_hung t2;
    hk_test_snap_live t3;
    case (name)
      "dbg_rw": begin
        t0 = new();
        return t0;
      end
      "dbg_err": begin
        t1 = new();
        return t1;
      end
      "snap_hung": begin
        t2 = new();
        return t2;
      end
      "snap_live": begin
        t3 = new();
        return t3;
      end
      default: return null;
    endcase
  endfunction
endclass
