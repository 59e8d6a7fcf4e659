// Hickory-AXI test registry of the QoS regulator tests: maps a +HK_TEST name to its test class
// (consulted by hk_test_arb_registry for the names it does not know).
class hk_test_qos_registry;
  static function string names();
    return "qos_rate qos_outstanding qos_elevate qos_override qos_badprog qos_out_disable";
  endfunction

  static function hk_test_base create(string name);
    hk_test_qos_rate t_rate;
    hk_test_qos_outstanding t_out;
    hk_test_qos_elevate t_elev;
    hk_test_qos_override t_ovr;
    hk_test_qos_badprog t_bad;
    hk_test_qos_out_disable t_odis;
    case (name)
      "qos_rate": begin
        t_rate = new();
        return t_rate;
      end
      "qos_outstanding": begin
        t_out = new();
        return t_out;
      end
      "qos_elevate": begin
        t_elev = new();
        return t_elev;
      end
      "qos_override": begin
        t_ovr = new();
        return t_ovr;
      end
      "qos_badprog": begin
        t_bad = new();
        return t_bad;
      end
      "qos_out_disable": begin
        t_odis = new();
        return t_odis;
      end
      default: return null;
    endcase
  endfunction
endclass
