// Hickory-AXI test registry of the driver tests (the C driver run through the DPI-C bridge):
// maps a +HK_TEST name to its test class (consulted by hk_test_registry for the names it does
// not know).
class hk_test_drv_registry;
  static function string names();
    return "drv_smoke drv_regs drv_dbg drv_snap";
  endfunction

  static function hk_test_base create(string name);
    hk_test_drv_smoke t0;
    hk_test_drv_regs  t1;
    hk_test_drv_dbg   t2;
    hk_test_drv_snap  t3;
    case (name)
      "drv_smoke": begin
        t0 = new();
        return t0;
      end
      "drv_regs": begin
        t1 = new();
        return t1;
      end
      "drv_dbg": begin
        t2 = new();
        return t2;
      end
      "drv_snap": begin
        t3 = new();
        return t3;
      end
      default: return null;
    endcase
  endfunction
endclass
