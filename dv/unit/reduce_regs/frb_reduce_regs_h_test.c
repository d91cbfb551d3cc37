/* Reduction register header values for the testbench */

#include <stdio.h>
#include <stdint.h>
#include <string.h>
#include "../../../sw/frb_reduce_regs.h"

struct header_value {
  const char *name;
  uint64_t value;
  unsigned asked;
};

#define VALUE(name) {#name, (uint64_t)(FRB_REDUCE_##name), 0u}

static struct header_value values[] = {
  VALUE(REG_ID),
  VALUE(REG_IRQ_STATUS),
  VALUE(REG_IRQ_ENABLE),
  VALUE(REG_CNT_ACCEPTED),
  VALUE(REG_CNT_RESULTS),
  VALUE(REG_CNT_RESENDS),
  VALUE(REG_CNT_DUPLICATES),
  VALUE(REG_CNT_MALFORMED),
  VALUE(REG_CNT_DISABLED),
  VALUE(REG_JOB_BASE),
  VALUE(REG_JOB_STRIDE),
  VALUE(BLOCK_ID),
  VALUE(NUM_JOBS),
  VALUE(NUM_SLOTS),
  VALUE(MAX_WORKERS),
  VALUE(MAX_BEATS),
  VALUE(BEAT_BYTES),
  VALUE(JOB_CFG_RESET),
  VALUE(IRQ_MALFORMED),
  VALUE(IRQ_SATURATED),
  VALUE(IRQ_CLEAR_DONE),
  VALUE(IRQ_ALL),
  VALUE(JOB_CFG_BASE_SHIFT),
  VALUE(JOB_CFG_BASE_MASK),
  VALUE(JOB_CFG_COUNT_SHIFT),
  VALUE(JOB_CFG_COUNT_MASK),
  VALUE(JOB_CFG_WORKERS_SHIFT),
  VALUE(JOB_CFG_WORKERS_MASK),
  VALUE(JOB_CFG_BEATS_SHIFT),
  VALUE(JOB_CFG_BEATS_MASK),
  VALUE(JOB_OP_OP_SHIFT),
  VALUE(JOB_OP_OP_MASK),
  VALUE(JOB_OP_LANE_SHIFT),
  VALUE(JOB_OP_LANE_MASK),
  VALUE(OP_SUM),
  VALUE(OP_SUM_SAT),
  VALUE(OP_MAX_S),
  VALUE(OP_MAX_U),
  VALUE(OP_MIN_S),
  VALUE(OP_MIN_U),
  VALUE(LANE_8),
  VALUE(LANE_16),
  VALUE(LANE_32),
  VALUE(JOB_CTRL_ENABLE),
  VALUE(JOB_CTRL_CLEAR),
  VALUE(JOB_STATUS_ENABLED),
  VALUE(JOB_STATUS_CLEAN),
  VALUE(JOB_STATUS_CLEARING),
  VALUE(JOB_STATUS_BUSY),
  VALUE(JOB_STATUS_SATURATED),
  VALUE(HDR_JOB_SHIFT),
  VALUE(HDR_JOB_MASK),
  VALUE(HDR_SLOT_SHIFT),
  VALUE(HDR_SLOT_MASK),
  VALUE(HDR_VERSION_SHIFT),
  VALUE(HDR_VERSION_MASK),
  VALUE(HDR_RANK_SHIFT),
  VALUE(HDR_RANK_MASK),
  VALUE(HDR_KIND_SHIFT),
  VALUE(HDR_KIND_MASK),
  VALUE(KIND_NONE),
  VALUE(KIND_RESULT),
  VALUE(KIND_RESEND),
};

#define NUM_VALUES (sizeof values / sizeof values[0])

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
long long frb_reduce_h_value(const char *name);
int frb_reduce_h_unasked(void);
unsigned frb_reduce_h_job_reg(unsigned reg, unsigned job);
unsigned frb_reduce_h_job_cfg(unsigned base, unsigned count, unsigned workers, unsigned beats);
unsigned frb_reduce_h_job_op(unsigned op, unsigned lane);
long long frb_reduce_h_header(unsigned job, unsigned slot, unsigned version, unsigned rank);
unsigned frb_reduce_h_header_kind(long long header);
#ifdef __cplusplus
}
#endif

/* Value of a header name without its FRB_REDUCE_ prefix; an unknown name is an error */
long long frb_reduce_h_value(const char *name)
{
  for (unsigned i = 0; i < NUM_VALUES; i++) {
    if (strcmp(values[i].name, name) == 0) {
      values[i].asked++;
      return (long long)values[i].value;
    }
  }
  printf("ERROR: the header has no FRB_REDUCE_%s\n", name);
  return -1;
}

/* Count the header values that the testbench did not compare */
int frb_reduce_h_unasked(void)
{
  int unasked = 0;
  for (unsigned i = 0; i < NUM_VALUES; i++) {
    if (values[i].asked == 0u) {
      printf("ERROR: FRB_REDUCE_%s was not compared with the package\n", values[i].name);
      unasked++;
    }
  }
  return unasked;
}

/* Offset of register reg (0 CFG, 1 OP, 2 CTRL, 3 STATUS) of a job */
unsigned frb_reduce_h_job_reg(unsigned reg, unsigned job)
{
  switch (reg) {
    case 0: return FRB_REDUCE_REG_JOB_CFG(job);
    case 1: return FRB_REDUCE_REG_JOB_OP(job);
    case 2: return FRB_REDUCE_REG_JOB_CTRL(job);
    default: return FRB_REDUCE_REG_JOB_STATUS(job);
  }
}

unsigned frb_reduce_h_job_cfg(unsigned base, unsigned count, unsigned workers, unsigned beats)
{
  return FRB_REDUCE_JOB_CFG(base, count, workers, beats);
}

unsigned frb_reduce_h_job_op(unsigned op, unsigned lane)
{
  return FRB_REDUCE_JOB_OP(op, lane);
}

long long frb_reduce_h_header(unsigned job, unsigned slot, unsigned version, unsigned rank)
{
  return (long long)frb_reduce_header(job, slot, version, rank);
}

unsigned frb_reduce_h_header_kind(long long header)
{
  return frb_reduce_header_kind((uint64_t)header);
}
