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

#ifdef __cplusplus
}
#endif

#endif
