/* Fribourg-LLC registers */

#ifndef FRB_REGS_H
#define FRB_REGS_H

#include <stdint.h>

/* Register offsets */
#define FRB_REG_ID                  0x000u
#define FRB_REG_STATUS              0x004u
#define FRB_REG_IRQ_STATUS          0x008u
#define FRB_REG_IRQ_ENABLE          0x00Cu
#define FRB_REG_PART_MASK(p)        (0x020u + 4u * (unsigned)(p))
#define FRB_REG_PART_MODE(p)        (0x040u + 4u * (unsigned)(p))
#define FRB_REG_SKETCH_CTRL         0x080u
#define FRB_REG_SKETCH_EPOCH        0x084u
#define FRB_REG_SLOT_CMD            0x088u
#define FRB_REG_SLOT_STATUS         0x08Cu
#define FRB_REG_SLOT_INDEX          0x090u
#define FRB_REG_SLOT_DATA           0x094u
#define FRB_REG_STASH_CTRL          0x0C0u
#define FRB_REG_STASH_BASE_LO       0x0C4u
#define FRB_REG_STASH_BASE_HI       0x0C8u
#define FRB_REG_STASH_SIZE          0x0CCu
#define FRB_REG_STASH_PROD          0x0D0u
#define FRB_REG_STASH_CONS          0x0D4u
#define FRB_REG_STASH_DROP          0x0D8u
#define FRB_REG_STASH_MALFORMED     0x0DCu
#define FRB_REG_MAINT_CMD           0x100u
#define FRB_REG_MAINT_START_LO      0x104u
#define FRB_REG_MAINT_START_HI      0x108u
#define FRB_REG_MAINT_END_LO        0x10Cu
#define FRB_REG_MAINT_END_HI        0x110u
#define FRB_REG_MAINT_STATUS        0x114u
#define FRB_REG_CNT_HIT             0x180u
#define FRB_REG_CNT_MISS            0x184u
#define FRB_REG_CNT_WB              0x188u
#define FRB_REG_CNT_WB_ERR          0x18Cu
#define FRB_REG_CNT_FILL_ERR        0x190u
#define FRB_REG_CNT_DIGEST_DROP     0x194u
#define FRB_REG_CNT_UPDATE_DROP     0x198u

#define FRB_NUM_PARTS               8u
#define FRB_BLOCK_ID                0x46524201u

/* Engine register windows, [base, end) */
#define FRB_SKETCH_WINDOW_BASE      0x080u
#define FRB_SKETCH_WINDOW_END       0x0C0u
#define FRB_STASH_WINDOW_BASE       0x0C0u
#define FRB_STASH_WINDOW_END        0x100u
#define FRB_MAINT_WINDOW_BASE       0x100u
#define FRB_MAINT_WINDOW_END        0x180u

/* Reset values that are not zero */
#define FRB_PART_MASK_RESET         0x0000FFFFu
#define FRB_PART_MODE_RESET         0x00000002u
#define FRB_STASH_SIZE_RESET        0x00000001u
#define FRB_GEOMETRY_RESET          0x00000006u

/* STATUS */
#define FRB_STATUS_INIT_DONE        (1u << 0)
#define FRB_STATUS_MAINT_BUSY       (1u << 1)
#define FRB_STATUS_STASH_READY      (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define FRB_IRQ_WB_ERR              (1u << 0)
#define FRB_IRQ_FILL_ERR            (1u << 1)
#define FRB_IRQ_MAINT_DONE          (1u << 2)
#define FRB_IRQ_STASH_DROP          (1u << 3)
#define FRB_IRQ_DIGEST_DROP         (1u << 4)
#define FRB_IRQ_SLOT_IDLE           (1u << 5)
#define FRB_IRQ_SLOT_READY          (1u << 6)
#define FRB_IRQ_STASH_MALFORMED     (1u << 7)
#define FRB_IRQ_UPDATE_DROP         (1u << 8)
#define FRB_IRQ_ALL                 0x1FFu

/* PART_MASKp */
#define FRB_PART_MASK_WAYS_MASK     0xFFFFu

/* PART_MODEp */
#define FRB_PART_MODE_LANE_SHIFT    0
#define FRB_PART_MODE_LANE_MASK     (3u << FRB_PART_MODE_LANE_SHIFT)
#define FRB_PART_MODE_ADD_SHIFT     2
#define FRB_PART_MODE_ADD_MASK      (3u << FRB_PART_MODE_ADD_SHIFT)

#define FRB_LANE_8                  0u
#define FRB_LANE_16                 1u
#define FRB_LANE_32                 2u

#define FRB_ADD_WRAP                0u
#define FRB_ADD_USAT                1u
#define FRB_ADD_SSAT                2u

#define FRB_PART_MODE(lane, add) \
  ((((unsigned)(lane)) << FRB_PART_MODE_LANE_SHIFT) | \
   (((unsigned)(add)) << FRB_PART_MODE_ADD_SHIFT))

/* SKETCH_CTRL and SKETCH_EPOCH */
#define FRB_SKETCH_CTRL_ENABLE      (1u << 0)
#define FRB_SKETCH_EPOCH_MASK       0xFFFFu

/* SLOT_CMD */
#define FRB_SLOT_CMD_CMD_SHIFT      0
#define FRB_SLOT_CMD_CMD_MASK       (3u << FRB_SLOT_CMD_CMD_SHIFT)
#define FRB_SLOT_CMD_SLOT_SHIFT     4
#define FRB_SLOT_CMD_SLOT_MASK      (1u << FRB_SLOT_CMD_SLOT_SHIFT)

#define FRB_SLOT_CMD_NOP            0u
#define FRB_SLOT_CMD_ARM            1u
#define FRB_SLOT_CMD_RETIRE         2u

#define FRB_SLOT_CMD(cmd, slot) \
  ((((unsigned)(cmd)) << FRB_SLOT_CMD_CMD_SHIFT) | \
   (((unsigned)(slot)) << FRB_SLOT_CMD_SLOT_SHIFT))

/* SLOT_STATUS */
#define FRB_SLOT_STATUS_STATE_SHIFT(slot)  (4u * (unsigned)(slot))
#define FRB_SLOT_STATUS_STATE_MASK(slot)   (7u << FRB_SLOT_STATUS_STATE_SHIFT(slot))
#define FRB_SLOT_STATUS_NEXT        (1u << 8)
#define FRB_SLOT_STATUS_SWAP_WAIT   (1u << 9)

#define FRB_SLOT_IDLE               0u
#define FRB_SLOT_CLEARING           1u
#define FRB_SLOT_READY              2u
#define FRB_SLOT_ACTIVE             3u
#define FRB_SLOT_RETIRING           4u

/* SLOT_INDEX */
#define FRB_SLOT_INDEX_WORD_SHIFT   0
#define FRB_SLOT_INDEX_WORD_MASK    (0x3Fu << FRB_SLOT_INDEX_WORD_SHIFT)
#define FRB_SLOT_INDEX_SLOT_SHIFT   8
#define FRB_SLOT_INDEX_SLOT_MASK    (1u << FRB_SLOT_INDEX_SLOT_SHIFT)

#define FRB_SLOT_INDEX(slot, word) \
  ((((unsigned)(slot)) << FRB_SLOT_INDEX_SLOT_SHIFT) | \
   (((unsigned)(word)) << FRB_SLOT_INDEX_WORD_SHIFT))

/* Slot configuration words behind SLOT_DATA */
#define FRB_SLOT_WORD_BASE_LO       0x00u
#define FRB_SLOT_WORD_BASE_HI       0x01u
#define FRB_SLOT_WORD_GEOMETRY      0x02u
#define FRB_SLOT_WORD_SIGN_SEED(r)  (0x04u + (unsigned)(r))
#define FRB_SLOT_WORD_H3(r, w)      (0x10u + 12u * (unsigned)(r) + (unsigned)(w))
#define FRB_SLOT_H3_WORDS           12u
#define FRB_SKETCH_ROWS             4u

#define FRB_SLOT_BASE_LO_MASK       0xFFFFFF00u
#define FRB_SLOT_BASE_HI_MASK       0x000000FFu

#define FRB_GEOMETRY_K_SHIFT        0
#define FRB_GEOMETRY_K_MASK         (0xFu << FRB_GEOMETRY_K_SHIFT)
#define FRB_GEOMETRY_TYPE_SHIFT     4
#define FRB_GEOMETRY_TYPE_MASK      (1u << FRB_GEOMETRY_TYPE_SHIFT)
#define FRB_GEOMETRY_PART_SHIFT     8
#define FRB_GEOMETRY_PART_MASK      (7u << FRB_GEOMETRY_PART_SHIFT)
#define FRB_GEOMETRY_LANE_SHIFT     16
#define FRB_GEOMETRY_LANE_MASK      (3u << FRB_GEOMETRY_LANE_SHIFT)
#define FRB_GEOMETRY_ADD_SHIFT      18
#define FRB_GEOMETRY_ADD_MASK       (3u << FRB_GEOMETRY_ADD_SHIFT)

#define FRB_SKETCH_COUNT_MIN        0u
#define FRB_SKETCH_COUNT_SKETCH     1u
#define FRB_SKETCH_K_MIN            6u
#define FRB_SKETCH_K_MAX            12u

#define FRB_GEOMETRY(k, type, part) \
  ((((unsigned)(k)) << FRB_GEOMETRY_K_SHIFT) | \
   (((unsigned)(type)) << FRB_GEOMETRY_TYPE_SHIFT) | \
   (((unsigned)(part)) << FRB_GEOMETRY_PART_SHIFT))

/* STASH_CTRL */
#define FRB_STASH_CTRL_ENABLE       (1u << 0)
#define FRB_STASH_CTRL_PART_SHIFT   4
#define FRB_STASH_CTRL_PART_MASK    (7u << FRB_STASH_CTRL_PART_SHIFT)

/* STASH_BASE, STASH_SIZE and ring pointers */
#define FRB_STASH_BASE_LO_MASK      0xFFFFFF80u
#define FRB_STASH_BASE_HI_MASK      0x000000FFu
#define FRB_STASH_SIZE_N_MASK       0xFu
#define FRB_STASH_N_MIN             1u
#define FRB_STASH_N_MAX             14u
#define FRB_STASH_PTR_MASK          0xFFFFu
#define FRB_STASH_RECORD_BYTES      128u

/* MAINT_CMD */
#define FRB_MAINT_CMD_OP_SHIFT      0
#define FRB_MAINT_CMD_OP_MASK       (3u << FRB_MAINT_CMD_OP_SHIFT)
#define FRB_MAINT_CMD_SCOPE_SHIFT   4
#define FRB_MAINT_CMD_SCOPE_MASK    (1u << FRB_MAINT_CMD_SCOPE_SHIFT)
#define FRB_MAINT_CMD_PART_SHIFT    8
#define FRB_MAINT_CMD_PART_MASK     (7u << FRB_MAINT_CMD_PART_SHIFT)
#define FRB_MAINT_CMD_START         (1u << 31)

#define FRB_MAINT_CLEAN             0u
#define FRB_MAINT_INVALIDATE        1u
#define FRB_MAINT_CLEAN_INVALIDATE  2u
#define FRB_MAINT_ZERO              3u

#define FRB_MAINT_SCOPE_PART        0u
#define FRB_MAINT_SCOPE_RANGE       1u

#define FRB_MAINT_CMD(op, scope, part) \
  ((((unsigned)(op)) << FRB_MAINT_CMD_OP_SHIFT) | \
   (((unsigned)(scope)) << FRB_MAINT_CMD_SCOPE_SHIFT) | \
   (((unsigned)(part)) << FRB_MAINT_CMD_PART_SHIFT) | FRB_MAINT_CMD_START)

#define FRB_MAINT_ADDR_LO_MASK      0xFFFFFFC0u
#define FRB_MAINT_START_HI_MASK     0x000000FFu
#define FRB_MAINT_END_HI_MASK       0x000001FFu
/* Set in MAINT_END_HI, the end is 2^40 whatever the other end bits hold */
#define FRB_MAINT_END_HI_TOP        (1u << 8)

/* MAINT_*_HI word of a byte address; an end of 2^40 gives FRB_MAINT_END_HI_TOP */
static inline uint32_t frb_maint_hi(uint64_t byte_addr)
{
  return (uint32_t)(byte_addr >> 32) & FRB_MAINT_END_HI_MASK;
}

/* MAINT_STATUS */
#define FRB_MAINT_STATUS_BUSY       (1u << 0)
#define FRB_MAINT_STATUS_DONE       (1u << 1)
#define FRB_MAINT_STATUS_ERR        (1u << 2)

/* Addresses */
#define FRB_ADDR_BITS               40u
#define FRB_LINE_BYTES              64u

/* Slice of a line address: XOR of its seventeen 2-bit groups */
static inline unsigned frb_slice_of(uint64_t line_addr)
{
  unsigned slice = 0;
  for (unsigned group = 0; group < 17u; group++) {
    slice ^= (unsigned)(line_addr >> (2u * group)) & 3u;
  }
  return slice;
}

/* Bytes in a lane of the given LANE code */
static inline unsigned frb_lane_bytes(unsigned lane)
{
  return 1u << lane;
}

/* Bytes of a sketch bank */
static inline uint64_t frb_sketch_bank_bytes(unsigned k, unsigned lane)
{
  return (uint64_t)FRB_SKETCH_ROWS * frb_lane_bytes(lane) * ((uint64_t)1 << k);
}

/*
 * Byte address of counter `counter` of row `row` in a bank at `base` (aligned
 * to 256 bytes) with 2^k counters a row of `lane_bytes` bytes each. Row r
 * takes the line of each 256-byte group that lives in slice r. The counter
 * is taken modulo 2^k, as the hash that selects it is.
 */
static inline uint64_t frb_sketch_counter_addr(uint64_t base, unsigned k,
                                               unsigned lane_bytes, unsigned row,
                                               uint32_t counter)
{
  uint64_t byte_index = (uint64_t)(counter & ((1u << k) - 1u)) * lane_bytes;
  uint64_t group = byte_index >> 6;
  uint64_t offset = byte_index & 63u;
  uint64_t first_line = (base >> 6) + 4u * group;
  uint64_t line = first_line | ((row ^ frb_slice_of(first_line)) & 3u);
  return (line << 6) + offset;
}

#endif
