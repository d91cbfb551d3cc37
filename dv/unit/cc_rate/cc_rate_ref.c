/* Congestion-control rate datapath reference */

#include <stdint.h>

#include "svdpi.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Operations and feedback kinds as in rate_op_e and kind_e */
#define REF_OP_TICK 0
#define REF_OP_ENABLE 1
#define REF_KIND_CNP 1
#define REF_KIND_LOSS 2
#define REF_KIND_TIMEOUT 3

/* Fields of a path's state, in the order the testbench packs them */
#define REF_UP 0
#define REF_HOLD 1
#define REF_RC 2
#define REF_RT 3
#define REF_ALPHA 4
#define REF_I 5
#define REF_J 6
#define REF_RECIP 7
#define REF_RECIP_EXP 8
#define REF_TOKENS 9
#define REF_BYTES 10
#define REF_FIELDS 11

/* Bits of the returned flags: the two result flags, then what the step did */
#define REF_CUT (1 << 0)
#define REF_DOWN (1 << 1)
#define REF_ROW_TIMEOUT (1 << 2)
#define REF_ROW_HOLD (1 << 3)
#define REF_ROW_COME_BACK (1 << 4)
#define REF_ROW_LOSS (1 << 5)
#define REF_ROW_CNP (1 << 6)
#define REF_ROW_QUIET (1 << 7)
#define REF_ROW_FIXED (1 << 8)
#define REF_FAST (1 << 9)
#define REF_ADDITIVE (1 << 10)
#define REF_HYPER (1 << 11)
#define REF_LIMIT_BINDING (1 << 12)
#define REF_NEGATIVE_HEADROOM (1 << 13)
#define REF_ZERO_HEADROOM (1 << 14)
#define REF_TARGET_AT_LINE (1 << 15)
#define REF_BYTE_STEP (1 << 16)
#define REF_UNUSED (1 << 17)
#define REF_ENABLE (1 << 18)
#define REF_I_SATURATED (1 << 19)
#define REF_J_SATURATED (1 << 20)
#define REF_FLOOR_AT_MIN (1 << 21)

#define ALPHA_ONE 65536
#define STEP_MAX 15
#define HOLD_MASK 255

static int64_t rate_min = 256;
static int64_t line_rate = 0xFFFFF;
static int64_t rate_ai = 0x400;
static int64_t rate_hai = 0x2000;
static int64_t rate_init = 0xFFFFF;
static int alpha_shift = 4;
static int recovery_steps = 5;
static int byte_shift = 17;
static int hold_ticks = 4;

/* Sum of Rc over the up paths of the tick in progress */
static int64_t running_sum;

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

void cc_rate_ref_params(int min, int line, int ai, int hai, int init, int g, int f, int b,
                        int hold) {
  rate_min = min;
  line_rate = line;
  rate_ai = ai;
  rate_hai = hai;
  rate_init = init;
  alpha_shift = g;
  recovery_steps = f;
  byte_shift = b;
  hold_ticks = hold;
}

/* Share of a maximum over K paths, by the shifts and the multiply of the specification */
int cc_rate_ref_share(int max_rate, int paths) {
  uint64_t m = (uint32_t)max_rate;
  switch (paths) {
    case 2: return (int)(m >> 1);
    case 3: return (int)((m * 699051u) >> 21);
    case 4: return (int)(m >> 2);
    default: return (int)m;
  }
}

void cc_rate_ref_recip(int rate, int *q, int *n) {
  uint32_t r = (uint32_t)rate;
  int lead = 0;
  uint32_t k;
  if (r == 0) {
    *q = 0;
    *n = 0;
    return;
  }
  while ((r >> (lead + 1)) != 0) lead++;
  k = (uint32_t)((((uint64_t)r << 8) >> lead) & 255u);
  *q = (int)((1u << 24) / (257u + k));
  *n = lead;
}

/* Cycles estimated for a deficit, from a table entry and its exponent */
long long cc_rate_ref_wait(long long deficit, int q, int n) {
  uint64_t product = (uint64_t)deficit * (uint32_t)q;
  uint64_t round = ((uint64_t)1 << (16 + n)) - 1;
  return (long long)((product + round) >> (16 + n));
}

/* Check the estimate against ceil(D / R) for every rate, with deficits at both ends of
   the token range and near multiples of R. Returns the violations. */
int cc_rate_ref_guarantee_sweep(int stride, int *checks) {
  int bad = 0;
  int count = 0;
  for (int64_t r = 1; r < (1 << 20); r += stride) {
    int q, n;
    int64_t deficits[8];
    cc_rate_ref_recip((int)r, &q, &n);
    deficits[0] = 1;
    deficits[1] = r;
    deficits[2] = r + 1;
    deficits[3] = 9216LL * 4096;
    deficits[4] = 9216LL * 4096 + 65535LL * 4096;
    deficits[5] = (((9216LL * 4096) / r) * r) + 1;
    deficits[6] = 255 * r + 1;
    deficits[7] = 257 * r - 1;
    for (int d = 0; d < 8; d++) {
      int64_t exact = (deficits[d] + r - 1) / r;
      int64_t wait = cc_rate_ref_wait(deficits[d], q, n);
      count++;
      if (wait > exact) bad++;
    }
  }
  *checks = count;
  return bad;
}

/* Check share(M, K) == floor(M / K) for every 20-bit M. Returns the violations. */
int cc_rate_ref_share_sweep(int *checks) {
  int bad = 0;
  int count = 0;
  for (int m = 0; m < (1 << 20); m++) {
    for (int k = 1; k <= 4; k++) {
      count++;
      if (cc_rate_ref_share(m, k) != m / k) bad++;
    }
  }
  *checks = count;
  return bad;
}

static int64_t enable_rate(int fixed, int paths, int max_rate) {
  int64_t share = cc_rate_ref_share(max_rate, paths);
  if (fixed) return min64(share, line_rate);
  return min64(min64(max64(rate_init, rate_min), share), line_rate);
}

/* One path through the datapath. Fills the expected result and returns the flags. */
int cc_rate_ref_step(int op, int first, int in_use, int fixed, int paths, int max_rate, int kind,
                     int sum_up, const int *in, int *out) {
  int flags = 0;
  int64_t rc, rt, alpha, bytes, headroom;
  int step_i, step_j, old_contribution, q, n;

  for (int f = 0; f < REF_FIELDS; f++) out[f] = in[f];

  /* Enable: initialize the paths in use, clear the others */
  if (op == REF_OP_ENABLE) {
    flags |= REF_ENABLE;
    for (int f = 0; f < REF_FIELDS; f++) out[f] = 0;
    if (!in_use) return flags | REF_UNUSED;
    rc = enable_rate(fixed, paths, max_rate);
    out[REF_UP] = 1;
    out[REF_RC] = (int)rc;
    out[REF_RT] = (int)rc;
    out[REF_ALPHA] = ALPHA_ONE;
    cc_rate_ref_recip((int)rc, &q, &n);
    out[REF_RECIP] = q;
    out[REF_RECIP_EXP] = n;
    return flags;
  }

  /* Tick */
  if (first) running_sum = (uint32_t)sum_up;
  if (!in_use) return flags | REF_UNUSED;

  old_contribution = in[REF_UP] ? in[REF_RC] : 0;
  rc = (uint32_t)in[REF_RC];
  rt = (uint32_t)in[REF_RT];
  alpha = (uint32_t)in[REF_ALPHA];
  bytes = (uint32_t)in[REF_BYTES];
  step_i = in[REF_I];
  step_j = in[REF_J];

  if (in[REF_UP] && kind == REF_KIND_TIMEOUT) {
    flags |= REF_DOWN | REF_ROW_TIMEOUT;
    out[REF_UP] = 0;
    out[REF_TOKENS] = 0;
    out[REF_HOLD] = hold_ticks;
    step_i = 0;
    step_j = 0;
    bytes = 0;
    if (!fixed) {
      rt = rc;
      rc = rate_min;
    }
  } else if (!in[REF_UP]) {
    int hold = (in[REF_HOLD] - 1) & HOLD_MASK;
    out[REF_HOLD] = hold;
    if (hold == 0) {
      flags |= REF_ROW_COME_BACK;
      out[REF_UP] = 1;
      out[REF_TOKENS] = 0;
    } else {
      flags |= REF_ROW_HOLD;
    }
  } else if (fixed) {
    flags |= REF_ROW_FIXED;
  } else if (kind == REF_KIND_LOSS || kind == REF_KIND_CNP) {
    flags |= REF_CUT | (kind == REF_KIND_LOSS ? REF_ROW_LOSS : REF_ROW_CNP);
    if (kind == REF_KIND_LOSS) alpha = ALPHA_ONE;
    rt = rc;
    rc = max64(rate_min, rc - ((rc * alpha) >> 17));
    if (rc == rate_min) flags |= REF_FLOOR_AT_MIN;
    alpha = alpha - (alpha >> alpha_shift) + (ALPHA_ONE >> alpha_shift);
    step_i = 0;
    step_j = 0;
    bytes = 0;
  } else {
    int64_t target, average, limited;
    flags |= REF_ROW_QUIET;
    alpha = alpha - (alpha >> alpha_shift);
    step_i = step_i + 1 > STEP_MAX ? STEP_MAX : step_i + 1;
    if (bytes >= ((int64_t)1 << byte_shift)) {
      flags |= REF_BYTE_STEP;
      step_j = step_j + 1 > STEP_MAX ? STEP_MAX : step_j + 1;
      bytes -= (int64_t)1 << byte_shift;
    }

    /* Increase step */
    if ((step_i > step_j ? step_i : step_j) < recovery_steps) {
      flags |= REF_FAST;
    } else if (step_i > recovery_steps && step_j > recovery_steps) {
      flags |= REF_HYPER;
      target = rt + rate_hai;
      if (target >= line_rate) flags |= REF_TARGET_AT_LINE;
      rt = min64(target, line_rate);
    } else {
      flags |= REF_ADDITIVE;
      target = rt + rate_ai;
      if (target >= line_rate) flags |= REF_TARGET_AT_LINE;
      rt = min64(target, line_rate);
    }
    average = (rc + rt) >> 1;

    /* Coupled limit with the sum left by the paths before this one */
    headroom = (int64_t)max_rate - running_sum;
    if (headroom < 0) flags |= REF_NEGATIVE_HEADROOM;
    if (headroom <= 0) flags |= REF_ZERO_HEADROOM;
    headroom = max64(0, headroom);
    limited = max64(rc, min64(average, rc + headroom));
    if (limited < average) flags |= REF_LIMIT_BINDING;
    rc = limited;
  }

  if (step_i == STEP_MAX) flags |= REF_I_SATURATED;
  if (step_j == STEP_MAX) flags |= REF_J_SATURATED;
  out[REF_RC] = (int)rc;
  out[REF_RT] = (int)rt;
  out[REF_ALPHA] = (int)alpha;
  out[REF_I] = step_i;
  out[REF_J] = step_j;
  out[REF_BYTES] = (int)bytes;
  cc_rate_ref_recip((int)rc, &q, &n);
  out[REF_RECIP] = q;
  out[REF_RECIP_EXP] = n;

  running_sum += (out[REF_UP] ? rc : 0) - old_contribution;
  return flags;
}

#ifdef __cplusplus
}
#endif
