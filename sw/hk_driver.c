/*
 * Hickory-AXI register block driver. See hk_driver.h for the interface and the document
 * "Hickory-AXI registers" for the register map, the fault log and the firewall registers.
 */
#include "hk_driver.h"

#include <stddef.h>

/* Byte offsets in the map, from the generated layout of hk_regs.h. */
#define HK_OFS(member) ((uint32_t)offsetof(hk_regs_t, member))
#define HK_ARB_OFS(sub, member)                                                            \
    (HK_OFS(ARB) + (uint32_t)(sub) * (uint32_t)sizeof(hk_arb_rf__stride80_t) +            \
     (uint32_t)offsetof(hk_arb_rf__stride80_t, member))
#define HK_QOS_OFS(mgr, member)                                                            \
    (HK_OFS(QOS) + (uint32_t)(mgr) * (uint32_t)sizeof(hk_qos_rf__stride80_t) +            \
     (uint32_t)offsetof(hk_qos_rf__stride80_t, member))
#define HK_FLOG_OFS(member) (HK_OFS(FLOG) + (uint32_t)offsetof(hk_flog_rf_t, member))
#define HK_FW_OFS(sub, member)                                                             \
    (HK_OFS(FW) + (uint32_t)(sub) * (uint32_t)sizeof(hk_fw_rf_t) +                        \
     (uint32_t)offsetof(hk_fw_rf_t, member))
#define HK_FW_REGION_OFS(sub, k, member)                                                   \
    (HK_FW_OFS(sub, REGION) + (uint32_t)(k) * (uint32_t)sizeof(hk_fw_region_rf_t) +       \
     (uint32_t)offsetof(hk_fw_region_rf_t, member))
#define HK_FIELD(value, fld) (((value) & fld##_bm) >> fld##_bp)
#define HK_IRQ_ALL                                                                         \
    (HK_IRQ_STATUS_R__FAULT_bm | HK_IRQ_STATUS_R__FAULT_OVF_bm | HK_IRQ_STATUS_R__FW_bm |  \
     HK_IRQ_STATUS_R__QOS_bm | HK_IRQ_STATUS_R__PERF_bm | HK_IRQ_STATUS_R__TRACE_bm)

uint32_t hk_read32(volatile void *base, uint32_t offset)
{
    volatile uint32_t *reg = (volatile uint32_t *)((volatile uint8_t *)base + offset);
    return *reg;
}

void hk_write32(volatile void *base, uint32_t offset, uint32_t value)
{
    volatile uint32_t *reg = (volatile uint32_t *)((volatile uint8_t *)base + offset);
    *reg = value;
}

int hk_identify(volatile void *base, uint32_t *version)
{
    if (hk_read32(base, HK_OFS(ID)) != HK_ID_R__VALUE_reset) {
        return -1;
    }
    if (version != NULL) {
        *version = hk_read32(base, HK_OFS(VERSION));
    }
    return 0;
}

void hk_read_config(volatile void *base, hk_config_t *cfg)
{
    uint32_t cfg0 = hk_read32(base, HK_OFS(CFG0));
    uint32_t cfg1 = hk_read32(base, HK_OFS(CFG1));
    uint32_t cfg2 = hk_read32(base, HK_OFS(CFG2));

    cfg->num_mgr = HK_FIELD(cfg0, HK_CFG0_R__NUM_MGR);
    cfg->num_sub = HK_FIELD(cfg0, HK_CFG0_R__NUM_SUB);
    cfg->data_w = HK_FIELD(cfg0, HK_CFG0_R__DATA_W);
    cfg->addr_w = HK_FIELD(cfg1, HK_CFG1_R__ADDR_W);
    cfg->mgr_id_w = HK_FIELD(cfg1, HK_CFG1_R__MGR_ID_W);
    cfg->rid_entries = HK_FIELD(cfg1, HK_CFG1_R__RID_ENTRIES);
    cfg->fid_w = HK_FIELD(cfg1, HK_CFG1_R__FID_W);
    cfg->max_out_rd = HK_FIELD(cfg2, HK_CFG2_R__MAX_OUT_RD);
    cfg->max_out_wr = HK_FIELD(cfg2, HK_CFG2_R__MAX_OUT_WR);
    cfg->w_order_depth = HK_FIELD(cfg2, HK_CFG2_R__W_ORDER_DEPTH);
    cfg->user_w = HK_FIELD(cfg2, HK_CFG2_R__USER_W);
}

void hk_irq_enable(volatile void *base, uint32_t mask)
{
    uint32_t enable = hk_read32(base, HK_OFS(IRQ_ENABLE));

    hk_write32(base, HK_OFS(IRQ_ENABLE), (enable | mask) & HK_IRQ_ALL);
}

void hk_irq_disable(volatile void *base, uint32_t mask)
{
    uint32_t enable = hk_read32(base, HK_OFS(IRQ_ENABLE));

    hk_write32(base, HK_OFS(IRQ_ENABLE), enable & ~mask & HK_IRQ_ALL);
}

uint32_t hk_irq_status(volatile void *base)
{
    return hk_read32(base, HK_OFS(IRQ_STATUS)) & HK_IRQ_ALL;
}

size_t hk_fault_drain(volatile void *base, hk_fault_entry_t *buf, size_t max, uint32_t *lost)
{
    size_t n = 0;

    /* Clear first: a record written after this point sets the bit again. */
    hk_write32(base, HK_OFS(IRQ_STATUS), HK_IRQ_STATUS_R__FAULT_bm);

    while (n < max) {
        uint32_t info = hk_read32(base, HK_FLOG_OFS(FLOG_HEAD_INFO));
        uint32_t lo;
        uint32_t hi;

        if (HK_FIELD(info, HK_FLOG_INFO_R__VALID) == 0u) {
            break;
        }
        lo = hk_read32(base, HK_FLOG_OFS(FLOG_HEAD_ADDR_LO));
        hi = hk_read32(base, HK_FLOG_OFS(FLOG_HEAD_ADDR_HI));
        buf[n].addr = ((uint64_t)hi << 32) | lo;
        buf[n].id = HK_FIELD(info, HK_FLOG_INFO_R__MID);
        buf[n].mgr = HK_FIELD(info, HK_FLOG_INFO_R__MGR);
        buf[n].sub = HK_FIELD(info, HK_FLOG_INFO_R__SUB);
        buf[n].cause = HK_FIELD(info, HK_FLOG_INFO_R__CAUSE);
        buf[n].region = HK_FIELD(info, HK_FLOG_INFO_R__REGION);
        buf[n].write = (int)HK_FIELD(info, HK_FLOG_INFO_R__WRITE);
        buf[n].attr = hk_read32(base, HK_FLOG_OFS(FLOG_HEAD_ATTR));
        buf[n].time = hk_read32(base, HK_FLOG_OFS(FLOG_HEAD_TIME));
        hk_write32(base, HK_FLOG_OFS(FLOG_POP), 0u);
        n++;
    }

    if (lost != NULL) {
        *lost = hk_read32(base, HK_FLOG_OFS(FLOG_LOST));
        hk_write32(base, HK_FLOG_OFS(FLOG_CLEAR), HK_FLOG_RF__FLOG_CLEAR__LOST_bm);
        hk_write32(base, HK_OFS(IRQ_STATUS), HK_IRQ_STATUS_R__FAULT_OVF_bm);
    }
    return n;
}

int hk_fw_program(volatile void *base, uint32_t sub, uint32_t regions, const hk_fw_region_t *r,
                  uint32_t count, int default_allow)
{
    uint32_t k;

    if (count > regions ||
        (hk_read32(base, HK_FW_OFS(sub, FW_STATUS)) & HK_FW_RF__FW_STATUS__PENDING_bm) != 0u) {
        return -1;
    }
    /* A locked configuration refuses every write (PSLVERR). */
    if ((hk_read32(base, HK_FLOG_OFS(FW_GLOBAL)) & HK_FLOG_RF__FW_GLOBAL__LOCK_bm) != 0u) {
        return -2;
    }
    for (k = 0; k < regions; k++) {
        uint32_t ctrl = 0u;
        uint32_t perm = 0u;
        uint32_t first = 0u;
        uint32_t last = 0u;

        if (k < count) {
            first = r[k].first_page;
            last = r[k].last_page;
            perm = ((r[k].rd_mask << HK_FW_REGION_RF__PERM__RD_MASK_bp) &
                    HK_FW_REGION_RF__PERM__RD_MASK_bm) |
                   ((r[k].wr_mask << HK_FW_REGION_RF__PERM__WR_MASK_bp) &
                    HK_FW_REGION_RF__PERM__WR_MASK_bm);
            ctrl = (r[k].adm & ~HK_FW_REGION_RF__CTRL__EN_bm) |
                   (r[k].enable ? HK_FW_REGION_RF__CTRL__EN_bm : 0u);
        }
        hk_write32(base, HK_FW_REGION_OFS(sub, k, BASE), first);
        hk_write32(base, HK_FW_REGION_OFS(sub, k, LIMIT), last);
        hk_write32(base, HK_FW_REGION_OFS(sub, k, PERM), perm);
        hk_write32(base, HK_FW_REGION_OFS(sub, k, CTRL), ctrl);
    }
    hk_write32(base, HK_FW_OFS(sub, FW_CTRL),
               default_allow ? HK_FW_RF__FW_CTRL__DEFAULT_ALLOW_bm : 0u);
    hk_write32(base, HK_FW_OFS(sub, FW_COMMIT), HK_FW_RF__FW_COMMIT__COMMIT_bm);
    return 0;
}

int hk_fw_committed(volatile void *base, uint32_t sub, uint32_t *status)
{
    uint32_t st = hk_read32(base, HK_FW_OFS(sub, FW_STATUS));

    if (status != NULL) {
        *status = st;
    }
    if ((st & HK_FW_RF__FW_STATUS__COMMIT_DONE_bm) == 0u) {
        return 0;
    }
    hk_write32(base, HK_FW_OFS(sub, FW_STATUS), HK_FW_RF__FW_STATUS__COMMIT_DONE_bm);
    return 1;
}

int hk_arb_program(volatile void *base, uint32_t sub, uint32_t slots, uint32_t frame_len,
                   uint32_t slot_beats, const int *slot_owner)
{
    uint32_t k;

    if (frame_len > slots || slot_beats < 1u || slot_beats > 256u || (slots % 8u) != 0u) {
        return -1;
    }
    if ((hk_read32(base, HK_ARB_OFS(sub, ARB_STATUS)) & HK_ARB_RF__ARB_STATUS__PENDING_bm) != 0u) {
        return -1;
    }
    for (k = 0u; k < slots / 8u; k++) {
        uint32_t word = 0u;
        uint32_t j;
        for (j = 0u; j < 8u; j++) {
            uint32_t slot = 8u * k + j;
            if (slot < frame_len && slot_owner[slot] >= 0) {
                /* Slot entry: [3] reserved, [2:0] owner manager index. */
                uint32_t entry = 0x8u | ((uint32_t)slot_owner[slot] & 0x7u);
                word |= entry << (HK_ARB_RF__ARB_SLOT__SLOT1_bp * j);
            }
        }
        hk_write32(base, HK_ARB_OFS(sub, ARB_SLOT) + 4u * k, word);
    }
    hk_write32(base, HK_ARB_OFS(sub, ARB_FRAME_LEN), frame_len);
    hk_write32(base, HK_ARB_OFS(sub, ARB_SLOT_LEN), slot_beats - 1u);
    hk_write32(base, HK_ARB_OFS(sub, ARB_COMMIT), HK_ARB_RF__ARB_COMMIT__COMMIT_bm);
    return 0;
}

int hk_arb_swap_done(volatile void *base, uint32_t sub)
{
    uint32_t st = hk_read32(base, HK_ARB_OFS(sub, ARB_STATUS));

    if ((st & HK_ARB_RF__ARB_STATUS__PENDING_bm) != 0u) {
        return 0;
    }
    if ((st & HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm) != 0u) {
        hk_write32(base, HK_ARB_OFS(sub, ARB_STATUS), HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm);
    }
    return 1;
}

void hk_arb_set_send_limit(volatile void *base, uint32_t sub, uint32_t mgr, uint32_t beats)
{
    uint32_t ofs = HK_ARB_OFS(sub, ARB_SEND_LIMIT) + 4u * (mgr / 2u);
    uint32_t word = hk_read32(base, ofs);

    if ((mgr % 2u) == 0u) {
        word = (word & ~(uint32_t)HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_EVEN_bm) |
               ((beats << HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_EVEN_bp) &
                HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_EVEN_bm);
    } else {
        word = (word & ~(uint32_t)HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_ODD_bm) |
               ((beats << HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_ODD_bp) &
                HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_ODD_bm);
    }
    hk_write32(base, ofs, word);
}

void hk_arb_set_qos(volatile void *base, uint32_t sub, int enable)
{
    hk_write32(base, HK_ARB_OFS(sub, ARB_CTRL), enable ? HK_ARB_RF__ARB_CTRL__QOS_EN_bm : 0u);
}

/* QOS_CTRL bits of one direction: the write direction's are the read direction's moved up. */
#define HK_QOS_DIR_SHIFT(dir)                                                              \
    ((dir) == HK_QOS_WR ? (uint32_t)HK_QOS_RF__QOS_CTRL__WR_BYTES_EN_bp : 0u)

void hk_qos_set_rate(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t bytes_rate,
                     uint32_t bytes_depth, uint32_t txns_rate, uint32_t txns_depth)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)(HK_QOS_RF__QOS_CTRL__RD_BYTES_EN_bm |
                             HK_QOS_RF__QOS_CTRL__RD_TXNS_EN_bm) << sh;
    uint32_t ctrl = hk_read32(base, HK_QOS_OFS(mgr, QOS_CTRL)) & ~en;

    /* Off first, so that the new depth and rate start from a full bucket. */
    hk_write32(base, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
    if (dir == HK_QOS_WR) {
        hk_write32(base, HK_QOS_OFS(mgr, QOS_WR_BYTES_DEPTH), bytes_depth);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_WR_BYTES_RATE), bytes_rate);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_WR_TXNS_DEPTH), txns_depth);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_WR_TXNS_RATE), txns_rate);
    } else {
        hk_write32(base, HK_QOS_OFS(mgr, QOS_RD_BYTES_DEPTH), bytes_depth);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_RD_BYTES_RATE), bytes_rate);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_RD_TXNS_DEPTH), txns_depth);
        hk_write32(base, HK_QOS_OFS(mgr, QOS_RD_TXNS_RATE), txns_rate);
    }
    if (bytes_rate != 0u) {
        ctrl |= (uint32_t)HK_QOS_RF__QOS_CTRL__RD_BYTES_EN_bm << sh;
    }
    if (txns_rate != 0u) {
        ctrl |= (uint32_t)HK_QOS_RF__QOS_CTRL__RD_TXNS_EN_bm << sh;
    }
    hk_write32(base, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
}

void hk_qos_set_out_limit(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t limit)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)HK_QOS_RF__QOS_CTRL__RD_OUT_EN_bm << sh;
    uint32_t lim_bp = (dir == HK_QOS_WR) ? (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__WR_LIMIT_bp
                                         : (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__RD_LIMIT_bp;
    uint32_t lim_bm = (dir == HK_QOS_WR) ? (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__WR_LIMIT_bm
                                         : (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__RD_LIMIT_bm;
    uint32_t word = hk_read32(base, HK_QOS_OFS(mgr, QOS_OUT_LIMIT));
    uint32_t ctrl = hk_read32(base, HK_QOS_OFS(mgr, QOS_CTRL));

    word = (word & ~lim_bm) | ((limit << lim_bp) & lim_bm);
    hk_write32(base, HK_QOS_OFS(mgr, QOS_OUT_LIMIT), word);
    ctrl = (limit != 0u) ? (ctrl | en) : (ctrl & ~en);
    hk_write32(base, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
}

void hk_qos_set_latency(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t target_cycles,
                        uint32_t win_log2, uint32_t avg_shift, uint32_t elev_min,
                        uint32_t elev_max)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)HK_QOS_RF__QOS_CTRL__RD_LAT_EN_bm << sh;
    uint32_t ctrl = hk_read32(base, HK_QOS_OFS(mgr, QOS_CTRL)) & ~en;
    uint32_t tgt = hk_read32(base, HK_QOS_OFS(mgr, QOS_LAT_TARGET));
    uint32_t elev = hk_read32(base, HK_QOS_OFS(mgr, QOS_ELEV));
    uint32_t cfg = ((win_log2 << HK_QOS_RF__QOS_LAT_CFG__WIN_LOG2_bp) &
                    HK_QOS_RF__QOS_LAT_CFG__WIN_LOG2_bm) |
                   ((avg_shift << HK_QOS_RF__QOS_LAT_CFG__AVG_SHIFT_bp) &
                    HK_QOS_RF__QOS_LAT_CFG__AVG_SHIFT_bm);

    hk_write32(base, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
    if (dir == HK_QOS_WR) {
        tgt = (tgt & ~(uint32_t)HK_QOS_RF__QOS_LAT_TARGET__WR_TARGET_bm) |
              ((target_cycles << HK_QOS_RF__QOS_LAT_TARGET__WR_TARGET_bp) &
               HK_QOS_RF__QOS_LAT_TARGET__WR_TARGET_bm);
        elev = (elev & ~(uint32_t)(HK_QOS_RF__QOS_ELEV__WR_ELEV_MIN_bm |
                                   HK_QOS_RF__QOS_ELEV__WR_ELEV_MAX_bm)) |
               ((elev_min << HK_QOS_RF__QOS_ELEV__WR_ELEV_MIN_bp) &
                HK_QOS_RF__QOS_ELEV__WR_ELEV_MIN_bm) |
               ((elev_max << HK_QOS_RF__QOS_ELEV__WR_ELEV_MAX_bp) &
                HK_QOS_RF__QOS_ELEV__WR_ELEV_MAX_bm);
    } else {
        tgt = (tgt & ~(uint32_t)HK_QOS_RF__QOS_LAT_TARGET__RD_TARGET_bm) |
              ((target_cycles << HK_QOS_RF__QOS_LAT_TARGET__RD_TARGET_bp) &
               HK_QOS_RF__QOS_LAT_TARGET__RD_TARGET_bm);
        elev = (elev & ~(uint32_t)(HK_QOS_RF__QOS_ELEV__RD_ELEV_MIN_bm |
                                   HK_QOS_RF__QOS_ELEV__RD_ELEV_MAX_bm)) |
               ((elev_min << HK_QOS_RF__QOS_ELEV__RD_ELEV_MIN_bp) &
                HK_QOS_RF__QOS_ELEV__RD_ELEV_MIN_bm) |
               ((elev_max << HK_QOS_RF__QOS_ELEV__RD_ELEV_MAX_bp) &
                HK_QOS_RF__QOS_ELEV__RD_ELEV_MAX_bm);
    }
    hk_write32(base, HK_QOS_OFS(mgr, QOS_LAT_TARGET), tgt);
    hk_write32(base, HK_QOS_OFS(mgr, QOS_LAT_CFG), cfg);
    hk_write32(base, HK_QOS_OFS(mgr, QOS_ELEV), elev);
    if (target_cycles != 0u) {
        hk_write32(base, HK_QOS_OFS(mgr, QOS_CTRL), ctrl | en);
    }
}

uint32_t hk_qos_take_elev_start(volatile void *base, uint32_t mgr)
{
    uint32_t bits = hk_read32(base, HK_QOS_OFS(mgr, QOS_STATUS)) &
                    (uint32_t)(HK_QOS_RF__QOS_STATUS__RD_ELEV_START_bm |
                               HK_QOS_RF__QOS_STATUS__WR_ELEV_START_bm);

    if (bits != 0u) {
        hk_write32(base, HK_QOS_OFS(mgr, QOS_STATUS), bits);
    }
    return bits;
}

/* Trace: offsets in its block at TRACE. */
#define HK_TRACE_OFS(member) (HK_OFS(TRACE) + (uint32_t)offsetof(hk_trace_rf_t, member))
#define HK_TRACE_IDLE_POLLS 100000u

/* Sends STOP and polls until ACTIVE and BUSY are 0; returns 0 then, -1 after the poll limit. */
static int hk_trace_stop_idle(volatile void *base)
{
    uint32_t n;

    hk_write32(base, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__STOP_bm);
    for (n = 0; n < HK_TRACE_IDLE_POLLS; n++) {
        uint32_t st = hk_read32(base, HK_TRACE_OFS(TRACE_STATUS));
        if ((st & (HK_TRACE_RF__TRACE_STATUS__ACTIVE_bm | HK_TRACE_RF__TRACE_STATUS__BUSY_bm)) ==
            0) {
            return 0;
        }
    }
    return -1;
}

int hk_trace_start(volatile void *base, int stop_mode)
{
    if (hk_trace_stop_idle(base) != 0) {
        return -1;
    }
    hk_write32(base, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__CLEAR_bm);
    hk_write32(base, HK_TRACE_OFS(TRACE_CTRL), stop_mode ? HK_TRACE_RF__TRACE_CTRL__MODE_bm : 0u);
    hk_write32(base, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__START_bm);
    return 0;
}

size_t hk_trace_read(volatile void *base, hk_trace_entry_t *buf, size_t max, uint32_t *lost)
{
    uint32_t entries;
    uint32_t wp;
    uint32_t ptr;
    uint32_t count;
    size_t n;

    if (hk_trace_stop_idle(base) != 0) {
        return 0;
    }
    entries = HK_FIELD(hk_read32(base, HK_TRACE_OFS(TRACE_INFO)), HK_TRACE_RF__TRACE_INFO__ENTRIES);
    if (entries == 0u) {
        entries = 65536u;
    }
    wp = hk_read32(base, HK_TRACE_OFS(TRACE_WR_PTR));
    ptr = wp & 0xFFFFu;
    /* Not wrapped: entries 0 .. WR_PTR-1; wrapped: all entries, the oldest at WR_PTR. */
    if ((wp & HK_TRACE_RF__TRACE_WR_PTR__WRAPPED_bm) != 0u) {
        count = entries;
    } else {
        count = ptr;
        ptr = 0u;
    }
    hk_write32(base, HK_TRACE_OFS(TRACE_RD_PTR), ptr);
    for (n = 0; n < max && n < (size_t)count; n++) {
        /* DATA0 loads the window; DATA3 advances the read pointer. */
        buf[n].word[0] = hk_read32(base, HK_TRACE_OFS(TRACE_DATA0));
        buf[n].word[1] = hk_read32(base, HK_TRACE_OFS(TRACE_DATA1));
        buf[n].word[2] = hk_read32(base, HK_TRACE_OFS(TRACE_DATA2));
        buf[n].word[3] = hk_read32(base, HK_TRACE_OFS(TRACE_DATA3));
    }
    if (lost != NULL) {
        *lost = hk_read32(base, HK_TRACE_OFS(TRACE_LOST));
    }
    return n;
}
