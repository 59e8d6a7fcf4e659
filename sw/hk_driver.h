/*
 * Hickory-AXI register block driver: identification, configuration, the decode-error
 * interrupt and the decode-error log, the arbiters and the QoS regulators. Every routine takes the base address of the register
 * block as a pointer to volatile memory; register offsets and fields come from hk_regs.h, which
 * make regs generates from the SystemRDL description.
 * interrupt and the decode-error log, the arbiters and the trace ring. Every routine takes the
 * base address of the register block as a pointer to volatile memory; register offsets and
 * fields come from hk_regs.h, which make regs generates from the SystemRDL description.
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

/* QoS regulator of manager mgr, direction dir (HK_QOS_RD or HK_QOS_WR). Rates are tokens per
 * fabric cycle in 8.16 fixed point (bytes or transactions); a rate of 0 turns the bucket off.
 * The depth is written before the rate and the enable, so the bucket starts full. For an exact
 * rate the byte depth is at least the largest request in bytes plus the integer rate (QoS
 * regulator page, "Token buckets"). */
#define HK_QOS_RD 0u
#define HK_QOS_WR 1u
void hk_qos_set_rate(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t bytes_rate,
                     uint32_t bytes_depth, uint32_t txns_rate, uint32_t txns_depth);

/* Outstanding limit of manager mgr, direction dir; 0 turns the limit off. */
void hk_qos_set_out_limit(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t limit);

/* Latency target in cycles of manager mgr, direction dir, with the elevation levels (AxQOS
 * values) from elev_min up to elev_max; target_cycles = 0 turns the elevation off. The window
 * (2^win_log2 cycles) and the moving-average shift are shared by both directions of the
 * manager. */
void hk_qos_set_latency(volatile void *base, uint32_t mgr, uint32_t dir, uint32_t target_cycles,
                        uint32_t win_log2, uint32_t avg_shift, uint32_t elev_min,
                        uint32_t elev_max);

/* Returns the elevation-start bits (QOS_STATUS RD_ELEV_START, WR_ELEV_START) of manager mgr
 * and clears them. */
uint32_t hk_qos_take_elev_start(volatile void *base, uint32_t mgr);
/* One trace ring entry: words DATA0..DATA3 (packet format: the trace unit page). */
typedef struct {
    uint32_t word[4];
} hk_trace_entry_t;

/* Stops the trace, waits until it is idle, clears the ring, sets the mode (stop_mode 1: stop
 * when full, 0: wrap) and starts it with the filter as programmed. Returns -1 when the trace
 * does not become idle, 0 otherwise. */
int hk_trace_start(volatile void *base, int stop_mode);

/* Stops the trace, waits until its queued packets are written, and copies the ring oldest
 * entry first into buf (at most max entries) and returns the number stored. When lost is not
 * NULL it receives TRACE_LOST. Returns 0 with nothing copied when the trace does not become
 * idle. */
size_t hk_trace_read(volatile void *base, hk_trace_entry_t *buf, size_t max, uint32_t *lost);

#endif /* HK_DRIVER_H */
