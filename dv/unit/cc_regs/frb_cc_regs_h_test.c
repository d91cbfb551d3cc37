/* Congestion-control register header values for the testbench */

#include <stdio.h>
#include <stdint.h>
#include <string.h>
#include "../../../sw/frb_cc_regs.h"

struct header_value {
  const char *name;
  uint64_t value;
  unsigned asked;
};

#define VALUE(name) {#name, (uint64_t)(FRB_CC_##name), 0u}

static struct header_value values[] = {
  VALUE(REG_ID),
  VALUE(REG_TIME),
  VALUE(REG_IRQ_STATUS),
  VALUE(REG_IRQ_ENABLE),
  VALUE(REG_CNT_DOORBELLS),
  VALUE(REG_CNT_DOORBELL_DROPS),
  VALUE(REG_CNT_GRANTS),
  VALUE(REG_CNT_GRANTED_BYTES),
  VALUE(REG_CNT_CNPS),
  VALUE(REG_CNT_LOSSES),
  VALUE(REG_CNT_TIMEOUTS),
  VALUE(REG_CNT_FEEDBACK_DROPS),
  VALUE(REG_CNT_CUTS),
  VALUE(REG_CNT_PATHS_DOWN),
  VALUE(REG_PERIOD),
  VALUE(REG_RATE_MIN),
  VALUE(REG_LINE_RATE),
  VALUE(REG_BURST),
  VALUE(REG_RATE_AI),
  VALUE(REG_RATE_HAI),
  VALUE(REG_RATE_INIT),
  VALUE(REG_ALPHA_SHIFT),
  VALUE(REG_RECOVERY_STEPS),
  VALUE(REG_BYTE_SHIFT),
  VALUE(REG_HOLD_TICKS),
  VALUE(REG_STATE_SELECT),
  VALUE(REG_STATE_UNSENT),
  VALUE(REG_STATE_SEQUENCE),
  VALUE(REG_STATE_RATE_CURRENT),
  VALUE(REG_STATE_RATE_TARGET),
  VALUE(REG_STATE_ALPHA),
  VALUE(REG_STATE_TOKENS),
  VALUE(REG_STATE_PATH),
  VALUE(REG_STATE_BYTES),
  VALUE(REG_FLOW_BASE),
  VALUE(REG_FLOW_STRIDE),
  VALUE(BLOCK_ID),
  VALUE(NUM_FLOWS),
  VALUE(MAX_PATHS),
  VALUE(RATE_FRAC_BITS),
  VALUE(RATE_MAX),
  VALUE(ALPHA_ONE),
  VALUE(PERIOD_RESET),
  VALUE(RATE_MIN_RESET),
  VALUE(LINE_RATE_RESET),
  VALUE(BURST_RESET),
  VALUE(RATE_AI_RESET),
  VALUE(RATE_HAI_RESET),
  VALUE(RATE_INIT_RESET),
  VALUE(ALPHA_SHIFT_RESET),
  VALUE(RECOVERY_STEPS_RESET),
  VALUE(BYTE_SHIFT_RESET),
  VALUE(HOLD_TICKS_RESET),
  VALUE(FLOW_CONFIG_RESET),
  VALUE(FLOW_MAX_RATE_RESET),
  VALUE(PERIOD_MASK),
  VALUE(PERIOD_MIN),
  VALUE(PERIOD_MAX),
  VALUE(RATE_MASK),
  VALUE(BURST_MASK),
  VALUE(BURST_MIN),
  VALUE(ALPHA_SHIFT_MASK),
  VALUE(ALPHA_SHIFT_MIN),
  VALUE(ALPHA_SHIFT_MAX),
  VALUE(RECOVERY_STEPS_MASK),
  VALUE(RECOVERY_STEPS_MIN),
  VALUE(RECOVERY_STEPS_MAX),
  VALUE(BYTE_SHIFT_MASK),
  VALUE(BYTE_SHIFT_MIN),
  VALUE(BYTE_SHIFT_MAX),
  VALUE(HOLD_TICKS_MASK),
  VALUE(HOLD_TICKS_MIN),
  VALUE(IRQ_DOORBELL_DROP),
  VALUE(IRQ_FEEDBACK_DROP),
  VALUE(IRQ_PATH_DOWN),
  VALUE(IRQ_ALL),
  VALUE(FLOW_CONFIG_PATHS_SHIFT),
  VALUE(FLOW_CONFIG_PATHS_MASK),
  VALUE(FLOW_CONFIG_FIXED),
  VALUE(FLOW_CONFIG_MSS_SHIFT),
  VALUE(FLOW_CONFIG_MSS_MASK),
  VALUE(MSS_MIN),
  VALUE(MSS_MAX),
  VALUE(FLOW_MAX_RATE_MASK),
  VALUE(FLOW_CONTROL_ENABLE),
  VALUE(FLOW_STATUS_ENABLED),
  VALUE(FLOW_STATUS_BUSY),
  VALUE(FLOW_STATUS_PATHS_UP_SHIFT),
  VALUE(FLOW_STATUS_PATHS_UP_MASK),
  VALUE(STATE_SELECT_FLOW_SHIFT),
  VALUE(STATE_SELECT_FLOW_MASK),
  VALUE(STATE_SELECT_PATH_SHIFT),
  VALUE(STATE_SELECT_PATH_MASK),
  VALUE(STATE_RATE_MASK),
  VALUE(STATE_ALPHA_MASK),
  VALUE(STATE_BYTES_MASK),
  VALUE(STATE_PATH_UP),
  VALUE(STATE_PATH_HOLD_SHIFT),
  VALUE(STATE_PATH_HOLD_MASK),
  VALUE(STATE_PATH_I_SHIFT),
  VALUE(STATE_PATH_I_MASK),
  VALUE(STATE_PATH_J_SHIFT),
  VALUE(STATE_PATH_J_MASK),
  VALUE(DB_FLOW_SHIFT),
  VALUE(DB_FLOW_MASK),
  VALUE(DB_BYTES_SHIFT),
  VALUE(DB_BYTES_MASK),
  VALUE(FB_FLOW_SHIFT),
  VALUE(FB_FLOW_MASK),
  VALUE(FB_PATH_SHIFT),
  VALUE(FB_PATH_MASK),
  VALUE(FB_KIND_SHIFT),
  VALUE(FB_KIND_MASK),
  VALUE(KIND_CNP),
  VALUE(KIND_LOSS),
  VALUE(KIND_TIMEOUT),
  VALUE(GR_FLOW_SHIFT),
  VALUE(GR_FLOW_MASK),
  VALUE(GR_PATH_SHIFT),
  VALUE(GR_PATH_MASK),
  VALUE(GR_LENGTH_SHIFT),
  VALUE(GR_LENGTH_MASK),
  VALUE(GR_SEQUENCE_WORD),
  VALUE(GR_TIME_WORD),
};

#define NUM_VALUES (sizeof values / sizeof values[0])

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
long long frb_cc_h_value(const char *name);
int frb_cc_h_unasked(void);
unsigned frb_cc_h_flow_reg(unsigned reg, unsigned flow);
unsigned frb_cc_h_flow_config(unsigned paths, unsigned fixed, unsigned mss);
unsigned frb_cc_h_state_select(unsigned flow, unsigned path);
long long frb_cc_h_doorbell(unsigned flow, unsigned bytes);
unsigned frb_cc_h_feedback(unsigned flow, unsigned path, unsigned kind);
unsigned frb_cc_h_grant_field(unsigned field, unsigned word0, unsigned word1, unsigned word2,
                              unsigned word3);
unsigned frb_cc_h_rate_share(unsigned max_rate, unsigned paths);
#ifdef __cplusplus
}
#endif

/* Value of a header name without its FRB_CC_ prefix; an unknown name is an error */
long long frb_cc_h_value(const char *name)
{
  for (unsigned i = 0; i < NUM_VALUES; i++) {
    if (strcmp(values[i].name, name) == 0) {
      values[i].asked++;
      return (long long)values[i].value;
    }
  }
  printf("ERROR: the header has no FRB_CC_%s\n", name);
  return -1;
}

/* Count the header values that the testbench did not compare */
int frb_cc_h_unasked(void)
{
  int unasked = 0;
  for (unsigned i = 0; i < NUM_VALUES; i++) {
    if (values[i].asked == 0u) {
      printf("ERROR: FRB_CC_%s was not compared with the package\n", values[i].name);
      unasked++;
    }
  }
  return unasked;
}

/* Offset of register reg (0 CONFIG, 1 MAX_RATE, 2 CONTROL, 3 STATUS) of a flow */
unsigned frb_cc_h_flow_reg(unsigned reg, unsigned flow)
{
  switch (reg) {
    case 0: return FRB_CC_REG_FLOW_CONFIG(flow);
    case 1: return FRB_CC_REG_FLOW_MAX_RATE(flow);
    case 2: return FRB_CC_REG_FLOW_CONTROL(flow);
    default: return FRB_CC_REG_FLOW_STATUS(flow);
  }
}

unsigned frb_cc_h_flow_config(unsigned paths, unsigned fixed, unsigned mss)
{
  return FRB_CC_FLOW_CONFIG(paths, fixed, mss);
}

unsigned frb_cc_h_state_select(unsigned flow, unsigned path)
{
  return FRB_CC_STATE_SELECT(flow, path);
}

long long frb_cc_h_doorbell(unsigned flow, unsigned bytes)
{
  return (long long)frb_cc_doorbell(flow, bytes);
}

unsigned frb_cc_h_feedback(unsigned flow, unsigned path, unsigned kind)
{
  return frb_cc_feedback(flow, path, kind);
}

/* Field of a grant word (0 FLOW, 1 PATH, 2 LENGTH, 3 SEQUENCE, 4 TIME) */
unsigned frb_cc_h_grant_field(unsigned field, unsigned word0, unsigned word1, unsigned word2,
                              unsigned word3)
{
  uint32_t grant[4];
  grant[0] = word0;
  grant[1] = word1;
  grant[2] = word2;
  grant[3] = word3;
  switch (field) {
    case 0: return frb_cc_grant_flow(grant);
    case 1: return frb_cc_grant_path(grant);
    case 2: return frb_cc_grant_length(grant);
    case 3: return frb_cc_grant_sequence(grant);
    default: return frb_cc_grant_time(grant);
  }
}

unsigned frb_cc_h_rate_share(unsigned max_rate, unsigned paths)
{
  return frb_cc_rate_share(max_rate, paths);
}
