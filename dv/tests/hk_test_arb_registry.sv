// Hickory-AXI test registry of the arbitration tests: maps a +HK_TEST name to its test class
// (consulted by hk_test_registry for the names it does not know; it asks the QoS registry for
// the names it does not know itself).
class hk_test_arb_registry;
  static function string names();
    return {
      "tdma_share tdma_swap tdma_wait swap_fw_rewrite arb_prio arb_badprog arb_hotspot ",
      hk_test_qos_registry::names()
    };
  endfunction

  static function hk_test_base create(string name);
    hk_test_tdma_share t_share;
    hk_test_tdma_swap t_swap;
    hk_test_tdma_wait t_wait;
    hk_test_swap_fw_rewrite t_sfw;
    hk_test_arb_prio t_prio;
    hk_test_arb_badprog t_bad;
    hk_test_arb_hotspot t_hot;
    case (name)
      "tdma_share": begin
        t_share = new();
        return t_share;
      end
      "tdma_swap": begin
        t_swap = new();
        return t_swap;
      end
      "tdma_wait": begin
        t_wait = new();
        return t_wait;
      end
      "swap_fw_rewrite": begin
        t_sfw = new();
        return t_sfw;
      end
      "arb_prio": begin
        t_prio = new();
        return t_prio;
      end
      "arb_badprog": begin
        t_bad = new();
        return t_bad;
      end
      "arb_hotspot": begin
        t_hot = new();
        return t_hot;
      end
      default: return hk_test_qos_registry::create(name);
    endcase
  endfunction
endclass
