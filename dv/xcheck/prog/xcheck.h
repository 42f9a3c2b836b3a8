/* Case and table image layout shared by the generator output and the program */

#ifndef XCHECK_H
#define XCHECK_H

#include <stdint.h>

struct xcheck_word {
    uint64_t address;
    uint64_t value;
};

/* access, priv and result use the reference model's codes */
struct xcheck_case {
    const char *name;
    uint64_t satp, vsatp, hgatp;
    uint64_t va;
    int access, priv, virt, sum, mxr, vmxr;
    int result;
    uint64_t pa;
    uint64_t gpa_page;
    int implicit_access;
    uint64_t data;
};

extern const uint64_t xcheck_window[2];
extern const struct xcheck_word xcheck_words[];
extern const int xcheck_word_count;
extern const struct xcheck_case xcheck_cases[];
extern const int xcheck_case_count;

#endif
