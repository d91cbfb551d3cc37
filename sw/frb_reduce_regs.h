/* Fribourg-LLC reduction engine registers */

#ifndef FRB_REDUCE_REGS_H
#define FRB_REDUCE_REGS_H

#include <stdint.h>

/* Register offsets */
#define FRB_REDUCE_REG_ID               0x000u
#define FRB_REDUCE_REG_IRQ_STATUS       0x008u
#define FRB_REDUCE_REG_IRQ_ENABLE       0x00Cu
#define FRB_REDUCE_REG_CNT_ACCEPTED     0x010u
#define FRB_REDUCE_REG_CNT_RESULTS      0x014u
#define FRB_REDUCE_REG_CNT_RESENDS      0x018u
#define FRB_REDUCE_REG_CNT_DUPLICATES   0x01Cu
#define FRB_REDUCE_REG_CNT_MALFORMED    0x020u
#define FRB_REDUCE_REG_CNT_DISABLED     0x024u
#define FRB_REDUCE_REG_JOB_BASE         0x100u
#define FRB_REDUCE_REG_JOB_STRIDE       16u
#define FRB_REDUCE_REG_JOB_CFG(j)       (0x100u + 16u * (unsigned)(j))
#define FRB_REDUCE_REG_JOB_OP(j)        (0x104u + 16u * (unsigned)(j))
#define FRB_REDUCE_REG_JOB_CTRL(j)      (0x108u + 16u * (unsigned)(j))
#define FRB_REDUCE_REG_JOB_STATUS(j)    (0x10Cu + 16u * (unsigned)(j))

#define FRB_REDUCE_BLOCK_ID             0x46525201u
#define FRB_REDUCE_NUM_JOBS             8u
#define FRB_REDUCE_NUM_SLOTS            64u
#define FRB_REDUCE_MAX_WORKERS          32u
#define FRB_REDUCE_MAX_BEATS            8u
#define FRB_REDUCE_BEAT_BYTES           32u

/* Reset values that are not zero */
#define FRB_REDUCE_JOB_CFG_RESET        0x01010100u

/* IRQ_STATUS and IRQ_ENABLE */
#define FRB_REDUCE_IRQ_MALFORMED        (1u << 0)
#define FRB_REDUCE_IRQ_SATURATED        (1u << 1)
#define FRB_REDUCE_IRQ_CLEAR_DONE       (1u << 2)
#define FRB_REDUCE_IRQ_ALL              0x7u

/* JOB_CFGj */
#define FRB_REDUCE_JOB_CFG_BASE_SHIFT     0
#define FRB_REDUCE_JOB_CFG_BASE_MASK      (0x3Fu << FRB_REDUCE_JOB_CFG_BASE_SHIFT)
#define FRB_REDUCE_JOB_CFG_COUNT_SHIFT    8
#define FRB_REDUCE_JOB_CFG_COUNT_MASK     (0x7Fu << FRB_REDUCE_JOB_CFG_COUNT_SHIFT)
#define FRB_REDUCE_JOB_CFG_WORKERS_SHIFT  16
#define FRB_REDUCE_JOB_CFG_WORKERS_MASK   (0x3Fu << FRB_REDUCE_JOB_CFG_WORKERS_SHIFT)
#define FRB_REDUCE_JOB_CFG_BEATS_SHIFT    24
#define FRB_REDUCE_JOB_CFG_BEATS_MASK     (0xFu << FRB_REDUCE_JOB_CFG_BEATS_SHIFT)

#define FRB_REDUCE_JOB_CFG(base, count, workers, beats) \
  ((((unsigned)(base)) << FRB_REDUCE_JOB_CFG_BASE_SHIFT) | \
   (((unsigned)(count)) << FRB_REDUCE_JOB_CFG_COUNT_SHIFT) | \
   (((unsigned)(workers)) << FRB_REDUCE_JOB_CFG_WORKERS_SHIFT) | \
   (((unsigned)(beats)) << FRB_REDUCE_JOB_CFG_BEATS_SHIFT))

/* JOB_OPj */
#define FRB_REDUCE_JOB_OP_OP_SHIFT      0
#define FRB_REDUCE_JOB_OP_OP_MASK       (7u << FRB_REDUCE_JOB_OP_OP_SHIFT)
#define FRB_REDUCE_JOB_OP_LANE_SHIFT    4
#define FRB_REDUCE_JOB_OP_LANE_MASK     (3u << FRB_REDUCE_JOB_OP_LANE_SHIFT)

#define FRB_REDUCE_OP_SUM               0u
#define FRB_REDUCE_OP_SUM_SAT           1u
#define FRB_REDUCE_OP_MAX_S             2u
#define FRB_REDUCE_OP_MAX_U             3u
#define FRB_REDUCE_OP_MIN_S             4u
#define FRB_REDUCE_OP_MIN_U             5u

#define FRB_REDUCE_LANE_8               0u
#define FRB_REDUCE_LANE_16              1u
#define FRB_REDUCE_LANE_32              2u

#define FRB_REDUCE_JOB_OP(op, lane) \
  ((((unsigned)(op)) << FRB_REDUCE_JOB_OP_OP_SHIFT) | \
   (((unsigned)(lane)) << FRB_REDUCE_JOB_OP_LANE_SHIFT))

/* JOB_CTRLj */
#define FRB_REDUCE_JOB_CTRL_ENABLE      (1u << 0)
#define FRB_REDUCE_JOB_CTRL_CLEAR       (1u << 1)

/* JOB_STATUSj */
#define FRB_REDUCE_JOB_STATUS_ENABLED   (1u << 0)
#define FRB_REDUCE_JOB_STATUS_CLEAN     (1u << 1)
#define FRB_REDUCE_JOB_STATUS_CLEARING  (1u << 2)
#define FRB_REDUCE_JOB_STATUS_BUSY      (1u << 3)
#define FRB_REDUCE_JOB_STATUS_SATURATED (1u << 4)

/* Packet header in the low 34 bits of the header beat */
#define FRB_REDUCE_HDR_JOB_SHIFT        0
#define FRB_REDUCE_HDR_JOB_MASK         (7ull << FRB_REDUCE_HDR_JOB_SHIFT)
#define FRB_REDUCE_HDR_SLOT_SHIFT       8
#define FRB_REDUCE_HDR_SLOT_MASK        (0x3Full << FRB_REDUCE_HDR_SLOT_SHIFT)
#define FRB_REDUCE_HDR_VERSION_SHIFT    16
#define FRB_REDUCE_HDR_VERSION_MASK     (1ull << FRB_REDUCE_HDR_VERSION_SHIFT)
#define FRB_REDUCE_HDR_RANK_SHIFT       24
#define FRB_REDUCE_HDR_RANK_MASK        (0x1Full << FRB_REDUCE_HDR_RANK_SHIFT)
#define FRB_REDUCE_HDR_KIND_SHIFT       32
#define FRB_REDUCE_HDR_KIND_MASK        (3ull << FRB_REDUCE_HDR_KIND_SHIFT)

#define FRB_REDUCE_KIND_NONE            0u
#define FRB_REDUCE_KIND_RESULT          1u
#define FRB_REDUCE_KIND_RESEND          2u

/* Low 64 bits of a contribution header; every other bit of the beat is zero */
static inline uint64_t frb_reduce_header(unsigned job, unsigned slot, unsigned version,
                                         unsigned rank)
{
  return (((uint64_t)job << FRB_REDUCE_HDR_JOB_SHIFT) & FRB_REDUCE_HDR_JOB_MASK) |
         (((uint64_t)slot << FRB_REDUCE_HDR_SLOT_SHIFT) & FRB_REDUCE_HDR_SLOT_MASK) |
         (((uint64_t)version << FRB_REDUCE_HDR_VERSION_SHIFT) & FRB_REDUCE_HDR_VERSION_MASK) |
         (((uint64_t)rank << FRB_REDUCE_HDR_RANK_SHIFT) & FRB_REDUCE_HDR_RANK_MASK);
}

/* KIND of an output header */
static inline unsigned frb_reduce_header_kind(uint64_t header)
{
  return (unsigned)((header & FRB_REDUCE_HDR_KIND_MASK) >> FRB_REDUCE_HDR_KIND_SHIFT);
}

#endif
