+incdir+rtl/include
rtl/common/hk_reg_slice.v
rtl/common/hk_fifo_sync.v
rtl/common/hk_rr_arb.v
rtl/common/hk_rr_pick.v
rtl/common/hk_sync.v
rtl/common/hk_reset_sync.v
rtl/common/hk_reset_sync_dual.v
rtl/common/hk_ram_1p.v
rtl/common/hk_ram_2p.v
rtl/common/hk_fifo_async.v
rtl/common/hk_timestamp.v
rtl/decode/hk_addr_dec.v
rtl/decode/hk_err_sub.v
rtl/remap/hk_id_remap.v
rtl/remap/hk_remap_skid.v
rtl/rob/hk_rob_ord.v
rtl/rob/hk_rob_rd.v
rtl/rob/hk_rob_wr.v
rtl/mgr/hk_mgr_port.v
rtl/mgr/hk_mgr_wr_path.v
rtl/mgr/hk_mgr_rd_path.v
rtl/mgr/hk_mgr_node.v
rtl/arb/hk_arb_slot.v
rtl/arb/hk_arb_prio.v
rtl/arb/hk_arb_limit.v
rtl/arb/hk_sub_arb.v
rtl/xbar/hk_xbar_req.v
rtl/xbar/hk_xbar_resp.v
rtl/sub/hk_sub_port.v
rtl/sub/hk_sub_range.v
rtl/sub/hk_sub_track_dir.v
rtl/sub/hk_sub_track.v
rtl/wconv/hk_wconv_slots.v
rtl/wconv/hk_wconv_up_conv.v
rtl/wconv/hk_wconv_dn_split.v
rtl/wconv/hk_axi_upsizer.v
rtl/wconv/hk_axi_wgate.v
rtl/wconv/hk_axi_downsizer.v
rtl/cdc/hk_axi_cdc_otab.v
rtl/cdc/hk_axi_cdc_sub_ctl.v
rtl/cdc/hk_axi_cdc_mgr_ctl.v
rtl/cdc/hk_axi_cdc_rst.v
rtl/cdc/hk_axi_cdc.v
rtl/cdc/hk_apb_cdc.v
rtl/excl/hk_excl_clr.v
rtl/excl/hk_excl_wrec.v
rtl/excl/hk_excl_mons.v
rtl/excl/hk_excl_mon.v
rtl/atomic/hk_atomic_rng.v
rtl/atomic/hk_atomic_park.v
rtl/atomic/hk_atomic_slot.v
rtl/atomic/hk_atomic_dp.v
rtl/atomic/hk_atomic_dec.v
rtl/atomic/hk_atomic_ovl.v
rtl/atomic/hk_atomic_rsp.v
rtl/atomic/hk_atomic_arp.v
rtl/atomic/hk_atomic_rb.v
rtl/atomic/hk_atomic_wp.v
rtl/atomic/hk_atomic_eng.v
rtl/fw/hk_fw_check.v
rtl/fw/hk_fw_rec.v
rtl/fw/hk_fw_resp.v
rtl/fw/hk_fw.v
rtl/fw/hk_fw_shadow.v
rtl/fw/hk_fw_regs.v
rtl/sub/hk_sub_node.v
rtl/top/hk_mgr_conv.v
rtl/top/hk_sub_conv.v
rtl/qos/hk_qos_bucket.v
rtl/qos/hk_qos_lat.v
rtl/qos/hk_qos.v
rtl/qos/hk_qos_regs_mgr.v
rtl/qos/hk_qos_regs.v
rtl/perf/hk_perf_lat_dir.v
rtl/perf/hk_perf_lat.v
rtl/perf/hk_perf.v
rtl/perf/hk_perf_regs.v
rtl/perf/hk_perf_grp.v
rtl/perf/hk_perf_src.v
rtl/perf/hk_perf_lstat.v
rtl/perf/hk_perf_sel.v
rtl/perf/hk_perf_bank.v
rtl/perf/hk_perf_store.v
rtl/perf/hk_perf_acc.v
rtl/trace/hk_trace_src_req.v
rtl/trace/hk_trace_src_rsp.v
rtl/trace/hk_trace_mgr.v
rtl/trace/hk_trace_ring.v
rtl/trace/hk_trace_regs.v
rtl/trace/hk_trace.v
rtl/dbg/hk_dbg_mux.v
rtl/dbg/hk_dbg_regs.v
rtl/dbg/hk_dbg_axi.v
rtl/dbg/hk_dbg_mgr.v
rtl/regs/hk_fault_log.v
rtl/regs/hk_fault_log_regs.v
rtl/regs/hk_snap_age.v
rtl/regs/hk_snap.v
rtl/regs/hk_regs_arb.v
rtl/regs/hk_regs.v
rtl/top/hk_xbar.v
