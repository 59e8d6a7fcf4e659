/*
 * Hickory-AXI register block driver. See hk_driver.h for the interface and the document
 * "Hickory-AXI registers" for the register map and the programming sequences followed here.
 */
#include "hk_driver.h"

#include <stddef.h>

/* Byte offsets in the map, from the generated layout of hk_regs.h (generated with the largest
 * arrays; the block offsets are the same in every configuration). */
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
#define HK_GRP_OFS(g, member)                                                              \
    (HK_OFS(PERF_GRP) + (uint32_t)(g) * (uint32_t)sizeof(hk_perf_grp_rf__stride100_t) +   \
     (uint32_t)offsetof(hk_perf_grp_rf__stride100_t, member))
#define HK_PERF_OFS(member) (HK_OFS(PERF) + (uint32_t)offsetof(hk_perf_glb_rf_t, member))
#define HK_TRACE_OFS(member) (HK_OFS(TRACE) + (uint32_t)offsetof(hk_trace_rf_t, member))
#define HK_DBG_OFS(member) (HK_OFS(DBG) + (uint32_t)offsetof(hk_dbg_rf_t, member))
#define HK_SNAP_OFS(member) (HK_OFS(SNAP) + (uint32_t)offsetof(hk_snap_rf_t, member))
#define HK_SNAP_MGR_OFS(m, member)                                                         \
    (HK_SNAP_OFS(MGR) + (uint32_t)(m) * (uint32_t)sizeof(hk_snap_mgr_rf__stride100_t) +   \
     (uint32_t)offsetof(hk_snap_mgr_rf__stride100_t, member))

#define HK_FIELD(value, fld) (((value) & (uint32_t)fld##_bm) >> fld##_bp)
#define HK_PUT(value, fld) (((uint32_t)(value) << fld##_bp) & (uint32_t)fld##_bm)
#define HK_IRQ_ALL                                                                         \
    ((uint32_t)(HK_IRQ_STATUS_R__FAULT_bm | HK_IRQ_STATUS_R__FAULT_OVF_bm |               \
                HK_IRQ_STATUS_R__FW_bm | HK_IRQ_STATUS_R__QOS_bm | HK_IRQ_STATUS_R__PERF_bm | \
                HK_IRQ_STATUS_R__TRACE_bm | HK_IRQ_STATUS_R__DBG_DONE_bm |                 \
                HK_IRQ_STATUS_R__DBG_ERR_bm))

/* Sizes of the map that no register reports. */
#define HK_MAX_PORTS 8u
#define HK_MAX_SLOTS 64u
#define HK_DBG_BEATS 16u

/* ---------------------------------------------------------------------------------------- */
/* Access                                                                                   */
/* ---------------------------------------------------------------------------------------- */

static uint32_t hk_mmio_read(void *arg, uint32_t offset)
{
    const hk_dev_t *dev = (const hk_dev_t *)arg;

    return dev->mmio[offset / 4u];
}

static void hk_mmio_write(void *arg, uint32_t offset, uint32_t value)
{
    const hk_dev_t *dev = (const hk_dev_t *)arg;

    dev->mmio[offset / 4u] = value;
}

void hk_dev_mmio(hk_dev_t *dev, volatile void *base)
{
    dev->mmio = (volatile uint32_t *)base;
    dev->read32 = hk_mmio_read;
    dev->write32 = hk_mmio_write;
    dev->arg = dev;
}

uint32_t hk_rd(const hk_dev_t *dev, uint32_t offset)
{
    return dev->read32(dev->arg, offset);
}

void hk_wr(const hk_dev_t *dev, uint32_t offset, uint32_t value)
{
    dev->write32(dev->arg, offset, value);
}

/* Polls offset until (value & mask) != 0 (want_set) or == 0 (!want_set); the last value read
 * goes to *last. HK_OK or HK_E_TIMEOUT. */
static int hk_poll(const hk_dev_t *dev, uint32_t offset, uint32_t mask, int want_set,
                   uint32_t *last)
{
    uint32_t n;
    uint32_t v = 0u;

    for (n = 0u; n < dev->poll_limit; n++) {
        v = hk_rd(dev, offset);
        if (((v & mask) != 0u) == (want_set != 0)) {
            *last = v;
            return HK_OK;
        }
    }
    *last = v;
    return HK_E_TIMEOUT;
}

/* ---------------------------------------------------------------------------------------- */
/* Identification and configuration                                                         */
/* ---------------------------------------------------------------------------------------- */

int hk_init(hk_dev_t *dev, uint32_t *version)
{
    hk_config_t *cfg = &dev->cfg;
    uint32_t id = hk_rd(dev, HK_OFS(ID));
    uint32_t ver = hk_rd(dev, HK_OFS(VERSION));
    uint32_t cfg0 = hk_rd(dev, HK_OFS(CFG0));
    uint32_t cfg1 = hk_rd(dev, HK_OFS(CFG1));
    uint32_t cfg2 = hk_rd(dev, HK_OFS(CFG2));
    uint32_t cfg3 = hk_rd(dev, HK_OFS(CFG3));
    uint32_t flog = hk_rd(dev, HK_FLOG_OFS(FLOG_CFG));
    uint32_t perf = hk_rd(dev, HK_PERF_OFS(PERF_INFO));
    uint32_t trace = hk_rd(dev, HK_TRACE_OFS(TRACE_INFO));

    if (dev->poll_limit == 0u) {
        dev->poll_limit = HK_POLL_DEFAULT;
    }
    if (version != NULL) {
        *version = ver;
    }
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
    cfg->num_fmgr = HK_FIELD(cfg3, HK_CFG3_R__NUM_FMGR);
    cfg->dbg_idx = HK_FIELD(cfg3, HK_CFG3_R__DBG_IDX);
    cfg->fw_regions = HK_FIELD(flog, HK_FLOG_RF__FLOG_CFG__FW_REGIONS);
    cfg->fault_log_depth = HK_FIELD(flog, HK_FLOG_RF__FLOG_CFG__DEPTH);
    cfg->perf_groups = HK_FIELD(perf, HK_PERF_GLB_RF__PERF_INFO__GROUPS);
    cfg->perf_bind = HK_FIELD(perf, HK_PERF_GLB_RF__PERF_INFO__BIND);
    if (cfg->perf_bind == 0u) {
        cfg->perf_bind = 1u;
    }
    cfg->trace_entries = HK_FIELD(trace, HK_TRACE_RF__TRACE_INFO__ENTRIES);
    if (cfg->trace_entries == 0u) {
        cfg->trace_entries = 65536u;
    }

    if (id != (uint32_t)HK_ID_R__VALUE_reset ||
        HK_FIELD(ver, HK_VERSION_R__MAJOR) != (uint32_t)HK_VERSION_R__MAJOR_reset) {
        return HK_E_ID;
    }
    if (cfg->num_mgr == 0u || cfg->num_mgr > HK_MAX_PORTS || cfg->num_sub == 0u ||
        cfg->num_sub > HK_MAX_PORTS || cfg->num_fmgr != cfg->num_mgr + 1u ||
        cfg->dbg_idx != cfg->num_mgr || cfg->data_w < 32u || cfg->data_w > 512u ||
        (cfg->data_w & (cfg->data_w - 1u)) != 0u || cfg->addr_w < 32u || cfg->addr_w > 64u) {
        return HK_E_CFG;
    }
    return HK_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Interrupts and fault log                                                                 */
/* ---------------------------------------------------------------------------------------- */

void hk_irq_enable(const hk_dev_t *dev, uint32_t mask)
{
    uint32_t enable = hk_rd(dev, HK_OFS(IRQ_ENABLE));

    hk_wr(dev, HK_OFS(IRQ_ENABLE), (enable | mask) & HK_IRQ_ALL);
}

void hk_irq_disable(const hk_dev_t *dev, uint32_t mask)
{
    uint32_t enable = hk_rd(dev, HK_OFS(IRQ_ENABLE));

    hk_wr(dev, HK_OFS(IRQ_ENABLE), enable & ~mask & HK_IRQ_ALL);
}

uint32_t hk_irq_status(const hk_dev_t *dev)
{
    return hk_rd(dev, HK_OFS(IRQ_STATUS)) & HK_IRQ_ALL;
}

void hk_irq_clear(const hk_dev_t *dev, uint32_t mask)
{
    hk_wr(dev, HK_OFS(IRQ_STATUS), mask & HK_IRQ_ALL);
}

size_t hk_fault_drain(const hk_dev_t *dev, hk_fault_entry_t *buf, size_t max, uint32_t *lost)
{
    size_t n = 0;

    /* Clear first: a record written after this point sets the bit again. */
    hk_wr(dev, HK_OFS(IRQ_STATUS), HK_IRQ_STATUS_R__FAULT_bm);

    while (n < max) {
        uint32_t info = hk_rd(dev, HK_FLOG_OFS(FLOG_HEAD_INFO));
        uint32_t lo;
        uint32_t hi;
        uint32_t attr;

        if (HK_FIELD(info, HK_FLOG_INFO_R__VALID) == 0u) {
            break;
        }
        lo = hk_rd(dev, HK_FLOG_OFS(FLOG_HEAD_ADDR_LO));
        hi = hk_rd(dev, HK_FLOG_OFS(FLOG_HEAD_ADDR_HI));
        attr = hk_rd(dev, HK_FLOG_OFS(FLOG_HEAD_ATTR));
        buf[n].addr = ((uint64_t)hi << 32) | lo;
        buf[n].id = HK_FIELD(info, HK_FLOG_INFO_R__MID);
        buf[n].mgr = HK_FIELD(info, HK_FLOG_INFO_R__MGR);
        buf[n].sub = HK_FIELD(info, HK_FLOG_INFO_R__SUB);
        buf[n].cause = HK_FIELD(info, HK_FLOG_INFO_R__CAUSE);
        buf[n].region = HK_FIELD(info, HK_FLOG_INFO_R__REGION);
        buf[n].write = (int)HK_FIELD(info, HK_FLOG_INFO_R__WRITE);
        buf[n].len = HK_FIELD(attr, HK_FLOG_ATTR_R__LEN);
        buf[n].size = HK_FIELD(attr, HK_FLOG_ATTR_R__SIZE);
        buf[n].prot = HK_FIELD(attr, HK_FLOG_ATTR_R__PROT);
        buf[n].time = hk_rd(dev, HK_FLOG_OFS(FLOG_HEAD_TIME));
        hk_wr(dev, HK_FLOG_OFS(FLOG_POP), 0u);
        n++;
    }

    if (lost != NULL) {
        *lost = hk_rd(dev, HK_FLOG_OFS(FLOG_LOST));
        hk_wr(dev, HK_FLOG_OFS(FLOG_CLEAR), HK_FLOG_RF__FLOG_CLEAR__LOST_bm);
        hk_wr(dev, HK_OFS(IRQ_STATUS), HK_IRQ_STATUS_R__FAULT_OVF_bm);
    }
    return n;
}

/* ---------------------------------------------------------------------------------------- */
/* Firewall                                                                                 */
/* ---------------------------------------------------------------------------------------- */

int hk_fw_program(const hk_dev_t *dev, uint32_t sub, const hk_fw_region_t *r, uint32_t count,
                  int default_allow)
{
    uint32_t fmgr_mask = (1u << dev->cfg.num_fmgr) - 1u;
    uint32_t k;

    if (sub >= dev->cfg.num_sub || count > dev->cfg.fw_regions) {
        return HK_E_ARG;
    }
    for (k = 0u; k < count; k++) {
        if ((r[k].rd_mask & ~fmgr_mask) != 0u || (r[k].wr_mask & ~fmgr_mask) != 0u) {
            return HK_E_ARG;
        }
    }
    if ((hk_rd(dev, HK_FW_OFS(sub, FW_STATUS)) & HK_FW_RF__FW_STATUS__PENDING_bm) != 0u) {
        return HK_E_BUSY;
    }
    /* A locked configuration refuses every write (PSLVERR). */
    if ((hk_rd(dev, HK_FLOG_OFS(FW_GLOBAL)) & HK_FLOG_RF__FW_GLOBAL__LOCK_bm) != 0u) {
        return HK_E_LOCKED;
    }
    for (k = 0u; k < dev->cfg.fw_regions; k++) {
        uint32_t ctrl = 0u;
        uint32_t perm = 0u;
        uint32_t first = 0u;
        uint32_t last = 0u;

        if (k < count) {
            first = r[k].first_page;
            last = r[k].last_page;
            /* RD_MASK at [NUM_FMGR-1:0], WR_MASK at [16 +: NUM_FMGR]. */
            perm = (r[k].rd_mask & fmgr_mask) |
                   ((r[k].wr_mask & fmgr_mask) << HK_FW_REGION_RF__PERM__WR_MASK_bp);
            ctrl = (r[k].adm & HK_FW_ADM_ALL) | (r[k].enable ? HK_FW_REGION_RF__CTRL__EN_bm : 0u);
        }
        hk_wr(dev, HK_FW_REGION_OFS(sub, k, BASE), first);
        hk_wr(dev, HK_FW_REGION_OFS(sub, k, LIMIT), last);
        hk_wr(dev, HK_FW_REGION_OFS(sub, k, PERM), perm);
        hk_wr(dev, HK_FW_REGION_OFS(sub, k, CTRL), ctrl);
    }
    hk_wr(dev, HK_FW_OFS(sub, FW_CTRL), default_allow ? HK_FW_RF__FW_CTRL__DEFAULT_ALLOW_bm : 0u);
    hk_wr(dev, HK_FW_OFS(sub, FW_COMMIT), HK_FW_RF__FW_COMMIT__COMMIT_bm);
    return HK_OK;
}

int hk_fw_committed(const hk_dev_t *dev, uint32_t sub, uint32_t *status)
{
    uint32_t st = hk_rd(dev, HK_FW_OFS(sub, FW_STATUS));

    if (status != NULL) {
        *status = st;
    }
    if ((st & HK_FW_RF__FW_STATUS__COMMIT_DONE_bm) == 0u) {
        return 0;
    }
    hk_wr(dev, HK_FW_OFS(sub, FW_STATUS), HK_FW_RF__FW_STATUS__COMMIT_DONE_bm);
    return 1;
}

int hk_fw_wait_commit(const hk_dev_t *dev, uint32_t sub, uint32_t *status)
{
    uint32_t st;
    int rc = hk_poll(dev, HK_FW_OFS(sub, FW_STATUS), HK_FW_RF__FW_STATUS__COMMIT_DONE_bm, 1, &st);

    if (status != NULL) {
        *status = st;
    }
    if (rc == HK_OK) {
        hk_wr(dev, HK_FW_OFS(sub, FW_STATUS), HK_FW_RF__FW_STATUS__COMMIT_DONE_bm);
    }
    return rc;
}

int hk_fw_lock(const hk_dev_t *dev, int secure_cfg)
{
    if (secure_cfg) {
        hk_wr(dev, HK_FLOG_OFS(FW_GLOBAL), HK_FLOG_RF__FW_GLOBAL__SECURE_CFG_bm);
    }
    hk_wr(dev, HK_FLOG_OFS(FW_GLOBAL), HK_FLOG_RF__FW_GLOBAL__LOCK_bm);
    if ((hk_rd(dev, HK_FLOG_OFS(FW_GLOBAL)) & HK_FLOG_RF__FW_GLOBAL__LOCK_bm) == 0u) {
        return HK_E_TIMEOUT;
    }
    return HK_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Arbiter                                                                                  */
/* ---------------------------------------------------------------------------------------- */

int hk_arb_program(const hk_dev_t *dev, uint32_t sub, uint32_t slots, uint32_t frame_len,
                   uint32_t slot_beats, const int *slot_owner)
{
    uint32_t k;

    if (sub >= dev->cfg.num_sub || slots == 0u || slots > HK_MAX_SLOTS || (slots % 8u) != 0u ||
        frame_len > slots || slot_beats < 1u || slot_beats > 256u) {
        return HK_E_ARG;
    }
    for (k = 0u; k < frame_len; k++) {
        if (slot_owner[k] < -1 || slot_owner[k] >= (int)dev->cfg.num_fmgr) {
            return HK_E_ARG;
        }
    }
    if ((hk_rd(dev, HK_ARB_OFS(sub, ARB_STATUS)) & HK_ARB_RF__ARB_STATUS__PENDING_bm) != 0u) {
        return HK_E_BUSY;
    }
    hk_wr(dev, HK_ARB_OFS(sub, ARB_FRAME_LEN), frame_len);
    hk_wr(dev, HK_ARB_OFS(sub, ARB_SLOT_LEN), slot_beats - 1u);
    for (k = 0u; k < slots / 8u; k++) {
        uint32_t word = 0u;
        uint32_t j;
        for (j = 0u; j < 8u; j++) {
            uint32_t slot = 8u * k + j;
            if (slot < frame_len && slot_owner[slot] >= 0) {
                /* 0 = unreserved, m + 1 = reserved for fabric manager m. */
                uint32_t entry = (uint32_t)slot_owner[slot] + 1u;
                word |= entry << (HK_ARB_RF__ARB_SLOT__SLOT1_bp * j);
            }
        }
        hk_wr(dev, HK_ARB_OFS(sub, ARB_SLOT) + 4u * k, word);
    }
    hk_wr(dev, HK_ARB_OFS(sub, ARB_COMMIT), HK_ARB_RF__ARB_COMMIT__COMMIT_bm);
    return HK_OK;
}

int hk_arb_swap_done(const hk_dev_t *dev, uint32_t sub)
{
    uint32_t st = hk_rd(dev, HK_ARB_OFS(sub, ARB_STATUS));

    if ((st & HK_ARB_RF__ARB_STATUS__PENDING_bm) != 0u) {
        return 0;
    }
    if ((st & HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm) != 0u) {
        hk_wr(dev, HK_ARB_OFS(sub, ARB_STATUS), HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm);
    }
    return 1;
}

int hk_arb_wait_swap(const hk_dev_t *dev, uint32_t sub, uint32_t *status)
{
    uint32_t st;
    int rc = hk_poll(dev, HK_ARB_OFS(sub, ARB_STATUS), HK_ARB_RF__ARB_STATUS__PENDING_bm, 0, &st);

    if (status != NULL) {
        *status = st;
    }
    if (rc == HK_OK && (st & HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm) != 0u) {
        hk_wr(dev, HK_ARB_OFS(sub, ARB_STATUS), HK_ARB_RF__ARB_STATUS__SWAP_DONE_bm);
    }
    return rc;
}

int hk_arb_set_send_limit(const hk_dev_t *dev, uint32_t sub, uint32_t fmgr, uint32_t beats)
{
    uint32_t ofs = HK_ARB_OFS(sub, ARB_SEND_LIMIT) + 4u * (fmgr / 2u);
    uint32_t word;

    if (sub >= dev->cfg.num_sub || fmgr >= dev->cfg.num_fmgr) {
        return HK_E_ARG;
    }
    word = hk_rd(dev, ofs);
    if ((fmgr % 2u) == 0u) {
        word = (word & ~(uint32_t)HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_EVEN_bm) |
               HK_PUT(beats, HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_EVEN);
    } else {
        word = (word & ~(uint32_t)HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_ODD_bm) |
               HK_PUT(beats, HK_ARB_RF__ARB_SEND_LIMIT__LIMIT_ODD);
    }
    hk_wr(dev, ofs, word);
    return HK_OK;
}

void hk_arb_set_qos(const hk_dev_t *dev, uint32_t sub, int enable)
{
    hk_wr(dev, HK_ARB_OFS(sub, ARB_CTRL), enable ? HK_ARB_RF__ARB_CTRL__QOS_EN_bm : 0u);
}

/* ---------------------------------------------------------------------------------------- */
/* QoS regulators                                                                           */
/* ---------------------------------------------------------------------------------------- */

/* QOS_CTRL bits of one direction: the write direction's are the read direction's moved up. */
#define HK_QOS_DIR_SHIFT(dir)                                                              \
    ((dir) == HK_QOS_WR ? (uint32_t)HK_QOS_RF__QOS_CTRL__WR_BYTES_EN_bp : 0u)

void hk_qos_set_rate(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t bytes_rate,
                     uint32_t bytes_depth, uint32_t txns_rate, uint32_t txns_depth)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)(HK_QOS_RF__QOS_CTRL__RD_BYTES_EN_bm |
                             HK_QOS_RF__QOS_CTRL__RD_TXNS_EN_bm) << sh;
    uint32_t ctrl = hk_rd(dev, HK_QOS_OFS(mgr, QOS_CTRL)) & ~en;

    /* Off first, so that the new depth and rate start from a full bucket. */
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
    if (dir == HK_QOS_WR) {
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_WR_BYTES_DEPTH), bytes_depth);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_WR_BYTES_RATE), bytes_rate);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_WR_TXNS_DEPTH), txns_depth);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_WR_TXNS_RATE), txns_rate);
    } else {
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_RD_BYTES_DEPTH), bytes_depth);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_RD_BYTES_RATE), bytes_rate);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_RD_TXNS_DEPTH), txns_depth);
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_RD_TXNS_RATE), txns_rate);
    }
    if (bytes_rate != 0u) {
        ctrl |= (uint32_t)HK_QOS_RF__QOS_CTRL__RD_BYTES_EN_bm << sh;
    }
    if (txns_rate != 0u) {
        ctrl |= (uint32_t)HK_QOS_RF__QOS_CTRL__RD_TXNS_EN_bm << sh;
    }
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
}

void hk_qos_set_out_limit(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t limit)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)HK_QOS_RF__QOS_CTRL__RD_OUT_EN_bm << sh;
    uint32_t lim_bp = (dir == HK_QOS_WR) ? (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__WR_LIMIT_bp
                                         : (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__RD_LIMIT_bp;
    uint32_t lim_bm = (dir == HK_QOS_WR) ? (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__WR_LIMIT_bm
                                         : (uint32_t)HK_QOS_RF__QOS_OUT_LIMIT__RD_LIMIT_bm;
    uint32_t word = hk_rd(dev, HK_QOS_OFS(mgr, QOS_OUT_LIMIT));
    uint32_t ctrl = hk_rd(dev, HK_QOS_OFS(mgr, QOS_CTRL));

    word = (word & ~lim_bm) | ((limit << lim_bp) & lim_bm);
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_OUT_LIMIT), word);
    ctrl = (limit != 0u) ? (ctrl | en) : (ctrl & ~en);
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
}

void hk_qos_set_latency(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t target_cycles,
                        uint32_t win_log2, uint32_t avg_shift, uint32_t elev_min,
                        uint32_t elev_max)
{
    uint32_t sh = HK_QOS_DIR_SHIFT(dir);
    uint32_t en = (uint32_t)HK_QOS_RF__QOS_CTRL__RD_LAT_EN_bm << sh;
    uint32_t ctrl = hk_rd(dev, HK_QOS_OFS(mgr, QOS_CTRL)) & ~en;
    uint32_t tgt = hk_rd(dev, HK_QOS_OFS(mgr, QOS_LAT_TARGET));
    uint32_t elev = hk_rd(dev, HK_QOS_OFS(mgr, QOS_ELEV));
    uint32_t cfg = HK_PUT(win_log2, HK_QOS_RF__QOS_LAT_CFG__WIN_LOG2) |
                   HK_PUT(avg_shift, HK_QOS_RF__QOS_LAT_CFG__AVG_SHIFT);

    hk_wr(dev, HK_QOS_OFS(mgr, QOS_CTRL), ctrl);
    if (dir == HK_QOS_WR) {
        tgt = (tgt & ~(uint32_t)HK_QOS_RF__QOS_LAT_TARGET__WR_TARGET_bm) |
              HK_PUT(target_cycles, HK_QOS_RF__QOS_LAT_TARGET__WR_TARGET);
        elev = (elev & ~(uint32_t)(HK_QOS_RF__QOS_ELEV__WR_ELEV_MIN_bm |
                                   HK_QOS_RF__QOS_ELEV__WR_ELEV_MAX_bm)) |
               HK_PUT(elev_min, HK_QOS_RF__QOS_ELEV__WR_ELEV_MIN) |
               HK_PUT(elev_max, HK_QOS_RF__QOS_ELEV__WR_ELEV_MAX);
    } else {
        tgt = (tgt & ~(uint32_t)HK_QOS_RF__QOS_LAT_TARGET__RD_TARGET_bm) |
              HK_PUT(target_cycles, HK_QOS_RF__QOS_LAT_TARGET__RD_TARGET);
        elev = (elev & ~(uint32_t)(HK_QOS_RF__QOS_ELEV__RD_ELEV_MIN_bm |
                                   HK_QOS_RF__QOS_ELEV__RD_ELEV_MAX_bm)) |
               HK_PUT(elev_min, HK_QOS_RF__QOS_ELEV__RD_ELEV_MIN) |
               HK_PUT(elev_max, HK_QOS_RF__QOS_ELEV__RD_ELEV_MAX);
    }
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_LAT_TARGET), tgt);
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_LAT_CFG), cfg);
    hk_wr(dev, HK_QOS_OFS(mgr, QOS_ELEV), elev);
    if (target_cycles != 0u) {
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_CTRL), ctrl | en);
    }
}

uint32_t hk_qos_take_elev_start(const hk_dev_t *dev, uint32_t mgr)
{
    uint32_t bits = hk_rd(dev, HK_QOS_OFS(mgr, QOS_STATUS)) &
                    (uint32_t)(HK_QOS_RF__QOS_STATUS__RD_ELEV_START_bm |
                               HK_QOS_RF__QOS_STATUS__WR_ELEV_START_bm);

    if (bits != 0u) {
        hk_wr(dev, HK_QOS_OFS(mgr, QOS_STATUS), bits);
    }
    return bits;
}

/* ---------------------------------------------------------------------------------------- */
/* Performance monitor                                                                      */
/* ---------------------------------------------------------------------------------------- */

int hk_perf_bind(const hk_dev_t *dev, uint32_t g, int sub_side, uint32_t port, int write,
                 uint32_t flt_mode, int enable)
{
    uint32_t ctrl;

    if (g >= dev->cfg.perf_groups || port >= (sub_side ? dev->cfg.num_sub : dev->cfg.num_mgr) ||
        flt_mode > HK_PERF_FLT_ADDR || dev->cfg.perf_bind == 0u ||
        (port % dev->cfg.perf_bind) != (g % dev->cfg.perf_bind)) {
        return HK_E_ARG;
    }
    ctrl = (enable ? HK_PERF_GRP_RF__GRP_CTRL__EN_bm : 0u) |
           (write ? HK_PERF_GRP_RF__GRP_CTRL__DIR_bm : 0u) |
           (sub_side ? HK_PERF_GRP_RF__GRP_CTRL__SUB_bm : 0u) |
           HK_PUT(port, HK_PERF_GRP_RF__GRP_CTRL__PORT) |
           HK_PUT(flt_mode, HK_PERF_GRP_RF__GRP_CTRL__FLT_MODE);
    hk_wr(dev, HK_GRP_OFS(g, GRP_CTRL), ctrl);
    return HK_OK;
}

void hk_perf_start(const hk_dev_t *dev, int clear)
{
    hk_wr(dev, HK_PERF_OFS(PERF_CTRL), 0u);
    if (clear) {
        hk_wr(dev, HK_PERF_OFS(PERF_CMD), HK_PERF_GLB_RF__PERF_CMD__CLEAR_bm);
    }
    hk_wr(dev, HK_PERF_OFS(PERF_CTRL), HK_PERF_GLB_RF__PERF_CTRL__RUN_bm);
}

void hk_perf_stop(const hk_dev_t *dev)
{
    uint32_t ctrl = hk_rd(dev, HK_PERF_OFS(PERF_CTRL));

    hk_wr(dev, HK_PERF_OFS(PERF_CTRL), ctrl & ~(uint32_t)HK_PERF_GLB_RF__PERF_CTRL__RUN_bm);
}

void hk_perf_freeze(const hk_dev_t *dev, uint32_t *elapsed)
{
    uint32_t ctrl = hk_rd(dev, HK_PERF_OFS(PERF_CTRL));

    hk_wr(dev, HK_PERF_OFS(PERF_CTRL), ctrl | HK_PERF_GLB_RF__PERF_CTRL__FREEZE_bm);
    if (elapsed != NULL) {
        *elapsed = hk_rd(dev, HK_PERF_OFS(ELAPSED));
    }
}

void hk_perf_resume(const hk_dev_t *dev)
{
    uint32_t ctrl = hk_rd(dev, HK_PERF_OFS(PERF_CTRL));

    hk_wr(dev, HK_PERF_OFS(PERF_CTRL), ctrl & ~(uint32_t)HK_PERF_GLB_RF__PERF_CTRL__FREEZE_bm);
}

int hk_perf_trigger_after(const hk_dev_t *dev, uint32_t g, uint32_t k, uint32_t n)
{
    uint32_t sat;
    uint32_t preload;

    if (g >= dev->cfg.perf_groups || n == 0u || k == HK_PERF_C_IDLE || k == HK_PERF_C_SUM_HI ||
        k == HK_PERF_C_MINMAX || k >= HK_PERF_CNT_N) {
        return HK_E_ARG;
    }
    sat = hk_rd(dev, HK_PERF_OFS(PERF_CTRL)) & HK_PERF_GLB_RF__PERF_CTRL__SAT_bm;
    /* Wrap: the nth event carries past all ones; saturate: it reaches all ones. */
    preload = (sat != 0u) ? (0xFFFFFFFFu - n) : (0u - n);
    hk_wr(dev, HK_GRP_OFS(g, CYC_IDLE) + 4u * k, preload);
    hk_wr(dev, HK_PERF_OFS(PERF_THR_STATUS), HK_PERF_GLB_RF__PERF_THR_STATUS__HIT_bm);
    hk_wr(dev, HK_PERF_OFS(PERF_THR_SEL), HK_PUT(g, HK_PERF_GLB_RF__PERF_THR_SEL__GRP) |
                                              HK_PUT(k, HK_PERF_GLB_RF__PERF_THR_SEL__CNT) |
                                              HK_PERF_GLB_RF__PERF_THR_SEL__EN_bm);
    return HK_OK;
}

int hk_perf_set_hist_shift(const hk_dev_t *dev, uint32_t g, uint32_t shift)
{
    if (g >= dev->cfg.perf_groups ||
        shift > HK_FIELD(0xFFFFFFFFu, HK_PERF_GRP_RF__HIST_CFG__SHIFT)) {
        return HK_E_ARG;
    }
    hk_wr(dev, HK_GRP_OFS(g, HIST_CFG), HK_PUT(shift, HK_PERF_GRP_RF__HIST_CFG__SHIFT));
    return HK_OK;
}

int hk_perf_read_group(const hk_dev_t *dev, uint32_t g, hk_perf_group_t *out)
{
    uint32_t k;

    if (g >= dev->cfg.perf_groups) {
        return HK_E_ARG;
    }
    out->status = hk_rd(dev, HK_GRP_OFS(g, GRP_STATUS));
    out->ovf = hk_rd(dev, HK_GRP_OFS(g, GRP_OVF));
    for (k = 0u; k < HK_PERF_CNT_N; k++) {
        out->cnt[k] = hk_rd(dev, HK_GRP_OFS(g, CYC_IDLE) + 4u * k);
    }
    return HK_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Trace                                                                                    */
/* ---------------------------------------------------------------------------------------- */

void hk_trace_filter(const hk_dev_t *dev, uint32_t ctrl, uint32_t mgr_mask, uint32_t sub_mask,
                     uint32_t id_match, uint32_t id_mask, uint64_t lo, uint64_t hi)
{
    hk_wr(dev, HK_TRACE_OFS(FILT_CTRL), ctrl);
    hk_wr(dev, HK_TRACE_OFS(FILT_MGR), mgr_mask);
    hk_wr(dev, HK_TRACE_OFS(FILT_SUB), sub_mask);
    hk_wr(dev, HK_TRACE_OFS(FILT_ID), HK_PUT(id_match, HK_TRACE_RF__FILT_ID__MATCH) |
                                          HK_PUT(id_mask, HK_TRACE_RF__FILT_ID__MASK));
    hk_wr(dev, HK_TRACE_OFS(FILT_ADDR_LO), (uint32_t)lo);
    hk_wr(dev, HK_TRACE_OFS(FILT_ADDR_LO_HI), (uint32_t)(lo >> 32) & 0xFFu);
    hk_wr(dev, HK_TRACE_OFS(FILT_ADDR_HI), (uint32_t)hi);
    hk_wr(dev, HK_TRACE_OFS(FILT_ADDR_HI_HI), (uint32_t)(hi >> 32) & 0xFFu);
}

int hk_trace_stop(const hk_dev_t *dev)
{
    uint32_t st;

    hk_wr(dev, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__STOP_bm);
    return hk_poll(dev, HK_TRACE_OFS(TRACE_STATUS),
                   HK_TRACE_RF__TRACE_STATUS__ACTIVE_bm | HK_TRACE_RF__TRACE_STATUS__BUSY_bm, 0,
                   &st);
}

int hk_trace_start(const hk_dev_t *dev, int stop_mode)
{
    if (hk_trace_stop(dev) != HK_OK) {
        return HK_E_TIMEOUT;
    }
    hk_wr(dev, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__CLEAR_bm);
    hk_wr(dev, HK_TRACE_OFS(TRACE_CTRL), stop_mode ? HK_TRACE_RF__TRACE_CTRL__MODE_bm : 0u);
    hk_wr(dev, HK_TRACE_OFS(TRACE_CMD), HK_TRACE_RF__TRACE_CMD__START_bm);
    return HK_OK;
}

size_t hk_trace_read(const hk_dev_t *dev, hk_trace_entry_t *buf, size_t max,
                     hk_trace_info_t *info)
{
    hk_trace_info_t st;
    uint32_t wp;
    uint32_t ptr;
    uint32_t count;
    size_t n;

    st.wr_ptr = 0u;
    st.wrapped = 0;
    st.lost = 0u;
    st.entries = 0u;
    st.status = 0u;
    if (hk_trace_stop(dev) != HK_OK) {
        if (info != NULL) {
            *info = st;
        }
        return 0;
    }
    st.status = hk_rd(dev, HK_TRACE_OFS(TRACE_STATUS));
    st.entries = HK_FIELD(hk_rd(dev, HK_TRACE_OFS(TRACE_INFO)), HK_TRACE_RF__TRACE_INFO__ENTRIES);
    if (st.entries == 0u) {
        st.entries = 65536u;
    }
    wp = hk_rd(dev, HK_TRACE_OFS(TRACE_WR_PTR));
    st.lost = hk_rd(dev, HK_TRACE_OFS(TRACE_LOST));
    st.wr_ptr = wp & 0xFFFFu;
    st.wrapped = (wp & HK_TRACE_RF__TRACE_WR_PTR__WRAPPED_bm) != 0u;
    /* Not wrapped: entries 0 .. WR_PTR-1; wrapped: all entries, the oldest at WR_PTR. */
    if (st.wrapped) {
        count = st.entries;
        ptr = st.wr_ptr;
    } else {
        count = st.wr_ptr;
        ptr = 0u;
    }
    hk_wr(dev, HK_TRACE_OFS(TRACE_RD_PTR), ptr);
    for (n = 0; n < max && n < (size_t)count; n++) {
        /* DATA0 loads the window; DATA3 advances the read pointer. */
        buf[n].word[0] = hk_rd(dev, HK_TRACE_OFS(TRACE_DATA0));
        buf[n].word[1] = hk_rd(dev, HK_TRACE_OFS(TRACE_DATA1));
        buf[n].word[2] = hk_rd(dev, HK_TRACE_OFS(TRACE_DATA2));
        buf[n].word[3] = hk_rd(dev, HK_TRACE_OFS(TRACE_DATA3));
    }
    if (info != NULL) {
        *info = st;
    }
    return n;
}

/* ---------------------------------------------------------------------------------------- */
/* Debug manager                                                                            */
/* ---------------------------------------------------------------------------------------- */

#define HK_DBG_W1C                                                                         \
    ((uint32_t)(HK_DBG_RF__DBG_STATUS__DONE_bm | HK_DBG_RF__DBG_STATUS__REFUSED_bm |      \
                HK_DBG_RF__DBG_STATUS__BAD_PROG_bm | HK_DBG_RF__DBG_STATUS__RESP_ERR_bm |     \
                HK_DBG_RF__DBG_STATUS__ABORTED_bm | HK_DBG_RF__DBG_STATUS__TIMEOUT_bm))
/* A transfer, or an abandoned one, is still in the fabric: the held registers are refused. */
#define HK_DBG_HELD ((uint32_t)(HK_DBG_RF__DBG_STATUS__BUSY_bm | HK_DBG_RF__DBG_STATUS__DRAIN_bm))
/* The end of a transfer or of a START. */
#define HK_DBG_END                                                                         \
    ((uint32_t)(HK_DBG_RF__DBG_STATUS__DONE_bm | HK_DBG_RF__DBG_STATUS__REFUSED_bm |      \
                HK_DBG_RF__DBG_STATUS__BAD_PROG_bm | HK_DBG_RF__DBG_STATUS__ABORTED_bm |     \
                HK_DBG_RF__DBG_STATUS__TIMEOUT_bm))

static uint32_t hk_log2(uint32_t v)
{
    uint32_t n = 0u;

    while (v > 1u) {
        v >>= 1;
        n++;
    }
    return n;
}

/* Programs and starts one transfer, waits for its end; rdata (reads) receives the beats. */
static int hk_dbg_xfer(const hk_dev_t *dev, const hk_dbg_xfer_t *x, int write,
                       const uint32_t *wdata, uint32_t *rdata, hk_dbg_result_t *res)
{
    uint32_t wpb = dev->cfg.data_w / 32u; /* buffer words per beat */
    uint32_t nwords = (x->len + 1u) * wpb;
    uint32_t st;
    uint32_t cfg;
    uint32_t w;
    int rc;

    if (res != NULL) {
        res->status = 0u;
        res->resp = 0u;
        res->rbeats = 0u;
    }
    if (x->len >= HK_DBG_BEATS || x->size > hk_log2(dev->cfg.data_w / 8u) || x->burst > 2u) {
        return HK_E_ARG;
    }
    st = hk_rd(dev, HK_DBG_OFS(DBG_STATUS));
    if ((st & HK_DBG_HELD) != 0u) {
        if (res != NULL) {
            res->status = st;
        }
        return HK_E_BUSY;
    }
    hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
    hk_wr(dev, HK_DBG_OFS(DBG_ADDR_LO), (uint32_t)x->addr);
    hk_wr(dev, HK_DBG_OFS(DBG_ADDR_HI), (uint32_t)(x->addr >> 32));
    cfg = HK_PUT(x->len, HK_DBG_RF__DBG_CFG__LEN) | HK_PUT(x->size, HK_DBG_RF__DBG_CFG__SIZE) |
          HK_PUT(x->burst, HK_DBG_RF__DBG_CFG__BURST) |
          (write ? HK_DBG_RF__DBG_CFG__WRITE_bm : 0u) | HK_PUT(x->prot, HK_DBG_RF__DBG_CFG__PROT) |
          HK_PUT(x->qos, HK_DBG_RF__DBG_CFG__QOS) | HK_PUT(x->cache, HK_DBG_RF__DBG_CFG__CACHE);
    hk_wr(dev, HK_DBG_OFS(DBG_CFG), cfg);
    if (write) {
        for (w = 0u; w < nwords; w++) {
            hk_wr(dev, HK_DBG_OFS(DBG_WBUF) + 4u * w, wdata[w]);
        }
    }
    hk_wr(dev, HK_DBG_OFS(DBG_CMD), HK_DBG_RF__DBG_CMD__START_bm);
    rc = hk_poll(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_END, 1, &st);
    if (res != NULL) {
        res->status = st;
        res->resp = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RESP);
        res->rbeats = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RBEATS);
    }
    if (rc != HK_OK) {
        return HK_E_TIMEOUT;
    }
    if ((st & HK_DBG_RF__DBG_STATUS__REFUSED_bm) != 0u) {
        hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
        return HK_E_REFUSED;
    }
    if ((st & HK_DBG_RF__DBG_STATUS__BAD_PROG_bm) != 0u) {
        hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
        return HK_E_BAD_PROG;
    }
    if ((st & HK_DBG_RF__DBG_STATUS__TIMEOUT_bm) != 0u) {
        hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
        return HK_E_XFER_TMO;
    }
    if ((st & HK_DBG_RF__DBG_STATUS__ABORTED_bm) != 0u) {
        hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
        return HK_E_ABORTED;
    }
    if (!write) {
        for (w = 0u; w < nwords; w++) {
            rdata[w] = hk_rd(dev, HK_DBG_OFS(DBG_RBUF) + 4u * w);
        }
    }
    hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
    if ((st & HK_DBG_RF__DBG_STATUS__RESP_ERR_bm) != 0u) {
        return HK_E_RESP;
    }
    return HK_OK;
}

int hk_dbg_write(const hk_dev_t *dev, const hk_dbg_xfer_t *x, const uint32_t *wdata,
                 hk_dbg_result_t *res)
{
    return hk_dbg_xfer(dev, x, 1, wdata, NULL, res);
}

int hk_dbg_read(const hk_dev_t *dev, const hk_dbg_xfer_t *x, uint32_t *rdata,
                hk_dbg_result_t *res)
{
    return hk_dbg_xfer(dev, x, 0, NULL, rdata, res);
}

int hk_dbg_set_timeout(const hk_dev_t *dev, uint32_t cycles)
{
    if ((hk_rd(dev, HK_DBG_OFS(DBG_STATUS)) & HK_DBG_HELD) != 0u) {
        return HK_E_BUSY;
    }
    hk_wr(dev, HK_DBG_OFS(DBG_TIMEOUT), cycles);
    return HK_OK;
}

int hk_dbg_abort(const hk_dev_t *dev, hk_dbg_result_t *res)
{
    uint32_t st = hk_rd(dev, HK_DBG_OFS(DBG_STATUS));
    int rc;

    if (res != NULL) {
        res->status = st;
        res->resp = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RESP);
        res->rbeats = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RBEATS);
    }
    if ((st & HK_DBG_RF__DBG_STATUS__BUSY_bm) == 0u) {
        return HK_OK;
    }
    hk_wr(dev, HK_DBG_OFS(DBG_CMD), HK_DBG_RF__DBG_CMD__ABORT_bm);
    rc = hk_poll(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_RF__DBG_STATUS__BUSY_bm, 0, &st);
    if (res != NULL) {
        res->status = st;
        res->resp = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RESP);
        res->rbeats = HK_FIELD(st, HK_DBG_RF__DBG_STATUS__RBEATS);
    }
    if (rc != HK_OK) {
        return HK_E_TIMEOUT;
    }
    hk_wr(dev, HK_DBG_OFS(DBG_STATUS), HK_DBG_W1C);
    if ((st & HK_DBG_RF__DBG_STATUS__TIMEOUT_bm) != 0u) {
        return HK_E_XFER_TMO;
    }
    return HK_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Outstanding-transaction snapshot                                                         */
/* ---------------------------------------------------------------------------------------- */

int hk_snap_capture(const hk_dev_t *dev, uint32_t *time)
{
    uint32_t st;
    uint32_t n = 0u;

    hk_wr(dev, HK_SNAP_OFS(SNAP_CMD), HK_SNAP_RF__SNAP_CMD__CAPTURE_bm);
    /* The ages are ready when the scan after the capture has ended (SCAN = 0). */
    do {
        st = hk_rd(dev, HK_SNAP_OFS(SNAP_STATUS));
        n++;
    } while (((st & HK_SNAP_RF__SNAP_STATUS__SCAN_bm) != 0u) && (n < dev->poll_limit));
    if (time != NULL) {
        *time = hk_rd(dev, HK_SNAP_OFS(SNAP_TIME));
    }
    if (((st & HK_SNAP_RF__SNAP_STATUS__VALID_bm) == 0u) ||
        ((st & HK_SNAP_RF__SNAP_STATUS__SCAN_bm) != 0u)) {
        return HK_E_TIMEOUT;
    }
    return HK_OK;
}

int hk_snap_read(const hk_dev_t *dev, uint32_t fmgr, hk_snap_mgr_t *out)
{
    uint32_t out_w;
    uint32_t rob;
    uint32_t e;
    uint32_t n = dev->cfg.rid_entries;

    if (fmgr >= dev->cfg.num_fmgr) {
        return HK_E_ARG;
    }
    if (n > HK_SNAP_MAX_ENTRIES) {
        n = HK_SNAP_MAX_ENTRIES;
    }
    out_w = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_OUT));
    rob = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_ROB));
    out->out_rd = HK_FIELD(out_w, HK_SNAP_MGR_RF__SNAP_OUT__RD);
    out->out_wr = HK_FIELD(out_w, HK_SNAP_MGR_RF__SNAP_OUT__WR);
    out->rob_rd_beats = HK_FIELD(rob, HK_SNAP_MGR_RF__SNAP_ROB__RD_BEATS);
    out->rob_wr_held = HK_FIELD(rob, HK_SNAP_MGR_RF__SNAP_ROB__WR_HELD);
    out->age_rd = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_AGE_RD));
    out->age_wr = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_AGE_WR));
    for (e = 0u; e < HK_SNAP_MAX_ENTRIES; e++) {
        out->rd_entry[e] = 0u;
        out->wr_entry[e] = 0u;
    }
    for (e = 0u; e < n; e++) {
        out->rd_entry[e] = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_RD_ENTRY) + 4u * e);
        out->wr_entry[e] = hk_rd(dev, HK_SNAP_MGR_OFS(fmgr, SNAP_WR_ENTRY) + 4u * e);
    }
    return HK_OK;
}
