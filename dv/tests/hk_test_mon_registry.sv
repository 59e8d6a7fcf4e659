// Hickory-AXI test registry of the performance-monitor and trace tests and their benchmarks:
// maps a +HK_TEST name to its test class (consulted by hk_test_registry for the names it does
// not know).
class hk_test_mon_registry;
  static function string names();
    return {
      "perf_count perf_hist perf_snapshot perf_overflow perf_badprog ",
      "trace_wrap trace_stop trace_burst trace_badprog perf_one_to_one_mon ",
      "perf_all_to_one_mon trace_trigger perf_thr perf_causes"
    };
  endfunction

  static function hk_test_base create(string name);
    hk_test_perf_count t0;
    hk_test_perf_hist t1;
    hk_test_perf_snapshot t2;
    hk_test_perf_overflow t3;
    hk_test_perf_badprog t4;
    hk_test_trace_wrap t5;
    hk_test_trace_stop t6;
    hk_test_trace_burst t7;
    hk_test_trace_badprog t8;
    hk_perf_one_to_one_mon t9;
    hk_perf_all_to_one_mon t10;
    hk_test_trace_trigger t11;
    hk_test_perf_thr t12;
    hk_test_perf_causes t13;
    case (name)
      "perf_count": begin
        t0 = new();
        return t0;
      end
      "perf_causes": begin
        t13 = new();
        return t13;
      end
      "perf_hist": begin
        t1 = new();
        return t1;
      end
      "perf_snapshot": begin
        t2 = new();
        return t2;
      end
      "perf_overflow": begin
        t3 = new();
        return t3;
      end
      "perf_badprog": begin
        t4 = new();
        return t4;
      end
      "trace_wrap": begin
        t5 = new();
        return t5;
      end
      "trace_stop": begin
        t6 = new();
        return t6;
      end
      "trace_burst": begin
        t7 = new();
        return t7;
      end
      "trace_badprog": begin
        t8 = new();
        return t8;
      end
      "perf_one_to_one_mon": begin
        t9 = new();
        return t9;
      end
      "perf_all_to_one_mon": begin
        t10 = new();
        return t10;
      end
      "trace_trigger": begin
        t11 = new();
        return t11;
      end
      "perf_thr": begin
        t12 = new();
        return t12;
      end
      default: return null;
    endcase
  endfunction
endclass
