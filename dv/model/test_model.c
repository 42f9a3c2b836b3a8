/* Self-test of the reference model against hand-computed translations */

#include <stdio.h>

#include "cpt_model.h"

#define LOAD CPT_ACCESS_LOAD
#define STORE CPT_ACCESS_STORE
#define FETCH CPT_ACCESS_FETCH
#define PRIV_U CPT_PRIV_U
#define PRIV_S CPT_PRIV_S

#define OK CPT_RESULT_OK
#define PF CPT_RESULT_PAGE_FAULT
#define GPF CPT_RESULT_GUEST_PAGE_FAULT
#define AF CPT_RESULT_ACCESS_FAULT

/* PTE flag bits */
#define V 0x01ULL
#define R 0x02ULL
#define W 0x04ULL
#define X 0x08ULL
#define U 0x10ULL
#define A 0x40ULL
#define D 0x80ULL

typedef struct {
    uint64_t satp, vsatp, hgatp;
    int virt;
} context;

typedef struct {
    int access, priv, sum, mxr, vmxr;
} request;

typedef struct {
    int result;
    uint64_t ppn;
    int size, perm_s1, perm_g;
    uint64_t gpa_page;
    int implicit_access, reads;
} response;

static int checks;
static int failures;

static void check_u64(const char *name, const char *field, uint64_t got, uint64_t want)
{
    checks++;
    if (got != want) {
        failures++;
        printf("FAIL %s: %s = 0x%llx, expected 0x%llx\n", name, field,
               (unsigned long long)got, (unsigned long long)want);
    }
}

static void expect(const char *name, context ctx, uint64_t va_page, request req, response want)
{
    response got;

    cpt_model_translate(ctx.satp, ctx.vsatp, ctx.hgatp, va_page, req.access, req.priv,
                        ctx.virt, req.sum, req.mxr, req.vmxr,
                        &got.result, &got.ppn, &got.size, &got.perm_s1, &got.perm_g,
                        &got.gpa_page, &got.implicit_access, &got.reads);
    check_u64(name, "result", (uint64_t)got.result, (uint64_t)want.result);
    check_u64(name, "ppn", got.ppn, want.ppn);
    check_u64(name, "size", (uint64_t)got.size, (uint64_t)want.size);
    check_u64(name, "perm_s1", (uint64_t)got.perm_s1, (uint64_t)want.perm_s1);
    check_u64(name, "perm_g", (uint64_t)got.perm_g, (uint64_t)want.perm_g);
    check_u64(name, "gpa_page", got.gpa_page, want.gpa_page);
    check_u64(name, "implicit_access", (uint64_t)got.implicit_access, (uint64_t)want.implicit_access);
    check_u64(name, "reads", (uint64_t)got.reads, (uint64_t)want.reads);
}

/* Responses */
static response ok(uint64_t ppn, int size, int perm_s1, int perm_g, int reads)
{
    response r = { OK, ppn, size, perm_s1, perm_g, 0, 0, reads };
    return r;
}

static response fault(int result, int reads)
{
    response r = { result, 0, 0, 0, 0, 0, 0, reads };
    return r;
}

static response guest_fault(uint64_t gpa_page, int implicit_access, int reads)
{
    response r = { GPF, 0, 0, 0, 0, gpa_page, implicit_access, reads };
    return r;
}

/* Requests */
static const request s_load = { LOAD, PRIV_S, 0, 0, 0 };
static const request s_store = { STORE, PRIV_S, 0, 0, 0 };
static const request s_fetch = { FETCH, PRIV_S, 0, 0, 0 };
static const request u_load = { LOAD, PRIV_U, 0, 0, 0 };
static const request u_store = { STORE, PRIV_U, 0, 0, 0 };
static const request u_fetch = { FETCH, PRIV_U, 0, 0, 0 };
static const request s_load_sum = { LOAD, PRIV_S, 1, 0, 0 };
static const request s_fetch_sum = { FETCH, PRIV_S, 1, 0, 0 };
static const request s_load_mxr = { LOAD, PRIV_S, 0, 1, 0 };
static const request s_load_vmxr = { LOAD, PRIV_S, 0, 0, 1 };

static void test_memory(void)
{
    uint64_t index;
    int mismatches = 0;

    cpt_model_reset();
    check_u64("mem unwritten", "data", cpt_model_mem_read(0x1000), 0);
    cpt_model_mem_write(0x1000, 0x1122334455667788ULL);
    cpt_model_mem_write(0x1008, 0x99);
    check_u64("mem write", "data", cpt_model_mem_read(0x1000), 0x1122334455667788ULL);
    check_u64("mem neighbour", "data", cpt_model_mem_read(0x1008), 0x99);
    cpt_model_mem_write(0x1000, 0x5);
    check_u64("mem overwrite", "data", cpt_model_mem_read(0x1000), 0x5);

    /* Enough words to grow the map several times */
    for (index = 0; index < 20000; index++)
        cpt_model_mem_write(0x40000000 + index * 8, index ^ 0xa5a5a5a5a5a5ULL);
    for (index = 0; index < 20000; index++)
        if (cpt_model_mem_read(0x40000000 + index * 8) != (index ^ 0xa5a5a5a5a5a5ULL))
            mismatches++;
    check_u64("mem bulk", "mismatches", (uint64_t)mismatches, 0);
    check_u64("mem after bulk", "data", cpt_model_mem_read(0x1000), 0x5);

    check_u64("error default", "resp", (uint64_t)cpt_model_mem_error(0x2000), 0);
    cpt_model_mem_set_error(0x2000, 2);
    cpt_model_mem_set_error(0x3008, 3);
    check_u64("error slverr", "resp", (uint64_t)cpt_model_mem_error(0x2000), 2);
    check_u64("error same word", "resp", (uint64_t)cpt_model_mem_error(0x2004), 2);
    check_u64("error next word", "resp", (uint64_t)cpt_model_mem_error(0x2008), 0);
    check_u64("error decerr", "resp", (uint64_t)cpt_model_mem_error(0x3008), 3);
    cpt_model_mem_set_error(0x2000, 0);
    check_u64("error cleared", "resp", (uint64_t)cpt_model_mem_error(0x2000), 0);

    cpt_model_reset();
    check_u64("reset memory", "data", cpt_model_mem_read(0x1000), 0);
    check_u64("reset errors", "resp", (uint64_t)cpt_model_mem_error(0x3008), 0);
    check_u64("reset allocator", "ppn", cpt_model_alloc_table(1), CPT_MODEL_NO_TABLE);
}

static void test_allocator(void)
{
    cpt_model_reset();
    cpt_model_alloc_init(0x100000, 0x110000);
    check_u64("alloc first", "ppn", cpt_model_alloc_table(1), 0x100);
    check_u64("alloc 16k aligned", "ppn", cpt_model_alloc_table(4), 0x104);
    check_u64("alloc after 16k", "ppn", cpt_model_alloc_table(1), 0x108);
    check_u64("alloc last 16k", "ppn", cpt_model_alloc_table(4), 0x10c);
    check_u64("alloc exhausted", "ppn", cpt_model_alloc_table(1), CPT_MODEL_NO_TABLE);

    cpt_model_mem_write(0x130008, 0xdead);
    cpt_model_mem_write(0x130ff8, 0xbeef);
    cpt_model_alloc_init(0x130000, 0x140000);
    check_u64("alloc reuse", "ppn", cpt_model_alloc_table(1), 0x130);
    check_u64("alloc zeroed low", "data", cpt_model_mem_read(0x130008), 0);
    check_u64("alloc zeroed high", "data", cpt_model_mem_read(0x130ff8), 0);
}

/* Sv48 tables rooted at PPN 0x100, allocator from 0x100000 */
static void build_sv48(void)
{
    uint64_t root;

    cpt_model_reset();
    cpt_model_alloc_init(0x100000, 0x200000);
    root = cpt_model_alloc_table(1);
    check_u64("sv48 root", "ppn", root, 0x100);

    /* VPN 1/2/3/4: tables 0x101, 0x102, 0x103 */
    check_u64("set 4k", "return", (uint64_t)cpt_model_set_pte(root, 0, 0x8080604000ULL, 0, (0xabcdeULL << 10) | D | A | X | W | R | V), 0);
    check_u64("set 4k root entry", "pte", cpt_model_mem_read(0x100008), 0x40401);
    check_u64("set 4k level 2 entry", "pte", cpt_model_mem_read(0x101010), 0x40801);
    check_u64("set 4k level 1 entry", "pte", cpt_model_mem_read(0x102018), 0x40c01);
    check_u64("set 4k leaf", "pte", cpt_model_mem_read(0x103020), 0x2af378cf);

    /* 2 MiB leaf beside it, then a 4 KiB leaf under that leaf is refused */
    check_u64("set 2m", "return", (uint64_t)cpt_model_set_pte(root, 0, 0x8080bab000ULL, 1, (0x40000ULL << 10) | D | A | W | R | V), 0);
    check_u64("set 2m leaf", "pte", cpt_model_mem_read(0x102028), 0x100000c7);
    check_u64("set under leaf", "return", (uint64_t)cpt_model_set_pte(root, 0, 0x8080a07000ULL, 0, V), (uint64_t)-1);
    cpt_model_mem_write(0x102030, 0x123ULL << 10);
    check_u64("set under invalid", "return", (uint64_t)cpt_model_set_pte(root, 0, 0x8080c00000ULL, 0, V), (uint64_t)-1);
    check_u64("set refused allocates nothing", "ppn", cpt_model_alloc_table(1), 0x104);

    /* 1 GiB and 512 GiB leaves */
    check_u64("set 1g", "return", (uint64_t)cpt_model_set_pte(root, 0, 0x1024aa66000ULL, 2, (0x80000ULL << 10) | D | A | R | V), 0);
    check_u64("set 1g leaf", "pte", cpt_model_mem_read(0x105048), 0x200000c3);
    cpt_model_set_pte(root, 0, 0x1fc00202000ULL, 3, (0x8000000ULL << 10) | D | A | R | V);
    check_u64("set 512g leaf", "pte", cpt_model_mem_read(0x100018), 0x20000000c3ULL);

    /* Upper half, user page */
    cpt_model_set_pte(root, 0, 0xffff800000001000ULL, 0, (0x12345ULL << 10) | U | A | X | R | V);
    check_u64("set upper half root entry", "pte", cpt_model_mem_read(0x100800), (0x106ULL << 10) | V);

    /* Level 0 leaves beside the 4 KiB one (VPN[0] = 5 and up) */
    cpt_model_set_pte(root, 0, 0x8080605000ULL, 0, (0x22222ULL << 10) | A | X | V);
    cpt_model_set_pte(root, 0, 0x8080606000ULL, 0, (0x22223ULL << 10) | D | W | R | V);
    cpt_model_set_pte(root, 0, 0x8080607000ULL, 0, (0x22224ULL << 10) | A | W | R | V);
    cpt_model_set_pte(root, 0, 0x8080608000ULL, 0, (0x33333ULL << 10) | D | A | X | W | R);
    cpt_model_set_pte(root, 0, 0x8080609000ULL, 0, (0x33334ULL << 10) | D | A | X | W | V);
    cpt_model_set_pte(root, 0, 0x808060a000ULL, 0, (1ULL << 61) | (0x33335ULL << 10) | D | A | X | W | R | V);
    cpt_model_set_pte(root, 0, 0x808060b000ULL, 0, (1ULL << 63) | (0x33336ULL << 10) | D | A | X | W | R | V);
    cpt_model_set_pte(root, 0, 0x808060c000ULL, 0, (1ULL << 54) | (0x33337ULL << 10) | D | A | X | W | R | V);
    cpt_model_set_pte(root, 0, 0x808060d000ULL, 0, (0x44444ULL << 10) | V);

    /* Misaligned superpages */
    cpt_model_set_pte(root, 0, 0x8080e00000ULL, 1, (0x40001ULL << 10) | D | A | W | R | V);
    cpt_model_set_pte(root, 0, 0x10280000000ULL, 2, (0x80200ULL << 10) | D | A | W | R | V);
    check_u64("set misaligned 2m", "pte", cpt_model_mem_read(0x102038), 0x100004c7);
    check_u64("set misaligned 1g", "pte", cpt_model_mem_read(0x105050), 0x200800c7);
}

static void test_sv48(void)
{
    const context s = { 0x9000500000000100ULL, 0, 0, 0 };
    const context vs = { 0, 0x9000500000000100ULL, 0, 1 };

    build_sv48();

    /* Leaf sizes */
    expect("s 4k load", s, 0x8080604, s_load, ok(0xabcde, 0, 0x67, 0, 4));
    expect("s 4k store", s, 0x8080604, s_store, ok(0xabcde, 0, 0x67, 0, 4));
    expect("s 4k fetch", s, 0x8080604, s_fetch, ok(0xabcde, 0, 0x67, 0, 4));
    expect("s 2m load", s, 0x8080bab, s_load, ok(0x401ab, 1, 0x63, 0, 3));
    expect("s 1g load", s, 0x1024aa66, s_load, ok(0x8aa66, 2, 0x61, 0, 2));
    expect("s 512g load", s, 0x1fc00202, s_load, ok(0xfc00202, 2, 0x61, 0, 1));

    /* Canonical addresses */
    expect("s upper half", s, 0xffff800000001ULL, u_load, ok(0x12345, 0, 0x2d, 0, 4));
    expect("s bit 47 alone", s, 0x800000000ULL, s_load, fault(PF, 0));
    expect("s bits 63:48 alone", s, 0xffff000000000ULL, s_load, fault(PF, 0));
    expect("s bit 63 alone", s, 0x8000000000000ULL, s_load, fault(PF, 0));

    /* U, SUM */
    expect("u on s page", s, 0x8080604, u_load, fault(PF, 4));
    expect("u fetch user", s, 0xffff800000001ULL, u_fetch, ok(0x12345, 0, 0x2d, 0, 4));
    expect("u store read-only", s, 0xffff800000001ULL, u_store, fault(PF, 4));
    expect("s on u page", s, 0xffff800000001ULL, s_load, fault(PF, 4));
    expect("s on u page sum", s, 0xffff800000001ULL, s_load_sum, ok(0x12345, 0, 0x2d, 0, 4));
    expect("s fetch u page sum", s, 0xffff800000001ULL, s_fetch_sum, fault(PF, 4));

    /* R, W, X, MXR */
    expect("store read-only", s, 0x1024aa66, s_store, fault(PF, 2));
    expect("fetch not executable", s, 0x8080bab, s_fetch, fault(PF, 3));
    expect("load execute-only", s, 0x8080605, s_load, fault(PF, 4));
    expect("load execute-only mxr", s, 0x8080605, s_load_mxr, ok(0x22222, 0, 0x24, 0, 4));
    expect("load execute-only vmxr at v0", s, 0x8080605, s_load_vmxr, fault(PF, 4));
    expect("fetch execute-only", s, 0x8080605, s_fetch, ok(0x22222, 0, 0x24, 0, 4));

    /* A and D */
    expect("a clear load", s, 0x8080606, s_load, fault(PF, 4));
    expect("d clear load", s, 0x8080607, s_load, ok(0x22224, 0, 0x23, 0, 4));
    expect("d clear store", s, 0x8080607, s_store, fault(PF, 4));

    /* Access-independent PTE faults */
    expect("invalid leaf", s, 0x8080608, s_load, fault(PF, 4));
    expect("w without r", s, 0x8080609, s_load, fault(PF, 4));
    expect("pbmt set", s, 0x808060a, s_load, fault(PF, 4));
    expect("n set", s, 0x808060b, s_load, fault(PF, 4));
    expect("bit 54 set", s, 0x808060c, s_load, fault(PF, 4));
    expect("pointer at level 0", s, 0x808060d, s_load, fault(PF, 4));
    expect("unmapped level 0", s, 0x808060e, s_load, fault(PF, 4));
    expect("misaligned 2m", s, 0x8080e00, s_load, fault(PF, 3));
    expect("invalid with ppn", s, 0x8080c00, s_load, fault(PF, 3));
    expect("misaligned 1g", s, 0x10280000, s_load, fault(PF, 2));
    expect("unmapped root", s, 0x28000000, s_load, fault(PF, 1));

    /* Non-leaf with U, A or D */
    cpt_model_mem_write(0x100008, 0x40401 | U);
    expect("pointer with u", s, 0x8080604, s_load, fault(PF, 1));
    cpt_model_mem_write(0x100008, 0x40401);
    cpt_model_mem_write(0x101010, 0x40801 | A);
    expect("pointer with a", s, 0x8080604, s_load, fault(PF, 2));
    cpt_model_mem_write(0x101010, 0x40801);
    cpt_model_mem_write(0x102018, 0x40c01 | D);
    expect("pointer with d", s, 0x8080604, s_load, fault(PF, 3));
    cpt_model_mem_write(0x102018, 0x40c01);
    expect("pointers restored", s, 0x8080604, s_load, ok(0xabcde, 0, 0x67, 0, 4));

    /* AXI errors */
    cpt_model_mem_set_error(0x102018, 2);
    expect("slverr level 1", s, 0x8080604, s_load, fault(AF, 3));
    cpt_model_mem_set_error(0x102018, 3);
    expect("decerr level 1", s, 0x8080604, s_store, fault(AF, 3));
    cpt_model_mem_set_error(0x102018, 1);
    expect("exokay level 1", s, 0x8080604, s_load, ok(0xabcde, 0, 0x67, 0, 4));
    cpt_model_mem_set_error(0x102018, 0);
    cpt_model_mem_set_error(0x103020, 2);
    expect("slverr leaf", s, 0x8080604, u_load, fault(AF, 4));
    cpt_model_mem_set_error(0x103020, 0);
    cpt_model_mem_set_error(0x100008, 3);
    expect("decerr root", s, 0x8080bab, s_load, fault(AF, 1));
    cpt_model_mem_set_error(0x100008, 0);

    /* VS stage alone, hgatp bare: satp is ignored at V=1 */
    expect("vs 4k load", vs, 0x8080604, s_load, ok(0xabcde, 0, 0x67, 0, 4));
    expect("vs 1g load", vs, 0x1024aa66, s_load, ok(0x8aa66, 2, 0x61, 0, 2));
    expect("vs execute-only vmxr", vs, 0x8080605, s_load_vmxr, ok(0x22222, 0, 0x24, 0, 4));
    expect("vs execute-only mxr", vs, 0x8080605, s_load_mxr, ok(0x22222, 0, 0x24, 0, 4));
    expect("vs execute-only", vs, 0x8080605, s_load, fault(PF, 4));
    expect("vs non-canonical", vs, 0x800000000ULL, s_load, fault(PF, 0));
    expect("vs on u page sum", vs, 0xffff800000001ULL, s_load_sum, ok(0x12345, 0, 0x2d, 0, 4));

    /* PTE addresses on a path, 9-bit root index */
    check_u64("address 4k leaf", "pa", cpt_model_pte_address(0x100, 0, 0x8080604000ULL, 0), 0x103020);
    check_u64("address level 1", "pa", cpt_model_pte_address(0x100, 0, 0x8080604000ULL, 1), 0x102018);
    check_u64("address root", "pa", cpt_model_pte_address(0x100, 0, 0x8080604000ULL, 3), 0x100008);
    check_u64("address 2m leaf", "pa", cpt_model_pte_address(0x100, 0, 0x8080bab000ULL, 1), 0x102028);
    check_u64("address under 2m leaf", "pa", cpt_model_pte_address(0x100, 0, 0x8080bab000ULL, 0), CPT_MODEL_NO_TABLE);
    check_u64("address under invalid", "pa", cpt_model_pte_address(0x100, 0, 0x8080c00000ULL, 0), CPT_MODEL_NO_TABLE);
    check_u64("address unmapped root", "pa", cpt_model_pte_address(0x100, 0, 0x28000000000ULL, 2), CPT_MODEL_NO_TABLE);
    check_u64("address upper half", "pa", cpt_model_pte_address(0x100, 0, 0xffff800000001000ULL, 3), 0x100800);
    check_u64("address bad level", "pa", cpt_model_pte_address(0x100, 0, 0x8080604000ULL, 4), CPT_MODEL_NO_TABLE);
}

static void test_bare(void)
{
    const context bare = { 0, 0, 0, 0 };
    const context sv39 = { 0x8000000000000100ULL, 0, 0, 0 };
    const context v_bare = { 0x9000000000000100ULL, 0, 0, 1 };
    const context v_sv39 = { 0, 0x8000000000000100ULL, 0x8000000000000200ULL, 1 };

    cpt_model_reset();
    expect("bare", bare, 0x123456789ULL, s_store, ok(0x123456789ULL, 0, 0, 0, 0));
    expect("bare top", bare, 0xfffffffffffULL, u_fetch, ok(0xfffffffffffULL, 0, 0, 0, 0));
    expect("bare beyond pa", bare, 1ULL << 44, s_load, fault(AF, 0));
    expect("bare bit 51", bare, 1ULL << 51, s_load, fault(AF, 0));
    expect("sv39 is bare", sv39, 0x8080604, s_load, ok(0x8080604, 0, 0, 0, 0));
    expect("v bare ignores satp", v_bare, 0x8080604, s_load, ok(0x8080604, 0, 0, 0, 0));
    expect("v bare beyond pa", v_bare, 1ULL << 47, s_load, fault(AF, 0));
    expect("v sv39 is bare", v_sv39, 0x42, s_load, ok(0x42, 0, 0, 0, 0));
}

/* G tables rooted at PPN 0x200 (16 KiB), allocator from 0x200000 */
static void build_g(void)
{
    uint64_t root;

    cpt_model_reset();
    cpt_model_alloc_init(0x200000, 0x300000);
    root = cpt_model_alloc_table(4);
    check_u64("g root", "ppn", root, 0x200);

    /* Root index 0x5a3, then 1/2/3: tables 0x204, 0x205, 0x206 */
    cpt_model_set_pte(root, 1, 0x2d18040403000ULL, 0, (0x55555ULL << 10) | D | A | U | X | W | R | V);
    check_u64("g root entry", "pte", cpt_model_mem_read(0x202d18), 0x81001);
    check_u64("g level 2 entry", "pte", cpt_model_mem_read(0x204008), 0x81401);
    check_u64("g level 1 entry", "pte", cpt_model_mem_read(0x205010), 0x81801);
    check_u64("g leaf", "pte", cpt_model_mem_read(0x206018), 0x155554dfULL);

    cpt_model_set_pte(root, 1, 0x2d18040404000ULL, 0, (0x55556ULL << 10) | D | A | W | R | V);
    cpt_model_set_pte(root, 1, 0x2d18040405000ULL, 0, (0x55557ULL << 10) | U | A | X | V);
    cpt_model_set_pte(root, 1, 0x2d18040406000ULL, 0, (0x55558ULL << 10) | U | A | W | R | V);
    cpt_model_set_pte(root, 1, 0x2d18040407000ULL, 0, 0x55559ULL << 10);
    cpt_model_set_pte(root, 1, 0x2d18040600000ULL, 1, (0xa0001ULL << 10) | D | A | U | W | R | V);
    check_u64("g misaligned 2m", "pte", cpt_model_mem_read(0x205018), 0x280004d7);

    /* 1 GiB leaf under root index 0x7ff (table 0x207), 512 GiB leaf at root index 0x400 */
    cpt_model_set_pte(root, 1, 0x3ff80c2020000ULL, 2, (0x1c0000ULL << 10) | D | A | U | X | W | R | V);
    check_u64("g 1g leaf", "pte", cpt_model_mem_read(0x207018), 0x700000dfULL);
    cpt_model_set_pte(root, 1, 0x2000012345000ULL, 3, (0x10000000ULL << 10) | D | A | U | X | W | R | V);
    check_u64("g 512g leaf", "pte", cpt_model_mem_read(0x202000), 0x40000000dfULL);
}

static void test_g_only(void)
{
    const context g = { 0, 0, 0x9000300000000200ULL, 1 };
    const context g_low_bits = { 0, 0, 0x9000300000000203ULL, 1 };
    const context g_at_v0 = { 0, 0, 0x9000300000000200ULL, 0 };

    build_g();

    expect("g 4k load", g, 0x2d18040403ULL, s_load, ok(0x55555, 0, 0, 0x6f, 4));
    expect("g 4k u store", g, 0x2d18040403ULL, u_store, ok(0x55555, 0, 0, 0x6f, 4));
    expect("g 4k fetch", g, 0x2d18040403ULL, s_fetch, ok(0x55555, 0, 0, 0x6f, 4));
    expect("g 1g", g, 0x3ff80c2020ULL, s_load, ok(0x1c2020, 2, 0, 0x6f, 2));
    expect("g 512g", g, 0x2000012345ULL, s_load, ok(0x10012345, 2, 0, 0x6f, 1));
    expect("g root ppn low bits ignored", g_low_bits, 0x2d18040403ULL, s_load, ok(0x55555, 0, 0, 0x6f, 4));
    expect("g needs v1", g_at_v0, 0x2d18040403ULL, s_load, ok(0x2d18040403ULL, 0, 0, 0, 0));

    /* Lookup-time GPA check */
    expect("g gpa bit 50", g, 0x6d18040403ULL, s_load, guest_fault(0x2d18040403ULL, 0, 0));
    expect("g gpa bit 63", g, 0x8000000000000ULL, s_load, guest_fault(0, 0, 0));

    /* G-stage permissions, always as U-mode */
    expect("g leaf without u", g, 0x2d18040404ULL, s_load, guest_fault(0x2d18040404ULL, 0, 4));
    expect("g execute-only", g, 0x2d18040405ULL, s_load, guest_fault(0x2d18040405ULL, 0, 4));
    expect("g execute-only vmxr", g, 0x2d18040405ULL, s_load_vmxr, guest_fault(0x2d18040405ULL, 0, 4));
    expect("g execute-only mxr", g, 0x2d18040405ULL, s_load_mxr, ok(0x55557, 0, 0, 0x2c, 4));
    expect("g execute-only fetch", g, 0x2d18040405ULL, u_fetch, ok(0x55557, 0, 0, 0x2c, 4));
    expect("g d clear load", g, 0x2d18040406ULL, s_load, ok(0x55558, 0, 0, 0x2b, 4));
    expect("g d clear store", g, 0x2d18040406ULL, s_store, guest_fault(0x2d18040406ULL, 0, 4));
    expect("g invalid leaf", g, 0x2d18040407ULL, s_load, guest_fault(0x2d18040407ULL, 0, 4));
    expect("g misaligned 2m", g, 0x2d18040600ULL, s_load, guest_fault(0x2d18040600ULL, 0, 3));
    expect("g unmapped root", g, 0x0000040407ULL, s_load, guest_fault(0x40407, 0, 1));

    /* PTE addresses on a G path, 11-bit root index */
    check_u64("g address root", "pa", cpt_model_pte_address(0x200, 1, 0x2d18040403000ULL, 3), 0x202d18);
    check_u64("g address level 2", "pa", cpt_model_pte_address(0x200, 1, 0x2d18040403000ULL, 2), 0x204008);
    check_u64("g address leaf", "pa", cpt_model_pte_address(0x200, 1, 0x2d18040403000ULL, 0), 0x206018);
    check_u64("g address 1g leaf", "pa", cpt_model_pte_address(0x200, 1, 0x3ff80c2020000ULL, 2), 0x207018);
    check_u64("g address under 512g leaf", "pa", cpt_model_pte_address(0x200, 1, 0x2000012345000ULL, 2), CPT_MODEL_NO_TABLE);

    cpt_model_mem_set_error(0x202d18, 2);
    expect("g slverr root", g, 0x2d18040403ULL, s_load, fault(AF, 1));
    cpt_model_mem_set_error(0x202d18, 0);
    cpt_model_mem_set_error(0x206018, 3);
    expect("g decerr leaf", g, 0x2d18040403ULL, s_load, fault(AF, 4));
    cpt_model_mem_set_error(0x206018, 0);
}

/* Guest page tables at GPA pages 0x10 to 0x13 (host 0x500 to 0x503), on top of build_g */
static void build_nested(void)
{
    const uint64_t table_flags = U | A | R | V;

    build_g();

    /* G leaves for the guest tables: tables 0x208, 0x209, 0x20a */
    cpt_model_set_pte(0x200, 1, 0x10000, 0, (0x500ULL << 10) | table_flags);
    cpt_model_set_pte(0x200, 1, 0x11000, 0, (0x501ULL << 10) | table_flags);
    cpt_model_set_pte(0x200, 1, 0x12000, 0, (0x502ULL << 10) | table_flags);
    cpt_model_set_pte(0x200, 1, 0x13000, 0, (0x503ULL << 10) | table_flags);
    check_u64("nested g root entry", "pte", cpt_model_mem_read(0x200000), 0x82001);
    check_u64("nested g leaf 0x12", "pte", cpt_model_mem_read(0x20a090), 0x140853);

    /* Guest tables for GVA page 0x8080604 and its neighbours */
    cpt_model_mem_write(0x500008, 0x4401);
    cpt_model_mem_write(0x501010, 0x4801);
    cpt_model_mem_write(0x502018, 0x4c01);
    cpt_model_mem_write(0x503020, (0x7777ULL << 10) | D | A | W | R | V);
    cpt_model_mem_write(0x503028, (0x7778ULL << 10) | D | A | R | V);
    cpt_model_mem_write(0x503030, (0x7779ULL << 10) | D | A | W | R | V);
    cpt_model_mem_write(0x503038, (0x777aULL << 10) | D | A | W | R | V);
    cpt_model_mem_write(0x503040, (0x777bULL << 10) | D | A | R | V);
    cpt_model_mem_write(0x503048, (0x777cULL << 10) | A | X | V);
    cpt_model_mem_write(0x503050, (0x777dULL << 10) | D | A | R | V);
    cpt_model_mem_write(0x503058, (0x4000000005ULL << 10) | D | A | R | V);

    /* G leaves for the final GPAs (level 0 table 0x20b) */
    cpt_model_set_pte(0x200, 1, 0x7777000, 0, (0x9999ULL << 10) | D | A | U | W | R | V);
    cpt_model_set_pte(0x200, 1, 0x7778000, 0, (0x999aULL << 10) | D | A | U | R | V);
    cpt_model_set_pte(0x200, 1, 0x7779000, 0, (0x999bULL << 10) | D | A | U | R | V);
    cpt_model_set_pte(0x200, 1, 0x777a000, 0, (0x999cULL << 10) | D | A | W | R | V);
    cpt_model_set_pte(0x200, 1, 0x777b000, 0, (0x999dULL << 10) | U | A | X | V);
    cpt_model_set_pte(0x200, 1, 0x777c000, 0, (0x999eULL << 10) | D | A | U | W | R | V);
    check_u64("nested g final leaf", "pte", cpt_model_mem_read(0x20b000 + 0x177 * 8), 0x26664d7);

    /* VS 1 GiB leaf over a G 2 MiB leaf (G table 0x20c) */
    cpt_model_mem_write(0x501100, (0x40000ULL << 10) | D | A | W | R | V);
    cpt_model_set_pte(0x200, 1, 0x46644000, 1, (0xa0000ULL << 10) | D | A | U | W | R | V);

    /* VS 2 MiB leaf over a G 1 GiB leaf */
    cpt_model_mem_write(0x502200, (0x80000ULL << 10) | D | A | W | R | V);
    cpt_model_set_pte(0x200, 1, 0x80000000, 2, (0x2c0000ULL << 10) | D | A | U | W | R | V);
    check_u64("nested g 1g leaf", "pte", cpt_model_mem_read(0x208010), 0xb00000d7ULL);
}

static void test_nested(void)
{
    const context n = { 0x9000100000000999ULL, 0x9002a00000000010ULL, 0x9000300000000200ULL, 1 };
    const context n_high_root = { 0, 0x9002a04000000010ULL, 0x9000300000000200ULL, 1 };

    build_nested();

    /* Full walks */
    expect("nested load", n, 0x8080604, s_load, ok(0x9999, 0, 0x63, 0x6b, 24));
    expect("nested store", n, 0x8080604, s_store, ok(0x9999, 0, 0x63, 0x6b, 24));
    expect("nested fetch", n, 0x8080604, s_fetch, fault(PF, 24));
    expect("nested u on s page", n, 0x8080604, u_load, fault(PF, 24));
    expect("nested 1g over 2m", n, 0x8806644, s_load, ok(0xa0044, 1, 0x63, 0x6b, 13));
    expect("nested 2m over 1g", n, 0x80881ff, s_load, ok(0x2c01ff, 1, 0x63, 0x6b, 17));
    expect("nested non-canonical", n, 0x800000000ULL, s_load, fault(PF, 0));

    /* Stage-1 check ranks above the final G stage */
    expect("nested read-only both", n, 0x8080605, s_store, fault(PF, 24));
    expect("nested read-only both load", n, 0x8080605, s_load, ok(0x999a, 0, 0x61, 0x69, 24));
    expect("nested g read-only store", n, 0x8080606, s_store, guest_fault(0x7779, 0, 24));
    expect("nested g read-only load", n, 0x8080606, s_load, ok(0x999b, 0, 0x63, 0x69, 24));
    expect("nested g leaf without u", n, 0x8080607, s_load, guest_fault(0x777a, 0, 24));
    expect("nested g unmapped", n, 0x808060a, s_load, guest_fault(0x777d, 0, 24));
    expect("nested gpa beyond 50 bits", n, 0x808060b, s_load, guest_fault(0x5, 0, 20));

    /* MXR per stage */
    expect("nested g execute-only vmxr", n, 0x8080608, s_load_vmxr, guest_fault(0x777b, 0, 24));
    expect("nested g execute-only mxr", n, 0x8080608, s_load_mxr, ok(0x999d, 0, 0x61, 0x2c, 24));
    expect("nested vs execute-only", n, 0x8080609, s_load, fault(PF, 24));
    expect("nested vs execute-only vmxr", n, 0x8080609, s_load_vmxr, ok(0x999e, 0, 0x24, 0x6b, 24));

    /* Guest table faults */
    expect("nested vs unmapped level 2", n, 0x80e0604, s_load, fault(PF, 10));

    /* A VS pointer whose table lies at or above 2^50 faults on the implicit read */
    cpt_model_mem_write(0x500010, (0x4000000011ULL << 10) | V);
    expect("nested vs pointer beyond 50 bits", n, 0x10080604, s_load, guest_fault(0x11, 1, 5));
    expect("nested vs pointer beyond 50 bits store", n, 0x10080604, s_store, guest_fault(0x11, 1, 5));

    /* VS 512 GiB leaf over a G 512 GiB leaf at G root index 1 */
    cpt_model_mem_write(0x500018, (0x8000000ULL << 10) | D | A | R | V);
    cpt_model_set_pte(0x200, 1, 0x8000000000ULL, 3, (0x30000000ULL << 10) | D | A | U | X | W | R | V);
    check_u64("nested g 512g leaf", "pte", cpt_model_mem_read(0x200008), 0xc0000000dfULL);
    expect("nested 512g over 512g", n, 0x18012345, s_load, ok(0x30012345, 2, 0x61, 0x6f, 6));
    expect("nested 512g over 512g store", n, 0x18012345, s_store, fault(PF, 6));
    check_u64("nested g address 512g leaf", "pa", cpt_model_pte_address(0x200, 1, 0x8012345000ULL, 3), 0x200008);
    check_u64("nested g address table leaf", "pa", cpt_model_pte_address(0x200, 1, 0x12000, 0), 0x20a090);

    /* Implicit G-stage faults on guest table pages */
    cpt_model_set_pte(0x200, 1, 0x12000, 0, (0x502ULL << 10) | A | R | V);
    expect("implicit without u", n, 0x8080604, s_load, guest_fault(0x12, 1, 14));
    expect("implicit without u store", n, 0x8080604, s_store, guest_fault(0x12, 1, 14));
    cpt_model_set_pte(0x200, 1, 0x12000, 0, (0x502ULL << 10) | U | A | X | V);
    expect("implicit execute-only mxr", n, 0x8080604, s_load_mxr, guest_fault(0x12, 1, 14));
    cpt_model_set_pte(0x200, 1, 0x12000, 0, (0x502ULL << 10) | U | A | R | V);
    cpt_model_set_pte(0x200, 1, 0x13000, 0, (0x503ULL << 10) | U | R | V);
    expect("implicit a clear", n, 0x8080604, s_load, guest_fault(0x13, 1, 19));
    cpt_model_set_pte(0x200, 1, 0x13000, 0, (0x503ULL << 10) | U | A | R | V);
    expect("implicit restored", n, 0x8080604, s_load, ok(0x9999, 0, 0x63, 0x6b, 24));
    expect("implicit root beyond 50 bits", n_high_root, 0x8080604, s_load, guest_fault(0x10, 1, 0));

    /* AXI errors in both dimensions */
    cpt_model_mem_set_error(0x200000, 2);
    expect("nested slverr g root", n, 0x8080604, s_load, fault(AF, 1));
    cpt_model_mem_set_error(0x200000, 0);
    cpt_model_mem_set_error(0x502018, 3);
    expect("nested decerr vs level 1", n, 0x8080604, s_load, fault(AF, 15));
    cpt_model_mem_set_error(0x502018, 0);
    cpt_model_mem_set_error(0x20b000 + 0x177 * 8, 2);
    expect("nested slverr final g leaf", n, 0x8080604, s_load, fault(AF, 24));
    expect("nested slverr final g under stage-1 fault", n, 0x8080604, s_fetch, fault(PF, 24));
    cpt_model_mem_set_error(0x20b000 + 0x177 * 8, 0);
}

/* Fence and queue commands, their L1 form and what they cover */
static void test_commands(void)
{
    uint64_t header;
    uint64_t first;
    uint64_t last;
    uint64_t l1_first;
    uint64_t l1_last;

    /* SFENCE.VMA VA, ASID: one page of stage S */
    cpt_model_fence_command(0, 0xffffffff80123456ULL, 0, 0x15, 0, 9, &header, &first, &last);
    check_u64("sfence va asid", "header", header, (1ULL << 33) | (0x15ULL << 14) | 9);
    check_u64("sfence va asid", "first", first, 0xffff80123ULL);
    check_u64("sfence va asid", "last", last, 0xffff80123ULL);
    cpt_model_l1_span(header, first, last, &l1_first, &l1_last);
    check_u64("sfence va asid", "l1 first", l1_first, 0xff8000000ULL);
    check_u64("sfence va asid", "l1 last", l1_last, 0xfffffffffULL);

    /* HFENCE.GVMA x0, x0 and GPA, VMID */
    cpt_model_fence_command(2, 0, 1, 0, 1, 9, &header, &first, &last);
    check_u64("hfence.gvma x0 x0", "header", header, (4ULL << 33) | (1ULL << 30));
    cpt_model_fence_command(2, 0x4000005ULL << 10, 0, 3, 0, 9, &header, &first, &last);
    check_u64("hfence.gvma gpa vmid", "header", header, (3ULL << 33) | 3);
    check_u64("hfence.gvma gpa vmid", "first", first, 0x4000005ULL);

    /* Reserved kind 3: INV_ALL, rs1 and rs2 ignored */
    cpt_model_fence_command(3, 0xffffffff80123456ULL, 0, 0x15, 0, 9, &header, &first, &last);
    check_u64("fence kind 3", "header", header, 5ULL << 33);
    check_u64("fence kind 3", "covers another ASID's page", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_S, 0x33, 0, 0, 0x123ULL, 0x123ULL), 1);

    /* Kernel flow: INV_RANGE asid=0x2a vmid=3 base=0x7f0000000000 len=64GiB stage=VS */
    cpt_model_apb_command(0, 0x7f00, 0, 16, 0x2a, 3, 0x11, &header, &first, &last);
    check_u64("apb inv_range", "header",
              header, (1ULL << 33) | (1ULL << 32) | (0x2aULL << 14) | 3);
    check_u64("apb inv_range", "first", first, 0x7f0000000ULL);
    check_u64("apb inv_range", "last", last, 0x7f0ffffffULL);
    check_u64("apb inv_range", "covers its own page", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_VSG, 0x2a, 3, 0, 0x7f0012345ULL, 0x7f0012345ULL), 1);
    check_u64("apb inv_range", "misses a global page", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_VSG, 0x2a, 3, 1, 0x7f0012345ULL, 0x7f0012345ULL), 0);
    check_u64("apb inv_range", "misses stage G", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_G, 0x2a, 3, 0, 0x7f0012345ULL, 0x7f0012345ULL), 0);

    /* INV_GPA vmid=3 base=0x4000000000 len=1GiB covers every combined entry of VMID 3 */
    cpt_model_apb_command(0, 0x40, 0x40000000u, 0, 0, 3, 3, &header, &first, &last);
    check_u64("apb inv_gpa", "last", last, 0x403ffffULL);
    check_u64("apb inv_gpa", "covers a G page", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_G, 0, 3, 0, 0x4000200ULL, 0x40003ffULL), 1);
    check_u64("apb inv_gpa", "misses a G page outside", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_G, 0, 3, 0, 0x4040000ULL, 0x4040000ULL), 0);
    check_u64("apb inv_gpa", "covers VS+G anywhere", cpt_model_command_covers(
                  header, first, last, CPT_STAGE_VSG, 7, 3, 1, 5, 5), 1);

    /* A length reaching past 2^50 saturates */
    cpt_model_apb_command(0, 0x3ffff, 0, 0x7ffff, 0, 0, 1, &header, &first, &last);
    check_u64("apb saturation", "last", last, (1ULL << 38) - 1);

    /* Ordering rule: the old value is allowed until a covering command retires it */
    cpt_model_reset();
    cpt_model_mem_write(0x1000, 11);
    cpt_model_update(0x1000, 22, CPT_STAGE_S, 5, 0, 0, 100, 100);
    check_u64("history", "variants", (uint64_t)cpt_model_variants(), 1);
    cpt_model_variant_apply(0);
    check_u64("history", "old value", cpt_model_mem_read(0x1000), 11);
    cpt_model_variant_restore();
    check_u64("history", "new value", cpt_model_mem_read(0x1000), 22);
    cpt_model_fence_command(0, 101ULL << 12, 0, 5, 0, 0, &header, &first, &last);
    check_u64("history", "other page retires nothing",
              (uint64_t)cpt_model_retire(header, first, last, cpt_model_update_serial()), 0);
    cpt_model_fence_command(0, 100ULL << 12, 0, 5, 0, 0, &header, &first, &last);
    check_u64("history", "covering fence retires",
              (uint64_t)cpt_model_retire(header, first, last, cpt_model_update_serial()), 1);
    check_u64("history", "no variant left", (uint64_t)cpt_model_variants(), 0);
}

/* Range tables written by hand */
static void range_node(uint64_t node, uint64_t w0, uint64_t w1, uint64_t w2, uint64_t w3,
                       uint64_t w4, uint64_t w5, uint64_t w6, uint64_t w7)
{
    uint64_t word[8] = { w0, w1, w2, w3, w4, w5, w6, w7 };
    int index;

    for (index = 0; index < 8; index++)
        cpt_model_mem_write(node + 8 * (uint64_t)index, word[index]);
}

static void expect_range(const char *name, uint64_t satp, uint64_t vsatp, uint64_t hgatp,
                         uint64_t root_s, uint64_t root_vs, uint64_t root_g, uint64_t page,
                         int virt, int filled, uint64_t first, uint64_t last, uint64_t offset,
                         int error)
{
    int stage, perm_s1, perm_g, got_error;
    uint64_t got_first, got_last, got_offset, leaf, g_leaf;
    int got = cpt_model_range_search(satp, vsatp, hgatp, root_s, root_vs, root_g, page, virt,
                                     &stage, &got_first, &got_last, &got_offset, &perm_s1,
                                     &perm_g, &leaf, &g_leaf, &got_error);

    check_u64(name, "filled", (uint64_t)got, (uint64_t)filled);
    check_u64(name, "error", (uint64_t)got_error, (uint64_t)error);
    if (filled) {
        check_u64(name, "first", got_first, first);
        check_u64(name, "last", got_last, last);
        check_u64(name, "offset", got_offset, offset);
    }
}

#define ROOT(address) ((1ULL << 50) | ((address) >> 6))
#define SV48(asid, ppn) ((9ULL << 60) | ((uint64_t)(asid) << 44) | (ppn))

static void test_range(void)
{
    uint64_t satp = SV48(1, 0x100);
    uint64_t hgatp = (9ULL << 60) | (5ULL << 44) | 0x200;
    uint64_t attribute = 0x1000ULL | (0x63ULL << 56);
    int result, perm_s1, perm_g, stage;
    uint64_t ppn, first, last, leaf, g_leaf;

    cpt_model_reset();

    /* Root with keys 0x100 and 0x200 over three leaves, the last with unsorted descriptors */
    range_node(0x10000, 1 | (2 << 2), 0x100, 0x200, 0, 0x10040, 0x10080, 0x100c0, 0);
    range_node(0x10040, 1 | 2 | (1 << 2), 0x10, 0x1f, attribute, 0, 0, 0, 0);
    range_node(0x10080, 1 | 2 | (1 << 2), 0x100, 0x1ff, attribute, 0, 0, 0, 0);
    range_node(0x100c0, 1 | 2 | (2 << 2), 0x300, 0x3ff, attribute, 0x200, 0x2ff, 0x2000 | (0x63ULL << 56), 0);
    expect_range("range child 0", satp, 0, 0, ROOT(0x10000), 0, 0, 0x15, 0, 1, 0x10, 0x1f, 0x1000, 0);
    expect_range("range child 1 at its key", satp, 0, 0, ROOT(0x10000), 0, 0, 0x100, 0, 1, 0x100, 0x1ff, 0x1000, 0);
    expect_range("range second descriptor", satp, 0, 0, ROOT(0x10000), 0, 0, 0x250, 0, 1, 0x200, 0x2ff, 0x2000, 0);
    expect_range("range hole", satp, 0, 0, ROOT(0x10000), 0, 0, 0x50, 0, 0, 0, 0, 0, 0);
    expect_range("range root disabled", satp, 0, 0, 0x10000 >> 6, 0, 0, 0x15, 0, 0, 0, 0, 0, 0);

    /* Hit answer: PPN = page + offset, 4 KiB, stage-1 check of D A U X W R */
    check_u64("range answer", "returned", (uint64_t)cpt_model_range_translate(
                  satp, 0, 0, ROOT(0x10000), 0, 0, 0x250, LOAD, PRIV_S, 0, 0, 0, 0, &result,
                  &ppn, &perm_s1, &perm_g, &stage, &first, &last, &leaf, &g_leaf), 1);
    check_u64("range answer", "ppn", ppn, 0x2250);
    check_u64("range answer", "perm_s1", (uint64_t)perm_s1, 0x63);
    check_u64("range answer", "leaf", leaf, 0x100c0);
    cpt_model_range_translate(satp, 0, 0, ROOT(0x10000), 0, 0, 0x250, FETCH, PRIV_S, 0, 0, 0, 0,
                              &result, &ppn, &perm_s1, &perm_g, &stage, &first, &last, &leaf,
                              &g_leaf);
    check_u64("range answer fetch", "result", (uint64_t)result, PF);

    /* Malformed: a key reserved bit; an error beat ranks above it */
    cpt_model_mem_write(0x10000 + 16, 0x200 | (1ULL << 40));
    expect_range("range malformed", satp, 0, 0, ROOT(0x10000), 0, 0, 0x15, 0, 0, 0, 0, 0, CPT_RANGE_ERROR_MALFORMED);
    cpt_model_mem_set_error(0x10000 + 56, 2);
    expect_range("range error beat", satp, 0, 0, ROOT(0x10000), 0, 0, 0x15, 0, 0, 0, 0, 0, CPT_RANGE_ERROR_AXI);

    /* Eight internal nodes in a row: the eighth is too deep */
    cpt_model_reset();
    {
        uint64_t node;

        for (node = 0; node < 8; node++)
            range_node(0x20000 + 64 * node, 1 | (1 << 2), 0x1000, 0, 0, 0x20000 + 64 * (node + 1),
                       0x20000 + 64 * (node + 1), 0, 0);
        range_node(0x20000 + 64 * 8, 1 | 2 | (1 << 2), 0, 0xffff, attribute, 0, 0, 0, 0);
        expect_range("range too deep", satp, 0, 0, ROOT(0x20000), 0, 0, 0x5, 0, 0, 0, 0, 0, CPT_RANGE_ERROR_DEPTH);
        expect_range("range depth 8", satp, 0, 0, ROOT(0x20040), 0, 0, 0x5, 0, 1, 0, 0xffff, 0x1000, 0);
    }

    /* VS+G: the VS root at GPA 0x40000 lies in G range [0x40, 0x4f] moved by 0x100 pages; the
       VS descriptor [0x1000, 0x10ff] +0x500 meets G range [0x1580, 0x15ff] +0x7000 */
    cpt_model_reset();
    range_node(0x30000, 1 | 2 | (2 << 2), 0x40, 0x4f, 0x100 | (0x6bULL << 56), 0x1580, 0x15ff,
               0x7000 | (0x6bULL << 56), 0);
    range_node(0x140000, 1 | 2 | (1 << 2), 0x1000, 0x10ff, 0x500 | (0x63ULL << 56), 0, 0, 0, 0);
    expect_range("range vs+g intersection", 0, SV48(2, 0x300), hgatp, 0, ROOT(0x40000), ROOT(0x30000),
                 0x1090, 1, 1, 0x1080, 0x10ff, 0x7500, 0);
    expect_range("range vs+g outside the G range", 0, SV48(2, 0x300), hgatp, 0, ROOT(0x40000),
                 ROOT(0x30000), 0x1010, 1, 0, 0, 0, 0, 0);
    expect_range("range vs+g node outside every G range", 0, SV48(2, 0x300), hgatp, 0,
                 ROOT(0x80000), ROOT(0x30000), 0x1090, 1, 0, 0, 0, 0, 0);

    /* The G range of a VS node needs R, A and U; without U the search ends quietly */
    cpt_model_mem_write(0x30000 + 24, 0x100 | (0x63ULL << 56));
    expect_range("range vs+g node without U", 0, SV48(2, 0x300), hgatp, 0, ROOT(0x40000),
                 ROOT(0x30000), 0x1090, 1, 0, 0, 0, 0, 0);
    check_u64("range vs+g node without U", "nodes read", (uint64_t)cpt_model_range_path_length(), 1);
}

int main(void)
{
    test_memory();
    test_allocator();
    test_bare();
    test_sv48();
    test_g_only();
    test_nested();
    test_commands();
    test_range();

    printf("%d checks, %d failures\n", checks, failures);
    return failures ? 1 : 0;
}
