// Hickory-AXI test registry of the directed corner tests of the address map and the W order:
// maps a +HK_TEST name to its test class (consulted by hk_test_registry for the names it does
// not know, after the arbitration tests' registry).
class hk_test_corner_registry;
  static function string names();
    return "addr_map w_order_full";
  endfunction

  static function hk_test_base create(string name);
    hk_test_addr_map t_map;
    hk_test_w_order_full t_wfull;
    case (name)
      "addr_map": begin
        t_map = new();
        return t_map;
      end
      "w_order_full": begin
        t_wfull = new();
        return t_wfull;
      end
      default: return null;
    endcase
  endfunction
endclass
