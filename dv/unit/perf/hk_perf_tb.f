+incdir+rtl/include
rtl/common/hk_fifo_sync.v
rtl/common/hk_ram_2p.v
rtl/perf/hk_perf_bank.v
rtl/perf/hk_perf_store.v
rtl/perf/hk_perf_cnt.v
rtl/perf/hk_perf_lstat.v
rtl/perf/hk_perf_thr.v
rtl/perf/hk_perf_src.v
rtl/perf/hk_perf_grp.v
rtl/perf/hk_perf_regs.v
rtl/perf/hk_perf.v
dv/unit/perf/hk_perf_if.sv
dv/unit/perf/hk_perf_smoke.sv
dv/unit/perf/hk_perf_tb.sv
