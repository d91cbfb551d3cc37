/* Reduction engine reference model */

#ifndef FRB_REDUCE_MODEL_H
#define FRB_REDUCE_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Answers of the state queries */
#define FRB_REDUCE_NO 0
#define FRB_REDUCE_YES 1
#define FRB_REDUCE_MAYBE 2

/* Counter indices, in register order */
#define FRB_REDUCE_CNT_ACCEPTED 0
#define FRB_REDUCE_CNT_RESULTS 1
#define FRB_REDUCE_CNT_RESENDS 2
#define FRB_REDUCE_CNT_DUPLICATES 3
#define FRB_REDUCE_CNT_MALFORMED 4
#define FRB_REDUCE_CNT_DISABLED 5

/* Port events, one call per transfer, in cycle order */
void frb_reduce_model_init(void);
void frb_reduce_model_reset(long long t);
void frb_reduce_model_in_beat(long long t, const svBitVecVal *data, int last,
                              int user);
void frb_reduce_model_out_beat(long long t, const svBitVecVal *data, int last);
void frb_reduce_model_apb(long long t, int write, int addr, int wdata, int strb,
                          int rdata, int slverr);
void frb_reduce_model_irq(long long t, int irq);

/* Queries */
int frb_reduce_model_errors(void);
int frb_reduce_model_checks(void);
int frb_reduce_model_exact_checks(void);
int frb_reduce_model_pending_outputs(void);
int frb_reduce_model_quiet(long long t);
int frb_reduce_model_job_busy(int job, long long t);
int frb_reduce_model_job_clearing(int job, long long t);
int frb_reduce_model_job_enabled(int job);
int frb_reduce_model_job_clean(int job);
int frb_reduce_model_counter(int index);
int frb_reduce_model_slot_count(int slot, int version);
int frb_reduce_model_slot_seen(int slot, int version);
void frb_reduce_model_report(void);

/* Lane arithmetic, for the model's own test */
unsigned frb_reduce_model_combine(int op, int lane, unsigned a, unsigned b,
                                  int *clamp);

#ifdef __cplusplus
}
#endif

#endif
