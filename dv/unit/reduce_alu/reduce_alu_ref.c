/* Reduction lane ALU reference */

#include <stdint.h>

#include "svdpi.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Operations and lane widths as in op_e and lane_e */
#define REF_OP_SUM 0
#define REF_OP_SUM_SAT 1
#define REF_OP_MAX_S 2
#define REF_OP_MAX_U 3
#define REF_OP_MIN_S 4
#define REF_OP_MIN_U 5

#define REF_BEAT_BITS 256
#define REF_WORDS (REF_BEAT_BITS / 32)

static int lane_bits(int lane) { return 8 << lane; }

static uint32_t get_lane(const svBitVecVal *beat, int bits, int index) {
  int offset = index * bits;
  uint32_t mask = bits == 32 ? 0xFFFFFFFFu : (1u << bits) - 1;
  return (beat[offset / 32] >> (offset % 32)) & mask;
}

static void put_lane(svBitVecVal *beat, int bits, int index, uint32_t value) {
  int offset = index * bits;
  uint32_t mask = bits == 32 ? 0xFFFFFFFFu : (1u << bits) - 1;
  beat[offset / 32] &= ~(mask << (offset % 32));
  beat[offset / 32] |= (value & mask) << (offset % 32);
}

static int64_t as_signed(uint32_t value, int bits) {
  int64_t sign = (int64_t)1 << (bits - 1);
  int64_t wide = (int64_t)value;
  return (wide & sign) ? wide - 2 * sign : wide;
}

/* Combine stored lane a with payload lane b; set *clamped when SUM_SAT clips */
static uint32_t combine_lane(uint32_t a, uint32_t b, int op, int bits, int *clamped) {
  uint64_t max = ((uint64_t)1 << bits) - 1;
  uint64_t sum = (uint64_t)a + (uint64_t)b;
  switch (op) {
    case REF_OP_SUM:
      return (uint32_t)(sum & max);
    case REF_OP_SUM_SAT:
      if (sum > max) {
        *clamped = 1;
        return (uint32_t)max;
      }
      return (uint32_t)sum;
    case REF_OP_MAX_S:
      return as_signed(a, bits) >= as_signed(b, bits) ? a : b;
    case REF_OP_MAX_U:
      return a >= b ? a : b;
    case REF_OP_MIN_S:
      return as_signed(a, bits) <= as_signed(b, bits) ? a : b;
    default:
      return a <= b ? a : b;
  }
}

/* Combine one beat lane by lane; returns 1 when a lane clamped */
int reduce_alu_ref(const svBitVecVal *stored, const svBitVecVal *payload, int op,
                   int lane, svBitVecVal *result) {
  int bits = lane_bits(lane);
  int clamped = 0;
  int w;
  int i;

  for (w = 0; w < REF_WORDS; w++) result[w] = 0;
  for (i = 0; i < REF_BEAT_BITS / bits; i++) {
    uint32_t a = get_lane(stored, bits, i);
    uint32_t b = get_lane(payload, bits, i);
    put_lane(result, bits, i, combine_lane(a, b, op, bits, &clamped));
  }
  return clamped;
}

#ifdef __cplusplus
}
#endif
