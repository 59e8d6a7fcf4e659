// Hickory-AXI test registry of the firewall and fault-log tests: maps a +HK_TEST name to its
// test class (consulted by hk_test_registry for the names it does not know).
class hk_test_fw_registry;
  static function string names();
    return "fw_perm";
  endfunction

  static function hk_test_base create(string name);
    hk_test_fw_perm t_perm;
    case (name)
      "fw_perm": begin
        t_perm = new();
        return t_perm;
      end
      default: return null;
    endcase
  endfunction
endclass
