/* Runs every generated case in the simulator and compares it with the model */

#include "xcheck.h"

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP  (3ULL << 11)
#define MSTATUS_MPRV (1ULL << 17)
#define MSTATUS_SUM  (1ULL << 18)
#define MSTATUS_MXR  (1ULL << 19)
#define MSTATUS_GVA  (1ULL << 38)
#define MSTATUS_MPV  (1ULL << 39)

#define ACCESS_LOAD  0
#define ACCESS_STORE 1
#define ACCESS_FETCH 2

#define RESULT_OK               0
#define RESULT_PAGE_FAULT       1
#define RESULT_GUEST_PAGE_FAULT 2
#define RESULT_ACCESS_FAULT     3

#define GPA_PAGE_MASK ((1ULL << 38) - 1)

#define csr_read(csr) ({ uint64_t value_; __asm__ volatile ("csrr %0, " #csr : "=r"(value_)); value_; })
#define csr_write(csr, value) __asm__ volatile ("csrw " #csr ", %0" :: "r"((uint64_t)(value)))
#define csr_set(csr, value) __asm__ volatile ("csrs " #csr ", %0" :: "r"((uint64_t)(value)))
#define csr_clear(csr, value) __asm__ volatile ("csrc " #csr ", %0" :: "r"((uint64_t)(value)))

struct trap_record {
    uint64_t taken, cause, tval, tval2, tinst, status, epc, a0;
};

extern volatile struct trap_record xcheck_trap;
extern volatile uint64_t tohost, fromhost;

uint64_t xcheck_access(int kind, uint64_t va, uint64_t value, uint64_t status);

/* HTIF console and exit */

static volatile uint64_t htif_call[8] __attribute__((aligned(64)));
static char line[160];
static int line_length;

static void flush(void)
{
    if (line_length == 0)
        return;
    htif_call[0] = 64;
    htif_call[1] = 1;
    htif_call[2] = (uint64_t)line;
    htif_call[3] = (uint64_t)line_length;
    __asm__ volatile ("fence" ::: "memory");
    tohost = (uint64_t)htif_call;
    while (fromhost == 0)
        ;
    fromhost = 0;
    line_length = 0;
}

static void put_char(char c)
{
    line[line_length++] = c;
    if (c == '\n' || line_length == sizeof line)
        flush();
}

static void put_string(const char *s)
{
    while (*s)
        put_char(*s++);
}

static void put_hex(uint64_t value)
{
    int shift;
    int started = 0;

    put_string("0x");
    for (shift = 60; shift >= 0; shift -= 4) {
        int digit = (int)((value >> shift) & 0xf);

        if (digit || started || shift == 0) {
            put_char("0123456789abcdef"[digit]);
            started = 1;
        }
    }
}

static void put_decimal(int value)
{
    char digits[12];
    int count = 0;

    do {
        digits[count++] = (char)('0' + value % 10);
        value /= 10;
    } while (value);
    while (count)
        put_char(digits[--count]);
}

void xcheck_exit(int code)
{
    flush();
    tohost = ((uint64_t)code << 1) | 1;
    for (;;)
        ;
}

void xcheck_unexpected_trap(void)
{
    put_string("FAIL unexpected trap, mcause ");
    put_hex(xcheck_trap.cause);
    put_string(" mepc ");
    put_hex(xcheck_trap.epc);
    put_string(" mtval ");
    put_hex(xcheck_trap.tval);
    put_char('\n');
    xcheck_exit(3);
}

/* Case checks */

static int mismatches;

static void compare(const char *field, uint64_t got, uint64_t want)
{
    if (got == want)
        return;
    if (mismatches == 0)
        put_string("FAIL");
    put_char(' ');
    put_string(field);
    put_char('=');
    put_hex(got);
    put_string(" expected ");
    put_hex(want);
    mismatches++;
}

static uint64_t fault_cause(const struct xcheck_case *c)
{
    static const uint64_t page[3] = { 13, 15, 12 };
    static const uint64_t guest[3] = { 21, 23, 20 };
    static const uint64_t access[3] = { 5, 7, 1 };

    if (c->result == RESULT_PAGE_FAULT)
        return page[c->access];
    if (c->result == RESULT_GUEST_PAGE_FAULT)
        return guest[c->access];
    return access[c->access];
}

static uint64_t ecall_cause(const struct xcheck_case *c)
{
    if (c->priv == 0)
        return 8;
    return c->virt ? 10 : 9;
}

static void prepare(const struct xcheck_case *c)
{
    csr_write(satp, c->satp);
    csr_write(vsatp, c->vsatp);
    csr_write(hgatp, c->hgatp);
    __asm__ volatile ("sfence.vma\n\thfence.vvma\n\thfence.gvma" ::: "memory");

    csr_clear(mstatus, MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR | MSTATUS_MPV);
    csr_clear(vsstatus, MSTATUS_SUM | MSTATUS_MXR);
    if (c->mxr)
        csr_set(mstatus, MSTATUS_MXR);
    if (c->vmxr)
        csr_set(vsstatus, MSTATUS_MXR);

    /* The SUM bit of the other mode's status register is set opposite to the
       case's, to show that it is ignored */
    if (c->virt) {
        csr_set(vsstatus, c->sum ? MSTATUS_SUM : 0);
        csr_set(mstatus, c->sum ? 0 : MSTATUS_SUM);
    } else {
        csr_set(mstatus, c->sum ? MSTATUS_SUM : 0);
        csr_set(vsstatus, c->sum ? 0 : MSTATUS_SUM);
    }
}

static int run_case(int index, const struct xcheck_case *c)
{
    uint64_t status = ((uint64_t)c->priv << MSTATUS_MPP_SHIFT) | (c->virt ? MSTATUS_MPV : 0);
    uint64_t store_value = c->access == ACCESS_STORE ? c->data : 0;
    uint64_t loaded;

    if (c->access != ACCESS_FETCH)
        status |= MSTATUS_MPRV;

    prepare(c);
    xcheck_trap.taken = 0;
    loaded = xcheck_access(c->access, c->va, store_value, status);

    mismatches = 0;
    if (c->result == RESULT_OK && c->access == ACCESS_FETCH) {
        compare("trap", xcheck_trap.taken, 1);
        compare("mcause", xcheck_trap.cause, ecall_cause(c));
        compare("mepc", xcheck_trap.epc, c->va + 4);
        compare("a0", xcheck_trap.a0, (c->data >> 20) & 0xfff);
    } else if (c->result == RESULT_OK) {
        compare("trap", xcheck_trap.taken, 0);
        if (xcheck_trap.taken)
            compare("mcause", xcheck_trap.cause, 0);
        if (c->access == ACCESS_LOAD)
            compare("loaded", loaded, c->data);
        compare("physical word", *(volatile uint64_t *)c->pa, c->data);
    } else {
        compare("trap", xcheck_trap.taken, 1);
        compare("mcause", xcheck_trap.cause, fault_cause(c));
        compare("mtval", xcheck_trap.tval, c->va);
        compare("mstatus.GVA", (xcheck_trap.status & MSTATUS_GVA) != 0, (uint64_t)c->virt);
        if (c->result == RESULT_GUEST_PAGE_FAULT) {
            compare("gpa page", (xcheck_trap.tval2 >> 10) & GPA_PAGE_MASK, c->gpa_page);
            compare("implicit", xcheck_trap.tinst == 0x3000, (uint64_t)c->implicit_access);
        }
    }

    if (mismatches == 0)
        put_string("PASS");
    put_string(" case ");
    put_decimal(index);
    put_string(": ");
    put_string(c->name);
    put_char('\n');
    return mismatches == 0;
}

int main(void)
{
    volatile uint64_t *word;
    int passed = 0;
    int index;

    for (word = (volatile uint64_t *)xcheck_window[0]; word < (volatile uint64_t *)xcheck_window[1]; word++)
        *word = 0;
    for (index = 0; index < xcheck_word_count; index++)
        *(volatile uint64_t *)xcheck_words[index].address = xcheck_words[index].value;
    __asm__ volatile ("fence.i" ::: "memory");

    for (index = 0; index < xcheck_case_count; index++)
        passed += run_case(index, &xcheck_cases[index]);

    put_decimal(passed);
    put_string(" passed, ");
    put_decimal(xcheck_case_count - passed);
    put_string(" failed\n");
    return passed == xcheck_case_count && xcheck_case_count > 0 ? 0 : 1;
}
