// Hickory-AXI test registry of the subordinate node's benchmarks and of the firewall, fault-log
// and manager-port protection tests: maps a +HK_TEST name to its test class (consulted by
// hk_test_registry for the names it does not know).
class hk_test_node_registry;
  static function string names();
    return {"perf_atomics perf_spinlock perf_deny_flood perf_atomic_tput"};
  endfunction

  static function hk_test_base create(string name);
    hk_perf_atomics p0;
    hk_perf_spinlock p1;
    hk_perf_deny_flood p2;
    hk_perf_atomic_tput p3;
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
      default: return null;
    endcase
  endfunction
endclass
