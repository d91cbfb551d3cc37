/* Fribourg-LLC congestion-control engine registers */

#ifndef FRB_CC_REGS_H
#define FRB_CC_REGS_H

#include <stdint.h>

/* Register offsets */
#define FRB_CC_REG_ID                   0x000u
#define FRB_CC_REG_TIME                 0x004u
#define FRB_CC_REG_IRQ_STATUS           0x008u
#define FRB_CC_REG_IRQ_ENABLE           0x00Cu
#define FRB_CC_REG_CNT_DOORBELLS        0x010u
#define FRB_CC_REG_CNT_DOORBELL_DROPS   0x014u
#define FRB_CC_REG_CNT_GRANTS           0x018u
#define FRB_CC_REG_CNT_GRANTED_BYTES    0x01Cu
#define FRB_CC_REG_CNT_CNPS             0x020u
#define FRB_CC_REG_CNT_LOSSES           0x024u
#define FRB_CC_REG_CNT_TIMEOUTS         0x028u
#define FRB_CC_REG_CNT_FEEDBACK_DROPS   0x02Cu
#define FRB_CC_REG_CNT_CUTS             0x030u
#define FRB_CC_REG_CNT_PATHS_DOWN       0x034u
#define FRB_CC_REG_PERIOD               0x040u
#define FRB_CC_REG_RATE_MIN             0x044u
#define FRB_CC_REG_LINE_RATE            0x048u
#define FRB_CC_REG_BURST                0x04Cu
#define FRB_CC_REG_RATE_AI              0x050u
#define FRB_CC_REG_RATE_HAI             0x054u
#define FRB_CC_REG_RATE_INIT            0x058u
#define FRB_CC_REG_ALPHA_SHIFT          0x05Cu
#define FRB_CC_REG_RECOVERY_STEPS       0x060u
#define FRB_CC_REG_BYTE_SHIFT           0x064u
#define FRB_CC_REG_HOLD_TICKS           0x068u
#define FRB_CC_REG_STATE_SELECT         0x080u
#define FRB_CC_REG_STATE_UNSENT         0x084u
#define FRB_CC_REG_STATE_SEQUENCE       0x088u
#define FRB_CC_REG_STATE_RATE_CURRENT   0x08Cu
#define FRB_CC_REG_STATE_RATE_TARGET    0x090u
#define FRB_CC_REG_STATE_ALPHA          0x094u
#define FRB_CC_REG_STATE_TOKENS         0x098u
#define FRB_CC_REG_STATE_PATH           0x09Cu
#define FRB_CC_REG_STATE_BYTES          0x0A0u
#define FRB_CC_REG_FLOW_BASE            0x400u
#define FRB_CC_REG_FLOW_STRIDE          16u
#define FRB_CC_REG_FLOW_CONFIG(f)       (0x400u + 16u * (unsigned)(f))
#define FRB_CC_REG_FLOW_MAX_RATE(f)     (0x404u + 16u * (unsigned)(f))
#define FRB_CC_REG_FLOW_CONTROL(f)      (0x408u + 16u * (unsigned)(f))
#define FRB_CC_REG_FLOW_STATUS(f)       (0x40Cu + 16u * (unsigned)(f))

#define FRB_CC_BLOCK_ID                 0x46524301u
#define FRB_CC_NUM_FLOWS                64u
#define FRB_CC_MAX_PATHS                4u

/* Rates are bytes a cycle with 12 fraction bits, and so are token values */
#define FRB_CC_RATE_FRAC_BITS           12u
#define FRB_CC_RATE_MAX                 0xFFFFFu
#define FRB_CC_ALPHA_ONE                65536u

/* Reset values that are not zero */
#define FRB_CC_PERIOD_RESET             12u
#define FRB_CC_RATE_MIN_RESET           0x00100u
#define FRB_CC_LINE_RATE_RESET          0xFFFFFu
#define FRB_CC_BURST_RESET              0x4000u
#define FRB_CC_RATE_AI_RESET            0x00400u
#define FRB_CC_RATE_HAI_RESET           0x02000u
#define FRB_CC_RATE_INIT_RESET          0xFFFFFu
#define FRB_CC_ALPHA_SHIFT_RESET        4u
#define FRB_CC_RECOVERY_STEPS_RESET     5u
#define FRB_CC_BYTE_SHIFT_RESET         17u
#define FRB_CC_HOLD_TICKS_RESET         4u
#define FRB_CC_FLOW_CONFIG_RESET        0x04000001u
#define FRB_CC_FLOW_MAX_RATE_RESET      0xFFFFFu

/* Parameter fields, each in the low bits of its register, and their ranges */
#define FRB_CC_PERIOD_MASK              0x1Fu
#define FRB_CC_PERIOD_MIN               10u
#define FRB_CC_PERIOD_MAX               17u
#define FRB_CC_RATE_MASK                0xFFFFFu
#define FRB_CC_BURST_MASK               0xFFFFu
#define FRB_CC_BURST_MIN                64u
#define FRB_CC_ALPHA_SHIFT_MASK         0xFu
#define FRB_CC_ALPHA_SHIFT_MIN          1u
#define FRB_CC_ALPHA_SHIFT_MAX          10u
#define FRB_CC_RECOVERY_STEPS_MASK      0xFu
#define FRB_CC_RECOVERY_STEPS_MIN       1u
#define FRB_CC_RECOVERY_STEPS_MAX       14u
#define FRB_CC_BYTE_SHIFT_MASK          0x1Fu
#define FRB_CC_BYTE_SHIFT_MIN           6u
#define FRB_CC_BYTE_SHIFT_MAX           24u
#define FRB_CC_HOLD_TICKS_MASK          0xFFu
#define FRB_CC_HOLD_TICKS_MIN           1u

/* IRQ_STATUS and IRQ_ENABLE */
#define FRB_CC_IRQ_DOORBELL_DROP        (1u << 0)
#define FRB_CC_IRQ_FEEDBACK_DROP        (1u << 1)
#define FRB_CC_IRQ_PATH_DOWN            (1u << 2)
#define FRB_CC_IRQ_ALL                  0x7u

/* FLOW_CONFIGf */
#define FRB_CC_FLOW_CONFIG_PATHS_SHIFT  0
#define FRB_CC_FLOW_CONFIG_PATHS_MASK   (0x7u << FRB_CC_FLOW_CONFIG_PATHS_SHIFT)
#define FRB_CC_FLOW_CONFIG_FIXED        (1u << 4)
#define FRB_CC_FLOW_CONFIG_MSS_SHIFT    16
#define FRB_CC_FLOW_CONFIG_MSS_MASK     (0x3FFFu << FRB_CC_FLOW_CONFIG_MSS_SHIFT)
#define FRB_CC_MSS_MIN                  64u
#define FRB_CC_MSS_MAX                  9216u

#define FRB_CC_FLOW_CONFIG(paths, fixed, mss) \
  (((((unsigned)(paths)) << FRB_CC_FLOW_CONFIG_PATHS_SHIFT) & FRB_CC_FLOW_CONFIG_PATHS_MASK) | \
   ((fixed) ? FRB_CC_FLOW_CONFIG_FIXED : 0u) | \
   ((((unsigned)(mss)) << FRB_CC_FLOW_CONFIG_MSS_SHIFT) & FRB_CC_FLOW_CONFIG_MSS_MASK))

/* FLOW_MAX_RATEf */
#define FRB_CC_FLOW_MAX_RATE_MASK       0xFFFFFu

/* FLOW_CONTROLf */
#define FRB_CC_FLOW_CONTROL_ENABLE      (1u << 0)

/* FLOW_STATUSf */
#define FRB_CC_FLOW_STATUS_ENABLED      (1u << 0)
#define FRB_CC_FLOW_STATUS_BUSY         (1u << 1)
#define FRB_CC_FLOW_STATUS_PATHS_UP_SHIFT 8
#define FRB_CC_FLOW_STATUS_PATHS_UP_MASK (0xFu << FRB_CC_FLOW_STATUS_PATHS_UP_SHIFT)

/* STATE_SELECT */
#define FRB_CC_STATE_SELECT_FLOW_SHIFT  0
#define FRB_CC_STATE_SELECT_FLOW_MASK   (0x3Fu << FRB_CC_STATE_SELECT_FLOW_SHIFT)
#define FRB_CC_STATE_SELECT_PATH_SHIFT  8
#define FRB_CC_STATE_SELECT_PATH_MASK   (0x3u << FRB_CC_STATE_SELECT_PATH_SHIFT)

#define FRB_CC_STATE_SELECT(flow, path) \
  (((((unsigned)(flow)) << FRB_CC_STATE_SELECT_FLOW_SHIFT) & FRB_CC_STATE_SELECT_FLOW_MASK) | \
   ((((unsigned)(path)) << FRB_CC_STATE_SELECT_PATH_SHIFT) & FRB_CC_STATE_SELECT_PATH_MASK))

/* STATE_* contents */
#define FRB_CC_STATE_RATE_MASK          0xFFFFFu
#define FRB_CC_STATE_ALPHA_MASK         0x1FFFFu
#define FRB_CC_STATE_BYTES_MASK         0x3FFFFFFu
#define FRB_CC_STATE_PATH_UP            (1u << 0)
#define FRB_CC_STATE_PATH_HOLD_SHIFT    8
#define FRB_CC_STATE_PATH_HOLD_MASK     (0xFFu << FRB_CC_STATE_PATH_HOLD_SHIFT)
#define FRB_CC_STATE_PATH_I_SHIFT       16
#define FRB_CC_STATE_PATH_I_MASK        (0xFu << FRB_CC_STATE_PATH_I_SHIFT)
#define FRB_CC_STATE_PATH_J_SHIFT       20
#define FRB_CC_STATE_PATH_J_MASK        (0xFu << FRB_CC_STATE_PATH_J_SHIFT)

/* Doorbell stream word */
#define FRB_CC_DB_FLOW_SHIFT            0
#define FRB_CC_DB_FLOW_MASK             (0x3Full << FRB_CC_DB_FLOW_SHIFT)
#define FRB_CC_DB_BYTES_SHIFT           32
#define FRB_CC_DB_BYTES_MASK            (0xFFFFFFFFull << FRB_CC_DB_BYTES_SHIFT)

/* Feedback stream word */
#define FRB_CC_FB_FLOW_SHIFT            0
#define FRB_CC_FB_FLOW_MASK             (0x3Fu << FRB_CC_FB_FLOW_SHIFT)
#define FRB_CC_FB_PATH_SHIFT            8
#define FRB_CC_FB_PATH_MASK             (0x3u << FRB_CC_FB_PATH_SHIFT)
#define FRB_CC_FB_KIND_SHIFT            12
#define FRB_CC_FB_KIND_MASK             (0x3u << FRB_CC_FB_KIND_SHIFT)

#define FRB_CC_KIND_CNP                 1u
#define FRB_CC_KIND_LOSS                2u
#define FRB_CC_KIND_TIMEOUT             3u

/* Grant stream word, 128 bits as four 32-bit words with word 0 the lowest */
#define FRB_CC_GR_FLOW_SHIFT            0
#define FRB_CC_GR_FLOW_MASK             (0x3Fu << FRB_CC_GR_FLOW_SHIFT)
#define FRB_CC_GR_PATH_SHIFT            8
#define FRB_CC_GR_PATH_MASK             (0x3u << FRB_CC_GR_PATH_SHIFT)
#define FRB_CC_GR_LENGTH_SHIFT          16
#define FRB_CC_GR_LENGTH_MASK           (0x3FFFu << FRB_CC_GR_LENGTH_SHIFT)
#define FRB_CC_GR_SEQUENCE_WORD         1u
#define FRB_CC_GR_TIME_WORD             2u

static inline uint64_t frb_cc_doorbell(unsigned flow, uint32_t bytes)
{
  return (((uint64_t)flow << FRB_CC_DB_FLOW_SHIFT) & FRB_CC_DB_FLOW_MASK) |
         ((uint64_t)bytes << FRB_CC_DB_BYTES_SHIFT);
}

static inline uint16_t frb_cc_feedback(unsigned flow, unsigned path, unsigned kind)
{
  return (uint16_t)((((unsigned)flow << FRB_CC_FB_FLOW_SHIFT) & FRB_CC_FB_FLOW_MASK) |
                    (((unsigned)path << FRB_CC_FB_PATH_SHIFT) & FRB_CC_FB_PATH_MASK) |
                    (((unsigned)kind << FRB_CC_FB_KIND_SHIFT) & FRB_CC_FB_KIND_MASK));
}

static inline unsigned frb_cc_grant_flow(const uint32_t grant[4])
{
  return (grant[0] & FRB_CC_GR_FLOW_MASK) >> FRB_CC_GR_FLOW_SHIFT;
}

static inline unsigned frb_cc_grant_path(const uint32_t grant[4])
{
  return (grant[0] & FRB_CC_GR_PATH_MASK) >> FRB_CC_GR_PATH_SHIFT;
}

static inline unsigned frb_cc_grant_length(const uint32_t grant[4])
{
  return (grant[0] & FRB_CC_GR_LENGTH_MASK) >> FRB_CC_GR_LENGTH_SHIFT;
}

static inline uint32_t frb_cc_grant_sequence(const uint32_t grant[4])
{
  return grant[FRB_CC_GR_SEQUENCE_WORD];
}

static inline uint32_t frb_cc_grant_time(const uint32_t grant[4])
{
  return grant[FRB_CC_GR_TIME_WORD];
}

/* Share of a flow's maximum rate over its paths, as a flow gets it at enable */
static inline uint32_t frb_cc_rate_share(uint32_t max_rate, unsigned paths)
{
  switch (paths) {
    case 2: return max_rate >> 1;
    case 3: return (uint32_t)(((uint64_t)max_rate * 699051u) >> 21);
    case 4: return max_rate >> 2;
    default: return max_rate;
  }
}

#endif
