/*
 * Hickory-AXI register block driver: identification and configuration check, interrupts, the
 * fault log, the firewalls (shadow tables, commit, lock), the arbiters (slot tables, commit,
 * swap), the QoS regulators, the performance monitor (binding, snapshot, counters), the trace
 * (start, stop, dump), the debug AXI manager and the outstanding-transaction snapshot.
 *
 * Register access goes through two functions that the integrator supplies in hk_dev_t (read
 * and write of one 32-bit register at a byte offset of the APB address map), so the same driver
 * runs on a CPU (hk_dev_mmio: plain volatile accesses) or against a simulation. Register
 * offsets and fields come from hk_regs.h, which make regs generates from the SystemRDL
 * description; the block offsets of the map are the same in every configuration.
 *
 * The routines take no lock: callers serialise access to one block. Every wait is a bounded
 * number of register polls (hk_dev_t.poll_limit) and returns HK_E_TIMEOUT after it.
 */
#ifndef HK_DRIVER_H
#define HK_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "hk_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes (0 or a negative value). */
#define HK_OK 0
#define HK_E_ID (-1)       /* the ID register does not hold the Hickory-AXI value */
#define HK_E_CFG (-2)      /* the configuration registers are inconsistent */
#define HK_E_BUSY (-3)     /* a commit, swap or transfer is still pending */
#define HK_E_ARG (-4)      /* an argument is out of range for the configuration */
#define HK_E_LOCKED (-5)   /* FW_GLOBAL.LOCK is set */
#define HK_E_TIMEOUT (-6)  /* a wait ended after poll_limit polls */
#define HK_E_REFUSED (-7)  /* debug manager: START refused while busy (REFUSED) */
#define HK_E_BAD_PROG (-8) /* debug manager: illegal attributes (BAD_PROG) */
#define HK_E_RESP (-9)     /* debug manager: the transfer ended with SLVERR or DECERR */
#define HK_E_XFER_TMO (-10) /* debug manager: the transfer timed out (TIMEOUT), abandoned */
#define HK_E_ABORTED (-11)  /* debug manager: the transfer was aborted (ABORTED) */

#define HK_POLL_DEFAULT 100000u

/* Register access supplied by the integrator: offset is the byte offset in the APB address
 * map (word aligned); arg is hk_dev_t.arg. */
typedef uint32_t (*hk_read_fn)(void *arg, uint32_t offset);
typedef void (*hk_write_fn)(void *arg, uint32_t offset, uint32_t value);

/* Configuration as reported by CFG0..CFG3 and the units' information registers. */
typedef struct {
    uint32_t num_mgr;         /* manager ports */
    uint32_t num_sub;         /* subordinate ports */
    uint32_t data_w;          /* fabric data width in bits */
    uint32_t addr_w;          /* address width in bits */
    uint32_t mgr_id_w;        /* AXI ID width at the manager ports */
    uint32_t rid_entries;     /* remap table entries per manager and direction */
    uint32_t fid_w;           /* AXI ID width at the subordinate ports */
    uint32_t max_out_rd;      /* outstanding reads per manager */
    uint32_t max_out_wr;      /* outstanding writes per manager */
    uint32_t w_order_depth;   /* W-order FIFO depth per subordinate */
    uint32_t user_w;          /* AxUSER width */
    uint32_t num_fmgr;        /* fabric managers: the manager ports and the debug manager */
    uint32_t dbg_idx;         /* fabric manager index of the debug manager (num_mgr) */
    uint32_t fw_regions;      /* firewall regions per subordinate (FLOG_CFG) */
    uint32_t fault_log_depth; /* fault-log records (FLOG_CFG) */
    uint32_t perf_groups;     /* performance counter groups (PERF_INFO) */
    uint32_t perf_bind;       /* group g reaches the ports p, p mod perf_bind = g mod it */
    uint32_t trace_entries;   /* trace ring entries (TRACE_INFO) */
} hk_config_t;

/* One register block. Set read32, write32 and arg (or call hk_dev_mmio), then hk_init. */
typedef struct {
    hk_read_fn read32;
    hk_write_fn write32;
    void *arg;
    volatile uint32_t *mmio; /* base address for hk_dev_mmio's accessors */
    uint32_t poll_limit;     /* polls of a status register before a wait gives up */
    hk_config_t cfg;         /* filled by hk_init */
} hk_dev_t;

/* Sets dev up for memory-mapped access at base (plain volatile 32-bit loads and stores). */
void hk_dev_mmio(hk_dev_t *dev, volatile void *base);

/* One register access through dev's functions. */
uint32_t hk_rd(const hk_dev_t *dev, uint32_t offset);
void hk_wr(const hk_dev_t *dev, uint32_t offset, uint32_t value);

/* Identification and configuration: reads ID and VERSION (into *version when not NULL), CFG0 to
 * CFG3, FLOG_CFG, PERF_INFO and TRACE_INFO into dev->cfg (also when a check fails). Returns
 * HK_E_ID when ID is not the Hickory-AXI value or VERSION's major number is not the header's,
 * HK_E_CFG when the values contradict each other (NUM_FMGR != NUM_MGR + 1, DBG_IDX != NUM_MGR,
 * a port count of 0 or above 8, a fabric width that is not a power of two from 32 to 512, an
 * address width outside 32..64), HK_OK otherwise. Sets poll_limit to HK_POLL_DEFAULT when 0. */
int hk_init(hk_dev_t *dev, uint32_t *version);

/* Interrupt control; mask is a combination of the HK_IRQ_STATUS_R__*_bm bits of hk_regs.h.
 * Status that is already set raises the interrupt as soon as its enable is set. */
void hk_irq_enable(const hk_dev_t *dev, uint32_t mask);
void hk_irq_disable(const hk_dev_t *dev, uint32_t mask);
uint32_t hk_irq_status(const hk_dev_t *dev);
void hk_irq_clear(const hk_dev_t *dev, uint32_t mask);

/* One fault-log record (decode error or firewall denial). */
typedef struct {
    uint64_t addr;   /* request address */
    uint32_t id;     /* AXI ID at the manager port */
    uint32_t mgr;    /* fabric manager index (num_mgr: the debug manager) */
    uint32_t sub;    /* subordinate index (firewall denials) */
    uint32_t cause;  /* 0 decode error, 1 firewall region, 2 firewall no region */
    uint32_t region; /* denying region (cause 1) */
    uint32_t len;    /* AxLEN */
    uint32_t size;   /* AxSIZE */
    uint32_t prot;   /* AxPROT */
    uint32_t time;   /* fabric cycle of the event */
    int write;       /* 1 for a write (AW), 0 for a read (AR) */
} hk_fault_entry_t;

/* Drains the fault log into buf (at most max records; records beyond max stay in the log) and
 * returns the number stored. The FAULT status bit is cleared before the log is read, so a
 * record logged during the drain raises the interrupt again instead of being missed. When lost
 * is not NULL it receives FLOG_LOST, which is then cleared (FLOG_CLEAR.LOST) together with the
 * FAULT_OVF status bit; faults lost between that read and the clear are not counted. */
size_t hk_fault_drain(const hk_dev_t *dev, hk_fault_entry_t *buf, size_t max, uint32_t *lost);

/* One firewall region: pages first_page .. last_page (address >> 12), read and write masks
 * (bit m: fabric manager m; bit num_mgr: the debug manager), REGION_CTRL admission bits
 * (HK_FW_REGION_RF__CTRL__ADM_*_bm). */
typedef struct {
    uint32_t first_page;
    uint32_t last_page;
    uint32_t rd_mask;
    uint32_t wr_mask;
    uint32_t adm;
    int enable;
} hk_fw_region_t;

#define HK_FW_ADM_ALL                                                                        \
    (HK_FW_REGION_RF__CTRL__ADM_SECURE_bm | HK_FW_REGION_RF__CTRL__ADM_NONSECURE_bm |       \
     HK_FW_REGION_RF__CTRL__ADM_PRIV_bm | HK_FW_REGION_RF__CTRL__ADM_UNPRIV_bm |            \
     HK_FW_REGION_RF__CTRL__ADM_DATA_bm | HK_FW_REGION_RF__CTRL__ADM_INSTR_bm)

/* Firewall of subordinate port sub: writes the shadow table (count regions from region 0, the
 * others of the configuration's fw_regions disabled) and the default action, and commits it.
 * Returns HK_E_ARG (sub or count out of range, a mask bit at or above num_fmgr), HK_E_BUSY while
 * a previous commit is pending, HK_E_LOCKED when FW_GLOBAL.LOCK is set (nothing written in
 * these cases), HK_OK otherwise. With FW_GLOBAL.SECURE_CFG set the caller's accesses must be
 * secure and privileged. The new table is in force once hk_fw_wait_commit returns. */
int hk_fw_program(const hk_dev_t *dev, uint32_t sub, const hk_fw_region_t *r, uint32_t count,
                  int default_allow);

/* 1 when the last commit of subordinate sub has reached its commit point (COMMIT_DONE, which
 * this clears), 0 otherwise; *status receives FW_STATUS (OVERLAP, BAD) when not NULL. */
int hk_fw_committed(const hk_dev_t *dev, uint32_t sub, uint32_t *status);

/* Polls until the commit of subordinate sub is done (COMMIT_DONE, cleared here): HK_OK, with
 * FW_STATUS in *status when not NULL (check OVERLAP and BAD there); HK_E_TIMEOUT otherwise. */
int hk_fw_wait_commit(const hk_dev_t *dev, uint32_t sub, uint32_t *status);

/* Sets FW_GLOBAL.SECURE_CFG when secure_cfg is not 0, then FW_GLOBAL.LOCK: from then on until
 * reset no firewall table can change. Returns HK_OK when LOCK reads back set. */
int hk_fw_lock(const hk_dev_t *dev, int secure_cfg);

/* Arbiter of subordinate port sub. slot_owner[k] for k < frame_len is the fabric manager that
 * owns slot k (0 .. num_fmgr-1; num_mgr is the debug manager) or -1 for an unreserved slot;
 * encoded as ARB_SLOT value owner + 1 (0 = unreserved). slots is the configuration's ARB_SLOTS
 * (64 in smartnic-main, 16 in bringup-min; no register reports it), slot_beats the slot length
 * in data beats (1 to 256). Writes the shadow frame length, slot length and every slot word and
 * commits them; the swap happens at each channel's next frame boundary. Returns HK_E_ARG (an
 * argument out of range: sub, slots not a multiple of 8 or above 64, frame_len above slots, an
 * owner below -1 or at or above num_fmgr), HK_E_BUSY while a previous swap is pending (nothing written),
 * HK_OK otherwise. */
int hk_arb_program(const hk_dev_t *dev, uint32_t sub, uint32_t slots, uint32_t frame_len,
                   uint32_t slot_beats, const int *slot_owner);

/* Returns 1 once the last commit of subordinate sub has swapped in (and clears SWAP_DONE),
 * 0 while it is pending. */
int hk_arb_swap_done(const hk_dev_t *dev, uint32_t sub);

/* Polls until the swap of subordinate sub is done (SWAP_DONE cleared here): HK_OK, with
 * ARB_STATUS as read in *status when not NULL (BAD_FRAME, BAD_SLOT); HK_E_TIMEOUT otherwise. */
int hk_arb_wait_swap(const hk_dev_t *dev, uint32_t sub, uint32_t *status);

/* Send limit in beats of fabric manager fmgr at subordinate sub (0 or 1: one grant per
 * sequence), and the AxQOS priority on or off. Both act at the next arbitration. */
int hk_arb_set_send_limit(const hk_dev_t *dev, uint32_t sub, uint32_t fmgr, uint32_t beats);
void hk_arb_set_qos(const hk_dev_t *dev, uint32_t sub, int enable);

/* QoS regulator of manager port mgr, direction dir (HK_QOS_RD or HK_QOS_WR). Rates are tokens
 * per fabric cycle in 8.16 fixed point (bytes or transactions); a rate of 0 turns the bucket
 * off. The depth is written before the rate and the enable, so the bucket starts full. For an
 * exact rate the byte depth is at least the largest request in bytes plus the integer rate
 * (QoS regulator page, "Token buckets"). */
#define HK_QOS_RD 0u
#define HK_QOS_WR 1u
void hk_qos_set_rate(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t bytes_rate,
                     uint32_t bytes_depth, uint32_t txns_rate, uint32_t txns_depth);

/* Outstanding limit of manager port mgr, direction dir; 0 turns the limit off. */
void hk_qos_set_out_limit(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t limit);

/* Latency target in cycles of manager port mgr, direction dir, with the elevation levels (AxQOS
 * values) from elev_min up to elev_max; target_cycles = 0 turns the elevation off. The window
 * (2^win_log2 cycles) and the moving-average shift are shared by both directions. */
void hk_qos_set_latency(const hk_dev_t *dev, uint32_t mgr, uint32_t dir, uint32_t target_cycles,
                        uint32_t win_log2, uint32_t avg_shift, uint32_t elev_min,
                        uint32_t elev_max);

/* Returns the elevation-start bits (QOS_STATUS RD_ELEV_START, WR_ELEV_START) of manager port
 * mgr and clears them. */
uint32_t hk_qos_take_elev_start(const hk_dev_t *dev, uint32_t mgr);

/* Performance monitor. Counter index k of a group (the registers chapter's counter table).
 * Reads return the live counters; FREEZE gives one consistent set (hk_perf_freeze). */
#define HK_PERF_CNT_N 30u
#define HK_PERF_FLT_NONE 0u
#define HK_PERF_FLT_ID 1u
#define HK_PERF_FLT_QOS 2u
#define HK_PERF_FLT_ADDR 3u
#define HK_PERF_C_IDLE 0u      /* derived: ELAPSED - CYC_ARB - CYC_XFER */
#define HK_PERF_C_SUM_HI 18u   /* LAT_SUM_HI: no overflow of its own */
#define HK_PERF_C_MINMAX 19u   /* LAT_MINMAX: no overflow */

/* Binds group g to a port (sub_side 0: manager port, 1: subordinate port), a direction
 * (write 1, read 0) and a filter mode, and enables it (enable 0 disables it). Write it while the
 * monitor is stopped. Returns HK_E_ARG when g or port is out of range or the group cannot reach
 * the port (port mod perf_bind differs from g mod perf_bind). */
int hk_perf_bind(const hk_dev_t *dev, uint32_t g, int sub_side, uint32_t port, int write,
                 uint32_t flt_mode, int enable);

/* Stops counting, clears every counter and overflow flag when clear is not 0, and starts
 * counting. */
void hk_perf_start(const hk_dev_t *dev, int clear);
void hk_perf_stop(const hk_dev_t *dev);

/* Suspends counting (PERF_CTRL.FREEZE, RUN unchanged), so that the counters read afterwards are
 * one consistent set; *elapsed receives ELAPSED when not NULL. hk_perf_resume clears FREEZE. */
void hk_perf_freeze(const hk_dev_t *dev, uint32_t *elapsed);
void hk_perf_resume(const hk_dev_t *dev);

/* Histogram of group g: bin 0 below 2^shift cycles, bin j (1..8) from 2^(shift+j-1), bin 9 from
 * 2^(shift+8). Returns HK_E_ARG for g out of range or shift > 15. */
int hk_perf_set_hist_shift(const hk_dev_t *dev, uint32_t g, uint32_t shift);

/* Arms the threshold trigger on counter k of group g after n more events (1 <= n): preloads the
 * counter with 2^32 - n (wrap mode) or 2^32 - 1 - n (saturating mode) and selects its overflow.
 * Call it while the monitor is stopped or frozen. Returns HK_E_ARG for g out of range, n = 0 or
 * a counter without an overflow (CYC_IDLE, LAT_SUM_HI, LAT_MINMAX, k >= 30). */
int hk_perf_trigger_after(const hk_dev_t *dev, uint32_t g, uint32_t k, uint32_t n);

/* The live counters of group g (read under FREEZE for a consistent set). */
typedef struct {
    uint32_t cnt[HK_PERF_CNT_N]; /* counter k at 0x40 + 4k */
    uint32_t ovf;                /* GRP_OVF */
    uint32_t status;             /* GRP_STATUS */
} hk_perf_group_t;

int hk_perf_read_group(const hk_dev_t *dev, uint32_t g, hk_perf_group_t *out);

/* Trace. One ring entry: words DATA0..DATA3 (packet format: the trace unit page). */
typedef struct {
    uint32_t word[4];
} hk_trace_entry_t;

/* The state of the ring at a dump. */
typedef struct {
    uint32_t wr_ptr;  /* TRACE_WR_PTR index */
    int wrapped;      /* TRACE_WR_PTR.WRAPPED */
    uint32_t lost;    /* TRACE_LOST */
    uint32_t entries; /* entries in the ring (TRACE_INFO) */
    uint32_t status;  /* TRACE_STATUS at the dump */
} hk_trace_info_t;

/* The filter: FILT_CTRL bits (HK_TRACE_RF__FILT_CTRL__*_bm), manager mask (bit m: manager port
 * m), subordinate mask (bit s, and HK_TRACE_RF__FILT_SUB__DERR_bm for decode errors), ID match
 * and mask, and the address window lo..hi (inclusive, 40 bits). Refused by the unit while the
 * trace is active (write it after hk_trace_stop). */
void hk_trace_filter(const hk_dev_t *dev, uint32_t ctrl, uint32_t mgr_mask, uint32_t sub_mask,
                     uint32_t id_match, uint32_t id_mask, uint64_t lo, uint64_t hi);

/* Sends STOP and waits until ACTIVE and BUSY are 0 (the queued packets are written): HK_OK or
 * HK_E_TIMEOUT. */
int hk_trace_stop(const hk_dev_t *dev);

/* Stops the trace, waits until it is idle, clears the ring, sets the mode (stop_mode 1: stop
 * when full, 0: wrap) and starts it with the filter as programmed. HK_OK or HK_E_TIMEOUT. */
int hk_trace_start(const hk_dev_t *dev, int stop_mode);

/* Stops the trace, waits until its queued packets are written, and copies the ring oldest
 * entry first into buf (at most max entries); returns the number stored (0 when the trace does
 * not become idle, with info->entries 0). *info receives the ring's state when not NULL. */
size_t hk_trace_read(const hk_dev_t *dev, hk_trace_entry_t *buf, size_t max,
                     hk_trace_info_t *info);

/* Debug AXI manager (debug manager unit page): one transfer of len + 1 beats (len 0 .. 15) of
 * 2^size bytes at addr, with the burst type (0 FIXED, 1 INCR, 2 WRAP), AxPROT, AxQOS and
 * AxCACHE. The buffers hold 16 beats of data_w bits: beat n is words n * (data_w / 32) ..
 * (n + 1) * (data_w / 32) - 1, the lowest word first. */
typedef struct {
    uint64_t addr;
    uint32_t len;
    uint32_t size;
    uint32_t burst;
    uint32_t prot;
    uint32_t qos;
    uint32_t cache;
} hk_dbg_xfer_t;

/* The outcome of a transfer. */
typedef struct {
    uint32_t status; /* DBG_STATUS as read at the end (before the W1C bits are cleared) */
    uint32_t resp;   /* RESP: BRESP, or the first RRESP that is not OKAY */
    uint32_t rbeats; /* read beats received */
} hk_dbg_result_t;

/* Writes (hk_dbg_write: words (len + 1) * data_w / 32 of wdata into DBG_WBUF first) or reads
 * (hk_dbg_read: the beats received into rdata, (len + 1) * data_w / 32 words) one transfer:
 * clears the W1C status bits, programs the address and DBG_CFG, writes START and polls
 * DBG_STATUS until DONE, REFUSED, BAD_PROG, ABORTED or TIMEOUT, or poll_limit polls. Returns
 * HK_E_ARG (len above 15, size above log2(data_w / 8), burst 3), HK_E_BUSY when BUSY or DRAIN
 * was set before the start (nothing written), HK_E_REFUSED, HK_E_BAD_PROG, HK_E_XFER_TMO (the
 * hardware time-out of DBG_TIMEOUT abandoned it), HK_E_ABORTED (hk_dbg_abort from elsewhere),
 * HK_E_TIMEOUT (BUSY still 1 after poll_limit polls: the subordinate did not answer; the
 * snapshot shows the transaction's age), HK_E_RESP (SLVERR or DECERR: res->resp says which;
 * read data is copied anyway) or HK_OK. *res, when not NULL, receives DBG_STATUS, RESP and
 * RBEATS. AxPROT[1] is forced to non-secure by the hardware when the access that writes START
 * is non-secure (PPROT[1] = 1). */
int hk_dbg_write(const hk_dev_t *dev, const hk_dbg_xfer_t *x, const uint32_t *wdata,
                 hk_dbg_result_t *res);
int hk_dbg_read(const hk_dev_t *dev, const hk_dbg_xfer_t *x, uint32_t *rdata,
                hk_dbg_result_t *res);

/* Sets DBG_TIMEOUT: the cycle limit of every later transfer, 0 = none. Returns HK_E_BUSY when
 * BUSY or DRAIN is set (the register is held; nothing written), else HK_OK. */
int hk_dbg_set_timeout(const hk_dev_t *dev, uint32_t cycles);

/* Aborts the transfer in progress: writes ABORT and polls DBG_STATUS until BUSY is 0, or
 * poll_limit polls. The hardware keeps every AXI handshake and waits for the responses in
 * flight. Returns HK_OK when no transfer was in progress (nothing written) or when it ended
 * with ABORTED, HK_E_XFER_TMO when it timed out first, HK_E_TIMEOUT when BUSY stayed 1. *res,
 * when not NULL, receives DBG_STATUS, RESP and RBEATS as read at the end; the W1C bits are
 * then cleared. */
int hk_dbg_abort(const hk_dev_t *dev, hk_dbg_result_t *res);

/* Outstanding-transaction snapshot (snapshot unit page). */
#define HK_SNAP_MAX_ENTRIES 16u
typedef struct {
    uint32_t out_rd;  /* SNAP_OUT.RD: reads in flight */
    uint32_t out_wr;  /* SNAP_OUT.WR */
    uint32_t rob_rd_beats; /* SNAP_ROB.RD_BEATS */
    uint32_t rob_wr_held;  /* SNAP_ROB.WR_HELD */
    uint32_t age_rd;  /* age of the oldest read in flight in the capture cycle (0: none) */
    uint32_t age_wr;
    uint32_t rd_entry[HK_SNAP_MAX_ENTRIES]; /* raw entry words, read live (0: not in use) */
    uint32_t wr_entry[HK_SNAP_MAX_ENTRIES];
} hk_snap_mgr_t;

/* Captures (SNAP_CMD.CAPTURE), polls SNAP_STATUS until the age scan has ended (SCAN = 0) and
 * returns SNAP_TIME in *time when not NULL. Returns HK_OK when SNAP_STATUS then reads VALID = 1
 * and SCAN = 0, HK_E_TIMEOUT otherwise (SCAN still 1 after poll_limit polls). */
int hk_snap_capture(const hk_dev_t *dev, uint32_t *time);

/* Reads fabric manager fmgr's part of the copy (rid_entries entries per direction). HK_E_ARG
 * when fmgr is at or above num_fmgr. */
int hk_snap_read(const hk_dev_t *dev, uint32_t fmgr, hk_snap_mgr_t *out);

#ifdef __cplusplus
}
#endif

#endif /* HK_DRIVER_H */
