/* Reference translation: bare, Sv48, and Sv48 over Sv48x4 */

#include <stddef.h>

#include "cpt_model.h"

#define PTE_V 0x001ULL
#define PTE_R 0x002ULL
#define PTE_W 0x004ULL
#define PTE_X 0x008ULL
#define PTE_U 0x010ULL
#define PTE_A 0x040ULL
#define PTE_D 0x080ULL

#define PPN_MASK ((1ULL << 44) - 1)
#define GPA_PAGE_MASK ((1ULL << 38) - 1)
#define MODE_SV48 9

enum xlate { XLATE_BARE, XLATE_S, XLATE_VS, XLATE_G, XLATE_VSG };

/* Leaf found by one stage */
typedef struct {
    uint64_t pte;
    int level;
} stage_leaf;

/* Fault found by a walk */
typedef struct {
    int result;
    uint64_t gpa_page;
    int implicit_access;
} walk_fault;

static uint64_t pte_ppn(uint64_t pte)
{
    return (pte >> 10) & PPN_MASK;
}

static uint64_t level_mask(int level)
{
    return (1ULL << (9 * level)) - 1;
}

static int size_of_level(int level)
{
    return level > CPT_SIZE_1G ? CPT_SIZE_1G : level;
}

/* Page number translated through a leaf at its level */
static uint64_t leaf_output(const stage_leaf *leaf, uint64_t page)
{
    uint64_t mask = level_mask(leaf->level);

    return (pte_ppn(leaf->pte) & ~mask) | (page & mask);
}

/* Access-independent PTE checks */
static int pte_malformed(uint64_t pte, int level)
{
    int leaf = (pte & (PTE_R | PTE_X)) != 0;

    if (!(pte & PTE_V))
        return 1;
    if ((pte & PTE_W) && !(pte & PTE_R))
        return 1;
    if (pte >> 54)
        return 1;
    if (!leaf)
        return level == 0 || (pte & (PTE_D | PTE_A | PTE_U)) != 0;
    return (pte_ppn(pte) & level_mask(level)) != 0;
}

static int read_pte(uint64_t pa, uint64_t *pte, int *reads)
{
    int resp = cpt_model_mem_error(pa);

    (*reads)++;
    if (resp == 2 || resp == 3)
        return CPT_RESULT_ACCESS_FAULT;
    *pte = cpt_model_mem_read(pa);
    return CPT_RESULT_OK;
}

static uint64_t walk_index(uint64_t address, int g_stage, int level)
{
    if (level == 3)
        return (address >> 39) & (g_stage ? 0x7ff : 0x1ff);
    return (address >> (12 + 9 * level)) & 0x1ff;
}

/* One G-stage walk of a GPA. Malformed tables come back as guest-page faults. */
static int walk_g(uint64_t root_ppn, uint64_t gpa, stage_leaf *leaf, int *reads)
{
    uint64_t table = root_ppn;
    int level;

    if (gpa >> 50)
        return CPT_RESULT_GUEST_PAGE_FAULT;

    for (level = 3; level >= 0; level--) {
        uint64_t pte = 0;

        if (read_pte((table << 12) + walk_index(gpa, 1, level) * 8, &pte, reads) != CPT_RESULT_OK)
            return CPT_RESULT_ACCESS_FAULT;
        if (pte_malformed(pte, level))
            return CPT_RESULT_GUEST_PAGE_FAULT;
        if (pte & (PTE_R | PTE_X)) {
            leaf->pte = pte;
            leaf->level = level;
            return CPT_RESULT_OK;
        }
        table = pte_ppn(pte);
    }
    return CPT_RESULT_GUEST_PAGE_FAULT;
}

/* Stage-1 walk. With g_root set, every table address is a GPA that is first
   translated as an implicit read (G leaf needs R, U and A, and MXR does not
   apply because the read is not an explicit load). */
static int walk_s1(uint64_t root_ppn, uint64_t va, const uint64_t *g_root,
                   stage_leaf *leaf, walk_fault *fault, int *reads)
{
    uint64_t table = root_ppn;
    int level;

    for (level = 3; level >= 0; level--) {
        uint64_t address = (table << 12) + walk_index(va, 0, level) * 8;
        uint64_t pte = 0;

        if (g_root != NULL) {
            stage_leaf g_leaf;
            int result = walk_g(*g_root, address, &g_leaf, reads);

            if (result == CPT_RESULT_OK &&
                (g_leaf.pte & (PTE_R | PTE_U | PTE_A)) != (PTE_R | PTE_U | PTE_A))
                result = CPT_RESULT_GUEST_PAGE_FAULT;
            if (result != CPT_RESULT_OK) {
                fault->result = result;
                if (result == CPT_RESULT_GUEST_PAGE_FAULT) {
                    fault->gpa_page = (address >> 12) & GPA_PAGE_MASK;
                    fault->implicit_access = 1;
                }
                return result;
            }
            address = (leaf_output(&g_leaf, address >> 12) << 12) | (address & 0xfff);
        }

        if (read_pte(address, &pte, reads) != CPT_RESULT_OK) {
            fault->result = CPT_RESULT_ACCESS_FAULT;
            return fault->result;
        }
        if (pte_malformed(pte, level)) {
            fault->result = CPT_RESULT_PAGE_FAULT;
            return fault->result;
        }
        if (pte & (PTE_R | PTE_X)) {
            leaf->pte = pte;
            leaf->level = level;
            return CPT_RESULT_OK;
        }
        table = pte_ppn(pte);
    }
    fault->result = CPT_RESULT_PAGE_FAULT;
    return fault->result;
}

/* Permission checks */

static int rwx_allowed(uint64_t pte, int access, int mxr)
{
    switch (access) {
    case CPT_ACCESS_LOAD:
        return (pte & PTE_R) || (mxr && (pte & PTE_X));
    case CPT_ACCESS_STORE:
        return (pte & PTE_W) != 0;
    default:
        return (pte & PTE_X) != 0;
    }
}

static int ad_allowed(uint64_t pte, int access)
{
    if (!(pte & PTE_A))
        return 0;
    return access != CPT_ACCESS_STORE || (pte & PTE_D);
}

int cpt_model_stage1_allowed(uint64_t pte, int access, int priv, int sum, int mxr)
{
    if (priv == CPT_PRIV_U && !(pte & PTE_U))
        return 0;
    if (priv == CPT_PRIV_S && (pte & PTE_U) && (access == CPT_ACCESS_FETCH || !sum))
        return 0;
    return rwx_allowed(pte, access, mxr) && ad_allowed(pte, access);
}

int cpt_model_gstage_allowed(uint64_t pte, int access, int mxr)
{
    return (pte & PTE_U) && rwx_allowed(pte, access, mxr) && ad_allowed(pte, access);
}

static int mode_is_sv48(uint64_t csr)
{
    return (csr >> 60) == MODE_SV48;
}

static enum xlate select_xlate(uint64_t satp, uint64_t vsatp, uint64_t hgatp, int virt)
{
    if (!virt)
        return mode_is_sv48(satp) ? XLATE_S : XLATE_BARE;
    if (mode_is_sv48(vsatp))
        return mode_is_sv48(hgatp) ? XLATE_VSG : XLATE_VS;
    return mode_is_sv48(hgatp) ? XLATE_G : XLATE_BARE;
}

static int va_canonical(uint64_t va_page)
{
    uint64_t top = va_page >> 35;

    return top == 0 || top == 0x1ffff;
}

void cpt_model_translate(
    uint64_t satp, uint64_t vsatp, uint64_t hgatp,
    uint64_t va_page,
    int access,
    int priv,
    int virt, int sum, int mxr, int vmxr,
    int *result,
    uint64_t *ppn, int *size,
    int *perm_s1, int *perm_g,
    uint64_t *gpa_page, int *implicit_access,
    int *reads)
{
    enum xlate xlate = select_xlate(satp, vsatp, hgatp, virt);
    int has_s1 = xlate == XLATE_S || xlate == XLATE_VS || xlate == XLATE_VSG;
    int has_g = xlate == XLATE_G || xlate == XLATE_VSG;
    uint64_t g_root = hgatp & PPN_MASK & ~3ULL;
    walk_fault early = { CPT_RESULT_OK, 0, 0 };
    walk_fault late = { CPT_RESULT_OK, 0, 0 };
    stage_leaf s1_leaf = { 0, 0 };
    stage_leaf g_leaf = { 0, 0 };
    uint64_t gpa = 0;
    uint64_t out_ppn = 0;
    int out_size = CPT_SIZE_4K;

    va_page &= (1ULL << 52) - 1;

    *result = CPT_RESULT_OK;
    *ppn = 0;
    *size = CPT_SIZE_4K;
    *perm_s1 = 0;
    *perm_g = 0;
    *gpa_page = 0;
    *implicit_access = 0;
    *reads = 0;

    /* Bare */
    if (xlate == XLATE_BARE) {
        if (va_page >> 44)
            *result = CPT_RESULT_ACCESS_FAULT;
        else
            *ppn = va_page;
        return;
    }

    /* Lookup-time faults */
    if (has_s1 && !va_canonical(va_page)) {
        *result = CPT_RESULT_PAGE_FAULT;
        return;
    }
    if (xlate == XLATE_G && (va_page >> 38)) {
        *result = CPT_RESULT_GUEST_PAGE_FAULT;
        *gpa_page = va_page & GPA_PAGE_MASK;
        return;
    }

    /* Walk, independent of the access */
    if (has_s1) {
        uint64_t root = (xlate == XLATE_S ? satp : vsatp) & PPN_MASK;

        walk_s1(root, va_page << 12, xlate == XLATE_VSG ? &g_root : NULL,
                &s1_leaf, &early, reads);
        if (early.result == CPT_RESULT_OK) {
            out_ppn = leaf_output(&s1_leaf, va_page);
            out_size = size_of_level(s1_leaf.level);
        }
    }

    if (has_g && early.result == CPT_RESULT_OK) {
        walk_fault *fault = xlate == XLATE_G ? &early : &late;
        int g_result;

        gpa = xlate == XLATE_G ? va_page : out_ppn;
        g_result = walk_g(g_root, gpa << 12, &g_leaf, reads);
        if (g_result != CPT_RESULT_OK) {
            fault->result = g_result;
            if (g_result == CPT_RESULT_GUEST_PAGE_FAULT)
                fault->gpa_page = gpa & GPA_PAGE_MASK;
        } else {
            int g_size = size_of_level(g_leaf.level);

            out_ppn = leaf_output(&g_leaf, gpa);
            if (xlate == XLATE_G || g_size < out_size)
                out_size = g_size;
        }
    }

    /* Faults and checks in priority order */
    if (early.result != CPT_RESULT_OK) {
        *result = early.result;
        *gpa_page = early.gpa_page;
        *implicit_access = early.implicit_access;
        return;
    }
    if (has_s1 && !cpt_model_stage1_allowed(s1_leaf.pte, access, priv, sum, virt ? (mxr || vmxr) : mxr)) {
        *result = CPT_RESULT_PAGE_FAULT;
        return;
    }
    if (late.result != CPT_RESULT_OK) {
        *result = late.result;
        *gpa_page = late.gpa_page;
        return;
    }
    if (has_g && !cpt_model_gstage_allowed(g_leaf.pte, access, mxr)) {
        *result = CPT_RESULT_GUEST_PAGE_FAULT;
        *gpa_page = gpa & GPA_PAGE_MASK;
        return;
    }

    *ppn = out_ppn;
    *size = out_size;
    if (has_s1)
        *perm_s1 = (int)((s1_leaf.pte >> 1) & 0x7f);
    if (has_g)
        *perm_g = (int)((g_leaf.pte >> 1) & 0x7f);
}
