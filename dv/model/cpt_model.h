/* Copertino-TLB transaction-level reference model, DPI-C entry points */

#ifndef CPT_MODEL_H
#define CPT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Response codes */
enum {
    CPT_RESULT_OK = 0,
    CPT_RESULT_PAGE_FAULT = 1,
    CPT_RESULT_GUEST_PAGE_FAULT = 2,
    CPT_RESULT_ACCESS_FAULT = 3
};

enum { CPT_ACCESS_LOAD = 0, CPT_ACCESS_STORE = 1, CPT_ACCESS_FETCH = 2 };
enum { CPT_PRIV_U = 0, CPT_PRIV_S = 1 };
enum { CPT_SIZE_4K = 0, CPT_SIZE_2M = 1, CPT_SIZE_1G = 2 };

/* Sparse memory and AXI error map */
void     cpt_model_reset(void);
void     cpt_model_mem_write(uint64_t pa, uint64_t data);
uint64_t cpt_model_mem_read(uint64_t pa);
void     cpt_model_mem_set_error(uint64_t pa, int resp);
int      cpt_model_mem_error(uint64_t pa);

/* Page-table builder. alloc_table returns CPT_MODEL_NO_TABLE when the
   region is exhausted or was never set up. */
#define CPT_MODEL_NO_TABLE UINT64_MAX

void     cpt_model_alloc_init(uint64_t base, uint64_t limit);
uint64_t cpt_model_alloc_table(int pages);
int      cpt_model_set_pte(uint64_t root_ppn, int g_stage, uint64_t va, int level, uint64_t pte);

/* Host address of the PTE at a level on the path of va, following the tables
   as written, or CPT_MODEL_NO_TABLE where an entry above is not a pointer.
   Table addresses are taken as host addresses at both stages. */
uint64_t cpt_model_pte_address(uint64_t root_ppn, int g_stage, uint64_t va, int level);

/* Reference translation */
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
    int *reads);

/* Shootdown commands. A command travels as three words: cmd_t bits 111:76
   (op, stage_vs, asid_all, vmid_all, asid, vmid), first_page and last_page. */
enum {
    CPT_OP_INV_RANGE = 1,
    CPT_OP_INV_ASID = 2,
    CPT_OP_INV_GPA = 3,
    CPT_OP_INV_VMID = 4,
    CPT_OP_INV_ALL = 5
};

/* Stage of a cached translation */
enum { CPT_STAGE_S = 0, CPT_STAGE_VS = 1, CPT_STAGE_G = 2, CPT_STAGE_VSG = 3 };

void cpt_model_fence_command(int kind, uint64_t rs1, int rs1_zero, int rs2, int rs2_zero,
                             int vmid_now, uint64_t *header, uint64_t *first_page,
                             uint64_t *last_page);
void cpt_model_apb_command(uint32_t base_lo, uint32_t base_hi, uint32_t len_lo, uint32_t len_hi,
                           uint32_t asid_reg, uint32_t vmid_reg, uint32_t op_reg,
                           uint64_t *header, uint64_t *first_page, uint64_t *last_page);
void cpt_model_l1_span(uint64_t header, uint64_t first_page, uint64_t last_page,
                       uint64_t *l1_first_page, uint64_t *l1_last_page);
int  cpt_model_command_covers(uint64_t header, uint64_t first_page, uint64_t last_page,
                              int stage, int asid, int vmid, int global, uint64_t span_first,
                              uint64_t span_last);

/* Ordering rule. update writes a PTE and keeps the old value pending, described by the
   stage, context and leaf span of the translations it changes. retire drops the pending
   changes up to serial issued_after that a completed command covers. variants gives the
   number of other memories a response may have used, which variant_apply sets up in turn
   and variant_restore undoes. */
uint64_t cpt_model_update(uint64_t pa, uint64_t value, int stage, int asid, int vmid,
                          int global, uint64_t span_first, uint64_t span_last);
uint64_t cpt_model_update_serial(void);
int      cpt_model_pending_changes(void);
int      cpt_model_retire(uint64_t header, uint64_t first_page, uint64_t last_page,
                          uint64_t issued_after);
void     cpt_model_retire_all(void);
int      cpt_model_variants(void);
void     cpt_model_variant_apply(int variant);
void     cpt_model_variant_restore(void);

/* Permission checks of a leaf, shared by the walk and the range answer */
int cpt_model_stage1_allowed(uint64_t pte, int access, int priv, int sum, int mxr);
int cpt_model_gstage_allowed(uint64_t pte, int access, int mxr);

/* Range tables. Roots are range_root_t values: enable in bit 50, node address bits 55:6 in
   bits 49:0. The error codes are the ERROR register bits. */
enum {
    CPT_RANGE_ERROR_MALFORMED = 1,
    CPT_RANGE_ERROR_AXI = 2,
    CPT_RANGE_ERROR_DEPTH = 4
};

/* The search that a fill for va_page starts. Returns 1 when it fills an entry, with the
   entry's span in lookup pages, offset, permissions, stage and the host addresses of the
   leaves it came from. *error is the ERROR bit that the search sets, or 0. */
int cpt_model_range_search(uint64_t satp, uint64_t vsatp, uint64_t hgatp, uint64_t root_s,
                           uint64_t root_vs, uint64_t root_g, uint64_t va_page, int virt,
                           int *stage, uint64_t *first_page, uint64_t *last_page,
                           uint64_t *offset, int *perm_s1, int *perm_g, uint64_t *leaf,
                           uint64_t *g_leaf, int *error);

/* Answer of a hit on the entry that the search for va_page fills. Returns 0 when there is no
   such entry or when the hit goes to the walker (a failed G-stage check). */
int cpt_model_range_translate(uint64_t satp, uint64_t vsatp, uint64_t hgatp, uint64_t root_s,
                              uint64_t root_vs, uint64_t root_g, uint64_t va_page, int access,
                              int priv, int virt, int sum, int mxr, int vmxr, int *result,
                              uint64_t *ppn, int *perm_s1, int *perm_g, int *stage,
                              uint64_t *first_page, uint64_t *last_page, uint64_t *leaf,
                              uint64_t *g_leaf);

/* Host addresses of the nodes the last search read, in order */
int      cpt_model_range_path_length(void);
uint64_t cpt_model_range_path(int index);

/* Range-table builder: descriptors in any order, then a tree whose deepest path has depth
   nodes. Child and root addresses are host addresses plus address_delta. */
void     cpt_model_range_begin(uint64_t seed);
void     cpt_model_range_add(uint64_t first_page, uint64_t last_page, uint64_t attribute);
uint64_t cpt_model_range_build(int depth, uint64_t address_delta);
int      cpt_model_range_node_count(void);
uint64_t cpt_model_range_node(int index, int *leaf, int *depth);

/* A constant of the register header, by its name */
uint32_t cpt_model_register(const char *name);

#ifdef __cplusplus
}
#endif

#endif
