/* Sparse memory, AXI error map and page-table builder */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cpt_model.h"

/* Word map */

typedef struct {
    uint64_t key;
    uint64_t value;
    int used;
} word_slot;

typedef struct {
    word_slot *slots;
    size_t capacity;
    size_t count;
} word_map;

static word_map memory_words;
static word_map error_words;

static uint64_t alloc_next_ppn;
static uint64_t alloc_limit_ppn;

static size_t word_hash(uint64_t key, size_t capacity)
{
    key ^= key >> 33;
    key *= 0xff51afd7ed558ccdULL;
    key ^= key >> 33;
    return (size_t)key & (capacity - 1);
}

static void map_clear(word_map *map)
{
    free(map->slots);
    map->slots = NULL;
    map->capacity = 0;
    map->count = 0;
}

static word_slot *map_find(const word_map *map, uint64_t key)
{
    size_t index;

    if (map->capacity == 0)
        return NULL;
    index = word_hash(key, map->capacity);
    while (map->slots[index].used) {
        if (map->slots[index].key == key)
            return &map->slots[index];
        index = (index + 1) & (map->capacity - 1);
    }
    return NULL;
}

static void map_insert(word_map *map, uint64_t key, uint64_t value);

static void map_grow(word_map *map)
{
    word_map bigger;
    size_t index;

    bigger.capacity = map->capacity ? map->capacity * 2 : 1024;
    bigger.count = 0;
    bigger.slots = calloc(bigger.capacity, sizeof(word_slot));
    if (bigger.slots == NULL) {
        fprintf(stderr, "cpt_model: out of memory for the word map\n");
        abort();
    }
    for (index = 0; index < map->capacity; index++)
        if (map->slots[index].used)
            map_insert(&bigger, map->slots[index].key, map->slots[index].value);
    free(map->slots);
    *map = bigger;
}

static void map_insert(word_map *map, uint64_t key, uint64_t value)
{
    word_slot *slot = map_find(map, key);
    size_t index;

    if (slot != NULL) {
        slot->value = value;
        return;
    }
    if (2 * (map->count + 1) > map->capacity)
        map_grow(map);
    index = word_hash(key, map->capacity);
    while (map->slots[index].used)
        index = (index + 1) & (map->capacity - 1);
    map->slots[index].used = 1;
    map->slots[index].key = key;
    map->slots[index].value = value;
    map->count++;
}

/* Memory and error map */

void cpt_model_reset(void)
{
    map_clear(&memory_words);
    map_clear(&error_words);
    alloc_next_ppn = 0;
    alloc_limit_ppn = 0;
}

void cpt_model_mem_write(uint64_t pa, uint64_t data)
{
    map_insert(&memory_words, pa >> 3, data);
}

uint64_t cpt_model_mem_read(uint64_t pa)
{
    const word_slot *slot = map_find(&memory_words, pa >> 3);

    return slot ? slot->value : 0;
}

void cpt_model_mem_set_error(uint64_t pa, int resp)
{
    map_insert(&error_words, pa >> 3, (uint64_t)(resp & 3));
}

int cpt_model_mem_error(uint64_t pa)
{
    const word_slot *slot = map_find(&error_words, pa >> 3);

    return slot ? (int)slot->value : 0;
}

/* Table allocator */

void cpt_model_alloc_init(uint64_t base, uint64_t limit)
{
    alloc_next_ppn = (base + 0xfff) >> 12;
    alloc_limit_ppn = limit >> 12;
}

uint64_t cpt_model_alloc_table(int pages)
{
    uint64_t ppn;
    uint64_t word;

    if (pages < 1)
        return CPT_MODEL_NO_TABLE;

    ppn = (alloc_next_ppn + (uint64_t)pages - 1) / (uint64_t)pages * (uint64_t)pages;
    if (ppn + (uint64_t)pages > alloc_limit_ppn || ppn < alloc_next_ppn)
        return CPT_MODEL_NO_TABLE;
    alloc_next_ppn = ppn + (uint64_t)pages;

    for (word = 0; word < (uint64_t)pages * 512; word++)
        cpt_model_mem_write((ppn << 12) + word * 8, 0);
    return ppn;
}

/* Table builder */

#define PTE_V 0x001ULL
#define PTE_R 0x002ULL
#define PTE_X 0x008ULL
#define PTE_PPN_MASK ((1ULL << 44) - 1)

static uint64_t table_index(uint64_t va, int g_stage, int level)
{
    if (level == 3)
        return (va >> 39) & (g_stage ? 0x7ff : 0x1ff);
    return (va >> (12 + 9 * level)) & 0x1ff;
}

int cpt_model_set_pte(uint64_t root_ppn, int g_stage, uint64_t va, int level, uint64_t pte)
{
    uint64_t table = root_ppn;
    int step;

    if (level < 0 || level > 3)
        return -1;

    for (step = 3; step > level; step--) {
        uint64_t address = (table << 12) + table_index(va, g_stage, step) * 8;
        uint64_t entry = cpt_model_mem_read(address);

        /* A zero entry is free. Any other entry must be a pointer (V=1, R=X=0). */
        if (entry == 0) {
            table = cpt_model_alloc_table(1);
            if (table == CPT_MODEL_NO_TABLE)
                return -1;
            cpt_model_mem_write(address, (table << 10) | PTE_V);
        } else if ((entry & PTE_V) && !(entry & (PTE_R | PTE_X))) {
            table = (entry >> 10) & PTE_PPN_MASK;
        } else {
            return -1;
        }
    }

    cpt_model_mem_write((table << 12) + table_index(va, g_stage, level) * 8, pte);
    return 0;
}

uint64_t cpt_model_pte_address(uint64_t root_ppn, int g_stage, uint64_t va, int level)
{
    uint64_t table = root_ppn;
    int step;

    if (level < 0 || level > 3)
        return CPT_MODEL_NO_TABLE;

    for (step = 3; step > level; step--) {
        uint64_t entry = cpt_model_mem_read((table << 12) + table_index(va, g_stage, step) * 8);

        if (!(entry & PTE_V) || (entry & (PTE_R | PTE_X)))
            return CPT_MODEL_NO_TABLE;
        table = (entry >> 10) & PTE_PPN_MASK;
    }
    return (table << 12) + table_index(va, g_stage, level) * 8;
}
