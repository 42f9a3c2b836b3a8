/* Copertino-TLB register map */

#ifndef CPT_REGS_H
#define CPT_REGS_H

/* Offsets */
#define CPT_REG_ID              0x000u
#define CPT_REG_NODE_ID         0x004u
#define CPT_REG_CMD_BASE_LO     0x010u
#define CPT_REG_CMD_BASE_HI     0x014u
#define CPT_REG_CMD_LEN_LO      0x018u
#define CPT_REG_CMD_LEN_HI      0x01Cu
#define CPT_REG_CMD_ASID        0x020u
#define CPT_REG_CMD_VMID        0x024u
#define CPT_REG_CMD_OP          0x028u
#define CPT_REG_SUBMIT_SEQ      0x030u
#define CPT_REG_COMPLETE_SEQ    0x034u
#define CPT_REG_STATUS          0x038u
#define CPT_REG_FAIL_ACK        0x03Cu
#define CPT_REG_IRQ_STATUS      0x040u
#define CPT_REG_IRQ_ENABLE      0x044u
#define CPT_REG_TIMEOUT         0x048u
#define CPT_REG_ERROR           0x04Cu

/* Reset values */
#define CPT_ID_RESET            0x43540100u
#define CPT_CMD_BASE_LO_RESET   0x00000000u
#define CPT_CMD_BASE_HI_RESET   0x00000000u
#define CPT_CMD_LEN_LO_RESET    0x00000000u
#define CPT_CMD_LEN_HI_RESET    0x00000000u
#define CPT_CMD_ASID_RESET      0x00000000u
#define CPT_CMD_VMID_RESET      0x00000000u
#define CPT_SUBMIT_SEQ_RESET    0x00000000u
#define CPT_COMPLETE_SEQ_RESET  0x00000000u
#define CPT_STATUS_RESET        0x00000000u
#define CPT_IRQ_STATUS_RESET    0x00000000u
#define CPT_IRQ_ENABLE_RESET    0x00000000u
#define CPT_TIMEOUT_RESET       0x00000000u
#define CPT_ERROR_RESET         0x00000000u

/* ID */
#define CPT_ID_MAGIC_SHIFT      16u
#define CPT_ID_MAGIC_MASK       0xFFFF0000u
#define CPT_ID_MAJOR_SHIFT      8u
#define CPT_ID_MAJOR_MASK       0x0000FF00u
#define CPT_ID_MINOR_SHIFT      0u
#define CPT_ID_MINOR_MASK       0x000000FFu

/* NODE_ID */
#define CPT_NODE_ID_SHIFT       0u
#define CPT_NODE_ID_MASK        0x0000000Fu

/* Staging registers */
#define CPT_CMD_BASE_LO_SHIFT   12u
#define CPT_CMD_BASE_LO_MASK    0xFFFFF000u
#define CPT_CMD_BASE_HI_SHIFT   0u
#define CPT_CMD_BASE_HI_MASK    0x0003FFFFu
#define CPT_CMD_LEN_LO_SHIFT    0u
#define CPT_CMD_LEN_LO_MASK     0xFFFFFFFFu
#define CPT_CMD_LEN_HI_SHIFT    0u
#define CPT_CMD_LEN_HI_MASK     0x0007FFFFu
#define CPT_CMD_ASID_SHIFT      0u
#define CPT_CMD_ASID_MASK       0x0000FFFFu
#define CPT_CMD_ASID_ALL        0x00010000u
#define CPT_CMD_VMID_SHIFT      0u
#define CPT_CMD_VMID_MASK       0x00003FFFu
#define CPT_CMD_VMID_ALL        0x00010000u

/* CMD_OP */
#define CPT_CMD_OP_SHIFT        0u
#define CPT_CMD_OP_MASK         0x00000007u
#define CPT_CMD_OP_STAGE_VS     0x00000010u

/* Opcodes */
#define CPT_OP_INV_RANGE        1u
#define CPT_OP_INV_ASID         2u
#define CPT_OP_INV_GPA          3u
#define CPT_OP_INV_VMID         4u
#define CPT_OP_INV_ALL          5u

/* Sequence numbers */
#define CPT_SEQ_SHIFT           0u
#define CPT_SEQ_MASK            0x0000FFFFu

/* A push is refused while this many commands are past COMPLETE_SEQ */
#define CPT_SEQ_WINDOW          8u

/* STATUS */
#define CPT_STATUS_QUEUE_COUNT_SHIFT  0u
#define CPT_STATUS_QUEUE_COUNT_MASK   0x00000007u
#define CPT_STATUS_QUEUE_FULL         0x00000008u
#define CPT_STATUS_IN_FLIGHT          0x00000010u
#define CPT_STATUS_PURGING            0x00000020u
#define CPT_STATUS_FAIL_PENDING       0x00000040u
#define CPT_STATUS_FAILED_SEQ_SHIFT   16u
#define CPT_STATUS_FAILED_SEQ_MASK    0xFFFF0000u

/* FAIL_ACK */
#define CPT_FAIL_ACK                  0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define CPT_IRQ_COMPLETE              0x00000001u
#define CPT_IRQ_FAILED                0x00000002u
#define CPT_IRQ_ERROR                 0x00000004u
#define CPT_IRQ_MASK                  0x00000007u

/* ERROR */
#define CPT_ERROR_RANGE_MALFORMED     0x00000001u
#define CPT_ERROR_RANGE_AXI           0x00000002u
#define CPT_ERROR_RANGE_TOO_DEEP      0x00000004u
#define CPT_ERROR_RING_PARTIAL        0x00000008u
#define CPT_ERROR_RING_OPCODE         0x00000010u
#define CPT_ERROR_MASK                0x0000001Fu

/* TIMEOUT */
#define CPT_TIMEOUT_MASK              0x000FFFFFu

#endif
