/* Persist-ordering controller reference model */

#include "cpt_persist_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The register header is found beside the RTL, whatever include path the
   simulator's C compiler is given */
#include "../../../rtl/cpt_persist_regs.h"

/* Register map */
#define REG_ID ((int)CPT_PERSIST_REG_ID)
#define REG_CONTROL ((int)CPT_PERSIST_REG_CONTROL)
#define REG_STATUS ((int)CPT_PERSIST_REG_STATUS)
#define REG_COMMAND ((int)CPT_PERSIST_REG_COMMAND)
#define REG_IRQ_STATUS ((int)CPT_PERSIST_REG_IRQ_STATUS)
#define REG_IRQ_ENABLE ((int)CPT_PERSIST_REG_IRQ_ENABLE)
#define REG_TIMEOUT ((int)CPT_PERSIST_REG_TIMEOUT)
#define REG_ERROR_LOG ((int)CPT_PERSIST_REG_ERROR_LOG)
#define REG_PERSIST_WRITES ((int)CPT_PERSIST_REG_PERSIST_WRITES)
#define REG_BARRIERS ((int)CPT_PERSIST_REG_BARRIERS)
#define REG_DISCARDED ((int)CPT_PERSIST_REG_DISCARDED)
#define REG_ERRORS ((int)CPT_PERSIST_REG_ERRORS)
#define REG_WINDOW0 ((int)CPT_PERSIST_REG_WINDOW_BASE_LO(0))
#define REG_WINDOW_LAST ((int)CPT_PERSIST_REG_WINDOW_LIMIT_HI(CPT_PERSIST_WINDOWS - 1))

#define ID_VALUE CPT_PERSIST_ID_RESET
#define TIMEOUT_MASK CPT_PERSIST_TIMEOUT_MASK
#define PAGE_MASK ((1ULL << 44) - 1)

#define NUM_IDS 16
#define NUM_SLOTS 16
#define NUM_TRACKERS 32
#define PORT_BARRIERS 8
#define MAX_LIVE 512
#define MAX_BEATS 4
#define EPOCH_RING 256
#define MAX_QUEUE 64
#define MAX_MESSAGES 64
#define MAX_EARLY 64

/* Hold holds from the second cycle after a failing B handshake, exactly. A
   watchdog expiry counts from the write's issue, and the tracker may be taken
   a cycle or more before the AW handshake that the testbench sees, so a
   persistent write of epoch F or earlier whose AW handshake falls within this
   many cycles of a watchdog hold's first cycle may be forwarded or discarded,
   and the model takes whichever the block does. */
#define WATCHDOG_SLACK 2

/* The specification gives no latency from an event to its IRQ_STATUS bit or
   log entry, so a W1C clear up to this many cycles after the event may find
   the bit or the entry set or not, and the model takes either */
#define EVENT_SLACK 4
#define NUM_IRQ_BITS 5
#define LOG_ALTERNATIVES 8
#define IRQ_MASK CPT_PERSIST_IRQ_MASK

/* Tracker overhead k of the rate figure */
#define TRACKER_OVERHEAD 3

#define NEVER_KNOWN UINT64_MAX

enum { CONSUMER_PORT = 0, CONSUMER_DRAIN = 1 };

typedef struct {
    uint64_t seq;
    int id;
    uint64_t addr;
    int len, size, burst, lock, cache, prot, qos;
    int beats;
    int beats_in;
    uint64_t data[MAX_BEATS][2];
    uint32_t strb[MAX_BEATS];
    int persistent;
    int malformed;
    int discard;
    int undecided;
    int late_owed; /* discarded, local answer not yet seen upstream */
    uint64_t epoch; /* absolute; the stamp is its low four bits */
    int issued;
    int issue_number;
    int beats_out;
    int b_done;
    int resp;
    int expired;
    int released; /* a persistent write whose debt its expiry ended */
    uint64_t accept_cycle;
    uint64_t issue_cycle;
    uint64_t oldest_since;
    int age_eligible;
    uint64_t eligible_since;
} write_t;

typedef struct {
    int consumer;
    int kind;
    int tag;
    uint64_t epoch;
    uint64_t accept_cycle;
    int open;        /* D has not passed its epoch */
    int entry;       /* took a queue entry, held while open or owed an answer */
    int answered;    /* response seen */
    int due;         /* answer may be given */
    int deadline_set;
    int expect_error;
    uint64_t deadline;
    int order_strict; /* ORDER answer owed in the cycle after its handshake */
    uint64_t ready_lo; /* first and last cycle in which the answer can become ready */
    uint64_t ready_hi; /* NEVER_KNOWN where the specification gives no bound */
    int in_hold;       /* accepted in hold */
    uint64_t shown;    /* first cycle its answer was valid on barrier_resp, 0 not yet */
} barrier_t;

static struct {
    uint64_t cycle;

    /* registers */
    uint32_t control;
    uint32_t irq_status;
    uint32_t irq_enable;
    uint32_t timeout;
    uint32_t error_log;
    uint32_t window[4][4];
    uint32_t persist_writes, barriers, discarded, errors;
    int drain_busy, drain_done, drain_error, status_timeout;
    int drain_late_pending;       /* completed here, the block may not have yet */
    uint64_t drain_epoch;
    uint64_t drain_late_until;

    /* epochs */
    uint64_t e, d;
    uint64_t d_late; /* D if every discarded write stayed owed until its upstream B */
    int late[EPOCH_RING];
    int close_pending;
    int owed[EPOCH_RING];
    int flag[EPOCH_RING];
    int sticky[2];

    /* hold */
    int hold;
    uint64_t failed_epoch;
    int hold_pending;
    uint64_t hold_pending_epoch;
    uint64_t hold_pending_cycle;
    uint64_t hold_start;
    int hold_slack;
    int hold_pending_slack;
    int hold_seen;
    int resume;
    uint32_t command_pending;
    uint64_t command_cycle;
    write_t *watched;
    int watched_number;

    /* writes */
    write_t live[MAX_LIVE];
    int live_count;
    uint64_t next_seq;
    int issue_count;

    /* barriers */
    barrier_t queue[MAX_QUEUE];
    int queue_count;

    /* liveness */
    int issue_wait, answer_wait, aw_wait, w_wait, barrier_wait;
    int irq_reported;
    int age_slack;
    int age_strict;
    uint64_t last_aw_cycle;

    /* exact timing of D after a B that empties it */
    int b_emptied;
    uint64_t b_emptied_epoch;
    uint64_t b_emptied_cycle;
    uint64_t d_visible_cycle;
    int d_visible_exact;
    uint64_t l2_b_cycle;

    /* tracker handoff after every tracker was busy */
    int handoff;                /* 0 off, 1 waiting for the free cycle, 2 judged */
    uint64_t handoff_free_cycle;
    uint64_t handoff_seq;       /* oldest write that could take the tracker */

    /* IRQ_STATUS bits and the log against W1C clears */
    uint64_t irq_event_cycle[NUM_IRQ_BITS]; /* cycle + 1 of the last event, 0 none */
    uint64_t irq_clear_cycle[NUM_IRQ_BITS];
    uint32_t irq_either;
    uint64_t log_set_cycle;
    int log_set_failure;
    uint32_t log_alt[LOG_ALTERNATIVES];
    int log_alt_count;
    int log_event_valid;
    uint64_t log_event_cycle;
    uint32_t log_event_value;
    int log_event_failure;
    uint64_t recent_cycle[LOG_ALTERNATIVES]; /* last events, the best of each cycle */
    uint32_t recent_value[LOG_ALTERNATIVES];
    int recent_failure[LOG_ALTERNATIVES];
    int recent_count;
    int epoch_touched; /* E, D, hold or the queue may have moved since reset */
    uint64_t last_epoch_activity;
    uint64_t last_activity;
    uint64_t stat[CPTP_STAT_COUNT];

    /* downstream beats ahead of their AW */
    uint64_t early_data[MAX_EARLY][2];
    uint32_t early_strb[MAX_EARLY];
    int early_last[MAX_EARLY];
    int early_count;

    /* snapshot */
    unsigned char pending_mark[MAX_LIVE];

    /* messages */
    char messages[MAX_MESSAGES][320];
    int message_head, message_count;
    int failures;
} m;

static char message_out[320];

static int fail(const char *format, ...)
{
    va_list args;
    char text[300];
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (m.message_count < MAX_MESSAGES) {
        int slot = (m.message_head + m.message_count) % MAX_MESSAGES;
        snprintf(m.messages[slot], sizeof m.messages[slot], "cycle %llu: %s",
                 (unsigned long long)m.cycle, text);
        m.message_count++;
    }
    m.failures++;
    return 1;
}

const char *cptp_model_message(void)
{
    if (m.message_count == 0) return "";
    strcpy(message_out, m.messages[m.message_head]);
    m.message_head = (m.message_head + 1) % MAX_MESSAGES;
    m.message_count--;
    return message_out;
}

void cptp_model_reset(void)
{
    memset(&m, 0, sizeof m);
}

/* Helpers */

static int stamp(uint64_t epoch) { return (int)(epoch & 15); }

static int epoch_index(uint64_t epoch) { return (int)(epoch % EPOCH_RING); }

static uint64_t page_of(uint32_t lo, uint32_t hi) { return ((uint64_t)(hi & 0xFFF) << 32) | lo; }

int cptp_model_classify(uint64_t addr)
{
    uint64_t page = (addr >> 12) & PAGE_MASK;
    if (!(m.control & 1)) return 0;
    for (int i = 0; i < 4; i++) {
        uint64_t base = page_of(m.window[i][0], m.window[i][1]);
        uint64_t limit = page_of(m.window[i][2], m.window[i][3]);
        if ((m.window[i][1] >> 31) && base <= page && page <= limit) return 1;
    }
    return 0;
}

int cptp_model_malformed(uint64_t addr, int len, int size, int burst)
{
    if (burst == CPTP_BURST_FIXED || burst == CPTP_BURST_RSVD) return 1;
    if (len > 3 || size > 4) return 1;
    if (burst == CPTP_BURST_INCR) {
        uint64_t aligned = addr & ~((1ULL << size) - 1);
        uint64_t last = aligned + ((uint64_t)(len + 1) << size) - 1;
        return (last >> 6) != (addr >> 6);
    }
    if (len != 1 && len != 3) return 1;
    return (addr & ((1ULL << size) - 1)) != 0;
}

static int local_answer(const write_t *w) { return w->malformed || w->discard; }

/* The block lowers a discarded write's count when it takes the local answer,
   which the ports show only as the upstream B, so answer deadlines wait for
   that while the early-answer checks do not */
static void mark_discard(write_t *w)
{
    w->discard = 1;
    w->late_owed = 1;
    m.late[(int)(w->epoch % EPOCH_RING)]++;
}

/* A write whose issue or local answer is done, as the per-ID rule sees it */
static int passed(const write_t *w)
{
    if (local_answer(w)) return w->beats_in == w->beats;
    return w->issued;
}

static int id_predecessors_passed(int index)
{
    for (int i = 0; i < index; i++) {
        if (m.live[i].id == m.live[index].id && !passed(&m.live[i])) return 0;
    }
    return 1;
}

static int older_local_answer(int index)
{
    for (int i = 0; i < index; i++) {
        if (m.live[i].id == m.live[index].id && local_answer(&m.live[i])) return 1;
    }
    return 0;
}

static int oldest_of_id(int id)
{
    for (int i = 0; i < m.live_count; i++) {
        if (m.live[i].id == id) return i;
    }
    return -1;
}

static void remove_live(int index)
{
    memmove(&m.live[index], &m.live[index + 1], (size_t)(m.live_count - index - 1) * sizeof(write_t));
    m.live_count--;
}

static void remove_barrier(int index)
{
    memmove(&m.queue[index], &m.queue[index + 1],
            (size_t)(m.queue_count - index - 1) * sizeof(barrier_t));
    m.queue_count--;
}

/* A port entry is held until D has passed its epoch and its answer has moved
   into the response register. One answer can wait in that register without
   an entry, and the model does not see which, so it keeps a lower and an
   upper count of the port entries held */
static int port_entries_held(int upper)
{
    int open = 0;
    int unanswered = 0;
    for (int i = 0; i < m.queue_count; i++) {
        const barrier_t *b = &m.queue[i];
        if (upper && b->in_hold && !b->answered && b->consumer == CONSUMER_PORT) {
            /* a barrier accepted in hold whose answer still waits keeps an
               entry after RESUME */
            unanswered++;
            continue;
        }
        if (!b->entry || b->consumer != CONSUMER_PORT) continue;
        if (b->open) open++;
        else if (!b->answered) unanswered++;
    }
    if (!upper && unanswered > 0) unanswered--;
    return open + unanswered;
}

static int port_entries_open(void) { return port_entries_held(0); }

static int drain_open(void)
{
    for (int i = 0; i < m.queue_count; i++) {
        if (m.queue[i].open && m.queue[i].consumer == CONSUMER_DRAIN) return 1;
    }
    return 0;
}

/* After a hold, freed entries leave their epochs live, so outside hold the
   port also waits while E - D is 8 or more with no drain open, or 9 or more
   with a drain open */
static int epochs_full(uint64_t drained)
{
    uint64_t live = m.e - drained;
    if (m.hold) return 0;
    return live >= 9 || (live >= 8 && !drain_open());
}

static int entries_open(void)
{
    int count = 0;
    for (int i = 0; i < m.queue_count; i++) count += m.queue[i].open && m.queue[i].consumer == CONSUMER_DRAIN;
    count += port_entries_open();
    return count;
}

/* Trackers in use: lower bound counts issued writes only, upper bound also
   every local answer that could hold one, because a local answer may wait
   for its ID's order in a tracker like a forwarded write. A tracker is freed when its
   B is loaded into the upstream B register, so one answered write that is
   the oldest of its ID may already have left its tracker. */
static int trackers_lower(void)
{
    int count = 0;
    int in_register = 0;
    for (int i = 0; i < m.live_count; i++) {
        count += m.live[i].issued;
        if (m.live[i].issued && m.live[i].b_done && !in_register) {
            int first = 1;
            for (int j = 0; j < i; j++) first &= m.live[j].id != m.live[i].id;
            in_register = first;
        }
    }
    return count - in_register;
}

static int trackers_issued(void)
{
    int count = 0;
    for (int i = 0; i < m.live_count; i++) count += m.live[i].issued;
    return count;
}

static int trackers_upper(void)
{
    int count = 0;
    for (int i = 0; i < m.live_count; i++) count += m.live[i].issued || (local_answer(&m.live[i]) && m.live[i].beats_in == m.live[i].beats);
    return count;
}

/* Slots in use: a forwarded write frees its slot at its last beat out, a
   local answer at some point before its upstream B. Beats that went out
   ahead of their AW belong to writes the model cannot name yet, so each
   last beat among them frees one slot. */
static int slots_lower(void)
{
    int count = 0;
    for (int i = 0; i < m.early_count; i++) count -= m.early_last[i];
    for (int i = 0; i < m.live_count; i++) {
        const write_t *w = &m.live[i];
        if (local_answer(w)) count += w->beats_in < w->beats || !id_predecessors_passed(i);
        else count += !(w->issued && w->beats_out == w->beats);
    }
    return count;
}

static int slots_upper(void)
{
    int count = 0;
    for (int i = 0; i < m.live_count; i++) {
        const write_t *w = &m.live[i];
        count += local_answer(w) || !(w->issued && w->beats_out == w->beats);
    }
    return count;
}

static void activity(void) { m.last_activity = m.cycle; }

static void epoch_activity(void)
{
    m.epoch_touched = 1;
    m.last_epoch_activity = m.cycle;
}

static void set_irq(uint32_t bits)
{
    m.irq_status |= bits;
    m.irq_either &= ~bits;
    for (int i = 0; i < NUM_IRQ_BITS; i++) {
        if (bits & (1u << i)) m.irq_event_cycle[i] = m.cycle + 1;
    }
}

/* A watchdog expiry can come up to WATCHDOG_SLACK cycles earlier in the
   block than here, so a clear just before it leaves the bit open */
static void set_irq_early(uint32_t bits)
{
    set_irq(bits);
    for (int i = 0; i < NUM_IRQ_BITS; i++) {
        uint64_t clear = m.irq_clear_cycle[i];
        if ((bits & (1u << i)) && clear != 0 && m.cycle + 1 - clear <= WATCHDOG_SLACK) {
            m.irq_either |= 1u << i;
        }
    }
}

static void clear_irq(uint32_t bits)
{
    for (int i = 0; i < NUM_IRQ_BITS; i++) {
        uint32_t bit = 1u << i;
        uint64_t event = m.irq_event_cycle[i];
        int recent = event != 0 && m.cycle + 1 - event <= EVENT_SLACK;
        if (!(bits & bit)) continue;
        m.irq_clear_cycle[i] = m.cycle + 1;
        if (event == m.cycle + 1) continue;
        if ((m.irq_status | m.irq_either) & bit) {
            m.irq_status &= ~bit;
            if (recent) m.irq_either |= bit;
            else m.irq_either &= ~bit;
        }
    }
}

static void add_log_alternative(uint32_t value)
{
    for (int i = 0; i < m.log_alt_count; i++) {
        if (m.log_alt[i] == value) return;
    }
    if (m.log_alt_count < LOG_ALTERNATIVES) m.log_alt[m.log_alt_count++] = value;
}

/* A failure (SLVERR, DECERR, TIMEOUT) wins the log over an unexpected B in
   the same cycle, and an event in a clearing cycle is logged */
static void log_event(int id, int epoch_stamp, int cause)
{
    uint32_t value = (1u << 31) | ((uint32_t)cause << 8) | ((uint32_t)epoch_stamp << 4) | (uint32_t)id;
    int failure = cause != CPTP_CAUSE_UNEXPECTED_B;
    if (!m.log_event_valid || m.log_event_cycle != m.cycle || (failure && !m.log_event_failure)) {
        int last = m.recent_count - 1;
        m.log_event_valid = 1;
        m.log_event_cycle = m.cycle;
        m.log_event_value = value;
        m.log_event_failure = failure;
        if (m.recent_count == 0 || m.recent_cycle[last] != m.cycle) {
            if (m.recent_count == LOG_ALTERNATIVES) {
                memmove(&m.recent_cycle[0], &m.recent_cycle[1], (LOG_ALTERNATIVES - 1) * sizeof m.recent_cycle[0]);
                memmove(&m.recent_value[0], &m.recent_value[1], (LOG_ALTERNATIVES - 1) * sizeof m.recent_value[0]);
                memmove(&m.recent_failure[0], &m.recent_failure[1], (LOG_ALTERNATIVES - 1) * sizeof m.recent_failure[0]);
                m.recent_count--;
            }
            last = m.recent_count++;
        }
        m.recent_cycle[last] = m.cycle;
        m.recent_value[last] = value;
        m.recent_failure[last] = failure;
    }
    if (!(m.error_log >> 31)) {
        m.error_log = value;
        m.log_set_cycle = m.cycle;
        m.log_set_failure = failure;
    } else if (failure && !m.log_set_failure && m.log_set_cycle == m.cycle) {
        m.error_log = value;
        m.log_set_failure = 1;
    } else if (cause == CPTP_CAUSE_TIMEOUT && !m.log_set_failure &&
               m.cycle - m.log_set_cycle <= WATCHDOG_SLACK) {
        add_log_alternative(value);
    }
}

/* The block may take an event into the log some cycles after its handshake,
   so any event of the last EVENT_SLACK cycles may land after the clear */
static void clear_log(void)
{
    m.error_log = 0;
    m.log_alt_count = 0;
    if (m.log_event_valid && m.log_event_cycle == m.cycle) {
        m.error_log = m.log_event_value;
        m.log_set_cycle = m.cycle;
        m.log_set_failure = m.log_event_failure;
        /* A failure in the clearing cycle is logged. An unexpected B in it
           wins only over the clear, so an event just before it may still
           land first. */
        if (m.log_event_failure) return;
    }
    for (int i = 0; i < m.recent_count; i++) {
        if (m.recent_cycle[i] < m.cycle && m.cycle - m.recent_cycle[i] <= EVENT_SLACK) {
            add_log_alternative(m.recent_value[i]);
        }
    }
}

/* Per-cycle entry */

void cptp_model_begin_cycle(uint64_t cycle)
{
    m.cycle = cycle;
    m.failures = 0;
}

/* Upstream B */

int cptp_model_l2_b(int id, int resp)
{
    int index = oldest_of_id(id);
    write_t *w;
    int expect;
    activity();
    m.l2_b_cycle = m.cycle;
    if (index < 0) return fail("upstream B for ID %d with no write of that ID owed", id);
    w = &m.live[index];
    if (w->beats_in < w->beats) {
        return fail("upstream B for ID %d (write %llu) before its last W beat was accepted", id,
                    (unsigned long long)w->seq);
    }
    if (w->undecided && !w->issued) {
        /* taken as discarded in hold */
        w->undecided = 0;
        w->discard = 1;
        m.discarded++;
        m.owed[epoch_index(w->epoch)]--;
        m.flag[epoch_index(w->epoch)] = 1;
        m.stat[CPTP_STAT_DISCARDED]++;
    }
    if (local_answer(w)) {
        expect = CPTP_RESP_SLVERR;
    } else if (!w->b_done) {
        fail("upstream B for ID %d: the write owed first in the ID's order (%llu, addr %#llx, %s) %s",
             id, (unsigned long long)w->seq, (unsigned long long)w->addr,
             w->persistent ? "persistent" : "not persistent",
             w->issued ? "has no downstream B yet" : "was never issued (a local answer is not allowed for it)");
        remove_live(index);
        return 1;
    } else {
        expect = w->resp;
    }
    if (resp != expect) {
        fail("upstream B for ID %d (write %llu, addr %#llx, %s%s): BRESP %d, expected %d", id,
             (unsigned long long)w->seq, (unsigned long long)w->addr,
             w->malformed ? "malformed" : (w->discard ? "discarded in hold" : "forwarded"),
             w->persistent ? ", persistent" : "", resp, expect);
    }
    if (w->late_owed) m.late[epoch_index(w->epoch)]--;
    remove_live(index);
    return m.failures;
}

/* Barrier responses */

static void drain_complete(int error)
{
    if (m.drain_busy) m.drain_late_until = m.cycle + 4;
    m.drain_busy = 0;
    m.drain_done = 1;
    m.drain_error = error;
    set_irq(CPTP_IRQ_DRAIN_DONE);
    m.stat[CPTP_STAT_DRAINS]++;
}

/* An answer that waits for the port goes before any answer that became
   ready later. Only waiting answers whose last possible ready cycle is before
   the leaving answer's first are judged, so an answer whose readiness the
   specification does not fix is never taken as the waiting one. */
static void check_answer_order(const barrier_t *leaving)
{
    for (int i = 0; i < m.queue_count; i++) {
        const barrier_t *waiting = &m.queue[i];
        if (waiting == leaving || waiting->consumer != CONSUMER_PORT || waiting->answered) continue;
        if (waiting->ready_hi != NEVER_KNOWN && waiting->ready_hi < leaving->ready_lo) {
            m.stat[CPTP_STAT_ANSWER_ORDER_CHECKS]++;
            fail("barrier answer order: tag %d (ready in cycle %llu) left while tag %d, ready by cycle %llu, still waited for the port",
                 leaving->tag, (unsigned long long)leaving->ready_lo, waiting->tag,
                 (unsigned long long)waiting->ready_hi);
        } else if (leaving->ready_hi != NEVER_KNOWN && waiting->ready_lo > leaving->ready_hi &&
                   waiting->ready_hi <= m.cycle) {
            m.stat[CPTP_STAT_ANSWER_ORDER_CHECKS]++;
        }
    }
}

void cptp_model_barrier_resp_shown(int tag)
{
    for (int i = 0; i < m.queue_count; i++) {
        barrier_t *b = &m.queue[i];
        if (b->consumer == CONSUMER_PORT && !b->answered && b->tag == tag) {
            if (b->shown == 0) b->shown = m.cycle;
            return;
        }
    }
    fail("barrier_resp_valid with tag %d, and no barrier with that tag owes an answer", tag);
}

int cptp_model_barrier_resp(int tag, int error)
{
    int found = -1;
    barrier_t *b;
    activity();
    for (int i = 0; i < m.queue_count; i++) {
        if (m.queue[i].consumer == CONSUMER_PORT && !m.queue[i].answered && m.queue[i].tag == tag) {
            found = i;
            break;
        }
    }
    if (found < 0) return fail("barrier response with tag %d, and no barrier with that tag owes one", tag);
    b = &m.queue[found];
    if (m.cycle < b->ready_lo) {
        fail("barrier tag %d answered in cycle %llu, before cycle %llu in which the specification makes its answer ready",
             tag, (unsigned long long)m.cycle, (unsigned long long)b->ready_lo);
    }
    check_answer_order(b);
    if (b->kind == CPTP_BARRIER_ORDER) {
        if (error) fail("ORDER barrier tag %d answered ERROR", tag);
    } else if (!b->due) {
        fail("DURABLE barrier tag %d (epoch %d) answered while persistent writes of its epoch or earlier are owed (D %d, E %d)",
             tag, stamp(b->epoch), stamp(m.d), stamp(m.e));
    } else {
        m.stat[CPTP_STAT_DURABLE_ANSWERS]++;
        if (b->expect_error) m.stat[CPTP_STAT_DURABLE_ERRORS]++;
        if (error != b->expect_error) {
            fail("DURABLE barrier tag %d (epoch %d) answered %s, expected %s", tag, stamp(b->epoch),
                 error ? "ERROR" : "OK", b->expect_error ? "ERROR" : "OK");
        }
    }
    b->answered = 1;
    if (!b->open) remove_barrier(found);
    return m.failures;
}

/* Downstream AW, W and B */

static void check_beat(write_t *w, uint64_t data_lo, uint64_t data_hi, int strb, int last);

int cptp_model_mem_aw(int id, uint64_t addr, int len, int size, int burst, int lock, int cache,
                      int prot, int qos)
{
    int index = -1;
    write_t *w;
    activity();
    for (int i = 0; i < m.live_count; i++) {
        if (m.live[i].id == id && !m.live[i].issued && !local_answer(&m.live[i])) {
            index = i;
            break;
        }
    }
    if (index < 0) {
        return fail("downstream AW ID %d addr %#llx: no accepted write of that ID is owed downstream",
                    id, (unsigned long long)addr);
    }
    w = &m.live[index];
    if (m.handoff == 2 && w->seq > m.handoff_seq) {
        const write_t *o = NULL;
        for (int i = 0; i < m.live_count; i++) {
            if (m.live[i].seq == m.handoff_seq) o = &m.live[i];
        }
        fail("issue order: write ID %d addr %#llx took the tracker freed in cycle %llu while the older write ID %d addr %#llx could be issued in that cycle",
             id, (unsigned long long)addr, (unsigned long long)m.handoff_free_cycle, o ? o->id : -1,
             o ? (unsigned long long)o->addr : 0ULL);
    }
    m.handoff = 0;
    if (m.age_slack > 0) {
        m.stat[CPTP_STAT_AGE_CHECKS]++;
        for (int i = 0; i < index; i++) {
            const write_t *o = &m.live[i];
            uint64_t since = o->eligible_since + (uint64_t)m.age_slack;
            if (o->age_eligible && m.cycle >= since && (m.age_strict || m.last_aw_cycle >= since)) {
                fail("issue order: write ID %d addr %#llx (accepted in cycle %llu) issued while the older write ID %d addr %#llx (accepted in cycle %llu) may be issued since cycle %llu",
                     id, (unsigned long long)addr, (unsigned long long)w->accept_cycle, o->id,
                     (unsigned long long)o->addr, (unsigned long long)o->accept_cycle,
                     (unsigned long long)o->eligible_since);
                break;
            }
        }
    }
    if (w->addr != addr || w->len != len || w->size != size || w->burst != burst || w->lock != lock ||
        w->cache != cache || w->prot != prot || w->qos != qos) {
        fail("downstream AW ID %d: addr %#llx len %d size %d burst %d lock %d cache %d prot %d qos %d, expected the next write of the ID: addr %#llx len %d size %d burst %d lock %d cache %d prot %d qos %d",
             id, (unsigned long long)addr, len, size, burst, lock, cache, prot, qos,
             (unsigned long long)w->addr, w->len, w->size, w->burst, w->lock, w->cache, w->prot, w->qos);
    }
    if (w->beats_in < w->beats) {
        fail("downstream AW ID %d addr %#llx issued with %d of its %d W beats accepted", id,
             (unsigned long long)addr, w->beats_in, w->beats);
    }
    for (int i = 0; i < index; i++) {
        if (m.live[i].id == id && !passed(&m.live[i])) {
            fail("downstream AW ID %d addr %#llx issued before the older write %llu of its ID was answered",
                 id, (unsigned long long)addr, (unsigned long long)m.live[i].seq);
        }
    }
    if (w->persistent) {
        for (int i = 0; i < m.live_count; i++) {
            write_t *o = &m.live[i];
            if (o->persistent && !o->discard && !o->b_done && !o->released && o->epoch < w->epoch) {
                fail("persist order: write ID %d addr %#llx of epoch %d issued while persistent write ID %d addr %#llx of epoch %d has no B",
                     id, (unsigned long long)addr, stamp(w->epoch), o->id,
                     (unsigned long long)o->addr, stamp(o->epoch));
                break;
            }
        }
    }
    if (trackers_lower() >= NUM_TRACKERS) {
        fail("downstream AW issued with all %d trackers holding writes", NUM_TRACKERS);
    }
    m.last_aw_cycle = m.cycle;
    if (w->undecided) w->undecided = 0;
    w->issued = 1;
    w->issue_number = m.issue_count++;
    w->issue_cycle = m.cycle;
    m.stat[CPTP_STAT_FORWARDED]++;
    while (m.early_count > 0 && w->beats_out < w->beats) {
        check_beat(w, m.early_data[0][0], m.early_data[0][1], (int)m.early_strb[0], m.early_last[0]);
        memmove(&m.early_data[0], &m.early_data[1], (size_t)(m.early_count - 1) * sizeof m.early_data[0]);
        memmove(&m.early_strb[0], &m.early_strb[1], (size_t)(m.early_count - 1) * sizeof m.early_strb[0]);
        memmove(&m.early_last[0], &m.early_last[1], (size_t)(m.early_count - 1) * sizeof m.early_last[0]);
        m.early_count--;
    }
    return m.failures;
}

static void check_beat(write_t *w, uint64_t data_lo, uint64_t data_hi, int strb, int last)
{
    int beat = w->beats_out;
    if (data_lo != w->data[beat][0] || data_hi != w->data[beat][1] || (uint32_t)strb != w->strb[beat]) {
        fail("downstream W beat %d of ID %d addr %#llx: data %016llx%016llx strb %04x, expected %016llx%016llx strb %04x",
             beat, w->id, (unsigned long long)w->addr, (unsigned long long)data_hi,
             (unsigned long long)data_lo, strb, (unsigned long long)w->data[beat][1],
             (unsigned long long)w->data[beat][0], w->strb[beat]);
    }
    if (last != (beat == w->beats - 1)) {
        fail("downstream W beat %d of %d of ID %d addr %#llx: WLAST %d", beat, w->beats, w->id,
             (unsigned long long)w->addr, last);
    }
    w->beats_out++;
}

int cptp_model_mem_w(uint64_t data_lo, uint64_t data_hi, int strb, int last)
{
    write_t *w = NULL;
    activity();
    for (int i = 0; i < m.live_count; i++) {
        write_t *o = &m.live[i];
        if (o->issued && o->beats_out < o->beats) {
            if (w == NULL || o->issue_number < w->issue_number) w = o;
        }
    }
    if (w != NULL) {
        check_beat(w, data_lo, data_hi, strb, last);
    } else if (m.early_count < MAX_EARLY) {
        /* ahead of its AW, checked when the AW comes */
        m.early_data[m.early_count][0] = data_lo;
        m.early_data[m.early_count][1] = data_hi;
        m.early_strb[m.early_count] = (uint32_t)strb & 0xFFFF;
        m.early_last[m.early_count] = last;
        m.early_count++;
    } else {
        fail("downstream W: %d beats ahead of any AW", MAX_EARLY);
    }
    return m.failures;
}

static void log_failure(const write_t *w, int cause) { log_event(w->id, stamp(w->epoch), cause); }

/* Hold is applied at the end of the given cycle and holds from the next */
static void enter_hold(uint64_t epoch, uint64_t cycle, int slack)
{
    if (!m.hold_pending || slack > m.hold_pending_slack) m.hold_pending_slack = slack;
    if (m.hold_pending) {
        if (epoch < m.hold_pending_epoch) m.hold_pending_epoch = epoch;
    } else {
        m.hold_pending = 1;
        m.hold_pending_epoch = epoch;
        m.hold_pending_cycle = cycle;
    }
}

static void expire(write_t *timed);

/* Tracker handoff. When every tracker holds a forwarded write and none has
   its B, a downstream B in cycle n of the oldest write of its ID is loaded
   into the free upstream B register in n+1, so exactly one tracker is free
   from n+2. The write that takes it must be the oldest that may be issued in
   n+2 (issue rule 4). Anything that could make the free cycle or the
   candidates uncertain (a local answer, a B waiting to go upstream, hold)
   leaves the case unjudged. */
static void arm_handoff(const write_t *w)
{
    if (m.age_slack == 0 || m.handoff != 0 || m.hold || m.hold_pending) return;
    if (trackers_issued() != NUM_TRACKERS || trackers_upper() != trackers_issued()) return;
    if (oldest_of_id(w->id) != (int)(w - m.live)) return;
    for (int i = 0; i < m.live_count; i++) {
        if (&m.live[i] != w && m.live[i].b_done) return;
        if (m.live[i].undecided) return;
    }
    m.handoff = 1;
    m.handoff_free_cycle = m.cycle + 2;
}

int cptp_model_mem_b(int id, int resp)
{
    write_t *w = NULL;
    int expiring;
    activity();
    for (int i = 0; i < m.live_count; i++) {
        write_t *o = &m.live[i];
        if (o->id == id && o->issued && !o->b_done) {
            if (w == NULL || o->issue_number < w->issue_number) w = o;
        }
    }
    if (w == NULL) {
        /* dropped: counted, flagged and logged, nothing else moves */
        m.errors++;
        m.stat[CPTP_STAT_UNEXPECTED_BS]++;
        set_irq(CPTP_IRQ_UNEXPECTED_B);
        log_event(id, 0, CPTP_CAUSE_UNEXPECTED_B);
        return m.failures;
    }
    if (w->beats_out < w->beats) {
        fail("downstream B for ID %d before its last W beat (testbench memory fault)", id);
    }
    expiring = m.timeout != 0 && !w->expired && w->issue_number == m.watched_number &&
               m.cycle >= w->oldest_since + m.timeout;
    w->b_done = 1;
    w->resp = resp;
    if (resp >= CPTP_RESP_SLVERR) {
        m.errors++;
        m.stat[CPTP_STAT_ERROR_BS]++;
    }
    if (w->persistent) epoch_activity();

    /* A B in its own write's expiry cycle: the watchdog still expires, and a
       failing B sets its flag too and takes the log */
    if (expiring) {
        if (w->persistent && resp >= CPTP_RESP_SLVERR) {
            set_irq(CPTP_IRQ_WRITE_ERROR);
            log_failure(w, resp);
        }
        expire(w);
        return m.failures;
    }
    arm_handoff(w);
    if (w->persistent && !w->released) {
        m.owed[epoch_index(w->epoch)]--;
        if (m.owed[epoch_index(w->epoch)] == 0 && w->epoch == m.d && m.d < m.e) {
            m.b_emptied = 1;
            m.b_emptied_epoch = w->epoch;
            m.b_emptied_cycle = m.cycle;
        }
        if (resp >= CPTP_RESP_SLVERR) {
            m.flag[epoch_index(w->epoch)] = 1;
            set_irq(CPTP_IRQ_WRITE_ERROR);
            log_failure(w, resp);
            enter_hold(w->epoch, m.cycle + 1, 0);
        }
    }
    return m.failures;
}

/* Upstream AW and W */

int cptp_model_l2_aw(int id, uint64_t addr, int len, int size, int burst, int lock, int cache,
                     int prot, int qos)
{
    write_t *w;
    activity();
    if (m.live_count >= MAX_LIVE) return fail("model write table overflow");
    if (slots_lower() >= NUM_SLOTS) {
        fail("upstream AW ID %d addr %#llx accepted with all %d slots taken", id,
             (unsigned long long)addr, NUM_SLOTS);
    }
    w = &m.live[m.live_count++];
    memset(w, 0, sizeof *w);
    w->seq = m.next_seq++;
    w->id = id;
    w->addr = addr;
    w->len = len;
    w->size = size;
    w->burst = burst;
    w->lock = lock;
    w->cache = cache;
    w->prot = prot;
    w->qos = qos;
    w->beats = len + 1;
    w->malformed = cptp_model_malformed(addr, len, size, burst);
    w->persistent = !w->malformed && cptp_model_classify(addr);
    w->epoch = m.e;
    w->accept_cycle = m.cycle;
    m.stat[CPTP_STAT_WRITES]++;
    if (w->malformed) {
        m.discarded++;
        set_irq(CPTP_IRQ_MALFORMED);
        m.stat[CPTP_STAT_MALFORMED]++;
    }
    if (w->persistent) {
        epoch_activity();
        m.persist_writes++;
        m.stat[CPTP_STAT_PERSISTENT]++;
        if (m.hold && m.cycle < m.hold_start + m.hold_slack && w->epoch <= m.failed_epoch) {
            w->undecided = 1;
            m.owed[epoch_index(w->epoch)]++;
        } else if (m.hold) {
            mark_discard(w);
            m.discarded++;
            m.flag[epoch_index(w->epoch)] = 1;
            m.stat[CPTP_STAT_DISCARDED]++;
        } else {
            m.owed[epoch_index(w->epoch)]++;
        }
    }
    return m.failures;
}

int cptp_model_l2_w(uint64_t data_lo, uint64_t data_hi, int strb, int last)
{
    write_t *w = NULL;
    activity();
    for (int i = 0; i < m.live_count; i++) {
        if (m.live[i].beats_in < m.live[i].beats) {
            w = &m.live[i];
            break;
        }
    }
    if (w == NULL) return fail("upstream W beat accepted with no accepted write owing beats");
    if (w->beats_in < MAX_BEATS) {
        w->data[w->beats_in][0] = data_lo;
        w->data[w->beats_in][1] = data_hi;
        w->strb[w->beats_in] = (uint32_t)strb & 0xFFFF;
    }
    (void)last;
    w->beats_in++;
    return m.failures;
}

/* Barriers */

static barrier_t *new_barrier(int consumer, int kind, int tag)
{
    barrier_t *b;
    if (m.queue_count >= MAX_QUEUE) {
        fail("model barrier table overflow");
        return NULL;
    }
    b = &m.queue[m.queue_count++];
    memset(b, 0, sizeof *b);
    b->consumer = consumer;
    b->kind = kind;
    b->tag = tag;
    b->epoch = m.e;
    b->accept_cycle = m.cycle;
    return b;
}

int cptp_model_barrier(int kind, int tag)
{
    barrier_t *b;
    activity();
    epoch_activity();
    for (int i = 0; i < m.queue_count; i++) {
        if (m.queue[i].consumer == CONSUMER_PORT && !m.queue[i].answered && m.queue[i].tag == tag) {
            fail("testbench reused barrier tag %d while it is owed an answer", tag);
        }
    }
    if (!m.hold && port_entries_open() >= PORT_BARRIERS) {
        fail("barrier tag %d accepted with %d port entries open", tag, port_entries_open());
    } else if (epochs_full(m.d)) {
        fail("barrier tag %d accepted outside hold with E - D = %d (E %d, D %d, drain %s)", tag,
             (int)(m.e - m.d), stamp(m.e), stamp(m.d), drain_open() ? "open" : "not open");
    }
    m.barriers++;
    m.stat[CPTP_STAT_BARRIERS]++;
    b = new_barrier(CONSUMER_PORT, kind, tag);
    if (b == NULL) return m.failures;
    b->order_strict = kind == CPTP_BARRIER_ORDER;

    /* ORDER answers, and every answer in hold, are ready in the next cycle.
       A DURABLE answer outside hold gets its cycle when D passes its epoch. */
    b->ready_lo = m.cycle + 1;
    b->ready_hi = kind == CPTP_BARRIER_ORDER ? m.cycle + 1 : NEVER_KNOWN;
    if (m.hold) {
        b->in_hold = 1;
        b->due = 1;
        b->expect_error = kind == CPTP_BARRIER_DURABLE;
        b->deadline_set = 1;
        b->deadline = m.cycle + 3;
        b->order_strict = 1;
        b->ready_hi = m.cycle + 1;
        /* The model starts a watchdog hold a cycle early and the expiry
           itself may be earlier in the block, so a DURABLE barrier in the
           first cycles of such a hold may be an open entry there instead,
           answered at hold entry */
        if (kind == CPTP_BARRIER_DURABLE && m.hold_slack > 0 && m.cycle <= m.hold_start + 1) {
            b->ready_hi = m.cycle + 3;
        }
    } else {
        b->open = 1;
        b->entry = 1;
        m.close_pending = 1;
    }
    return m.failures;
}

/* APB */

static uint32_t byte_mask(int strb)
{
    uint32_t mask = 0;
    for (int i = 0; i < 4; i++) {
        if (strb & (1 << i)) mask |= 0xFFu << (8 * i);
    }
    return mask;
}

static int window_register(int addr) { return addr >= REG_WINDOW0 && addr <= REG_WINDOW_LAST && (addr & 3) == 0; }

static int mapped(int addr)
{
    return (addr >= 0 && addr <= REG_ERRORS && (addr & 3) == 0) || window_register(addr);
}

static uint32_t status_value(void)
{
    return (uint32_t)m.hold | (uint32_t)m.drain_busy << 1 | (uint32_t)m.drain_done << 2 |
           (uint32_t)m.drain_error << 3 | (uint32_t)m.status_timeout << 4 |
           (uint32_t)stamp(m.e) << 8 | (uint32_t)stamp(m.d) << 12 |
           (uint32_t)entries_open() << 16;
}

uint32_t cptp_model_register(int addr)
{
    switch (addr) {
    case REG_ID: return ID_VALUE;
    case REG_CONTROL: return m.control;
    case REG_STATUS: return status_value();
    case REG_COMMAND: return 0;
    case REG_IRQ_STATUS: return m.irq_status;
    case REG_IRQ_ENABLE: return m.irq_enable;
    case REG_TIMEOUT: return m.timeout;
    case REG_ERROR_LOG: return m.error_log;
    case REG_PERSIST_WRITES: return m.persist_writes;
    case REG_BARRIERS: return m.barriers;
    case REG_DISCARDED: return m.discarded;
    case REG_ERRORS: return m.errors;
    default:
        if (window_register(addr)) return m.window[(addr - REG_WINDOW0) >> 4][(addr >> 2) & 3];
        return 0;
    }
}

/* 1 refused, 0 taken, -1 either: a drain the model has seen complete may
   still be outstanding in the block for a few cycles */
static int write_refused(int addr, uint32_t wdata, int strb)
{
    if (addr == REG_COMMAND) {
        if (!(wdata & byte_mask(strb) & 2)) return 0;
        if (m.drain_busy) return 1;
        if (m.drain_late_pending || m.cycle <= m.drain_late_until) return -1;
        return 0;
    }
    return !mapped(addr) || addr == REG_ID || addr == REG_STATUS ||
           (addr >= REG_PERSIST_WRITES && addr <= REG_ERRORS);
}

static write_t *timed_write(void);

/* Quiet: no handshake for a while, and no watchdog expiry due soon, because
   the block may count a write's age from its tracker, a few cycles before
   the AW handshake that the model sees */
int cptp_model_quiet(void)
{
    write_t *timed = timed_write();
    if (m.timeout != 0 && timed != NULL && timed->oldest_since + m.timeout <= m.cycle + 8) return 0;
    return m.cycle - m.last_activity >= CPTP_QUIET_CYCLES;
}

/* Checks a completed APB transfer against the registers as they stood at
   the start of the cycle. Registers that move with traffic are compared only
   once the block has been quiet for a while. */
int cptp_model_apb_check(int write, int addr, uint32_t wdata, int strb, uint32_t rdata, int slverr)
{
    int expect_slverr;
    if (write) {
        expect_slverr = write_refused(addr, wdata, strb);
        if (expect_slverr >= 0 && slverr != expect_slverr) {
            fail("APB write of %#x to %#x: PSLVERR %d, expected %d", wdata, addr, slverr, expect_slverr);
        }
        return m.failures;
    }
    expect_slverr = !mapped(addr) || addr == REG_COMMAND;
    if (slverr != expect_slverr) {
        fail("APB read of %#x: PSLVERR %d, expected %d", addr, slverr, expect_slverr);
    }
    if (expect_slverr) {
        if (addr == REG_COMMAND && rdata != 0) fail("APB read of COMMAND gave %#x, expected 0", rdata);
        return m.failures;
    }
    {
        uint32_t expect = cptp_model_register(addr);
        uint32_t mask = 0xFFFFFFFFu;
        int dynamic = addr == REG_STATUS || addr == REG_IRQ_STATUS || addr == REG_ERROR_LOG ||
                      (addr >= REG_PERSIST_WRITES && addr <= REG_ERRORS);
        if (dynamic && !cptp_model_quiet()) mask = 0;

        /* HOLD, E, D and OPEN_BARRIERS settle apart from the other traffic, so
           they are compared once those alone have been still, from reset on */
        if (addr == REG_STATUS && mask == 0 &&
            (!m.epoch_touched || m.cycle - m.last_epoch_activity >= CPTP_QUIET_CYCLES)) {
            mask = 0x000FFF01u;
        }
        if (addr == REG_IRQ_STATUS && mask != 0) {
            mask &= ~m.irq_either;
            m.irq_status = (m.irq_status & ~m.irq_either) | (rdata & m.irq_either);
            m.irq_either = 0;
        }
        if (addr == REG_ERROR_LOG && mask != 0 && m.log_alt_count != 0) {
            for (int i = 0; i < m.log_alt_count; i++) {
                if (rdata != m.error_log && rdata == m.log_alt[i]) expect = m.error_log = m.log_alt[i];
            }
            m.log_alt_count = 0;
        }
        if ((rdata & mask) != (expect & mask)) {
            fail("APB read of %#x: %#010x, expected %#010x", addr, rdata, expect);
        }
    }
    return m.failures;
}

/* Applies a completed APB write, after every other handshake of its cycle */
int cptp_model_apb_write(int addr, uint32_t wdata, int strb, int slverr)
{
    uint32_t mask = byte_mask(strb);
    activity();
    if (slverr) return 0;
    switch (addr) {
    case REG_CONTROL: m.control = (m.control & ~mask) | (wdata & mask & 1); break;
    case REG_IRQ_ENABLE: m.irq_enable = (m.irq_enable & ~mask) | (wdata & mask & IRQ_MASK); break;
    case REG_IRQ_STATUS: clear_irq(wdata & mask & IRQ_MASK); break;
    case REG_TIMEOUT: m.timeout = (m.timeout & ~mask) | (wdata & mask & TIMEOUT_MASK); break;
    case REG_ERROR_LOG:
        if (wdata & mask & (1u << 31)) clear_log();
        break;
    case REG_COMMAND: {
        /* taken in the next cycle; DRAIN_BUSY shows from this one */
        uint32_t command = wdata & mask & 3;
        m.command_pending = command;
        m.command_cycle = m.cycle + 1;
        if (command & 2) m.drain_busy = 1;
        break;
    }
    default:
        if (window_register(addr)) {
            int field = (addr >> 2) & 3;
            uint32_t keep = (field == 0 || field == 2) ? 0xFFFFFFFFu : (field == 1 ? 0x80000FFFu : 0xFFFu);
            uint32_t *reg = &m.window[(addr - REG_WINDOW0) >> 4][field];
            *reg = (*reg & ~mask) | (wdata & mask & keep);
        }
        break;
    }
    return 0;
}

/* End of cycle: epoch closure, hold, D, due answers, watchdog, liveness */

static void apply_hold(void)
{
    uint64_t failed = m.hold_pending_epoch;
    m.hold_pending = 0;
    epoch_activity();
    if (m.hold && failed >= m.failed_epoch) return;
    if (!m.hold) {
        m.stat[CPTP_STAT_HOLDS]++;
        m.hold_start = m.cycle + 1;
        m.hold_slack = m.hold_pending_slack;
        m.hold_seen = 1;
    }
    m.hold = 1;
    m.failed_epoch = failed;
    for (int i = 0; i < m.live_count; i++) {
        write_t *w = &m.live[i];
        if (w->persistent && !w->discard && !w->issued && w->epoch <= failed &&
            w->accept_cycle + m.hold_slack > m.hold_start) {
            w->undecided = 1;
        }
        if (w->persistent && !w->discard && !w->issued && w->epoch > failed) {
            w->undecided = 0;
            mark_discard(w);
            m.discarded++;
            m.owed[epoch_index(w->epoch)]--;
            m.flag[epoch_index(w->epoch)] = 1;
            m.stat[CPTP_STAT_DISCARDED]++;
        }
    }
    for (int i = 0; i < m.queue_count; i++) {
        barrier_t *b = &m.queue[i];
        if (!b->open || b->epoch < failed) continue;
        b->open = 0;
        if (b->consumer == CONSUMER_DRAIN) {
            drain_complete(1);
            remove_barrier(i--);
        } else if (b->kind == CPTP_BARRIER_DURABLE) {
            b->due = 1;
            b->expect_error = 1;
            b->deadline_set = 1;
            b->deadline = m.cycle + 3;
            /* Ready in the cycle after hold is in effect. After a failing B
               in n that is n+3, and this runs at the end of n+1. A watchdog
               hold starts here at the end of the model's expiry cycle, which
               is no earlier than the block's, so only a last cycle is known. */
            if (m.hold_slack == 0) {
                b->ready_lo = m.cycle + 2;
                b->ready_hi = m.cycle + 2;
            } else {
                b->ready_hi = m.cycle + 3;
            }
        } else if (b->answered) {
            remove_barrier(i--);
        }
    }
}

/* A failing B moves D and enters hold on the same edge, so a hold still to
   begin keeps D short of the failed epoch and its entries get hold answers */
static void advance_drained(void)
{
    int first = 1;
    while (m.d < m.e && m.owed[epoch_index(m.d)] == 0 &&
           !(m.hold_pending && m.d >= m.hold_pending_epoch)) {
        uint64_t passed_epoch = m.d;
        int steps = (int)(m.e - m.d);

        /* A B in n that empties closed epoch D moves D by n+2, and a
           DURABLE answer waiting on it is ready in n+3. The specification
           gives no exact cycle for a pass by the count-zero rule, so those
           answers get only their first possible cycle. */
        int exact = first && m.b_emptied && m.b_emptied_cycle == m.cycle &&
                    m.b_emptied_epoch == passed_epoch;
        first = 0;
        m.d_visible_exact = exact;
        m.d_visible_cycle = m.cycle + 2;
        m.sticky[CONSUMER_PORT] |= m.flag[epoch_index(passed_epoch)];
        m.sticky[CONSUMER_DRAIN] |= m.flag[epoch_index(passed_epoch)];
        for (int i = 0; i < m.queue_count; i++) {
            barrier_t *b = &m.queue[i];
            if (!b->open || b->epoch != passed_epoch) continue;
            b->open = 0;
            if (b->consumer == CONSUMER_DRAIN) {
                drain_complete(m.sticky[CONSUMER_DRAIN]);
                m.sticky[CONSUMER_DRAIN] = 0;
                m.drain_late_pending = 1;
                m.drain_epoch = b->epoch;
                remove_barrier(i--);
            } else if (b->kind == CPTP_BARRIER_DURABLE) {
                b->due = 1;
                b->expect_error = m.sticky[CONSUMER_PORT];
                m.sticky[CONSUMER_PORT] = 0;
                if (exact && b->accept_cycle < m.cycle) {
                    b->ready_lo = m.cycle + 3;
                    b->ready_hi = m.cycle + 3;
                }
                (void)steps;
            } else if (b->answered) {
                remove_barrier(i--);
            }
        }
        m.flag[epoch_index(passed_epoch)] = 0;
        m.d++;
        epoch_activity();
    }
    m.b_emptied = 0;

    /* deadlines run from the late pointer */
    while (m.d_late < m.d && m.owed[epoch_index(m.d_late)] == 0 && m.late[epoch_index(m.d_late)] == 0) {
        int steps = (int)(m.e - m.d_late);
        if (m.drain_late_pending && m.drain_epoch == m.d_late) {
            m.drain_late_pending = 0;
            m.drain_late_until = m.cycle + 4 + 2 * (uint64_t)steps;
        }
        for (int i = 0; i < m.queue_count; i++) {
            barrier_t *b = &m.queue[i];
            if (b->due && !b->deadline_set && b->epoch == m.d_late) {
                b->deadline_set = 1;
                b->deadline = m.cycle + 3 + 2 * (uint64_t)steps + 8;
            }
        }
        m.d_late++;
    }
}

/* The watchdog times the oldest outstanding write that has not expired; its
   count starts when it becomes that write */
static write_t *timed_write(void)
{
    write_t *timed = NULL;
    for (int i = 0; i < m.live_count; i++) {
        write_t *w = &m.live[i];
        if (w->issued && !w->b_done && !w->expired &&
            (timed == NULL || w->issue_number < timed->issue_number)) {
            timed = w;
        }
    }
    return timed;
}

static void watchdog(void)
{
    write_t *timed = timed_write();
    if (timed == NULL) {
        m.watched_number = -1;
        return;
    }
    /* The count is zero in the cycle after the write becomes the timed one.
       At its issue the tracker was taken at least a cycle before the AW
       handshake seen here, so the count is taken as zero in that cycle; at
       the B of the write timed before it, in the next. */
    if (timed->issue_number != m.watched_number) {
        m.watched_number = timed->issue_number;
        timed->oldest_since = timed->issue_cycle == m.cycle ? m.cycle : m.cycle + 1;
    }
    if (m.timeout == 0 || m.cycle < timed->oldest_since + m.timeout) return;
    expire(timed);
}

static void expire(write_t *timed)
{
    timed->expired = 1;
    m.status_timeout = 1;
    set_irq_early(CPTP_IRQ_TIMEOUT);
    m.stat[CPTP_STAT_EXPIRIES]++;
    activity();
    if (timed->persistent) {
        timed->released = 1;
        m.owed[epoch_index(timed->epoch)]--;
        m.flag[epoch_index(timed->epoch)] = 1;
        log_failure(timed, CPTP_CAUSE_TIMEOUT);
        enter_hold(timed->epoch, m.cycle, WATCHDOG_SLACK);
    }

    /* the next write is timed from this expiry, with its count zero in the
       next cycle */
    timed = timed_write();
    if (timed != NULL) {
        m.watched_number = timed->issue_number;
        timed->oldest_since = m.cycle + 1;
    } else {
        m.watched_number = -1;
    }
}

/* At the end of the cycle before the tracker is free, the writes that may
   be issued in the free cycle are known: every beat in by now, every earlier
   write of the ID issued, and a persistent write's epoch equal to D there.
   D is taken as there when a B moved it exactly in time, or when it has not
   moved for CPTP_ISSUE_BOUND cycles, because the specification fixes no
   cycle for a move by the count-zero rule. */
static void judge_handoff(void)
{
    uint64_t free_cycle = m.handoff_free_cycle;
    int d_there = (m.d_visible_exact && m.d_visible_cycle <= free_cycle) ||
                  m.d_visible_cycle + CPTP_ISSUE_BOUND <= free_cycle;
    m.handoff = 0;
    if (m.hold || m.hold_pending || trackers_upper() != trackers_issued()) return;
    for (int i = 0; i < m.live_count; i++) {
        const write_t *w = &m.live[i];
        if (w->issued || local_answer(w) || w->beats_in < w->beats || !id_predecessors_passed(i)) continue;
        if (w->undecided || older_local_answer(i)) return;
        if (w->persistent && w->epoch != m.d) continue;
        if (w->persistent && !d_there) return;
        m.handoff = 2;
        m.handoff_seq = w->seq;
        m.stat[CPTP_STAT_HANDOFF_CHECKS]++;
        return;
    }
}

/* Port entries taken in hold, as barrier_ready sees them in this cycle. A
   DURABLE accepted outside hold, and a barrier accepted in hold whose answer
   did not go straight into the response register, hold an entry until their
   answer is first valid on barrier_resp. An ORDER accepted outside hold has
   its wait ended at hold entry at the latest, so its entry is free by the
   second cycle of hold. */
static int hold_entries_taken(void)
{
    int count = 0;
    for (int i = 0; i < m.queue_count; i++) {
        const barrier_t *b = &m.queue[i];
        if (b->consumer != CONSUMER_PORT || b->answered || b->shown != 0 ||
            b->accept_cycle == m.cycle) {
            continue;
        }
        if (b->in_hold || (b->entry && b->kind == CPTP_BARRIER_DURABLE)) count++;
    }
    return count;
}

static int irq_settled(void)
{
    return (m.irq_either & m.irq_enable) == 0 || (m.irq_status & m.irq_enable & ~m.irq_either) != 0;
}

int cptp_model_end_cycle(int l2_awvalid, int l2_awready, int l2_wvalid, int l2_wready,
                         int barrier_valid, int barrier_ready, int mem_awvalid, int mem_wvalid,
                         int resp_valid, int l2_bvalid, int irq)
{
    int eligible = 0;
    const write_t *eligible_write = NULL;
    int answerable = 0;
    const write_t *answerable_write = NULL;
    int owing_beats = 0;

    /* barrier_ready in hold: high while one of the eight port entries is
       free. An ORDER entry whose answer left before hold ended its wait is
       free from the second cycle of hold. A hold entered by the watchdog may
       start a cycle later in the block than here, so its first three cycles
       are left out. */
    if (m.hold && m.cycle >= m.hold_start + (m.hold_slack > 0 ? 3 : 1)) {
        int taken = hold_entries_taken();
        m.stat[CPTP_STAT_HOLD_READY_CHECKS]++;
        if (barrier_ready != (taken < PORT_BARRIERS)) {
            fail("barrier_ready %d in hold with %d port entries taken by answers not yet in the response register, expected %d",
                 barrier_ready, taken, taken < PORT_BARRIERS);
        }
    }

    /* commands, taken after the port barrier of this cycle */
    if (m.command_pending && m.cycle >= m.command_cycle) {
        uint32_t command = m.command_pending;
        epoch_activity();
        m.command_pending = 0;
        if (command & 1) {
            m.resume = 1;
        }
        if (command & 2) {
            m.barriers++;
            m.stat[CPTP_STAT_BARRIERS]++;
            m.drain_done = 0;
            if ((m.hold && !(command & 1)) || (!(m.hold && !(command & 1)) && m.e - m.d > 8)) {
                drain_complete(1);
            } else {
                barrier_t *b = new_barrier(CONSUMER_DRAIN, CPTP_BARRIER_DURABLE, -1);
                if (b != NULL) {
                    b->open = 1;
                    b->entry = 1;
                    m.close_pending = 1;
                }
            }
        }
    }

    /* epoch closure, resume, hold */
    if (m.close_pending) {
        m.e++;
        m.close_pending = 0;
    }
    if (m.resume) {
        m.resume = 0;
        m.hold = 0;
        m.status_timeout = 0;
    }
    watchdog();
    if (m.hold_pending && m.cycle >= m.hold_pending_cycle) apply_hold();
    advance_drained();
    if (m.handoff == 1 && m.cycle + 1 == m.handoff_free_cycle) {
        /* the upstream B register must be free to take the B */
        if (l2_bvalid) m.handoff = 0;
        else judge_handoff();
    }
    if (m.e - m.d >= 12) fail("more than ten epochs live (D %d, E %d)", stamp(m.d), stamp(m.e));

    /* barrier answers owed */
    for (int i = 0; i < m.queue_count; i++) {
        barrier_t *b = &m.queue[i];
        if (b->answered || b->consumer != CONSUMER_PORT) continue;
        if (b->order_strict && m.cycle >= b->accept_cycle + 1 && !resp_valid) {
            fail("%s barrier tag %d accepted in cycle %llu has no answer while the response port is free",
                 b->kind == CPTP_BARRIER_ORDER ? "ORDER" : "DURABLE", b->tag,
                 (unsigned long long)b->accept_cycle);
            b->answered = 1;
            if (!b->open) remove_barrier(i--);
            continue;
        }
        if (b->deadline_set && resp_valid) b->deadline++;
        if (b->deadline_set && m.cycle > b->deadline) {
            fail("DURABLE barrier tag %d (epoch %d) not answered within its bound after D passed its epoch",
                 b->tag, stamp(b->epoch));
            b->answered = 1;
            if (!b->open) remove_barrier(i--);
        }
    }

    /* liveness of issue, upstream B, AWREADY, WREADY, barrier_ready */
    for (int i = 0; i < m.live_count; i++) {
        write_t *w = &m.live[i];
        int predecessors = id_predecessors_passed(i);
        int age_eligible = !w->issued && !local_answer(w) && !w->undecided && w->beats_in == w->beats &&
                           predecessors && (!w->persistent || w->epoch == m.d) && !older_local_answer(i);
        if (age_eligible && !w->age_eligible) w->eligible_since = m.cycle;
        w->age_eligible = age_eligible;
        if (w->beats_in < w->beats) owing_beats = 1;
        if (!w->issued && !local_answer(w) && w->beats_in == w->beats && predecessors &&
            (!w->persistent || w->epoch == m.d)) {
            if (!eligible) eligible_write = w;
            eligible = 1;
        }
        if (oldest_of_id(w->id) == i && w->beats_in == w->beats &&
            ((local_answer(w) && trackers_upper() < NUM_TRACKERS) || w->b_done)) {
            if (!answerable) answerable_write = w;
            answerable = 1;
        }
    }
    if (eligible && trackers_upper() < NUM_TRACKERS && !mem_awvalid && !mem_wvalid) {
        if (++m.issue_wait > CPTP_ISSUE_BOUND) {
            fail("write ID %d addr %#llx (%s, epoch %d, accepted in cycle %llu) may be issued but has waited %d cycles with the downstream idle and trackers free (D %d, E %d)",
                 eligible_write->id, (unsigned long long)eligible_write->addr,
                 eligible_write->persistent ? "persistent" : "not persistent", stamp(eligible_write->epoch),
                 (unsigned long long)eligible_write->accept_cycle, m.issue_wait, stamp(m.d), stamp(m.e));
            m.issue_wait = 0;
        }
    } else {
        m.issue_wait = 0;
    }
    if (answerable && !l2_bvalid) {
        if (++m.answer_wait > CPTP_ANSWER_BOUND) {
            fail("write ID %d addr %#llx (%s, accepted in cycle %llu) is owed its upstream B, and none has come for %d cycles (%d writes outstanding downstream)",
                 answerable_write->id, (unsigned long long)answerable_write->addr,
                 answerable_write->malformed ? "malformed" : (answerable_write->discard ? "discarded in hold" : "forwarded, downstream B seen"),
                 (unsigned long long)answerable_write->accept_cycle, m.answer_wait, trackers_issued());
            m.answer_wait = 0;
        }
    } else {
        m.answer_wait = 0;
    }
    if (l2_awvalid && !l2_awready && slots_upper() <= NUM_SLOTS - 2) {
        if (++m.aw_wait > CPTP_READY_BOUND) {
            fail("l2_awready low for %d cycles with %d slots in use", m.aw_wait, slots_upper());
            m.aw_wait = 0;
        }
    } else {
        m.aw_wait = 0;
    }
    if (l2_wvalid && !l2_wready && owing_beats) {
        if (++m.w_wait > CPTP_READY_BOUND) {
            fail("l2_wready low for %d cycles while an accepted write owes beats", m.w_wait);
            m.w_wait = 0;
        }
    } else {
        m.w_wait = 0;
    }
    if (barrier_valid && !barrier_ready && !m.hold &&
        port_entries_held(1) < PORT_BARRIERS && !epochs_full(m.d_late)) {
        if (++m.barrier_wait > CPTP_READY_BOUND) {
            fail("barrier_ready low for %d cycles with %d port entries open", m.barrier_wait,
                 port_entries_held(1));
            m.barrier_wait = 0;
        }
    } else {
        m.barrier_wait = 0;
    }

    /* reported once until it agrees again */
    if (cptp_model_quiet() && irq_settled() && irq != ((m.irq_status & m.irq_enable) != 0)) {
        if (!m.irq_reported) {
            fail("irq %d, expected %d (IRQ_STATUS %#x, IRQ_ENABLE %#x)", irq,
                 (m.irq_status & m.irq_enable) != 0, m.irq_status, m.irq_enable);
        }
        m.irq_reported = 1;
    } else {
        m.irq_reported = 0;
    }
    return m.failures;
}

/* Power-fail snapshot */

void cptp_model_snapshot_begin(void) { memset(m.pending_mark, 0, sizeof m.pending_mark); }

void cptp_model_snapshot_pending(int issue_number)
{
    for (int i = 0; i < m.live_count; i++) {
        if (m.live[i].issued && m.live[i].issue_number == issue_number) m.pending_mark[i] = 1;
    }
}

int cptp_model_snapshot_check(void)
{
    uint64_t newest = 0;
    int any = 0;
    m.failures = 0;
    m.stat[CPTP_STAT_SNAPSHOTS]++;

    /* newest epoch with a durable persistent write still tracked */
    for (int i = 0; i < m.live_count; i++) {
        write_t *w = &m.live[i];
        int durable = w->issued && !m.pending_mark[i];
        if (durable != (w->issued && w->b_done)) {
            fail("snapshot: write ID %d addr %#llx is %s in memory but %s in the model", w->id,
                 (unsigned long long)w->addr, durable ? "durable" : "pending",
                 w->b_done ? "answered" : "unanswered");
        }
        if (w->persistent && durable && (!any || w->epoch > newest)) {
            newest = w->epoch;
            any = 1;
        }
    }
    if (!any) return m.failures;
    for (int i = 0; i < m.live_count; i++) {
        write_t *w = &m.live[i];
        int durable = w->issued && !m.pending_mark[i];
        if (w->persistent && !w->discard && !w->released && w->epoch < newest && !durable) {
            fail("snapshot: a persistent write of epoch %d is durable while write ID %d addr %#llx of earlier epoch %d is not",
                 stamp(newest), w->id, (unsigned long long)w->addr, stamp(w->epoch));
            break;
        }
    }
    return m.failures;
}

/* Queries */

int cptp_model_live_writes(void) { return m.live_count; }

int cptp_model_open_barriers(void)
{
    int count = m.drain_busy;
    for (int i = 0; i < m.queue_count; i++) {
        count += m.queue[i].consumer == CONSUMER_PORT && !m.queue[i].answered;
    }
    return count;
}

int cptp_model_b_unexpected_safe(int id)
{
    for (int i = 0; i < m.live_count; i++) {
        const write_t *w = &m.live[i];
        if (w->id != id) continue;
        if (w->issued && !w->b_done) return 0;
        if (!w->issued && !local_answer(w)) return 0;
    }
    return 1;
}

uint64_t cptp_model_expiry_due(void)
{
    write_t *timed = timed_write();
    if (m.timeout == 0 || timed == NULL || timed->issue_number != m.watched_number) return 0;
    return timed->oldest_since + m.timeout;
}

void cptp_model_age_check(int slack, int strict)
{
    m.age_slack = slack;
    m.age_strict = strict;
}

int cptp_model_trackers(void) { return NUM_TRACKERS; }

double cptp_model_line_rate(int latency)
{
    double rate = (double)(MAX_BEATS * NUM_TRACKERS) / (double)(latency + TRACKER_OVERHEAD);
    return rate > 1.0 ? 1.0 : rate;
}

int cptp_model_hold(void) { return m.hold; }
int cptp_model_epoch(void) { return stamp(m.e); }
int cptp_model_drained(void) { return stamp(m.d); }

uint64_t cptp_model_stat(int which)
{
    if (which < 0 || which >= CPTP_STAT_COUNT) return 0;
    return m.stat[which];
}

#define NAMED(name) {#name, (int)CPT_PERSIST_REG_##name}
#define WINDOW_NAMED(i)                                                      \
    {"WINDOW" #i "_BASE_LO", (int)CPT_PERSIST_REG_WINDOW_BASE_LO(i)},        \
    {"WINDOW" #i "_BASE_HI", (int)CPT_PERSIST_REG_WINDOW_BASE_HI(i)},        \
    {"WINDOW" #i "_LIMIT_LO", (int)CPT_PERSIST_REG_WINDOW_LIMIT_LO(i)},      \
    {"WINDOW" #i "_LIMIT_HI", (int)CPT_PERSIST_REG_WINDOW_LIMIT_HI(i)}

static const struct {
    const char *name;
    int offset;
} register_names[] = {
    NAMED(ID), NAMED(CONTROL), NAMED(STATUS), NAMED(COMMAND), NAMED(IRQ_STATUS),
    NAMED(IRQ_ENABLE), NAMED(TIMEOUT), NAMED(ERROR_LOG), NAMED(PERSIST_WRITES), NAMED(BARRIERS),
    NAMED(DISCARDED), NAMED(ERRORS), WINDOW_NAMED(0), WINDOW_NAMED(1), WINDOW_NAMED(2),
    WINDOW_NAMED(3),
};

int cptp_model_reg_offset(const char *name)
{
    for (size_t i = 0; i < sizeof register_names / sizeof register_names[0]; i++) {
        if (strcmp(name, register_names[i].name) == 0) return register_names[i].offset;
    }
    fail("no register named %s in the header", name);
    return 0xFFF;
}
