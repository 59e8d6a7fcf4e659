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
