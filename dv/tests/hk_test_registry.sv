// Hickory-AXI test registry: maps a +HK_TEST name to its test class.
class hk_test_registry;
  static function string names();
    return {
      "smoke regs reg_map regs_presetn regs_aresetn rand_traffic decerr_mix w_order_deadlock ",
      "reset_under_traffic latency throughput id_reuse width_mix clock_mix clock_mix_alt ",
      "port_reset_sub port_reset_mgr ",
      "exatom_rand excl_fail_intervening excl_monitor_replace excl_split_race ",
      "atomic_read_overlap atomic_error ",
      "perf_one_to_one perf_all_to_one perf_latency perf_uniform perf_uniform_wide ",
      "perf_aw_lead perf_aw_lead_one_to_one ",
      hk_test_arb_registry::names(),
      " ",
      hk_test_corner_registry::names(),
      " ",
      hk_test_mon_registry::names(),
      " ",
      hk_test_fw_registry::names(),
      " ",
      hk_test_dbg_registry::names(),
      " ",
      hk_test_drv_registry::names(),
      " ",
      hk_test_node_registry::names()
    };
  endfunction

  static function hk_test_base create(string name);
    hk_test_smoke t_smoke;
    hk_test_regs t_regs;
    hk_test_reg_map t_reg_map;
    hk_test_regs_presetn t_rpr;
    hk_test_regs_aresetn t_rar;
    hk_test_rand_traffic t_rand;
    hk_test_decerr_mix t_decerr;
    hk_test_w_order_deadlock t_word;
    hk_test_reset_under_traffic t_reset;
    hk_test_latency t_lat;
    hk_test_throughput t_thr;
    hk_test_id_reuse t_reuse;
    hk_test_exatom_rand t_exr;
    hk_test_excl_fail_intervening t_efi;
    hk_test_excl_monitor_replace t_emr;
    hk_test_excl_split_race t_esr;
    hk_test_atomic_read_overlap t_aro;
    hk_test_atomic_error t_aer;
    hk_test_width_mix t_width;
    hk_test_clock_mix t_clock;
    hk_test_port_reset t_preset;
    hk_perf_one_to_one p_one;
    hk_perf_all_to_one p_all;
    hk_perf_latency p_lat;
    hk_perf_uniform p_uni;
    hk_perf_uniform_wide p_uwide;
    hk_perf_aw_lead p_awl;
    hk_perf_aw_lead_one_to_one p_awl_one;
    case (name)
      "smoke": begin
        t_smoke = new();
        return t_smoke;
      end
      "regs": begin
        t_regs = new();
        return t_regs;
      end
      "reg_map": begin
        t_reg_map = new();
        return t_reg_map;
      end
      "regs_presetn": begin
        t_rpr = new();
        return t_rpr;
      end
      "regs_aresetn": begin
        t_rar = new();
        return t_rar;
      end
      "rand_traffic": begin
        t_rand = new();
        return t_rand;
      end
      "decerr_mix": begin
        t_decerr = new();
        return t_decerr;
      end
      "w_order_deadlock": begin
        t_word = new();
        return t_word;
      end
      "reset_under_traffic": begin
        t_reset = new();
        return t_reset;
      end
      "latency": begin
        t_lat = new();
        return t_lat;
      end
      "throughput": begin
        t_thr = new();
        return t_thr;
      end
      "id_reuse": begin
        t_reuse = new();
        return t_reuse;
      end
      "exatom_rand": begin
        t_exr = new();
        return t_exr;
      end
      "excl_fail_intervening": begin
        t_efi = new();
        return t_efi;
      end
      "excl_monitor_replace": begin
        t_emr = new();
        return t_emr;
      end
      "excl_split_race": begin
        t_esr = new();
        return t_esr;
      end
      "atomic_read_overlap": begin
        t_aro = new();
        return t_aro;
      end
      "atomic_error": begin
        t_aer = new();
        return t_aer;
      end
      "width_mix": begin
        t_width = new();
        return t_width;
      end
      "clock_mix": begin
        t_clock = new("clock_mix");
        return t_clock;
      end
      "clock_mix_alt": begin
        t_clock = new("clock_mix_alt");
        return t_clock;
      end
      "port_reset_sub": begin
        t_preset = new("port_reset_sub");
        return t_preset;
      end
      "port_reset_mgr": begin
        t_preset = new("port_reset_mgr");
        return t_preset;
      end
      "perf_one_to_one": begin
        p_one = new();
        return p_one;
      end
      "perf_all_to_one": begin
        p_all = new();
        return p_all;
      end
      "perf_latency": begin
        p_lat = new();
        return p_lat;
      end
      "perf_uniform": begin
        p_uni = new();
        return p_uni;
      end
      "perf_uniform_wide": begin
        p_uwide = new();
        return p_uwide;
      end
      "perf_aw_lead": begin
        p_awl = new();
        return p_awl;
      end
      "perf_aw_lead_one_to_one": begin
        p_awl_one = new();
        return p_awl_one;
      end
      default: begin
        hk_test_base t;
        t = hk_test_arb_registry::create(name);
        if (t == null) t = hk_test_corner_registry::create(name);
        if (t == null) t = hk_test_mon_registry::create(name);
        if (t == null) t = hk_test_fw_registry::create(name);
        if (t == null) t = hk_test_dbg_registry::create(name);
        if (t == null) t = hk_test_drv_registry::create(name);
        if (t == null) t = hk_test_node_registry::create(name);
        return t;
      end
    endcase
  endfunction
endclass
