/*
 * Hickory-AXI testbench: the driver test program. Plain C on the driver's interface only
 * (sw/hk_driver.h); each step is called by the test through the DPI-C bridge, reads its
 * parameters with hk_host_param and returns its results with hk_host_result, in the order that
 * the test (dv/tests/hk_test_drv_*.sv) reads them. The program predicts nothing: the test
 * compares the results with the reference models.
 *
 * Steps (HK_STEP_*): INIT identifies the block and reads the configuration; SETUP programs a
 * firewall table, a slot table, the counter groups and the trace and enables the FAULT
 * interrupt; COLLECT stops the monitor, takes a snapshot and reads every group, dumps the
 * trace and drains the fault log; DBG writes and reads back one debug-manager transfer; SNAP
 * captures and reads the outstanding-transaction snapshot; REGS programs a regulator, an
 * arbiter's AxQOS priority and send limit and the interrupt enables, reads the registers back,
 * locks the firewalls and tries calls that the driver must refuse.
 */
#include <stddef.h>
#include <stdint.h>

#include "hk_driver.h"
#include "hk_drv_host.h"

#define HK_STEP_INIT 0u
#define HK_STEP_SETUP 1u
#define HK_STEP_COLLECT 2u
#define HK_STEP_DBG 3u
#define HK_STEP_SNAP 4u
#define HK_STEP_REGS 5u

/* Parameters of SETUP. */
#define P_FW_SUB 0u
#define P_FW_REGION 1u   /* 4 words per region: first page, last page, read mask, write mask */
#define P_FW_COUNT 9u    /* regions given (at most 2) */
#define P_ARB_SUB 10u
#define P_ARB_SLOTS 11u
#define P_ARB_FRAME 12u
#define P_ARB_BEATS 13u
#define P_ARB_LIMIT_MGR 14u
#define P_ARB_LIMIT 15u
#define P_ARB_OWNER 16u  /* frame owners from here: a fabric manager index, or 0xFFFFFFFF */

/* Parameters of REGS. */
#define P_REGS_MGR 0u
#define P_REGS_SUB 1u

/* Parameters of DBG. */
#define P_DBG_ADDR_LO 0u
#define P_DBG_ADDR_HI 1u
#define P_DBG_LEN 2u
#define P_DBG_SIZE 3u
#define P_DBG_BURST 4u
#define P_DBG_PROT 5u
#define P_DBG_WDATA 8u   /* write data words from here */

#define PROG_POLLS 4000u
#define PROG_MAX_TRACE 512u
#define PROG_MAX_FAULTS 16u
#define PROG_MAX_WORDS (16u * 512u / 32u)

static hk_dev_t dev;
static hk_trace_entry_t trace_buf[PROG_MAX_TRACE];
static hk_fault_entry_t fault_buf[PROG_MAX_FAULTS];
static uint32_t dbg_words[PROG_MAX_WORDS];

static int first_error(int rc, int next)
{
    return (rc != HK_OK) ? rc : next;
}

static int step_init(void)
{
    uint32_t version = 0u;
    int rc;

    dev.read32 = hk_host_read32;
    dev.write32 = hk_host_write32;
    dev.arg = NULL;
    dev.poll_limit = PROG_POLLS;
    rc = hk_init(&dev, &version);
    hk_host_result(version);
    hk_host_result(dev.cfg.num_mgr);
    hk_host_result(dev.cfg.num_sub);
    hk_host_result(dev.cfg.data_w);
    hk_host_result(dev.cfg.addr_w);
    hk_host_result(dev.cfg.mgr_id_w);
    hk_host_result(dev.cfg.rid_entries);
    hk_host_result(dev.cfg.fid_w);
    hk_host_result(dev.cfg.max_out_rd);
    hk_host_result(dev.cfg.max_out_wr);
    hk_host_result(dev.cfg.w_order_depth);
    hk_host_result(dev.cfg.user_w);
    hk_host_result(dev.cfg.num_fmgr);
    hk_host_result(dev.cfg.dbg_idx);
    hk_host_result(dev.cfg.fw_regions);
    hk_host_result(dev.cfg.fault_log_depth);
    hk_host_result(dev.cfg.perf_groups);
    hk_host_result(dev.cfg.trace_entries);
    return rc;
}

static int step_setup(void)
{
    hk_fw_region_t reg[2];
    int owner[64];
    uint32_t count = hk_host_param(P_FW_COUNT);
    uint32_t frame = hk_host_param(P_ARB_FRAME);
    uint32_t sub_fw = hk_host_param(P_FW_SUB);
    uint32_t sub_arb = hk_host_param(P_ARB_SUB);
    uint32_t st = 0u;
    uint32_t k;
    uint32_t g;
    int rc;
    int rc_all;
    int rc_bind = HK_OK;

    if (count > 2u) {
        count = 2u;
    }
    if (frame > 64u) {
        frame = 64u;
    }
    for (k = 0u; k < count; k++) {
        reg[k].first_page = hk_host_param(P_FW_REGION + 4u * k);
        reg[k].last_page = hk_host_param(P_FW_REGION + 4u * k + 1u);
        reg[k].rd_mask = hk_host_param(P_FW_REGION + 4u * k + 2u);
        reg[k].wr_mask = hk_host_param(P_FW_REGION + 4u * k + 3u);
        reg[k].adm = HK_FW_ADM_ALL;
        reg[k].enable = 1;
    }
    /* Firewall: the table, its commit and the wait for the commit point. */
    rc = hk_fw_program(&dev, sub_fw, reg, count, 1);
    hk_host_result((uint32_t)rc);
    rc_all = rc;
    if (rc == HK_OK) {
        rc = hk_fw_wait_commit(&dev, sub_fw, &st);
    }
    hk_host_result((uint32_t)rc);
    hk_host_result(st);
    rc_all = first_error(rc_all, rc);

    /* Arbiter: a send limit, the slot table, its commit and the wait for the swap. */
    rc = hk_arb_set_send_limit(&dev, sub_arb, hk_host_param(P_ARB_LIMIT_MGR),
                               hk_host_param(P_ARB_LIMIT));
    hk_host_result((uint32_t)rc);
    rc_all = first_error(rc_all, rc);
    for (k = 0u; k < frame; k++) {
        owner[k] = (int)hk_host_param(P_ARB_OWNER + k);
    }
    rc = hk_arb_program(&dev, sub_arb, hk_host_param(P_ARB_SLOTS), frame,
                        hk_host_param(P_ARB_BEATS), owner);
    hk_host_result((uint32_t)rc);
    rc_all = first_error(rc_all, rc);
    st = 0u;
    if (rc == HK_OK) {
        rc = hk_arb_wait_swap(&dev, sub_arb, &st);
    }
    hk_host_result((uint32_t)rc);
    hk_host_result(st);
    rc_all = first_error(rc_all, rc);

    /* Counter groups: every group bound to a distinct source (manager ports first, then the
     * subordinate ports, read and write), no filter; cleared and started. */
    for (g = 0u; g < dev.cfg.perf_groups; g++) {
        uint32_t n_src = 2u * (dev.cfg.num_mgr + dev.cfg.num_sub);
        uint32_t s = g % n_src;
        int sub_side = s >= 2u * dev.cfg.num_mgr;
        uint32_t port = sub_side ? (s - 2u * dev.cfg.num_mgr) / 2u : s / 2u;
        rc_bind = first_error(rc_bind, hk_perf_bind(&dev, g, sub_side, port, (int)(s & 1u),
                                                    HK_PERF_FLT_NONE, 1));
    }
    hk_perf_start(&dev, 1);
    hk_host_result((uint32_t)rc_bind);
    rc_all = first_error(rc_all, rc_bind);

    /* Trace: every event admitted, wrap mode. */
    rc = hk_trace_stop(&dev);
    if (rc == HK_OK) {
        hk_trace_filter(&dev,
                        HK_TRACE_RF__FILT_CTRL__REQ_EN_bm | HK_TRACE_RF__FILT_CTRL__RSP_EN_bm |
                            HK_TRACE_RF__FILT_CTRL__WR_EN_bm | HK_TRACE_RF__FILT_CTRL__RD_EN_bm,
                        (1u << dev.cfg.num_mgr) - 1u,
                        ((1u << dev.cfg.num_sub) - 1u) | HK_TRACE_RF__FILT_SUB__DERR_bm, 0u, 0u,
                        0u, 0xFFFFFFFFFFull);
        rc = hk_trace_start(&dev, 0);
    }
    hk_host_result((uint32_t)rc);
    rc_all = first_error(rc_all, rc);

    hk_irq_enable(&dev, HK_IRQ_STATUS_R__FAULT_bm);
    return rc_all;
}

static int step_collect(void)
{
    hk_perf_group_t grp;
    hk_trace_info_t info;
    uint32_t elapsed = 0u;
    uint32_t snap_time = 0u;
    uint32_t lost = 0u;
    uint32_t g;
    uint32_t k;
    size_t n;
    size_t i;
    int rc = HK_OK;

    /* Counters: stop, freeze (the consistent read; there is no snapshot time), every group. */
    hk_perf_stop(&dev);
    hk_perf_freeze(&dev, &elapsed);
    hk_host_result(elapsed);
    hk_host_result(snap_time);
    for (g = 0u; g < dev.cfg.perf_groups; g++) {
        rc = first_error(rc, hk_perf_read_group(&dev, g, &grp));
        hk_host_result(grp.status);
        hk_host_result(grp.ovf);
        for (k = 0u; k < HK_PERF_CNT_N; k++) {
            hk_host_result(grp.cnt[k]);
        }
    }

    /* Trace: stop and dump. */
    n = hk_trace_read(&dev, trace_buf, PROG_MAX_TRACE, &info);
    if (info.entries == 0u) {
        rc = first_error(rc, HK_E_TIMEOUT);
    }
    hk_host_result((uint32_t)n);
    hk_host_result(info.wr_ptr);
    hk_host_result((uint32_t)info.wrapped);
    hk_host_result(info.lost);
    hk_host_result(info.entries);
    hk_host_result(info.status);
    for (i = 0; i < n; i++) {
        for (k = 0u; k < 4u; k++) {
            hk_host_result(trace_buf[i].word[k]);
        }
    }

    /* Fault log: drain. */
    n = hk_fault_drain(&dev, fault_buf, PROG_MAX_FAULTS, &lost);
    hk_host_result((uint32_t)n);
    hk_host_result(lost);
    for (i = 0; i < n; i++) {
        hk_host_result((uint32_t)fault_buf[i].addr);
        hk_host_result((uint32_t)(fault_buf[i].addr >> 32));
        hk_host_result(fault_buf[i].id);
        hk_host_result(fault_buf[i].mgr);
        hk_host_result(fault_buf[i].sub);
        hk_host_result(fault_buf[i].cause);
        hk_host_result(fault_buf[i].region);
        hk_host_result(fault_buf[i].len);
        hk_host_result(fault_buf[i].size);
        hk_host_result(fault_buf[i].prot);
        hk_host_result(fault_buf[i].time);
        hk_host_result((uint32_t)fault_buf[i].write);
    }
    hk_host_result(hk_irq_status(&dev));
    return rc;
}

static int step_dbg(void)
{
    hk_dbg_xfer_t x;
    hk_dbg_result_t res;
    uint32_t nwords;
    uint32_t w;
    int rc_w;
    int rc_r;

    x.addr = ((uint64_t)hk_host_param(P_DBG_ADDR_HI) << 32) | hk_host_param(P_DBG_ADDR_LO);
    x.len = hk_host_param(P_DBG_LEN);
    x.size = hk_host_param(P_DBG_SIZE);
    x.burst = hk_host_param(P_DBG_BURST);
    x.prot = hk_host_param(P_DBG_PROT);
    x.qos = 0u;
    x.cache = 3u;
    nwords = (x.len + 1u) * (dev.cfg.data_w / 32u);
    if (nwords > PROG_MAX_WORDS) {
        nwords = PROG_MAX_WORDS;
    }
    for (w = 0u; w < nwords; w++) {
        dbg_words[w] = hk_host_param(P_DBG_WDATA + w);
    }
    rc_w = hk_dbg_write(&dev, &x, dbg_words, &res);
    hk_host_result((uint32_t)rc_w);
    hk_host_result(res.status);
    hk_host_result(res.resp);
    for (w = 0u; w < nwords; w++) {
        dbg_words[w] = 0u;
    }
    rc_r = hk_dbg_read(&dev, &x, dbg_words, &res);
    hk_host_result((uint32_t)rc_r);
    hk_host_result(res.status);
    hk_host_result(res.resp);
    hk_host_result(res.rbeats);
    for (w = 0u; w < nwords; w++) {
        hk_host_result(dbg_words[w]);
    }
    return first_error(rc_w, rc_r);
}

static int step_snap(void)
{
    hk_snap_mgr_t s;
    uint32_t t = 0u;
    uint32_t m;
    uint32_t e;
    int rc = hk_snap_capture(&dev, &t);

    hk_host_result((uint32_t)rc);
    hk_host_result(t);
    for (m = 0u; m < dev.cfg.num_fmgr; m++) {
        rc = first_error(rc, hk_snap_read(&dev, m, &s));
        hk_host_result(s.out_rd);
        hk_host_result(s.out_wr);
        hk_host_result(s.rob_rd_beats);
        hk_host_result(s.rob_wr_held);
        hk_host_result(s.age_rd);
        hk_host_result(s.age_wr);
        for (e = 0u; e < dev.cfg.rid_entries && e < HK_SNAP_MAX_ENTRIES; e++) {
            hk_host_result(s.rd_entry[e]);
            hk_host_result(s.wr_entry[e]);
        }
    }
    return rc;
}

/* QoS block of manager port m, word at byte offset ofs of the block (registers chapter, "QoS
 * regulator registers"). */
static uint32_t qos_word(uint32_t m, uint32_t ofs)
{
    return hk_rd(&dev, (uint32_t)offsetof(hk_regs_t, QOS) +
                           m * (uint32_t)sizeof(hk_qos_rf__stride80_t) + ofs);
}

static int step_regs(void)
{
    uint32_t m = hk_host_param(P_REGS_MGR);
    uint32_t s = hk_host_param(P_REGS_SUB);
    uint32_t arb = (uint32_t)offsetof(hk_regs_t, ARB) + s * (uint32_t)sizeof(hk_arb_rf__stride80_t);
    int owner[2];
    uint32_t ofs;

    hk_qos_set_rate(&dev, m, HK_QOS_RD, 0x018000u, 4096u, 0x002000u, 8u);
    hk_qos_set_rate(&dev, m, HK_QOS_WR, 0x020000u, 2048u, 0u, 0u);
    hk_qos_set_out_limit(&dev, m, HK_QOS_RD, 3u);
    hk_qos_set_out_limit(&dev, m, HK_QOS_WR, 0u);
    hk_qos_set_latency(&dev, m, HK_QOS_WR, 200u, 8u, 2u, 1u, 3u);
    /* QOS_CTRL, the rates and depths, OUT_LIMIT, LAT_TARGET, LAT_CFG, ELEV. */
    hk_host_result(qos_word(m, 0x00u));
    for (ofs = 0x10u; ofs <= 0x2Cu; ofs += 4u) {
        hk_host_result(qos_word(m, ofs));
    }
    hk_host_result(qos_word(m, 0x08u));
    hk_host_result(qos_word(m, 0x30u));
    hk_host_result(qos_word(m, 0x34u));
    hk_host_result(qos_word(m, 0x38u));
    hk_host_result(hk_qos_take_elev_start(&dev, m));

    hk_arb_set_qos(&dev, s, 1);
    hk_host_result((uint32_t)hk_arb_set_send_limit(&dev, s, 1u, 300u));
    hk_host_result(hk_rd(&dev, arb + (uint32_t)offsetof(hk_arb_rf__stride80_t, ARB_CTRL)));
    hk_host_result(hk_rd(&dev, arb + (uint32_t)offsetof(hk_arb_rf__stride80_t, ARB_SEND_LIMIT)));

    hk_irq_enable(&dev, HK_IRQ_STATUS_R__FAULT_bm | HK_IRQ_STATUS_R__TRACE_bm);
    hk_irq_disable(&dev, HK_IRQ_STATUS_R__FAULT_bm);
    hk_host_result(hk_rd(&dev, (uint32_t)offsetof(hk_regs_t, IRQ_ENABLE)));

    /* Refused calls: nothing may be written. */
    owner[0] = 0;
    owner[1] = 99;
    hk_host_result((uint32_t)hk_arb_program(&dev, s, 16u, 24u, 4u, owner));
    hk_host_result((uint32_t)hk_arb_program(&dev, s, 16u, 2u, 4u, owner));
    hk_host_result((uint32_t)hk_perf_bind(&dev, dev.cfg.perf_groups, 0, 0u, 0, 0u, 1));

    /* The lock: from then on no table can be programmed. */
    hk_host_result((uint32_t)hk_fw_lock(&dev, 0));
    hk_host_result((uint32_t)hk_fw_program(&dev, 0u, NULL, 0u, 1));
    hk_host_result(hk_rd(&dev, (uint32_t)offsetof(hk_regs_t, FLOG) +
                                   (uint32_t)offsetof(hk_flog_rf_t, FW_GLOBAL)));
    return HK_OK;
}

int hk_drv_prog_step(uint32_t step)
{
    switch (step) {
    case HK_STEP_INIT:
        return step_init();
    case HK_STEP_SETUP:
        return step_setup();
    case HK_STEP_COLLECT:
        return step_collect();
    case HK_STEP_DBG:
        return step_dbg();
    case HK_STEP_SNAP:
        return step_snap();
    case HK_STEP_REGS:
        return step_regs();
    default:
        return HK_E_ARG;
    }
}
