/* Persist-ordering controller reference model, DPI-C entry points */

#ifndef CPT_PERSIST_MODEL_H
#define CPT_PERSIST_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* AXI encodings */
enum { CPTP_BURST_FIXED = 0, CPTP_BURST_INCR = 1, CPTP_BURST_WRAP = 2, CPTP_BURST_RSVD = 3 };
enum { CPTP_RESP_OKAY = 0, CPTP_RESP_EXOKAY = 1, CPTP_RESP_SLVERR = 2, CPTP_RESP_DECERR = 3 };
enum { CPTP_BARRIER_ORDER = 0, CPTP_BARRIER_DURABLE = 1 };

/* Interrupt bits, as IRQ_STATUS and IRQ_ENABLE hold them */
enum {
    CPTP_IRQ_WRITE_ERROR = 1,
    CPTP_IRQ_TIMEOUT = 2,
    CPTP_IRQ_DRAIN_DONE = 4,
    CPTP_IRQ_MALFORMED = 8,
    CPTP_IRQ_UNEXPECTED_B = 16
};

/* ERROR_LOG causes */
enum {
    CPTP_CAUSE_TIMEOUT = 1,
    CPTP_CAUSE_SLVERR = 2,
    CPTP_CAUSE_DECERR = 3,
    CPTP_CAUSE_UNEXPECTED_B = 4
};

/* Bounds, in cycles, of the liveness checks. Each is far above the
   specification's latency, so only a stall or a hang trips it. */
#define CPTP_ISSUE_BOUND 40
#define CPTP_ANSWER_BOUND 40
#define CPTP_READY_BOUND 24
#define CPTP_QUIET_CYCLES 32

void cptp_model_reset(void);

/* Handshakes of one cycle. The testbench calls begin_cycle, then every
   handshake of the cycle in the order below, then end_cycle. Each returns the
   number of failed checks; cptp_model_message gives their text. */
void cptp_model_begin_cycle(uint64_t cycle);
int  cptp_model_apb_check(int write, int addr, uint32_t wdata, int strb, uint32_t rdata,
                          int slverr);
int  cptp_model_l2_b(int id, int resp);
int  cptp_model_barrier_resp(int tag, int error);
void cptp_model_barrier_resp_shown(int tag); /* every cycle with barrier_resp_valid, before the handshake */
int  cptp_model_mem_aw(int id, uint64_t addr, int len, int size, int burst, int lock, int cache,
                       int prot, int qos);
int  cptp_model_mem_w(uint64_t data_lo, uint64_t data_hi, int strb, int last);
int  cptp_model_mem_b(int id, int resp);
int  cptp_model_l2_aw(int id, uint64_t addr, int len, int size, int burst, int lock, int cache,
                      int prot, int qos);
int  cptp_model_l2_w(uint64_t data_lo, uint64_t data_hi, int strb, int last);
int  cptp_model_barrier(int kind, int tag);
int  cptp_model_apb_write(int addr, uint32_t wdata, int strb, int slverr);

/* Levels seen in the cycle, for the liveness and backpressure checks */
int cptp_model_end_cycle(int l2_awvalid, int l2_awready, int l2_wvalid, int l2_wready,
                         int barrier_valid, int barrier_ready, int mem_awvalid, int mem_wvalid,
                         int resp_valid, int l2_bvalid, int irq);

/* Next queued failure text, or "" when none is left */
const char *cptp_model_message(void);

/* Power-fail snapshot. The memory lists every issued write (by its issue
   number, counted from 0 after reset) whose B it has not yet sent; the model
   checks that what is durable is consistent with the epochs. */
void cptp_model_snapshot_begin(void);
void cptp_model_snapshot_pending(int issue_number);
int  cptp_model_snapshot_check(void);

/* Queries */
int      cptp_model_classify(uint64_t addr);   /* persistent under the current registers */
int      cptp_model_malformed(uint64_t addr, int len, int size, int burst);
int      cptp_model_live_writes(void);         /* accepted, no upstream B yet */
int      cptp_model_open_barriers(void);       /* barriers with no answer yet, and the drain */
int      cptp_model_hold(void);
int      cptp_model_epoch(void);               /* E */
int      cptp_model_drained(void);             /* D */
int      cptp_model_quiet(void);
uint32_t cptp_model_register(int addr);        /* value the model holds */
uint64_t cptp_model_stat(int which);

/* 1 when a downstream B of this ID would be unexpected and no write of the
   ID can take a tracker soon, so the memory may send one on purpose */
int      cptp_model_b_unexpected_safe(int id);

/* Cycle in which the timed write expires if it stays unanswered, 0 when no
   write is timed or the watchdog is off */
uint64_t cptp_model_expiry_due(void);

/* Issue-order check of writes that may be issued (slack 0 turns it off): a
   write that has been eligible for slack cycles must go before any younger
   one. Unless strict, the older write must also have been eligible that long
   before the previous downstream AW, because the block may choose its next
   write while it waits for a tracker. Used only where the downstream never
   stalls. With it on, the tracker freed after every tracker was busy must go
   to the oldest write that may be issued in the cycle it is free. */
void     cptp_model_age_check(int slack, int strict);

/* Trackers, and the line-write rate in beats per cycle at B latency L */
int      cptp_model_trackers(void);
double   cptp_model_line_rate(int latency);

enum {
    CPTP_STAT_WRITES = 0,
    CPTP_STAT_PERSISTENT,
    CPTP_STAT_MALFORMED,
    CPTP_STAT_DISCARDED,
    CPTP_STAT_FORWARDED,
    CPTP_STAT_BARRIERS,
    CPTP_STAT_DURABLE_ANSWERS,
    CPTP_STAT_DURABLE_ERRORS,
    CPTP_STAT_HOLDS,
    CPTP_STAT_EXPIRIES,
    CPTP_STAT_DRAINS,
    CPTP_STAT_SNAPSHOTS,
    CPTP_STAT_ERROR_BS,
    CPTP_STAT_UNEXPECTED_BS,
    CPTP_STAT_AGE_CHECKS,
    CPTP_STAT_ANSWER_ORDER_CHECKS,
    CPTP_STAT_HANDOFF_CHECKS,
    CPTP_STAT_HOLD_READY_CHECKS,
    CPTP_STAT_COUNT
};

/* Register offsets by the header's names */
int cptp_model_reg_offset(const char *name);

#ifdef __cplusplus
}
#endif

#endif
