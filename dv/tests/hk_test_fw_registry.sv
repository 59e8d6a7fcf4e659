// Hickory-AXI test registry of the firewall and fault-log tests: maps a +HK_TEST name to its
// test class (consulted by hk_test_registry for the names it does not know).
class hk_test_fw_registry;
  static function string names();
    return {
      "fw_perm fw_rand fw_overlap fw_default fw_lock flog_ovf fw_irq fw_rewrite fw_reset ",
      "flog_pop_same fw_badinput"
    };
  endfunction

  static function hk_test_base create(string name);
    hk_test_fw_perm t0;
    hk_test_fw_rand t1;
    hk_test_fw_overlap t2;
    hk_test_fw_default t3;
    hk_test_fw_lock t4;
    hk_test_flog_ovf t5;
    hk_test_fw_irq t6;
    hk_test_fw_rewrite t7;
    hk_test_fw_reset t8;
    hk_test_flog_pop_same t9;
    hk_test_fw_badinput t10;
    case (name)
      "fw_perm": begin
        t0 = new();
        return t0;
      end
      "fw_rand": begin
        t1 = new();
        return t1;
      end
      "fw_overlap": begin
        t2 = new();
        return t2;
      end
      "fw_default": begin
        t3 = new();
        return t3;
      end
      "fw_lock": begin
        t4 = new();
        return t4;
      end
      "flog_ovf": begin
        t5 = new();
        return t5;
      end
      "fw_irq": begin
        t6 = new();
        return t6;
      end
      "fw_rewrite": begin
        t7 = new();
        return t7;
      end
      "fw_reset": begin
        t8 = new();
        return t8;
      end
      "flog_pop_same": begin
        t9 = new();
        return t9;
      end
      "fw_badinput": begin
        t10 = new();
        return t10;
      end
      default: return null;
    endcase
  endfunction
endclass
