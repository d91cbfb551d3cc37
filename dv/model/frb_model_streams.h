/* Fribourg-LLC stream model */

#ifndef FRB_MODEL_STREAMS_H
#define FRB_MODEL_STREAMS_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Slot states, as in SLOT_STATUS */
#define FRB_SLOT_IDLE 0
#define FRB_SLOT_CLEARING 1
#define FRB_SLOT_READY 2
#define FRB_SLOT_ACTIVE 3
#define FRB_SLOT_RETIRING 4

/* Fate of an accepted digest */
#define FRB_DIGEST_APPLIED 0
#define FRB_DIGEST_DROPPED 1
#define FRB_DIGEST_SWAPPED 2
#define FRB_DIGEST_STARTED 3
#define FRB_DIGEST_HELD 4
#define FRB_DIGEST_OVERTAKE -1

/* Events of a stash beat, as bits of the return value */
#define FRB_STASH_ACCEPTED 1
#define FRB_STASH_DROPPED 2
#define FRB_STASH_MALFORMED 4
#define FRB_STASH_RECORD_END 8

/* Sketch engine */
void frb_sketch_reset(void);
int frb_sketch_slot_write(int slot, int word, int value);
int frb_sketch_slot_read(int slot, int word, int *value);
int frb_sketch_arm(int slot, int mask, int lane_w, int add_mode);
int frb_sketch_retire(int slot);
void frb_sketch_set_enable(int on);
int frb_sketch_set_epoch(int epoch);
int frb_sketch_state(int slot);
int frb_sketch_next(void);
int frb_sketch_epoch(void);
int frb_sketch_slot_ready(int slot);
int frb_sketch_slot_idle(int slot);
int frb_sketch_digest(long long tdata);
int frb_sketch_held(void);
long long frb_sketch_swaps(void);
long long frb_sketch_starts(void);
void frb_sketch_hold_updates(int on);
long long frb_sketch_digest_drops(void);
long long frb_sketch_update_drops(void);
long long frb_sketch_counter_addr(long long base, int k, int lane_w, int row,
                                  int counter);
int frb_sketch_slice(long long la);
int frb_sketch_check_bank(int slot, int *counters, int *saturated);
long long frb_sketch_bank_bytes(int slot);
long long frb_sketch_bank_base(int slot);

/* Stash engine */
void frb_stash_reset(void);
void frb_stash_enable(long long base, int size_log2);
void frb_stash_disable(void);
int frb_stash_beat(const svBitVecVal *data, int last);
int frb_stash_cons_write(int value, int prod);
int frb_stash_prod_check(int prod);
int frb_stash_issued(void);
int frb_stash_cons(void);
long long frb_stash_drops(void);
long long frb_stash_malformed(void);
int frb_stash_record_beat(int record, int beat, svBitVecVal *data);
int frb_stash_line_check(long long la, const svBitVecVal *low,
                         const svBitVecVal *high, int prod_before);

/* Maintenance */
void frb_maint_reset(void);
int frb_maint_reg_write(int addr, int value, int strb, long long t);
int frb_maint_reg_read(int addr);
long long frb_maint_first_line(void);
long long frb_maint_range_lines(void);
void frb_maint_line(long long la, int resident, int mask);
int frb_maint_mem_check(long long la, int part, long long t);
int frb_maint_complete(long long t);
void frb_maint_drop(void);
int frb_maint_busy(void);
int frb_maint_lines(void);

#ifdef __cplusplus
}
#endif

#endif
