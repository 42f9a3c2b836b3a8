/* Shootdown commands, their coverage, and memory history for the ordering rule */

#include <stdlib.h>

#include "cpt_model.h"

#define PAGE_MASK_38 ((1ULL << 38) - 1)
#define VPN_MASK ((1ULL << 36) - 1)
#define SPAN_512G ((1ULL << 27) - 1)
#define ADDRESS_TOP ((1ULL << 50) - 1)

enum { FENCE_SFENCE_VMA = 0, FENCE_HFENCE_VVMA = 1, FENCE_HFENCE_GVMA = 2, FENCE_RESERVED = 3 };

typedef struct {
    int op;
    int stage_vs;
    int asid_all;
    int vmid_all;
    int asid;
    int vmid;
    uint64_t first_page;
    uint64_t last_page;
} command;

/* The header word is cmd_t bits 111:76 */
static command unpack(uint64_t header, uint64_t first_page, uint64_t last_page)
{
    command cmd;

    cmd.op = (int)((header >> 33) & 7);
    cmd.stage_vs = (int)((header >> 32) & 1);
    cmd.asid_all = (int)((header >> 31) & 1);
    cmd.vmid_all = (int)((header >> 30) & 1);
    cmd.asid = (int)((header >> 14) & 0xffff);
    cmd.vmid = (int)(header & 0x3fff);
    cmd.first_page = first_page & PAGE_MASK_38;
    cmd.last_page = last_page & PAGE_MASK_38;
    return cmd;
}

static void pack(const command *cmd, uint64_t *header, uint64_t *first_page,
                 uint64_t *last_page)
{
    *header = ((uint64_t)cmd->op << 33) | ((uint64_t)cmd->stage_vs << 32) |
              ((uint64_t)cmd->asid_all << 31) | ((uint64_t)cmd->vmid_all << 30) |
              ((uint64_t)cmd->asid << 14) | (uint64_t)cmd->vmid;
    *first_page = cmd->first_page;
    *last_page = cmd->last_page;
}

static void set_command(command *cmd, int op, int stage_vs, int asid_all, int vmid_all,
                        int asid, int vmid, uint64_t first_page, uint64_t last_page)
{
    cmd->op = op;
    cmd->stage_vs = stage_vs;
    cmd->asid_all = asid_all;
    cmd->vmid_all = vmid_all;
    cmd->asid = asid & 0xffff;
    cmd->vmid = vmid & 0x3fff;
    cmd->first_page = first_page & PAGE_MASK_38;
    cmd->last_page = last_page & PAGE_MASK_38;
}

/* Fence mapping */
void cpt_model_fence_command(int kind, uint64_t rs1, int rs1_zero, int rs2, int rs2_zero,
                             int vmid_now, uint64_t *header, uint64_t *first_page,
                             uint64_t *last_page)
{
    command value;
    command *cmd = &value;
    uint64_t page;

    /* The reserved kind is applied as INV_ALL, whatever rs1 and rs2 hold */
    if (kind == FENCE_RESERVED) {
        set_command(cmd, CPT_OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0);
        pack(cmd, header, first_page, last_page);
        return;
    }

    if (kind == FENCE_HFENCE_GVMA) {
        page = (rs1 >> 10) & PAGE_MASK_38;
        if (rs1_zero)
            set_command(cmd, CPT_OP_INV_VMID, 0, 0, rs2_zero, 0, rs2, 0, 0);
        else
            set_command(cmd, CPT_OP_INV_GPA, 0, 0, rs2_zero, 0, rs2, page, page);
        pack(cmd, header, first_page, last_page);
        return;
    }

    /* SFENCE.VMA with V=0 is stage S; HFENCE.VVMA is stage VS of the current VMID */
    page = (rs1 >> 12) & VPN_MASK;
    if (rs1_zero)
        set_command(cmd, CPT_OP_INV_ASID, kind == FENCE_HFENCE_VVMA, rs2_zero, 0, rs2, vmid_now,
                    0, 0);
    else
        set_command(cmd, CPT_OP_INV_RANGE, kind == FENCE_HFENCE_VVMA, rs2_zero, 0, rs2,
                    vmid_now, page, page);
    pack(cmd, header, first_page, last_page);
}

/* Command pushed by a CMD_OP write, from the staged registers */
void cpt_model_apb_command(uint32_t base_lo, uint32_t base_hi, uint32_t len_lo, uint32_t len_hi,
                           uint32_t asid_reg, uint32_t vmid_reg, uint32_t op_reg,
                           uint64_t *header, uint64_t *first_page, uint64_t *last_page)
{
    command value;
    command *cmd = &value;
    uint64_t base = ((uint64_t)(base_hi & 0x3ffff) << 32) | (base_lo & 0xfffff000u);
    uint64_t length = ((uint64_t)(len_hi & 0x7ffff) << 32) | len_lo;
    int op = (int)(op_reg & 7);
    uint64_t first;
    uint64_t last;
    uint64_t end;

    first = op == CPT_OP_INV_GPA ? (base >> 12) & PAGE_MASK_38 : (base >> 12) & VPN_MASK;
    if (length == 0) {
        last = first;
    } else {
        end = base + length - 1;
        if (end > ADDRESS_TOP || end < base)
            end = ADDRESS_TOP;
        last = (end >> 12) & PAGE_MASK_38;
    }
    set_command(cmd, op, (op_reg >> 4) & 1, (asid_reg >> 16) & 1, (vmid_reg >> 16) & 1,
                (int)(asid_reg & 0xffff), (int)(vmid_reg & 0x3fff), first, last);
    pack(cmd, header, first_page, last_page);
}

/* INV_RANGE and INV_ASID reach the L1 widened to 512 GiB boundaries */
void cpt_model_l1_span(uint64_t header, uint64_t first_page, uint64_t last_page,
                       uint64_t *l1_first_page, uint64_t *l1_last_page)
{
    command cmd = unpack(header, first_page, last_page);

    *l1_first_page = cmd.first_page;
    *l1_last_page = cmd.last_page;
    if (cmd.op == CPT_OP_INV_RANGE || cmd.op == CPT_OP_INV_ASID) {
        *l1_first_page = cmd.first_page & ~SPAN_512G;
        *l1_last_page = (cmd.last_page | SPAN_512G) & PAGE_MASK_38;
    }
}

static int spans_overlap(uint64_t first_a, uint64_t last_a, uint64_t first_b, uint64_t last_b)
{
    return first_a <= last_b && first_b <= last_a;
}

/* Whether a command drops every cached copy of a translation of the given stage, context
   and leaf span (VA pages for S, VS and VS+G, GPA pages for G) */
static int covers(const command *cmd, int stage, int asid, int vmid,
                             int global, uint64_t span_first, uint64_t span_last)
{
    int vmid_match = cmd->vmid_all || cmd->vmid == (vmid & 0x3fff);
    int asid_match = cmd->asid_all || (cmd->asid == (asid & 0xffff) && !global);

    switch (cmd->op) {
    case CPT_OP_INV_ALL:
        return 1;
    case CPT_OP_INV_RANGE:
    case CPT_OP_INV_ASID:
        if (cmd->stage_vs ? !(stage == CPT_STAGE_VS || stage == CPT_STAGE_VSG) ||
                                cmd->vmid != (vmid & 0x3fff)
                          : stage != CPT_STAGE_S)
            return 0;
        if (!asid_match)
            return 0;
        return cmd->op == CPT_OP_INV_ASID ||
               spans_overlap(cmd->first_page, cmd->last_page, span_first, span_last);
    case CPT_OP_INV_GPA:
        if (!vmid_match)
            return 0;
        if (stage == CPT_STAGE_VSG)
            return 1;
        return stage == CPT_STAGE_G &&
               spans_overlap(cmd->first_page, cmd->last_page, span_first, span_last);
    case CPT_OP_INV_VMID:
        return stage != CPT_STAGE_S && vmid_match;
    default:
        return 0;
    }
}

int cpt_model_command_covers(uint64_t header, uint64_t first_page, uint64_t last_page,
                             int stage, int asid, int vmid, int global, uint64_t span_first,
                             uint64_t span_last)
{
    command cmd = unpack(header, first_page, last_page);

    return covers(&cmd, stage, asid, vmid, global, span_first, span_last);
}

/* Memory history. Every PTE change that software makes stays pending, with the value it
   replaced, until a command issued after it and covering it completes at the node. A
   response may use the memory as it is now or, for the addresses of pending changes, any
   value that was current since the oldest pending change. */

typedef struct {
    uint64_t serial;
    uint64_t address;
    uint64_t old_value;
    int stage;
    int asid;
    int vmid;
    int global;
    uint64_t span_first;
    uint64_t span_last;
} memory_change;

#define MAX_CHANGES 4096
#define MAX_VARIANT_ADDRESSES 32
#define MAX_FULL_VARIANTS 256

static memory_change changes[MAX_CHANGES];
static int change_count;
static uint64_t change_serial;

/* Addresses of pending changes and the values each may show */
static uint64_t variant_address[MAX_VARIANT_ADDRESSES];
static int variant_options[MAX_VARIANT_ADDRESSES];
static int variant_address_count;
static int variant_full;
static uint64_t saved_value[MAX_CHANGES];

uint64_t cpt_model_update(uint64_t pa, uint64_t value, int stage, int asid, int vmid,
                          int global, uint64_t span_first, uint64_t span_last)
{
    memory_change *change;

    if (change_count == MAX_CHANGES)
        abort();
    change = &changes[change_count++];
    change->serial = ++change_serial;
    change->address = pa & ~7ULL;
    change->old_value = cpt_model_mem_read(pa);
    change->stage = stage;
    change->asid = asid;
    change->vmid = vmid;
    change->global = global;
    change->span_first = span_first;
    change->span_last = span_last;
    cpt_model_mem_write(pa, value);
    return change->serial;
}

uint64_t cpt_model_update_serial(void)
{
    return change_serial;
}

int cpt_model_pending_changes(void)
{
    return change_count;
}

int cpt_model_retire(uint64_t header, uint64_t first_page, uint64_t last_page,
                     uint64_t issued_after)
{
    command value = unpack(header, first_page, last_page);
    const command *cmd = &value;
    int kept = 0;
    int retired = 0;
    int index;

    for (index = 0; index < change_count; index++) {
        memory_change *change = &changes[index];
        if (change->serial <= issued_after &&
            covers(cmd, change->stage, change->asid, change->vmid,
                                     change->global, change->span_first, change->span_last))
            retired++;
        else
            changes[kept++] = *change;
    }
    change_count = kept;
    return retired;
}

void cpt_model_retire_all(void)
{
    change_count = 0;
}

/* Old values of one address, oldest first */
static int old_values_of(uint64_t address, uint64_t *values, int limit)
{
    int count = 0;
    int index;

    for (index = 0; index < change_count && count < limit; index++)
        if (changes[index].address == address)
            values[count++] = changes[index].old_value;
    return count;
}

/* Number of memory variants besides the current one. With few pending addresses every
   combination of their values is tried. With more, only the memory as it was before each
   pending change is tried, because the combinations grow too fast. */
int cpt_model_variants(void)
{
    uint64_t values[64];
    int total = 1;
    int index;
    int other;

    variant_address_count = 0;
    for (index = 0; index < change_count; index++) {
        int known = 0;
        for (other = 0; other < variant_address_count; other++)
            known |= variant_address[other] == changes[index].address;
        if (known)
            continue;
        if (variant_address_count == MAX_VARIANT_ADDRESSES) {
            total = MAX_FULL_VARIANTS + 1;
            break;
        }
        variant_address[variant_address_count] = changes[index].address;
        variant_options[variant_address_count] =
            1 + old_values_of(changes[index].address, values, 64);
        total *= variant_options[variant_address_count];
        if (total > MAX_FULL_VARIANTS)
            total = MAX_FULL_VARIANTS + 1;
        variant_address_count++;
    }
    variant_full = total <= MAX_FULL_VARIANTS;
    return variant_full ? total - 1 : change_count;
}

void cpt_model_variant_apply(int variant)
{
    uint64_t values[64];
    int index;

    for (index = 0; index < change_count; index++)
        saved_value[index] = cpt_model_mem_read(changes[index].address);

    if (variant_full) {
        int code = variant + 1;
        for (index = 0; index < variant_address_count; index++) {
            int choice = code % variant_options[index];
            code /= variant_options[index];
            if (choice > 0) {
                old_values_of(variant_address[index], values, 64);
                cpt_model_mem_write(variant_address[index], values[choice - 1]);
            }
        }
        return;
    }

    /* Memory before pending change number variant: undo it and every later one */
    for (index = change_count - 1; index >= variant; index--)
        cpt_model_mem_write(changes[index].address, changes[index].old_value);
}

void cpt_model_variant_restore(void)
{
    int index;

    for (index = 0; index < change_count; index++)
        cpt_model_mem_write(changes[index].address, saved_value[index]);
}

/* Register map, from the header that software uses */

#include <stdio.h>
#include <string.h>

#include "../../rtl/cpt_regs.h"

#define REGISTER_ENTRY(name) { #name, name }

static const struct {
    const char *name;
    uint32_t value;
} register_table[] = {
    REGISTER_ENTRY(CPT_REG_ID),
    REGISTER_ENTRY(CPT_REG_NODE_ID),
    REGISTER_ENTRY(CPT_REG_CMD_BASE_LO),
    REGISTER_ENTRY(CPT_REG_CMD_BASE_HI),
    REGISTER_ENTRY(CPT_REG_CMD_LEN_LO),
    REGISTER_ENTRY(CPT_REG_CMD_LEN_HI),
    REGISTER_ENTRY(CPT_REG_CMD_ASID),
    REGISTER_ENTRY(CPT_REG_CMD_VMID),
    REGISTER_ENTRY(CPT_REG_CMD_OP),
    REGISTER_ENTRY(CPT_REG_SUBMIT_SEQ),
    REGISTER_ENTRY(CPT_REG_COMPLETE_SEQ),
    REGISTER_ENTRY(CPT_REG_STATUS),
    REGISTER_ENTRY(CPT_REG_FAIL_ACK),
    REGISTER_ENTRY(CPT_REG_IRQ_STATUS),
    REGISTER_ENTRY(CPT_REG_IRQ_ENABLE),
    REGISTER_ENTRY(CPT_REG_TIMEOUT),
    REGISTER_ENTRY(CPT_REG_ERROR),
    REGISTER_ENTRY(CPT_ID_RESET),
    REGISTER_ENTRY(CPT_CMD_BASE_LO_MASK),
    REGISTER_ENTRY(CPT_CMD_BASE_HI_MASK),
    REGISTER_ENTRY(CPT_CMD_LEN_HI_MASK),
    REGISTER_ENTRY(CPT_CMD_ASID_MASK),
    REGISTER_ENTRY(CPT_CMD_ASID_ALL),
    REGISTER_ENTRY(CPT_CMD_VMID_MASK),
    REGISTER_ENTRY(CPT_CMD_VMID_ALL),
    REGISTER_ENTRY(CPT_CMD_OP_MASK),
    REGISTER_ENTRY(CPT_CMD_OP_STAGE_VS),
    REGISTER_ENTRY(CPT_SEQ_MASK),
    REGISTER_ENTRY(CPT_STATUS_QUEUE_COUNT_MASK),
    REGISTER_ENTRY(CPT_STATUS_IN_FLIGHT),
    REGISTER_ENTRY(CPT_STATUS_PURGING),
    REGISTER_ENTRY(CPT_STATUS_FAIL_PENDING),
    REGISTER_ENTRY(CPT_IRQ_COMPLETE),
    REGISTER_ENTRY(CPT_IRQ_FAILED),
    REGISTER_ENTRY(CPT_IRQ_MASK),
};

uint32_t cpt_model_register(const char *name)
{
    size_t index;

    for (index = 0; index < sizeof register_table / sizeof register_table[0]; index++)
        if (strcmp(register_table[index].name, name) == 0)
            return register_table[index].value;
    fprintf(stderr, "cpt_model: no register constant %s\n", name);
    abort();
}
