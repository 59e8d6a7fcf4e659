// Hickory-AXI test registry of the directed corner tests of the address map, the W order,
// the subordinate node's exclusives and atomics, decode-error atomics and traffic from the first
// edge after reset:
// maps a +HK_TEST name to its test class (consulted by hk_test_registry for the names it does
// not know, after the arbitration tests' registry).
class hk_test_corner_registry;
  static function string names();
    return {
      "addr_map w_order_full lock_edges excl_slverr excl_spin_fair excl_spin_tight",
      " excl_poll_hang excl_bhold_stream excl_leave_mismatch excl_bhold_cap excl_arm_decide_race",
      " exatom_pairs atomic_illegal atomic_after_write atomic_upper_compare atomic_park_move",
      " decerr_atomic",
      " first_edge first_edge_conv"
    };
  endfunction

  static function hk_test_base create(string name);
    hk_test_addr_map t_map;
    hk_test_w_order_full t_wfull;
    hk_test_lock_edges t_le;
    hk_test_excl_slverr t_esl;
    hk_test_excl_spin_fair t_esf;
    hk_test_excl_spin_tight t_est;
    hk_test_excl_poll_hang t_eph;
    hk_test_excl_bhold_stream t_ebs;
    hk_test_excl_leave_mismatch t_elm;
    hk_test_excl_bhold_cap t_ebc;
    hk_test_excl_arm_decide_race t_ead;
    hk_test_exatom_pairs t_eap;
    hk_test_atomic_illegal t_ail;
    hk_test_atomic_after_write t_aaw;
    hk_test_atomic_upper_compare t_auc;
    hk_test_atomic_park_move t_apm;
    hk_test_decerr_atomic t_dea;
    hk_test_first_edge t_fe;
    hk_test_first_edge_conv t_fec;
    case (name)
      "addr_map": begin
        t_map = new();
        return t_map;
      end
      "w_order_full": begin
        t_wfull = new();
        return t_wfull;
      end
      "lock_edges": begin
        t_le = new();
        return t_le;
      end
      "excl_slverr": begin
        t_esl = new();
        return t_esl;
      end
      "excl_spin_fair": begin
        t_esf = new();
        return t_esf;
      end
      "excl_spin_tight": begin
        t_est = new();
        return t_est;
      end
      "excl_poll_hang": begin
        t_eph = new();
        return t_eph;
      end
      "excl_bhold_stream": begin
        t_ebs = new();
        return t_ebs;
      end
      "excl_leave_mismatch": begin
        t_elm = new();
        return t_elm;
      end
      "excl_bhold_cap": begin
        t_ebc = new();
        return t_ebc;
      end
      "excl_arm_decide_race": begin
        t_ead = new();
        return t_ead;
      end
      "exatom_pairs": begin
        t_eap = new();
        return t_eap;
      end
      "atomic_illegal": begin
        t_ail = new();
        return t_ail;
      end
      "atomic_after_write": begin
        t_aaw = new();
        return t_aaw;
      end
      "atomic_upper_compare": begin
        t_auc = new();
        return t_auc;
      end
      "atomic_park_move": begin
        t_apm = new();
        return t_apm;
      end
      "decerr_atomic": begin
        t_dea = new();
        return t_dea;
      end
      "first_edge": begin
        t_fe = new();
        return t_fe;
      end
      "first_edge_conv": begin
        t_fec = new();
        return t_fec;
      end
      default: return null;
    endcase
  endfunction
endclass
