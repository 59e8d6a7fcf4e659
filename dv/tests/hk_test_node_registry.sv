// Hickory-AXI test registry of the subordinate node's benchmarks and of the firewall, fault-log
// and manager-port protection tests: maps a +HK_TEST name to its test class (consulted by
// hk_test_registry for the names it does not know).
class hk_test_node_registry;
  static function string names();
    return {
      "perf_atomics perf_spinlock perf_deny_flood perf_atomic_tput ",
      "mgr_cross4k fw_cross4k wlast_fault fw_deny_hold flog_rr fw_commit_starve dbg_abort"
    };
  endfunction

  static function hk_test_base create(string name);
    hk_perf_atomics p0;
    hk_perf_spinlock p1;
    hk_perf_deny_flood p2;
    hk_perf_atomic_tput p3;
    hk_test_mgr_cross4k t0;
    hk_test_mgr_cross4k t1;
    hk_test_wlast_fault t2;
    hk_test_fw_deny_hold t3;
    hk_test_flog_rr t4;
    hk_test_fw_commit_starve t5;
    hk_test_dbg_abort t6;
    case (name)
      "perf_atomics": begin
        p0 = new();
        return p0;
      end
      "perf_spinlock": begin
        p1 = new();
        return p1;
      end
      "perf_deny_flood": begin
        p2 = new();
        return p2;
      end
      "perf_atomic_tput": begin
        p3 = new();
        return p3;
      end
      "mgr_cross4k": begin
        t0 = new("mgr_cross4k");
        return t0;
      end
      "fw_cross4k": begin
        t1 = new("fw_cross4k");
        return t1;
      end
      "wlast_fault": begin
        t2 = new();
        return t2;
      end
      "fw_deny_hold": begin
        t3 = new();
        return t3;
      end
      "flog_rr": begin
        t4 = new();
        return t4;
      end
      "fw_commit_starve": begin
        t5 = new();
        return t5;
      end
      "dbg_abort": begin
        t6 = new();
        return t6;
      end
      default: return null;
    endcase
  endfunction
endclass
