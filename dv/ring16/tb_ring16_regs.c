/* Register map values for the ring testbench, looked up by name */

#include <string.h>
#include "../../rtl/cpt_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct register_entry {
  const char *name;
  unsigned value;
};

#define ENTRY(name) { #name, name }

static const struct register_entry register_entries[] = {
  ENTRY(CPT_REG_ID), ENTRY(CPT_REG_NODE_ID), ENTRY(CPT_REG_CMD_BASE_LO),
  ENTRY(CPT_REG_CMD_BASE_HI), ENTRY(CPT_REG_CMD_LEN_LO), ENTRY(CPT_REG_CMD_LEN_HI),
  ENTRY(CPT_REG_CMD_ASID), ENTRY(CPT_REG_CMD_VMID), ENTRY(CPT_REG_CMD_OP),
  ENTRY(CPT_REG_SUBMIT_SEQ), ENTRY(CPT_REG_COMPLETE_SEQ), ENTRY(CPT_REG_STATUS),
  ENTRY(CPT_REG_FAIL_ACK), ENTRY(CPT_REG_IRQ_STATUS), ENTRY(CPT_REG_IRQ_ENABLE),
  ENTRY(CPT_REG_TIMEOUT), ENTRY(CPT_REG_ERROR),
  ENTRY(CPT_ID_RESET), ENTRY(CPT_NODE_ID_MASK),
  ENTRY(CPT_CMD_BASE_LO_MASK), ENTRY(CPT_CMD_BASE_HI_MASK),
  ENTRY(CPT_CMD_ASID_ALL), ENTRY(CPT_CMD_VMID_ALL), ENTRY(CPT_CMD_OP_STAGE_VS),
  ENTRY(CPT_SEQ_MASK), ENTRY(CPT_SEQ_WINDOW),
  ENTRY(CPT_STATUS_QUEUE_COUNT_MASK), ENTRY(CPT_STATUS_QUEUE_FULL), ENTRY(CPT_STATUS_IN_FLIGHT),
  ENTRY(CPT_STATUS_PURGING), ENTRY(CPT_STATUS_FAIL_PENDING), ENTRY(CPT_STATUS_FAILED_SEQ_SHIFT),
  ENTRY(CPT_FAIL_ACK), ENTRY(CPT_IRQ_COMPLETE), ENTRY(CPT_IRQ_FAILED), ENTRY(CPT_IRQ_ERROR),
  ENTRY(CPT_ERROR_RING_PARTIAL), ENTRY(CPT_ERROR_RING_OPCODE),
};

/* Returns 1 and the value when the name is defined, 0 otherwise */
int tb_ring16_register(const char *name, unsigned *value) {
  size_t i;
  for (i = 0; i < sizeof(register_entries) / sizeof(register_entries[0]); i++) {
    if (strcmp(register_entries[i].name, name) == 0) {
      *value = register_entries[i].value;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
