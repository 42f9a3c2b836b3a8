/* Self-test of the persist reference model on hand-worked cases */

#include <stdio.h>
#include <string.h>

#include "cpt_persist_model.h"

static int errors;
static unsigned long long now;

static const char *wanted;

/* Counts the queued failures, or only those naming the wanted text */
static int drain_messages(int show)
{
    int count = 0;
    const char *text;
    while (*(text = cptp_model_message()) != '\0') {
        if (show) printf("  model: %s\n", text);
        if (wanted == NULL || strstr(text, wanted) != NULL) count++;
    }
    return count;
}

/* One cycle with only the given handshakes; levels idle */
static void step(void)
{
    cptp_model_end_cycle(0, 1, 0, 1, 0, 1, 0, 0, 0, 0, 0);
    cptp_model_begin_cycle(++now);
}

static void expect_failures(const char *name, int expected)
{
    int seen = drain_messages(expected == 0);
    wanted = NULL;
    if ((expected == 0) != (seen == 0)) {
        printf("FAIL %s: %d model failures, expected %s\n", name, seen, expected ? "some" : "none");
        errors++;
    }
}

static void start(void)
{
    cptp_model_reset();
    now = 0;
    cptp_model_begin_cycle(0);
}

static void apb(int addr, unsigned value)
{
    cptp_model_apb_check(1, addr, value, 0xF, 0, 0);
    cptp_model_apb_write(addr, value, 0xF, 0);
    step();
}

/* Window 0 over pages 0x100 to 0x1FF, ordering on */
static void persistent_setup(void)
{
    apb(0x040, 0x100);
    apb(0x044, 0x80000000u);
    apb(0x048, 0x1FF);
    apb(0x04C, 0);
    apb(0x004, 1);
}

static void write_line(int id, unsigned long long addr)
{
    cptp_model_l2_aw(id, addr, 3, 4, 1, 0, 0, 0, 0);
    step();
    for (int beat = 0; beat < 4; beat++) {
        cptp_model_l2_w(addr + beat, ~(addr + beat), 0xFFFF, beat == 3);
        step();
    }
}

static void issue_line(int id, unsigned long long addr)
{
    cptp_model_mem_aw(id, addr, 3, 4, 1, 0, 0, 0, 0);
    step();
    for (int beat = 0; beat < 4; beat++) {
        cptp_model_mem_w(addr + beat, ~(addr + beat), 0xFFFF, beat == 3);
        step();
    }
}

static void test_malformed(void)
{
    struct {
        unsigned long long addr;
        int len, size, burst, expect;
    } cases[] = {
        {0x1000, 3, 4, 1, 0}, {0x1010, 3, 4, 1, 1}, {0x1030, 0, 4, 1, 0}, {0x103F, 0, 0, 1, 0},
        {0x103F, 1, 0, 1, 1}, {0x1000, 4, 4, 1, 1}, {0x1000, 0, 5, 1, 1}, {0x1000, 0, 0, 0, 1},
        {0x1000, 0, 0, 3, 1}, {0x1010, 3, 4, 2, 0}, {0x1010, 2, 4, 2, 1}, {0x1008, 1, 4, 2, 1},
        {0x1001, 1, 0, 2, 0}, {0x1003, 1, 1, 2, 1}, {0x1031, 3, 3, 1, 1}, {0x1031, 1, 3, 1, 0},
    };
    for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        int seen = cptp_model_malformed(cases[i].addr, cases[i].len, cases[i].size, cases[i].burst);
        if (seen != cases[i].expect) {
            printf("FAIL malformed addr %#llx len %d size %d burst %d: %d\n", cases[i].addr,
                   cases[i].len, cases[i].size, cases[i].burst, seen);
            errors++;
        }
    }
}

/* Persistent A (epoch 0), ORDER, persistent B (epoch 1): B may not issue
   before A's B */
static void test_persist_order(int violate)
{
    start();
    persistent_setup();
    write_line(1, 0x100000);
    cptp_model_barrier(0, 5);
    step();
    cptp_model_barrier_resp(5, 0);
    write_line(2, 0x100040);
    step();
    expect_failures("order setup", 0);
    issue_line(1, 0x100000);
    if (violate) {
        issue_line(2, 0x100040);
        expect_failures("persist order violated", 1);
        return;
    }
    cptp_model_mem_b(1, 0);
    step();
    step();
    issue_line(2, 0x100040);
    cptp_model_mem_b(2, 0);
    step();
    cptp_model_l2_b(1, 0);
    step();
    cptp_model_l2_b(2, 0);
    step();
    expect_failures("persist order kept", 0);
}

/* PR-2: DURABLE B1 closes epoch 0, X joins epoch 1, DURABLE B2 closes it,
   B1 answers OK, X fails: B2 must answer ERROR */
static void test_durable_status(void)
{
    start();
    persistent_setup();
    write_line(0, 0x100000);
    cptp_model_barrier(1, 1);
    step();
    write_line(3, 0x100080);
    cptp_model_barrier(1, 2);
    step();
    cptp_model_barrier_resp(2, 0);
    expect_failures("durable answered early", 1);
    issue_line(0, 0x100000);
    cptp_model_mem_b(0, 0);
    step();
    step();
    step();
    cptp_model_barrier_resp(1, 0);
    step();
    issue_line(3, 0x100080);
    cptp_model_mem_b(3, 2);
    step();
    cptp_model_l2_b(0, 0);
    step();
    cptp_model_l2_b(3, 2);
    step();
    expect_failures("durable setup", 0);
    /* hold began at epoch 1; B2's entry was answered ERROR at hold entry */
    cptp_model_barrier_resp(2, 0);
    expect_failures("durable OK after failure", 1);
    if (!cptp_model_hold()) {
        printf("FAIL hold not entered on a persistent SLVERR\n");
        errors++;
    }
}

/* Same-ID upstream B order and content */
static void test_b_order(void)
{
    start();
    write_line(4, 0x2000);
    write_line(4, 0x2040);
    issue_line(4, 0x2000);
    issue_line(4, 0x2040);
    cptp_model_mem_b(4, 0);
    step();
    cptp_model_mem_b(4, 3);
    step();
    cptp_model_l2_b(4, 3);
    expect_failures("B response swapped", 1);
    cptp_model_l2_b(4, 3);
    step();
    expect_failures("second B", 0);

    start();
    write_line(6, 0x3000);
    cptp_model_mem_aw(6, 0x3000, 3, 4, 1, 0, 0, 0, 0);
    step();
    cptp_model_mem_w(1, 2, 0xFFFF, 0);
    expect_failures("data changed", 1);
}

/* Hold: a persistent write of a later epoch held in a slot is answered
   locally and must not be forwarded */
static void test_hold_discard(void)
{
    start();
    persistent_setup();
    write_line(1, 0x100000);
    cptp_model_barrier(0, 1);
    step();
    cptp_model_barrier_resp(1, 0);
    write_line(2, 0x100040);
    write_line(7, 0x5000);
    issue_line(1, 0x100000);
    issue_line(7, 0x5000);
    cptp_model_mem_b(1, 2);
    step();
    step();
    cptp_model_mem_aw(2, 0x100040, 3, 4, 1, 0, 0, 0, 0);
    expect_failures("discarded write forwarded", 1);

    start();
    persistent_setup();
    write_line(1, 0x100000);
    cptp_model_barrier(0, 1);
    step();
    cptp_model_barrier_resp(1, 0);
    write_line(2, 0x100040);
    issue_line(1, 0x100000);
    cptp_model_mem_b(1, 2);
    step();
    step();
    cptp_model_l2_b(2, 2);
    step();
    cptp_model_l2_b(1, 2);
    step();
    expect_failures("discarded write answered SLVERR", 0);
    if (cptp_model_register(0x028) != 1 || cptp_model_register(0x02C) != 1 ||
        (cptp_model_register(0x01C) & 0x800003FFu) != (0x80000000u | 2 << 8 | 0 << 4 | 1)) {
        printf("FAIL hold counters: DISCARDED %u ERRORS %u ERROR_LOG %#x\n", cptp_model_register(0x028),
               cptp_model_register(0x02C), cptp_model_register(0x01C));
        errors++;
    }
}

/* Snapshot: epoch 1 durable while epoch 0 is not */
static void test_snapshot(void)
{
    start();
    persistent_setup();
    write_line(1, 0x100000);
    cptp_model_barrier(0, 1);
    step();
    cptp_model_barrier_resp(1, 0);
    write_line(2, 0x100040);
    issue_line(1, 0x100000);
    cptp_model_snapshot_begin();
    cptp_model_snapshot_pending(0);
    cptp_model_snapshot_check();
    expect_failures("snapshot consistent", 0);
    cptp_model_mem_b(1, 0);
    step();
    cptp_model_snapshot_begin();
    cptp_model_snapshot_pending(0);
    cptp_model_snapshot_check();
    expect_failures("snapshot disagrees with B", 1);
}

/* Liveness checks: an ORDER answer late with the port free, an eligible
   write left waiting, AWREADY low with free slots */
static void test_liveness(void)
{
    start();
    cptp_model_barrier(0, 3);
    step();
    step();
    wanted = "has no answer while the response port is free";
    expect_failures("ORDER answer late", 1);

    start();
    write_line(2, 0x4000);
    for (int i = 0; i < CPTP_ISSUE_BOUND + 2; i++) step();
    wanted = "may be issued but has waited";
    expect_failures("eligible write never issued", 1);

    start();
    for (int i = 0; i < CPTP_READY_BOUND + 2; i++) {
        cptp_model_end_cycle(1, 0, 0, 1, 0, 1, 0, 0, 0, 0, 0);
        cptp_model_begin_cycle(++now);
    }
    wanted = "l2_awready low";
    expect_failures("AWREADY low with free slots", 1);

    /* A ninth port barrier outside hold, with persistent writes owed */
    start();
    persistent_setup();
    for (int i = 0; i < 9; i++) {
        write_line(1, 0x100000 + 64 * (unsigned long long)i);
        cptp_model_barrier(1, i);
        step();
    }
    wanted = "port entries open";
    expect_failures("ninth port barrier", 1);
}

/* One cycle with an answer on barrier_resp */
static void step_answering(void)
{
    cptp_model_end_cycle(0, 1, 0, 1, 0, 1, 0, 0, 1, 0, 0);
    cptp_model_begin_cycle(++now);
}

/* Four DURABLE entries answered at hold entry are ready in n+3 after the
   failing B in n. A DURABLE accepted in hold in n+4 is ready in n+5 and must
   not leave before the fourth hold-entry answer. */
static void test_answer_order(int violate)
{
    start();
    persistent_setup();
    write_line(1, 0x100000);
    for (int tag = 0; tag < 4; tag++) {
        cptp_model_barrier(1, tag);
        step();
    }
    issue_line(1, 0x100000);
    cptp_model_mem_b(1, 2);
    step();
    step();
    step_answering();
    cptp_model_barrier_resp(0, 1);
    step_answering();
    cptp_model_barrier_resp(1, 1);
    cptp_model_barrier(1, 4);
    step_answering();
    cptp_model_barrier_resp(2, 1);
    step_answering();
    cptp_model_barrier_resp(violate ? 4 : 3, 1);
    step_answering();
    cptp_model_barrier_resp(violate ? 3 : 4, 1);
    step();
    wanted = "barrier answer order";
    expect_failures(violate ? "later answer passes a waiting one" : "answers in ready order", violate);
    if (cptp_model_stat(CPTP_STAT_ANSWER_ORDER_CHECKS) == 0) {
        printf("FAIL answer order: the case was not judged\n");
        errors++;
    }

    /* the same answer one cycle early, before the specification's n+3 */
    start();
    persistent_setup();
    write_line(1, 0x100000);
    cptp_model_barrier(1, 0);
    step();
    issue_line(1, 0x100000);
    cptp_model_mem_b(1, 0);
    step();
    step();
    cptp_model_barrier_resp(0, 0);
    wanted = "before cycle";
    expect_failures("DURABLE answer in n+2", 1);
}

/* In hold, the first hold barrier's answer sits in the response register
   and eight more wait behind it, taking every port entry, so barrier_ready
   must be low */
static void test_hold_ready(void)
{
    start();
    persistent_setup();
    write_line(1, 0x100000);
    issue_line(1, 0x100000);
    cptp_model_mem_b(1, 2);
    step();
    step();
    step();
    for (int tag = 0; tag < 9; tag++) {
        if (tag > 0) cptp_model_barrier_resp_shown(0);
        cptp_model_barrier(0, tag);
        step_answering();
    }
    expect_failures("nine hold barriers with the port held", 0);
    cptp_model_barrier_resp_shown(0);
    cptp_model_end_cycle(0, 1, 0, 1, 0, 1, 0, 0, 1, 0, 0);
    cptp_model_begin_cycle(++now);
    wanted = "barrier_ready 1 in hold";
    expect_failures("barrier_ready high with eight hold answers waiting", 1);
}

static void expect_register(const char *name, int addr, unsigned expected)
{
    if (cptp_model_register(addr) != expected) {
        printf("FAIL %s: register %#x is %#x, expected %#x\n", name, addr, cptp_model_register(addr),
               expected);
        errors++;
    }
}

/* Unexpected downstream B: dropped, counted whatever its BRESP, flagged and
   logged into an empty log only; a failure in the same cycle wins the log */
static void test_unexpected_b(void)
{
    start();
    cptp_model_mem_b(5, 1);
    step();
    expect_failures("unexpected B taken", 0);
    expect_register("first unexpected B ERRORS", 0x02C, 1);
    expect_register("first unexpected B IRQ_STATUS", 0x010, 0x10);
    expect_register("first unexpected B ERROR_LOG", 0x01C, 0x80000405u);

    cptp_model_mem_b(6, 0);
    step();
    expect_register("second unexpected B ERRORS", 0x02C, 2);
    expect_register("second unexpected B keeps the log", 0x01C, 0x80000405u);

    /* a clear and an event in one cycle: the event wins */
    cptp_model_mem_b(7, 3);
    cptp_model_apb_write(0x01C, 0x80000000u, 0xF, 0);
    cptp_model_apb_write(0x010, 0x10, 0xF, 0);
    step();
    expect_register("unexpected B in the clearing cycle", 0x01C, 0x80000407u);
    expect_register("IRQ bit set in the clearing cycle", 0x010, 0x10);

    /* a B of an ID with a write outstanding is that write's, the next is not */
    write_line(3, 0x2000);
    issue_line(3, 0x2000);
    cptp_model_mem_b(3, 0);
    step();
    cptp_model_mem_b(3, 0);
    step();
    cptp_model_l2_b(3, 0);
    step();
    expect_failures("B of the outstanding write, then an unexpected one", 0);
    expect_register("one unexpected B of an answered ID", 0x02C, 4);
    cptp_model_l2_b(3, 0);
    wanted = "no write of that ID owed";
    expect_failures("unexpected B passed upstream", 1);

    /* an unexpected B in the cycle of a watchdog expiry: the log takes the
       expiry */
    start();
    persistent_setup();
    apb(0x018, 10);
    write_line(2, 0x100000);
    issue_line(2, 0x100000);
    while (cptp_model_expiry_due() == 0 || now < cptp_model_expiry_due()) step();
    cptp_model_mem_b(9, 0);
    step();
    expect_register("unexpected B with an expiry in one cycle", 0x01C, 0x80000102u);
    expect_register("both IRQ bits", 0x010, 0x12);
}

int main(void)
{
    test_unexpected_b();
    test_liveness();
    test_malformed();
    test_persist_order(0);
    test_persist_order(1);
    test_durable_status();
    test_b_order();
    test_hold_discard();
    test_snapshot();
    test_answer_order(0);
    test_answer_order(1);
    test_hold_ready();
    if (errors) {
        printf("model self-test: %d failures\n", errors);
        return 1;
    }
    printf("model self-test passed\n");
    return 0;
}
