// Hickory-AXI test registry of the performance-monitor and trace tests and their benchmarks:
// maps a +HK_TEST name to its test class (consulted by hk_test_registry for the names it does
// not know).
class hk_test_mon_registry;
  static function string names();
    return "perf_count";
  endfunction

  static function hk_test_base create(string name);
    hk_test_perf_count t_count;
    case (name)
      "perf_count": begin
        t_count = new();
        return t_count;
      end
      default: return null;
    endcase
  endfunction
endclass
