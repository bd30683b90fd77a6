#ifndef DHK_REGS_H
#define DHK_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define DHK_REG_ID             0x000u
#define DHK_REG_CTRL           0x004u
#define DHK_REG_STATUS         0x008u
#define DHK_REG_IRQ_STATUS     0x00Cu
#define DHK_REG_IRQ_ENABLE     0x010u
#define DHK_REG_DESC_BASE      0x014u
#define DHK_REG_DESC_SIZE      0x018u
#define DHK_REG_DESC_TAIL      0x01Cu
#define DHK_REG_DESC_HEAD      0x020u
#define DHK_REG_COMP_BASE      0x024u
#define DHK_REG_COMP_SIZE      0x028u
#define DHK_REG_COMP_HEAD      0x02Cu
#define DHK_REG_COMP_COUNT     0x030u
#define DHK_REG_KEYBUS_TIMEOUT 0x034u
#define DHK_REG_KEYBUS_LOCK    0x038u

/* RESET AND FIXED VALUES */
#define DHK_ID_VALUE             0x44484B31u /* "DHK1" */
#define DHK_KEYBUS_TIMEOUT_RESET 0x00010000u

/* CTRL */
#define DHK_CTRL_ABORT_SHIFT      0u
#define DHK_CTRL_ABORT_MASK       (0x1u << DHK_CTRL_ABORT_SHIFT)
#define DHK_CTRL_SOFT_RESET_SHIFT 1u
#define DHK_CTRL_SOFT_RESET_MASK  (0x1u << DHK_CTRL_SOFT_RESET_SHIFT)
#define DHK_CTRL_ZEROIZE_SHIFT    8u
#define DHK_CTRL_ZEROIZE_MASK     (0xFu << DHK_CTRL_ZEROIZE_SHIFT)

/* STATUS */
#define DHK_STATUS_BUSY_SHIFT        0u
#define DHK_STATUS_BUSY_MASK         (0x1u << DHK_STATUS_BUSY_SHIFT)
#define DHK_STATUS_FATAL_SHIFT       1u
#define DHK_STATUS_FATAL_MASK        (0x1u << DHK_STATUS_FATAL_SHIFT)
#define DHK_STATUS_SWEEP_SHIFT       2u
#define DHK_STATUS_SWEEP_MASK        (0x1u << DHK_STATUS_SWEEP_SHIFT)
#define DHK_STATUS_FAULT_SHIFT       3u
#define DHK_STATUS_FAULT_MASK        (0x1u << DHK_STATUS_FAULT_SHIFT)
#define DHK_STATUS_QUEUED_SHIFT      4u
#define DHK_STATUS_QUEUED_MASK       (0xFu << DHK_STATUS_QUEUED_SHIFT)
#define DHK_STATUS_SLOT_VALID_SHIFT  8u
#define DHK_STATUS_SLOT_VALID_MASK   (0xFu << DHK_STATUS_SLOT_VALID_SHIFT)
#define DHK_STATUS_SLOT_POLICY_SHIFT 12u
#define DHK_STATUS_SLOT_POLICY_MASK  (0xFu << DHK_STATUS_SLOT_POLICY_SHIFT)

/* IRQ_STATUS AND IRQ_ENABLE */
#define DHK_IRQ_DONE_SHIFT  0u
#define DHK_IRQ_DONE_MASK   (0x1u << DHK_IRQ_DONE_SHIFT)
#define DHK_IRQ_ERROR_SHIFT 1u
#define DHK_IRQ_ERROR_MASK  (0x1u << DHK_IRQ_ERROR_SHIFT)
#define DHK_IRQ_FATAL_SHIFT 2u
#define DHK_IRQ_FATAL_MASK  (0x1u << DHK_IRQ_FATAL_SHIFT)

/* RING REGISTERS */
#define DHK_DESC_BASE_ALIGN   32u
#define DHK_COMP_BASE_ALIGN   16u
#define DHK_RING_SIZE_MASK    0xFu
#define DHK_RING_LOG2_MAX     8u
#define DHK_RING_COUNT_MASK   0xFFFFu
#define DHK_KEYBUS_LOCK_MASK  0x1u
#define DHK_QUEUE_DEPTH       8u
#define DHK_KEYSLOTS          4u

/* OPCODES */
#define DHK_OP_KEYGEN  1u
#define DHK_OP_IMPORT  2u
#define DHK_OP_ENCAPS  3u
#define DHK_OP_DECAPS  4u
#define DHK_OP_ZEROIZE 5u

/* PARAMETER SETS */
#define DHK_PSET_512  0u
#define DHK_PSET_768  1u
#define DHK_PSET_1024 2u

/* OUTPUT POLICY */
#define DHK_POLICY_MEMORY 0u
#define DHK_POLICY_KEYBUS 1u

/* STATUS CODES */
#define DHK_ST_OK             0u
#define DHK_ST_ABORTED        1u
#define DHK_ST_BAD_DESCRIPTOR 2u
#define DHK_ST_SLOT_EMPTY     3u
#define DHK_ST_DMA_READ       4u
#define DHK_ST_DMA_WRITE      5u
#define DHK_ST_EK_MODULUS     6u
#define DHK_ST_HASH_MISMATCH  7u
#define DHK_ST_KEYBUS_TIMEOUT 8u
#define DHK_ST_ES_FAILURE     9u
#define DHK_ST_RNG_UNDERFLOW  10u
#define DHK_ST_XOF_LIMIT      11u

/* DESCRIPTOR */
struct dhk_desc {
  uint32_t word0;
  uint32_t in_addr;  /* 16-byte aligned */
  uint32_t out_addr; /* 16-byte aligned */
  uint32_t key_addr; /* 32-byte aligned */
  uint32_t reserved[4];
};

#define DHK_DESC_BYTES        32u
#define DHK_BUF_ALIGN         16u
#define DHK_KEY_ALIGN         32u
#define DHK_DESC_OPCODE_SHIFT 0u
#define DHK_DESC_OPCODE_MASK  (0xFu << DHK_DESC_OPCODE_SHIFT)
#define DHK_DESC_PSET_SHIFT   4u
#define DHK_DESC_PSET_MASK    (0x3u << DHK_DESC_PSET_SHIFT)
#define DHK_DESC_SLOT_SHIFT   8u
#define DHK_DESC_SLOT_MASK    (0x3u << DHK_DESC_SLOT_SHIFT)
#define DHK_DESC_POLICY_SHIFT 12u
#define DHK_DESC_POLICY_MASK  (0x1u << DHK_DESC_POLICY_SHIFT)
#define DHK_DESC_TAG_SHIFT    16u
#define DHK_DESC_TAG_MASK     (0xFFFFu << DHK_DESC_TAG_SHIFT)
#define DHK_DESC_RSVD_MASK    0x0000ECC0u /* bits 15:13, 11:10 and 7:6 must be zero */

#define DHK_DESC_WORD0(opcode, pset, slot, policy, tag)                      \
  ((((uint32_t)(opcode) << DHK_DESC_OPCODE_SHIFT) & DHK_DESC_OPCODE_MASK) |  \
   (((uint32_t)(pset) << DHK_DESC_PSET_SHIFT) & DHK_DESC_PSET_MASK) |        \
   (((uint32_t)(slot) << DHK_DESC_SLOT_SHIFT) & DHK_DESC_SLOT_MASK) |        \
   (((uint32_t)(policy) << DHK_DESC_POLICY_SHIFT) & DHK_DESC_POLICY_MASK) |  \
   (((uint32_t)(tag) << DHK_DESC_TAG_SHIFT) & DHK_DESC_TAG_MASK))

/* COMPLETION RECORD */
struct dhk_comp {
  uint32_t word0;
  uint32_t word1;
  uint32_t reserved[2]; /* written as zero */
};

#define DHK_COMP_BYTES         16u
#define DHK_COMP_STATUS_SHIFT  0u
#define DHK_COMP_STATUS_MASK   (0xFFu << DHK_COMP_STATUS_SHIFT)
#define DHK_COMP_OPCODE_SHIFT  8u
#define DHK_COMP_OPCODE_MASK   (0xFu << DHK_COMP_OPCODE_SHIFT)
#define DHK_COMP_SLOT_SHIFT    12u
#define DHK_COMP_SLOT_MASK     (0x3u << DHK_COMP_SLOT_SHIFT)
#define DHK_COMP_TAG_SHIFT     16u
#define DHK_COMP_TAG_MASK      (0xFFFFu << DHK_COMP_TAG_SHIFT)
#define DHK_COMP_SEQ_SHIFT     0u
#define DHK_COMP_SEQ_MASK      (0xFFFFu << DHK_COMP_SEQ_SHIFT)

#define DHK_FIELD(word, name) (((word) & DHK_##name##_MASK) >> DHK_##name##_SHIFT)

/* ENCODED SIZES IN BYTES */
#define DHK_K_BYTES 32u
#define DHK_EK_BYTES(k) (384u * (uint32_t)(k) + 32u)
#define DHK_DK_BYTES(k) (768u * (uint32_t)(k) + 96u)
#define DHK_CT_BYTES(k, du, dv) (32u * ((uint32_t)(du) * (uint32_t)(k) + (uint32_t)(dv)))

#ifdef __cplusplus
static_assert(sizeof(struct dhk_desc) == DHK_DESC_BYTES, "descriptor size");
static_assert(sizeof(struct dhk_comp) == DHK_COMP_BYTES, "completion size");
#else
_Static_assert(sizeof(struct dhk_desc) == DHK_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct dhk_comp) == DHK_COMP_BYTES, "completion size");
#endif

#endif
