/* Atomic lane ALU reference */

#include <stdint.h>
#include <stdio.h>

#include "../../model/frb_model.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Operations as in amo_op_e */
#define ALU_OP_ADD 0
#define ALU_OP_SMAX 1
#define ALU_OP_UMAX 2

static int lane_bytes(int lane_w) {
  return lane_w == FRB_LANE_8 ? 1 : lane_w == FRB_LANE_16 ? 2 : 4;
}

static uint64_t byte_mask(int bytes) {
  return bytes >= 8 ? ~0ULL : (1ULL << (8 * bytes)) - 1;
}

/* Apply one sketch increment to one lane value */
static uint64_t sketch_lane(uint64_t old, int bits, int add_mode, int incr) {
  uint64_t mask = (1ULL << bits) - 1;
  int64_t umax = (int64_t)mask;
  int64_t smax = (int64_t)(mask >> 1);
  int64_t smin = -smax - 1;
  int64_t value;

  if (add_mode == FRB_ADD_USAT) {
    if ((int64_t)old == umax) return old;
    value = (int64_t)old + incr;
    if (value < 0) value = 0;
    if (value > umax) value = umax;
    return (uint64_t)value;
  }
  if (add_mode == FRB_ADD_SSAT) {
    int64_t signed_old = (int64_t)(old << (64 - bits)) >> (64 - bits);
    if (signed_old == smax || signed_old == smin) return old;
    value = signed_old + incr;
    if (value < smin) value = smin;
    if (value > smax) value = smax;
    return (uint64_t)value & mask;
  }
  return (uint64_t)((int64_t)old + incr) & mask;
}

/* Expected word after one op: the bytes of byte_en change, the rest stay */
uint64_t alu_ref_word(uint64_t old_word, int is_sketch, int op, int lane_w,
                      int add_mode, int byte_en, uint64_t operand, int incr) {
  int offset = 0;
  int bytes = 0;
  int b;
  uint64_t mask;
  uint64_t chunk;
  uint64_t result;

  /* Find the covered run of bytes */
  while (offset < 8 && !((byte_en >> offset) & 1)) offset++;
  for (b = 0; b < 8; b++) bytes += (byte_en >> b) & 1;
  if (bytes == 0) return old_word;
  mask = byte_mask(bytes) << (8 * offset);
  chunk = (old_word >> (8 * offset)) & byte_mask(bytes);

  if (is_sketch) {
    if (bytes != lane_bytes(lane_w)) {
      fprintf(stderr, "alu_ref: sketch covers %d bytes of a %d-byte lane\n",
              bytes, lane_bytes(lane_w));
    }
    result = sketch_lane(chunk, 8 * bytes, add_mode, incr);
  } else {
    int code = op == ALU_OP_ADD    ? FRB_AMO_ADD
               : op == ALU_OP_SMAX ? FRB_AMO_SMAX
                                   : FRB_AMO_UMAX;
    result = frb_model_amo_alu(chunk, (operand >> (8 * offset)) & byte_mask(bytes),
                               bytes, code, lane_w, add_mode);
  }
  return (old_word & ~mask) | ((result << (8 * offset)) & mask);
}

#ifdef __cplusplus
}
#endif
