CAPI=2:
# Hickory-AXI: FuseSoC core description (CAPI2) for integrators whose flows use FuseSoC. The
# Makefile does not use it. The RTL file list repeats rtl/hk_rtl.f and the testbench list
# dv/tb/hk_tb_<config>.f (with the files that the testbench package and hk_bind.sv include);
# the configuration is the define HK_CFG_BRINGUP_MIN or HK_CFG_SMARTNIC_MAIN (one of the
# parameters below), as in rtl/hk_<config>.f.
# Targets: lint_<config> (Verilator -Wall --lint-only with the project waivers), test_<config>
# (the Verilator testbench, one test per run: --HK_TEST=<name> --HK_SEED=<n>), elab_<config>
# (Yosys read_slang and the project elaboration checks, lint/hk_elab_checks.ys).
name: hickory-axi:ip:hickory_axi:0.1.0
description: Hickory-AXI, a configurable AXI4 crossbar with AXI5 atomics

filesets:
  rtl_include:
    files:
      - rtl/include/hk_arb.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_axi_defs.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_cfg.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_cfg_bringup_min.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_cfg_smartnic_main.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_dbg.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_fabric.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_fw.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_perf.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_qos.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_regs.vh: {is_include_file: true, include_path: rtl/include}
      - rtl/include/hk_trace.vh: {is_include_file: true, include_path: rtl/include}
    file_type: verilogSource

  rtl:
    files:
      - rtl/common/hk_reg_slice.v
      - rtl/common/hk_fifo_sync.v
      - rtl/common/hk_rr_arb.v
      - rtl/common/hk_rr_pick.v
      - rtl/common/hk_sync.v
      - rtl/common/hk_reset_sync.v
      - rtl/common/hk_reset_sync_dual.v
      - rtl/common/hk_ram_1p.v
      - rtl/common/hk_ram_2p.v
      - rtl/common/hk_fifo_async.v
      - rtl/common/hk_timestamp.v
      - rtl/decode/hk_addr_dec.v
      - rtl/decode/hk_err_sub.v
      - rtl/remap/hk_id_remap.v
      - rtl/remap/hk_remap_skid.v
      - rtl/rob/hk_rob_ord.v
      - rtl/rob/hk_rob_rd.v
      - rtl/rob/hk_rob_wr.v
      - rtl/mgr/hk_mgr_port.v
      - rtl/mgr/hk_mgr_wr_path.v
      - rtl/mgr/hk_mgr_rd_path.v
      - rtl/mgr/hk_mgr_node.v
      - rtl/arb/hk_arb_slot.v
      - rtl/arb/hk_arb_prio.v
      - rtl/arb/hk_arb_limit.v
      - rtl/arb/hk_sub_arb.v
      - rtl/xbar/hk_xbar_req.v
      - rtl/xbar/hk_xbar_resp.v
      - rtl/sub/hk_sub_port.v
      - rtl/sub/hk_sub_range.v
      - rtl/sub/hk_sub_track_dir.v
      - rtl/sub/hk_sub_track.v
      - rtl/wconv/hk_wconv_slots.v
      - rtl/wconv/hk_wconv_up_conv.v
      - rtl/wconv/hk_wconv_dn_split.v
      - rtl/wconv/hk_axi_upsizer.v
      - rtl/wconv/hk_axi_downsizer.v
      - rtl/cdc/hk_axi_cdc_otab.v
      - rtl/cdc/hk_axi_cdc_sub_ctl.v
      - rtl/cdc/hk_axi_cdc_mgr_ctl.v
      - rtl/cdc/hk_axi_cdc_rst.v
      - rtl/cdc/hk_axi_cdc.v
      - rtl/cdc/hk_apb_cdc.v
      - rtl/excl/hk_excl_mons.v
      - rtl/excl/hk_excl_mon.v
      - rtl/atomic/hk_atomic_rng.v
      - rtl/atomic/hk_atomic_park.v
      - rtl/atomic/hk_atomic_slot.v
      - rtl/atomic/hk_atomic_dp.v
      - rtl/atomic/hk_atomic_dec.v
      - rtl/atomic/hk_atomic_ovl.v
      - rtl/atomic/hk_atomic_rsp.v
      - rtl/atomic/hk_atomic_arp.v
      - rtl/atomic/hk_atomic_rb.v
      - rtl/atomic/hk_atomic_wp.v
      - rtl/atomic/hk_atomic_eng.v
      - rtl/fw/hk_fw_check.v
      - rtl/fw/hk_fw_rec.v
      - rtl/fw/hk_fw_resp.v
      - rtl/fw/hk_fw.v
      - rtl/fw/hk_fw_shadow.v
      - rtl/fw/hk_fw_regs.v
      - rtl/sub/hk_sub_node.v
      - rtl/top/hk_mgr_conv.v
      - rtl/top/hk_sub_conv.v
      - rtl/qos/hk_qos_bucket.v
      - rtl/qos/hk_qos_lat.v
      - rtl/qos/hk_qos.v
      - rtl/qos/hk_qos_regs_mgr.v
      - rtl/qos/hk_qos_regs.v
      - rtl/perf/hk_perf_lat_dir.v
      - rtl/perf/hk_perf_lat.v
      - rtl/perf/hk_perf.v
      - rtl/perf/hk_perf_regs.v
      - rtl/perf/hk_perf_grp.v
      - rtl/perf/hk_perf_src.v
      - rtl/perf/hk_perf_lstat.v
      - rtl/perf/hk_perf_sel.v
      - rtl/perf/hk_perf_bank.v
      - rtl/perf/hk_perf_store.v
      - rtl/perf/hk_perf_acc.v
      - rtl/trace/hk_trace_src_req.v
      - rtl/trace/hk_trace_src_rsp.v
      - rtl/trace/hk_trace_mgr.v
      - rtl/trace/hk_trace_ring.v
      - rtl/trace/hk_trace_regs.v
      - rtl/trace/hk_trace.v
      - rtl/dbg/hk_dbg_mux.v
      - rtl/dbg/hk_dbg_regs.v
      - rtl/dbg/hk_dbg_axi.v
      - rtl/dbg/hk_dbg_mgr.v
      - rtl/regs/hk_fault_log.v
      - rtl/regs/hk_fault_log_regs.v
      - rtl/regs/hk_snap_age.v
      - rtl/regs/hk_snap.v
      - rtl/regs/hk_regs_arb.v
      - rtl/regs/hk_regs.v
      - rtl/top/hk_xbar.v
    file_type: verilogSource

  rtl_tech_asap7:
    files:
      - rtl/common/tech/hk_ram_1p_asap7.v
      - rtl/common/tech/hk_ram_2p_asap7.v
    file_type: verilogSource

  lint_waivers:
    files:
      - lint/verilator_waivers.vlt: {file_type: vlt}

  elab_scripts:
    files:
      - lint/hk_elab_fusesoc.tcl: {copyto: hk_elab_fusesoc.tcl}
      - lint/hk_elab_checks.ys: {copyto: hk_elab_checks.ys}
    file_type: user

  tb_include:
    files:
      - dv/agents/apb/hk_apb_master.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_mgr_agent.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_mgr_cfg.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_mgr_driver.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_mgr_monitor.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sink.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sub_agent.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sub_cfg.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sub_driver.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sub_exatom.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_sub_monitor.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_axi_txn.sv: {is_include_file: true, include_path: .}
      - dv/agents/axi/hk_mem_model.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_apb_protocol_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_arb_prio_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_atomic_eng_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_atomic_rsp_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_axi_cdc_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_axi_downsizer_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_axi_protocol_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_axi_upsizer_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_dbg_mgr_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_err_sub_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_excl_mon_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_fault_log_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_fifo_async_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_fifo_sync_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_fw_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_id_remap_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_mgr_node_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_perf_cnt_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_qos_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_reg_slice_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_rob_rd_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_rob_wr_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_rr_arb_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_rr_pick_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_snap_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_stream_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_sub_arb_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_arb_slot_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_sub_port_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_trace_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_trace_ring_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_xbar_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_xbar_req_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_xbar_resp_chk.sv: {is_include_file: true, include_path: .}
      - dv/assertions/hk_xbar_tap_chk.sv: {is_include_file: true, include_path: .}
      - dv/cov/hk_coverage.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_arb_prog.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_dbm_mon.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_dbm_sink.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_drv_bridge.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_dv_cfg.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_dv_clk.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_env.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_env_port.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_env_sink.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_env_tap.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_fw_probe.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_fw_prog.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_mon_bench.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_perf_env.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_perf_map.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_snap_copy.sv: {is_include_file: true, include_path: .}
      - dv/env/hk_snap_log.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_addr_map.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_arb_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_arb_reg_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_arb_table.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_atomic_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_burst_addr.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_dbg_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_exatom_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_excl_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_flog_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_fw_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_fw_table.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_mem_image.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_model_txn.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_perf_cond.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_perf_grp_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_perf_thr_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_perf_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_qos_bucket_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_qos_lat_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_qos_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_qos_reg_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_ref_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_reg_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_reg_table_bringup_min.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_reg_table_smartnic_main.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_trace_model.sv: {is_include_file: true, include_path: .}
      - dv/model/hk_trace_pkt.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_arb_counter.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_conv_orig.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_conv_piece.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_fab_obs.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_obs_listener.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_sb_conv.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_sb_fw.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_sb_port_reset.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_scoreboard.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_trace_decoder.sv: {is_include_file: true, include_path: .}
      - dv/sb/hk_trace_link.sv: {is_include_file: true, include_path: .}
      - dv/tb/hk_flog_tap.sv: {is_include_file: true, include_path: .}
      - dv/tb/hk_fw_tap.sv: {is_include_file: true, include_path: .}
      - dv/tb/hk_rb_tap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_all_to_one.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_all_to_one_mon.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_latency.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_one_to_one.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_one_to_one_mon.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_uniform.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_perf_uniform_wide.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_addr_map.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_arb_badprog.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_arb_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_arb_hotspot.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_arb_prio.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_arb_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_atomic_error.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_atomic_read_overlap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_clock_mix.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_corner_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_dbg_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_dbg_err.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_dbg_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_dbg_rw.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_decerr_mix.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_drv_dbg.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_drv_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_drv_regs.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_drv_smoke.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_drv_snap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_exatom_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_exatom_rand.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_excl_fail_intervening.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_excl_monitor_replace.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_excl_split_race.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_flog_ovf.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_flog_pop_same.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_badinput.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_default.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_irq.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_lock.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_overlap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_perm.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_rand.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_reset.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_fw_rewrite.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_id_reuse.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_latency.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_mon_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_mon_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_badprog.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_count.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_hist.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_overflow.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_snapshot.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_port_reset.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_badprog.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_elevate.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_outstanding.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_override.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_rate.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_qos_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_rand_traffic.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_reg_map.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_registry.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_regs.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_reset_under_traffic.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_smoke.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_snap_base.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_snap_hung.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_snap_live.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_tdma_share.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_tdma_swap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_tdma_wait.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_swap_fw_rewrite.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_throughput.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_trace_badprog.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_trace_burst.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_trace_stop.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_trace_trigger.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_perf_thr.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_trace_wrap.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_w_order_deadlock.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_w_order_full.sv: {is_include_file: true, include_path: .}
      - dv/tests/hk_test_width_mix.sv: {is_include_file: true, include_path: .}
    file_type: systemVerilogSource

  tb:
    files:
      - dv/agents/axi/hk_axi_if.sv
      - dv/agents/apb/hk_apb_if.sv
      - dv/tb/hk_obs_if.sv
      - dv/hk_dv_pkg.sv
      - dv/assertions/hk_bind.sv
      - dv/tb/hk_w_order_obs.sv
      - dv/tb/hk_tap_bind.sv
      - dv/tb/hk_tb_top.sv
    file_type: systemVerilogSource

  tb_dpi:
    files:
      - sw/hk_regs.h: {is_include_file: true, include_path: sw}
      - sw/hk_driver.h: {is_include_file: true, include_path: sw}
      - dv/dpi/hk_drv_host.h: {is_include_file: true, include_path: dv/dpi}
      - sw/hk_driver.c: {file_type: cSource}
      - dv/dpi/hk_drv_prog.c: {file_type: cSource}
      - dv/dpi/hk_drv_bridge.cpp: {file_type: cppSource}
    file_type: cSource

parameters:
  HK_CFG_BRINGUP_MIN:
    datatype: bool
    paramtype: vlogdefine
    description: Selects the bringup-min configuration
  HK_CFG_SMARTNIC_MAIN:
    datatype: bool
    paramtype: vlogdefine
    description: Selects the smartnic-main configuration
  HK_TEST:
    datatype: str
    paramtype: plusarg
    default: smoke
    description: Test to run (dv/run_tests.sh lists them)
  HK_SEED:
    datatype: int
    paramtype: plusarg
    default: 1
    description: Seed of the run

targets:
  default: &default
    filesets: [rtl_include, rtl]
    toplevel: hk_xbar

  lint_bringup_min:
    filesets: [rtl_include, rtl, lint_waivers]
    toplevel: hk_xbar
    parameters: [HK_CFG_BRINGUP_MIN=true]
    flow: lint
    flow_options:
      tool: verilator
      verilator_options: [-Wall, +1364-2005ext+v]

  test_bringup_min:
    filesets: [rtl_include, rtl, tb_include, tb, tb_dpi]
    toplevel: hk_tb_top
    parameters: [HK_CFG_BRINGUP_MIN=true, HK_TEST, HK_SEED]
    flow: sim
    flow_options:
      tool: verilator
      mode: binary
      verilator_options: [--timing, --assert, --timescale 1ns/1ps, +1364-2005ext+v, --x-assign unique, --x-initial unique, -O2, --output-split-cfuncs 400, -CFLAGS -pthread, -LDFLAGS -pthread]
      run_options: [+verilator+rand+reset+2]

  elab_bringup_min:
    filesets: [rtl_include, rtl, elab_scripts]
    toplevel: hk_xbar
    parameters: [HK_CFG_BRINGUP_MIN=true]
    flow: generic
    flow_options:
      tool: yosys
      arch: generic
      output_format: json
      yosys_template: hk_elab_fusesoc.tcl

  lint_smartnic_main:
    filesets: [rtl_include, rtl, lint_waivers]
    toplevel: hk_xbar
    parameters: [HK_CFG_SMARTNIC_MAIN=true]
    flow: lint
    flow_options:
      tool: verilator
      verilator_options: [-Wall, +1364-2005ext+v]

  test_smartnic_main:
    filesets: [rtl_include, rtl, tb_include, tb, tb_dpi]
    toplevel: hk_tb_top
    parameters: [HK_CFG_SMARTNIC_MAIN=true, HK_TEST, HK_SEED]
    flow: sim
    flow_options:
      tool: verilator
      mode: binary
      verilator_options: [--timing, --assert, --timescale 1ns/1ps, +1364-2005ext+v, --x-assign unique, --x-initial unique, -O2, --output-split-cfuncs 400, -CFLAGS -pthread, -LDFLAGS -pthread]
      run_options: [+verilator+rand+reset+2]

  elab_smartnic_main:
    filesets: [rtl_include, rtl, elab_scripts]
    toplevel: hk_xbar
    parameters: [HK_CFG_SMARTNIC_MAIN=true]
    flow: generic
    flow_options:
      tool: yosys
      arch: generic
      output_format: json
      yosys_template: hk_elab_fusesoc.tcl
