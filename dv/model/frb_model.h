/* Fribourg-LLC reference model */

#ifndef FRB_MODEL_H
#define FRB_MODEL_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Response codes, as on RRESP and BRESP */
#define FRB_RESP_OKAY 0
#define FRB_RESP_SLVERR 2

/* Bits of an allowed-response set */
#define FRB_ALLOW_OKAY 1
#define FRB_ALLOW_SLVERR 2

/* Lane widths and add modes, as in the package */
#define FRB_LANE_8 0
#define FRB_LANE_16 1
#define FRB_LANE_32 2
#define FRB_ADD_WRAP 0
#define FRB_ADD_USAT 1
#define FRB_ADD_SSAT 2

/* AXI atomic operations on AWATOP[2:0] */
#define FRB_AMO_ADD 0
#define FRB_AMO_SMAX 4
#define FRB_AMO_UMAX 6

/* Setup */
void frb_model_init(int seed);
void frb_model_reset(void);
void frb_model_set_part(int part, int mask, int lane_w, int add_mode);
void frb_model_set_rd_err(long long la, int on);
void frb_model_set_amo_built(int on);
void frb_model_set_amo_strict(int on);
void frb_model_set_part_unsettled(int part, int on);
void frb_model_allow_part_lane(int part, int lane_w);

/* Memory store behind m_axi */
void frb_model_mem_read(long long la, int half, svBitVecVal *data);
void frb_model_mem_write(long long la, int half, const svBitVecVal *data,
                         const svBitVecVal *strb);
void frb_model_wb_lost(long long la, long long t_aw, long long t_b);

/* Reads */
int frb_model_rd_begin(int port, int id, long long addr, int len, int size,
                       int burst, int part, int lock, long long t);
int frb_model_rd_beat(int handle, int beat, const svBitVecVal *data, int resp,
                      long long t);
void frb_model_rd_end(int handle);

/* Writes and atomics */
int frb_model_wr_begin(int port, int id, long long addr, int len, int size,
                       int burst, int part, int lock, int atop);
void frb_model_wr_data(int handle, int beat, const svBitVecVal *data,
                       const svBitVecVal *strb);
void frb_model_wr_issue(int handle, long long t);
int frb_model_wr_resp(int handle, int resp, long long t);
int frb_model_amo_rdata(int handle, int beat, const svBitVecVal *data,
                        int resp, int last, long long t);

/* Queries */
void frb_model_report(void);
int frb_model_outstanding(void);
int frb_model_touched_count(void);
long long frb_model_touched_la(int index);
int frb_model_amo_resp(int atop, long long addr, int len, int size, int burst,
                       int part);

/* Counters: atomics on one location, checked against every order */
int frb_model_counter_open(long long addr, int size, int part, long long t);
long long frb_model_counter_init(int id);
int frb_model_counter_check(int id, long long final_value);
int frb_model_counter_checks(void);
int frb_model_amo_old_checks(void);

uint64_t frb_model_amo_alu(uint64_t old, uint64_t operand, int bytes, int op,
                           int lane_w, int add_mode);

#ifdef __cplusplus
}
#endif

#endif
