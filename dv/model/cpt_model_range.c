/* Range tables: the search the range walker makes, the answer of a range hit, and a builder */

#include <stdlib.h>

#include "cpt_model.h"

#define PPN_MASK ((1ULL << 44) - 1)
#define PAGE_MASK_38 ((1ULL << 38) - 1)
#define VPN_LIMIT (1ULL << 36)
#define NODE_MASK 0x00ffffffffffffc0ULL
#define ROOT_ENABLE (1ULL << 50)
#define ROOT_NODE_MASK ((1ULL << 50) - 1)
#define MODE_SV48 9
#define DEPTH_MAX 8
#define PATH_MAX_NODES 64

/* Permission bits D A G U X W R of a descriptor */
#define PERM_R 0x01
#define PERM_U 0x08
#define PERM_A 0x20
#define PERM_NODE (PERM_R | PERM_A | PERM_U)

enum { SEARCH_FOUND, SEARCH_NONE, SEARCH_ERROR };

typedef struct {
    uint64_t first;
    uint64_t last;
    uint64_t offset;
    int perm;
    uint64_t leaf;
} descriptor;

/* G range that translates VS node addresses, reused while it covers the next node */
typedef struct {
    uint64_t root;
    int valid;
    descriptor last;
} node_translation;

static uint64_t path_nodes[PATH_MAX_NODES];
static int path_length;

static int64_t signed_offset(uint64_t offset)
{
    offset &= PPN_MASK;
    return offset >= (1ULL << 43) ? (int64_t)offset - (int64_t)(1ULL << 44) : (int64_t)offset;
}

/* Node checks */

static int node_malformed(const uint64_t *word)
{
    uint64_t header = word[0];
    int leaf = (int)((header >> 1) & 1);
    int count = (int)((header >> 2) & 3);
    int index;

    if (!(header & 1) || (header >> 4))
        return 1;

    if (leaf) {
        if (count < 1 || count > 2)
            return 1;
        for (index = 0; index < count; index++) {
            uint64_t first = word[1 + 3 * index];
            uint64_t last = word[2 + 3 * index];
            uint64_t attribute = word[3 + 3 * index];

            if ((first >> 38) || (last >> 38) || last < first)
                return 1;
            if ((attribute >> 63) || ((attribute >> 44) & 0xfff))
                return 1;
        }
        return 0;
    }

    if (count < 1)
        return 1;
    for (index = 0; index < count; index++) {
        if (word[1 + index] >> 38)
            return 1;
        if (index > 0 && word[1 + index] <= word[index])
            return 1;
    }
    for (index = 0; index <= count; index++)
        if (word[4 + index] & ~NODE_MASK)
            return 1;
    return 0;
}

/* One eight-beat burst. Returns nonzero when a beat answers an error. */
static int node_read(uint64_t host, uint64_t *word)
{
    int error = 0;
    int beat;

    if (path_length < PATH_MAX_NODES)
        path_nodes[path_length++] = host;
    for (beat = 0; beat < 8; beat++) {
        int resp = cpt_model_mem_error(host + 8 * (uint64_t)beat);

        error |= resp == 2 || resp == 3;
        word[beat] = cpt_model_mem_read(host + 8 * (uint64_t)beat);
    }
    return error;
}

static int search_table(uint64_t root, uint64_t page, node_translation *translation,
                        descriptor *found, int *error);

/* Host address of a node: a VS node address is guest physical and goes through a G range */
static int node_host(uint64_t node, node_translation *translation, uint64_t *host, int *error)
{
    uint64_t gpa_page = node >> 12;
    int outcome;

    if (translation == NULL) {
        *host = node;
        return SEARCH_FOUND;
    }
    if (!translation->valid || gpa_page < translation->last.first ||
        gpa_page > translation->last.last) {
        translation->valid = 0;
        outcome = search_table(translation->root, gpa_page, NULL, &translation->last, error);
        if (outcome != SEARCH_FOUND)
            return outcome;
        translation->valid = 1;
    }

    /* The node read is an implicit G-stage access: R, A and U, or the search ends quietly */
    if ((translation->last.perm & PERM_NODE) != PERM_NODE)
        return SEARCH_NONE;
    *host = (((gpa_page + translation->last.offset) & PPN_MASK) << 12) | (node & 0xfff);
    return SEARCH_FOUND;
}

static int search_table(uint64_t root, uint64_t page, node_translation *translation,
                        descriptor *found, int *error)
{
    uint64_t node = root;
    int depth;

    for (depth = 1;; depth++) {
        uint64_t word[8];
        uint64_t host;
        int outcome = node_host(node, translation, &host, error);
        int count;
        int index;

        if (outcome != SEARCH_FOUND)
            return outcome;
        if (node_read(host, word)) {
            *error = CPT_RANGE_ERROR_AXI;
            return SEARCH_ERROR;
        }
        if (node_malformed(word)) {
            *error = CPT_RANGE_ERROR_MALFORMED;
            return SEARCH_ERROR;
        }
        count = (int)((word[0] >> 2) & 3);

        if (word[0] & 2) {
            for (index = 0; index < count; index++) {
                uint64_t first = word[1 + 3 * index];
                uint64_t last = word[2 + 3 * index];

                if (page >= first && page <= last) {
                    found->first = first;
                    found->last = last;
                    found->offset = word[3 + 3 * index] & PPN_MASK;
                    found->perm = (int)((word[3 + 3 * index] >> 56) & 0x7f);
                    found->leaf = host;
                    return SEARCH_FOUND;
                }
            }
            return SEARCH_NONE;
        }

        if (depth == DEPTH_MAX) {
            *error = CPT_RANGE_ERROR_DEPTH;
            return SEARCH_ERROR;
        }
        index = 0;
        while (index < count && word[1 + index] <= page)
            index++;
        node = word[4 + index] & NODE_MASK;
    }
}

static int mode_is_sv48(uint64_t csr)
{
    return (csr >> 60) == MODE_SV48;
}

static uint64_t root_address(uint64_t root)
{
    return (root & ROOT_NODE_MASK) << 6;
}

int cpt_model_range_search(uint64_t satp, uint64_t vsatp, uint64_t hgatp, uint64_t root_s,
                           uint64_t root_vs, uint64_t root_g, uint64_t va_page, int virt,
                           int *stage, uint64_t *first_page, uint64_t *last_page,
                           uint64_t *offset, int *perm_s1, int *perm_g, uint64_t *leaf,
                           uint64_t *g_leaf, int *error)
{
    int vs = virt && mode_is_sv48(vsatp);
    int g = virt && mode_is_sv48(hgatp);
    uint64_t page = va_page & (VPN_LIMIT - 1);
    descriptor first_stage;
    descriptor second_stage;
    node_translation translation;
    int outcome;

    path_length = 0;
    *stage = CPT_STAGE_S;
    *first_page = 0;
    *last_page = 0;
    *offset = 0;
    *perm_s1 = 0;
    *perm_g = 0;
    *leaf = 0;
    *g_leaf = 0;
    *error = 0;

    /* S, or VS with G-stage bare */
    if ((!virt && mode_is_sv48(satp)) || (vs && !g)) {
        uint64_t root = virt ? root_vs : root_s;

        if (!(root & ROOT_ENABLE))
            return 0;
        outcome = search_table(root_address(root), page, NULL, &first_stage, error);
        if (outcome != SEARCH_FOUND || first_stage.last >= VPN_LIMIT ||
            !(first_stage.perm & PERM_A))
            return 0;
        *stage = virt ? CPT_STAGE_VS : CPT_STAGE_S;
        *first_page = first_stage.first;
        *last_page = first_stage.last;
        *offset = first_stage.offset;
        *perm_s1 = first_stage.perm;
        *leaf = first_stage.leaf;
        return 1;
    }

    /* G alone, over the guest physical page */
    if (g && !vs) {
        if (!(root_g & ROOT_ENABLE))
            return 0;
        outcome = search_table(root_address(root_g), va_page & PAGE_MASK_38, NULL, &second_stage,
                               error);
        if (outcome != SEARCH_FOUND || second_stage.last >= VPN_LIMIT ||
            (second_stage.perm & (PERM_A | PERM_U)) != (PERM_A | PERM_U))
            return 0;
        *stage = CPT_STAGE_G;
        *first_page = second_stage.first;
        *last_page = second_stage.last;
        *offset = second_stage.offset;
        *perm_g = second_stage.perm;
        *g_leaf = second_stage.leaf;
        return 1;
    }

    /* VS over G: VS nodes through G ranges, then the G range of the GPA, intersected */
    if (vs && g) {
        int64_t offset_vs;
        int64_t low;
        int64_t high;
        uint64_t gpa_page;

        if (!(root_vs & ROOT_ENABLE) || !(root_g & ROOT_ENABLE))
            return 0;
        translation.root = root_address(root_g);
        translation.valid = 0;
        outcome = search_table(root_address(root_vs), page, &translation, &first_stage, error);
        if (outcome != SEARCH_FOUND || first_stage.last >= VPN_LIMIT)
            return 0;
        offset_vs = signed_offset(first_stage.offset);
        gpa_page = (uint64_t)((int64_t)page + offset_vs) & PPN_MASK;
        outcome = search_table(root_address(root_g), gpa_page, NULL, &second_stage, error);
        if (outcome != SEARCH_FOUND || !(first_stage.perm & PERM_A) ||
            (second_stage.perm & (PERM_A | PERM_U)) != (PERM_A | PERM_U))
            return 0;
        low = (int64_t)first_stage.first;
        if ((int64_t)second_stage.first - offset_vs > low)
            low = (int64_t)second_stage.first - offset_vs;
        high = (int64_t)first_stage.last;
        if ((int64_t)second_stage.last - offset_vs < high)
            high = (int64_t)second_stage.last - offset_vs;
        if (low < 0 || high < low || (uint64_t)high >= VPN_LIMIT)
            return 0;
        *stage = CPT_STAGE_VSG;
        *first_page = (uint64_t)low;
        *last_page = (uint64_t)high;
        *offset = (first_stage.offset + second_stage.offset) & PPN_MASK;
        *perm_s1 = first_stage.perm;
        *perm_g = second_stage.perm;
        *leaf = first_stage.leaf;
        *g_leaf = second_stage.leaf;
        return 1;
    }
    return 0;
}

int cpt_model_range_translate(uint64_t satp, uint64_t vsatp, uint64_t hgatp, uint64_t root_s,
                              uint64_t root_vs, uint64_t root_g, uint64_t va_page, int access,
                              int priv, int virt, int sum, int mxr, int vmxr, int *result,
                              uint64_t *ppn, int *perm_s1, int *perm_g, int *stage,
                              uint64_t *first_page, uint64_t *last_page, uint64_t *leaf,
                              uint64_t *g_leaf)
{
    uint64_t offset;
    uint64_t top = (va_page >> 35) & 0x1ffff;
    int error;
    int has_s1;
    int has_g;

    *result = CPT_RESULT_OK;
    *ppn = 0;
    va_page &= (1ULL << 52) - 1;

    if (!cpt_model_range_search(satp, vsatp, hgatp, root_s, root_vs, root_g, va_page, virt, stage,
                                first_page, last_page, &offset, perm_s1, perm_g, leaf, g_leaf,
                                &error))
        return 0;

    /* Faults decided at lookup come before any hit */
    has_s1 = *stage != CPT_STAGE_G;
    has_g = *stage == CPT_STAGE_G || *stage == CPT_STAGE_VSG;
    if (has_s1 && top != 0 && top != 0x1ffff)
        return 0;
    if (!has_s1 && (va_page >> 38))
        return 0;

    /* A failed stage-1 check answers at once, a failed G-stage check goes to the walker */
    if (has_s1 && !cpt_model_stage1_allowed(((uint64_t)*perm_s1 << 1) | 1, access, priv, sum,
                                            virt ? (mxr || vmxr) : mxr)) {
        *result = CPT_RESULT_PAGE_FAULT;
        *perm_s1 = 0;
        *perm_g = 0;
        return 1;
    }
    if (has_g && !cpt_model_gstage_allowed(((uint64_t)*perm_g << 1) | 1, access, mxr))
        return 0;

    *ppn = ((va_page & (has_s1 ? VPN_LIMIT - 1 : PAGE_MASK_38)) + offset) & PPN_MASK;
    return 1;
}

int cpt_model_range_path_length(void)
{
    return path_length;
}

uint64_t cpt_model_range_path(int index)
{
    return index >= 0 && index < path_length ? path_nodes[index] : 0;
}

/* Builder. Descriptors are added in any order, sorted by base, and laid out as a tree whose
   deepest path has the requested number of nodes. */

#define BUILD_MAX_DESCRIPTORS 256
#define BUILD_MAX_NODES 512

typedef struct {
    uint64_t first;
    uint64_t last;
    uint64_t attribute;
} build_descriptor;

static build_descriptor pending[BUILD_MAX_DESCRIPTORS];
static int pending_count;
static uint64_t built_node[BUILD_MAX_NODES];
static int built_leaf[BUILD_MAX_NODES];
static int built_depth[BUILD_MAX_NODES];
static int built_count;
static uint64_t build_page;
static int build_page_used;
static uint64_t build_delta;
static uint64_t build_random;
static int build_failed;

static uint64_t build_next(void)
{
    build_random ^= build_random >> 12;
    build_random ^= build_random << 25;
    build_random ^= build_random >> 27;
    return build_random * 0x2545f4914f6cdd1dULL;
}

static int build_pick(int low, int high)
{
    return low + (int)((build_next() >> 11) % (uint64_t)(high - low + 1));
}

static uint64_t build_node(int depth, int leaf)
{
    uint64_t host;

    if (build_page == CPT_MODEL_NO_TABLE || build_page_used == 64) {
        build_page = cpt_model_alloc_table(1);
        build_page_used = 0;
        if (build_page == CPT_MODEL_NO_TABLE) {
            build_failed = 1;
            return 0;
        }
    }
    host = (build_page << 12) + 64 * (uint64_t)build_page_used++;
    if (built_count < BUILD_MAX_NODES) {
        built_node[built_count] = host;
        built_leaf[built_count] = leaf;
        built_depth[built_count] = depth;
        built_count++;
    }
    return host;
}

static uint64_t capacity(int levels)
{
    uint64_t total = 2;

    while (--levels > 0 && total < BUILD_MAX_DESCRIPTORS)
        total *= 4;
    return total;
}

/* Subtree over pending[low, high), returning its node address as a parent holds it */
static uint64_t build_subtree(int low, int high, int depth, int levels, int deep)
{
    int count = high - low;
    uint64_t host;
    int index;

    if (levels == 1 || count == 1 || (count == 2 && !deep && build_pick(0, 1))) {
        int swap;

        if (count > 2) {
            build_failed = 1;
            count = 2;
        }
        host = build_node(depth, 1);
        if (build_failed)
            return 0;
        swap = count == 2 && build_pick(0, 1);
        cpt_model_mem_write(host, 1 | 2 | ((uint64_t)count << 2));
        for (index = 0; index < count; index++) {
            int slot = swap ? 1 - index : index;
            const build_descriptor *entry = &pending[low + index];

            cpt_model_mem_write(host + 8 + 24 * (uint64_t)slot, entry->first);
            cpt_model_mem_write(host + 16 + 24 * (uint64_t)slot, entry->last);
            cpt_model_mem_write(host + 24 + 24 * (uint64_t)slot, entry->attribute);
        }
        return host + build_delta;
    } else {
        int children;
        int children_max;
        int size[4];
        int deep_child;
        int start;
        int child_min = (int)((count + capacity(levels - 1) - 1) / capacity(levels - 1));

        if (child_min < 2)
            child_min = 2;
        children_max = count < 4 ? count : 4;
        if (deep && children_max > count - levels + 2)
            children_max = count - levels + 2 > child_min ? count - levels + 2 : child_min;
        children = build_pick(child_min, children_max);
        deep_child = build_pick(0, children - 1);
        for (index = 0; index < children; index++)
            size[index] = 1;
        if (deep) {
            int other = 0;

            size[deep_child] = count - (children - 1);
            while ((uint64_t)size[deep_child] > capacity(levels - 1)) {
                if (other != deep_child && (uint64_t)size[other] < capacity(levels - 1)) {
                    size[other]++;
                    size[deep_child]--;
                }
                other = (other + 1) % children;
            }
        } else {
            for (index = children; index < count; index++) {
                int child = build_pick(0, children - 1);
                while ((uint64_t)size[child] >= capacity(levels - 1))
                    child = (child + 1) % children;
                size[child]++;
            }
        }

        host = build_node(depth, 0);
        if (build_failed)
            return 0;
        cpt_model_mem_write(host, 1 | ((uint64_t)(children - 1) << 2));
        start = low;
        for (index = 0; index < children; index++) {
            uint64_t child;

            if (index > 0)
                cpt_model_mem_write(host + 8 * (uint64_t)index, pending[start].first);
            child = build_subtree(start, start + size[index], depth + 1, levels - 1,
                                  deep && index == deep_child);
            cpt_model_mem_write(host + 32 + 8 * (uint64_t)index, child);
            start += size[index];
        }
        return host + build_delta;
    }
}

static int by_first(const void *left, const void *right)
{
    const build_descriptor *a = left;
    const build_descriptor *b = right;

    return a->first < b->first ? -1 : a->first > b->first;
}

void cpt_model_range_begin(uint64_t seed)
{
    pending_count = 0;
    built_count = 0;
    build_random = seed ^ 0x9e3779b97f4a7c15ULL;
    if (build_random == 0)
        build_random = 1;
}

void cpt_model_range_add(uint64_t first_page, uint64_t last_page, uint64_t attribute)
{
    if (pending_count == BUILD_MAX_DESCRIPTORS)
        abort();
    pending[pending_count].first = first_page;
    pending[pending_count].last = last_page;
    pending[pending_count].attribute = attribute;
    pending_count++;
}

uint64_t cpt_model_range_build(int depth, uint64_t address_delta)
{
    uint64_t root;

    if (pending_count == 0 || depth < 1)
        return CPT_MODEL_NO_TABLE;
    qsort(pending, (size_t)pending_count, sizeof pending[0], by_first);
    build_page = CPT_MODEL_NO_TABLE;
    build_page_used = 0;
    build_delta = address_delta;
    build_failed = 0;
    built_count = 0;
    root = build_subtree(0, pending_count, 1, depth, 1);
    return build_failed ? CPT_MODEL_NO_TABLE : root;
}

int cpt_model_range_node_count(void)
{
    return built_count;
}

uint64_t cpt_model_range_node(int index, int *leaf, int *depth)
{
    if (index < 0 || index >= built_count) {
        *leaf = 0;
        *depth = 0;
        return CPT_MODEL_NO_TABLE;
    }
    *leaf = built_leaf[index];
    *depth = built_depth[index];
    return built_node[index];
}
