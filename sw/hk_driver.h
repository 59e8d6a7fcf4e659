/*
 * Hickory-AXI register block driver: identification, configuration, the decode-error
 * interrupt and the decode-error log. Every routine takes the base address of the register
 * block as a pointer to volatile memory; register offsets and fields come from hk_regs.h, which
 * make regs generates from the SystemRDL description.
 * The routines keep no state and take no lock: callers serialise access to one block.
 */
#ifndef HK_DRIVER_H
#define HK_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "hk_regs.h"

/* Configuration as reported by CFG0..CFG2. */
typedef struct {
    uint32_t num_mgr;       /* manager ports */
    uint32_t num_sub;       /* subordinate ports */
    uint32_t data_w;        /* fabric data width in bits */
    uint32_t addr_w;        /* address width in bits */
    uint32_t mgr_id_w;      /* AXI ID width at the manager ports */
    uint32_t rid_entries;   /* remap table entries per manager and direction */
    uint32_t fid_w;         /* AXI ID width at the subordinate ports */
    uint32_t max_out_rd;    /* outstanding reads per manager */
    uint32_t max_out_wr;    /* outstanding writes per manager */
    uint32_t w_order_depth; /* W-order FIFO depth per subordinate */
    uint32_t user_w;        /* AxUSER width */
} hk_config_t;

/* One fault-log record (decode error or firewall denial). */
typedef struct {
    uint64_t addr;   /* request address */
    uint32_t id;     /* AXI ID at the manager port */
    uint32_t mgr;    /* manager index */
    uint32_t sub;    /* subordinate index (firewall denials) */
    uint32_t cause;  /* 0 decode error, 1 firewall region, 2 firewall no region */
    uint32_t region; /* denying region (cause 1) */
    uint32_t attr;   /* FLOG_ATTR word: AxLEN, AxSIZE, AxPROT */
    uint32_t time;   /* fabric cycle of the event */
    int      write;  /* 1 for a write (AW), 0 for a read (AR) */
} hk_fault_entry_t;

/* One firewall region: pages first_page .. last_page (address >> 12), read and write masks
 * (bit m: manager m), REGION_CTRL admission bits (HK_FW_REGION_RF__CTRL__ADM_*_bm). */
typedef struct {
    uint32_t first_page;
    uint32_t last_page;
    uint32_t rd_mask;
    uint32_t wr_mask;
    uint32_t adm;
    int      enable;
} hk_fw_region_t;

/* Register access at a byte offset from the base. */
uint32_t hk_read32(volatile void *base, uint32_t offset);
void hk_write32(volatile void *base, uint32_t offset, uint32_t value);

/* Returns 0 when the ID register holds the Hickory-AXI value, -1 otherwise. When version is
 * not NULL it receives the VERSION register. */
int hk_identify(volatile void *base, uint32_t *version);

/* Reads CFG0..CFG2 into cfg. */
void hk_read_config(volatile void *base, hk_config_t *cfg);

/* Interrupt control; mask is a combination of the HK_IRQ_STATUS_R__*_bm bits of hk_regs.h.
 * Status that is already set raises the interrupt as soon as its enable is set. */
void hk_irq_enable(volatile void *base, uint32_t mask);
void hk_irq_disable(volatile void *base, uint32_t mask);
uint32_t hk_irq_status(volatile void *base);

/* Drains the fault log into buf (at most max records; records beyond max stay in the log) and
 * returns the number stored. The FAULT status bit is cleared before the log is read, so a
 * record logged during the drain raises the interrupt again instead of being missed. When lost
 * is not NULL it receives FLOG_LOST, which is then cleared (FLOG_CLEAR.LOST) together with the
 * FAULT_OVF status bit; faults lost between that read and the clear are not counted. */
size_t hk_fault_drain(volatile void *base, hk_fault_entry_t *buf, size_t max, uint32_t *lost);

/* Firewall of subordinate port sub: writes the shadow table (count regions from region 0, the
 * others disabled, up to regions, the configuration's FW_REGIONS) and the default action, and
 * commits it. Returns -1 without writing while a previous commit is pending or when count
 * exceeds regions, -2 when FW_GLOBAL.LOCK is set, 0 otherwise (with FW_GLOBAL.SECURE_CFG set the
 * caller must issue secure privileged accesses); the new table is in force once
 * FW_STATUS.COMMIT_DONE is set (hk_fw_committed). */
int hk_fw_program(volatile void *base, uint32_t sub, uint32_t regions, const hk_fw_region_t *r,
                  uint32_t count, int default_allow);

/* 1 when the last commit of subordinate sub has reached its commit point (COMMIT_DONE, which
 * this clears), 0 otherwise; *status receives FW_STATUS (OVERLAP, BAD) when not NULL. */
int hk_fw_committed(volatile void *base, uint32_t sub, uint32_t *status);

/* Arbiter of subordinate port sub. slot_owner[k] for k < frame_len is the owner manager of
 * slot k, or -1 for an unreserved slot; slot_beats is the slot length in data beats (1 to
 * 256). Writes the shadow frame length, slot length and slot table and commits them; the swap
 * happens at each channel's next frame boundary. Returns -1 without writing anything while a
 * previous swap is pending or when an argument is out of range (frame_len above slots, the
 * table size of the configuration), 0 otherwise. */
int hk_arb_program(volatile void *base, uint32_t sub, uint32_t slots, uint32_t frame_len,
                   uint32_t slot_beats, const int *slot_owner);

/* Returns 1 once the last commit of subordinate sub has swapped in (and clears SWAP_DONE),
 * 0 while it is pending. */
int hk_arb_swap_done(volatile void *base, uint32_t sub);

/* Send limit in beats of manager mgr at subordinate sub (0 or 1: one grant per sequence), and
 * the AxQOS priority on or off. Both act at the next arbitration. */
void hk_arb_set_send_limit(volatile void *base, uint32_t sub, uint32_t mgr, uint32_t beats);
void hk_arb_set_qos(volatile void *base, uint32_t sub, int enable);

#endif /* HK_DRIVER_H */
