/* Reduction engine reference model */

#include "frb_reduce_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define JOBS 8
#define SLOTS 64
#define RANKS 32
#define MAX_BEATS 8
#define BEAT_BYTES 32
#define BEAT_WORDS 8
#define COUNTERS 6
#define IRQ_BITS 3
#define REC_DEPTH 1024
#define OUT_DEPTH 1024
#define REPORT_LIMIT 40

/* Time bounds of the specification */
#define BUSY_CLEAR_CYCLES 16
#define WALK_EXTRA_CYCLES 16

/* A contribution with no output packet leaves the engine at an internal
   time. It is taken to have left within the result latency bound (10 cycles
   after its last beat, or after the packet ahead of it left), because a
   completing contribution must be decided and combined in that time. */
#define DECIDE_CYCLES 10

/* A register access is decoded in its setup phase, one cycle before the
   access phase in which the model sees it */
#define SETUP_CYCLES 1

/* Cycles for a flag event to reach its register and the irq pin */
#define FLAG_SETTLE_CYCLES 2

#define IRQ_MALFORMED 0
#define IRQ_SATURATED 1
#define IRQ_CLEAR_DONE 2

#define KIND_RESULT 1
#define KIND_RESEND 2

#define CFG_MASK 0x0F3F7F3Fu
#define CFG_RESET 0x01010100u
#define OP_MASK 0x37u
#define ID_VALUE 0x46525201u

typedef struct {
  uint8_t b[BEAT_BYTES];
} beat_t;

/* Sticky status bit whose setting event has an uncertain time */
typedef struct {
  int val;
  int pending;
  int sticky;
  long long until;
  long long last_w1c;
} flag_t;

typedef struct {
  uint32_t cfg;
  uint32_t op_reg;
  int base;
  int count;
  int workers;
  int beats;
  int op;
  int lane;
  int enabled;
  int clean;
  int walk_pending;
  long long walk_queued;
  flag_t saturated;
  long long busy_until;
} job_t;

typedef struct {
  int known;
  uint32_t seen[2];
  int count[2];
  beat_t data[2][MAX_BEATS];
} slot_t;

/* One packet taken on in_*, from its header until it has left the engine */
typedef struct {
  int job;
  int counts_busy;
  int base;
  int count;
  int workers;
  int beats;
  int op;
  int lane;
  long long t_header;
  long long t_last;
  long long left;
  int open;
  int fault;
  int payload_beats;
  int slot;
  int version;
  int rank;
  int has_out;
  int out_done;
  long long t_out;
  int delta[COUNTERS];
  int ev_malformed;
  int ev_sat;
  beat_t payload[MAX_BEATS];
} rec_t;

typedef struct {
  beat_t beat[MAX_BEATS + 1];
  int beats;
  unsigned rec_seq;
} out_pkt_t;

static job_t job[JOBS];
static slot_t slot[SLOTS];
static flag_t irq_flag[IRQ_BITS];
static uint32_t irq_enable;
static long long irq_settle;

static rec_t rec[REC_DEPTH];
static unsigned rec_head;
static unsigned rec_tail;
static int in_open;
static long long last_left;

/* The walks still open can start no earlier than the last walk end seen */
static long long walk_floor;

static rec_t settling[REC_DEPTH];
static unsigned settle_head;
static unsigned settle_tail;

static out_pkt_t out_queue[OUT_DEPTH];
static unsigned out_head;
static unsigned out_tail;
static int out_pos;

static uint32_t committed[COUNTERS];
static long long counters_until;

static int errors;
static int checks;
static int exact_checks;
static int reports;
static long long stat_packets;
static long long stat_outputs;
static long long stat_lenient;

static const char *counter_name[COUNTERS] = {"CNT_ACCEPTED",   "CNT_RESULTS",
                                             "CNT_RESENDS",    "CNT_DUPLICATES",
                                             "CNT_MALFORMED",  "CNT_DISABLED"};

/* Report a mismatch */
static void fail(long long t, const char *format, ...) {
  va_list args;
  errors++;
  if (reports >= REPORT_LIMIT) return;
  reports++;
  printf("ERROR: frb_reduce_model: [%lld] ", t);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void expect(long long t, int ok, const char *format, ...) {
  va_list args;
  checks++;
  exact_checks++;
  if (ok) return;
  errors++;
  if (reports >= REPORT_LIMIT) return;
  reports++;
  printf("ERROR: frb_reduce_model: [%lld] ", t);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void lenient(void) {
  checks++;
  stat_lenient++;
}

static long long max_ll(long long a, long long b) { return a > b ? a : b; }

static int tri_or(int a, int b) {
  if (a == FRB_REDUCE_YES || b == FRB_REDUCE_YES) return FRB_REDUCE_YES;
  if (a == FRB_REDUCE_MAYBE || b == FRB_REDUCE_MAYBE) return FRB_REDUCE_MAYBE;
  return FRB_REDUCE_NO;
}

/* ------------------------------------------------------------------ */
/* Beats and lanes                                                     */
/* ------------------------------------------------------------------ */

static void beat_from_sv(beat_t *beat, const svBitVecVal *data) {
  for (int i = 0; i < BEAT_BYTES; i++) beat->b[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
}

static uint32_t lane_get(const beat_t *beat, int bytes, int index) {
  uint32_t value = 0;
  for (int i = 0; i < bytes; i++) value |= (uint32_t)beat->b[index * bytes + i] << (8 * i);
  return value;
}

static void lane_set(beat_t *beat, int bytes, int index, uint32_t value) {
  for (int i = 0; i < bytes; i++) beat->b[index * bytes + i] = (uint8_t)(value >> (8 * i));
}

static int64_t signed_lane(uint32_t value, int width) {
  uint64_t sign = 1ULL << (width - 1);
  return (int64_t)((value ^ sign)) - (int64_t)sign;
}

unsigned frb_reduce_model_combine(int op, int lane, unsigned a, unsigned b, int *clamp) {
  int width = 8 << lane;
  uint64_t mask = (1ULL << width) - 1;
  uint64_t sum = (uint64_t)a + (uint64_t)b;
  *clamp = 0;
  switch (op) {
    case 0:
      return (unsigned)(sum & mask);
    case 1:
      if (sum > mask) {
        *clamp = 1;
        return (unsigned)mask;
      }
      return (unsigned)sum;
    case 2:
      return signed_lane(a, width) >= signed_lane(b, width) ? a : b;
    case 3:
      return a >= b ? a : b;
    case 4:
      return signed_lane(a, width) <= signed_lane(b, width) ? a : b;
    default:
      return a <= b ? a : b;
  }
}

static int combine_beat(beat_t *stored, const beat_t *part, int op, int lane) {
  int bytes = 1 << lane;
  int clamped = 0;
  for (int i = 0; i < BEAT_BYTES / bytes; i++) {
    int clamp;
    uint32_t value = frb_reduce_model_combine(op, lane, lane_get(stored, bytes, i),
                                              lane_get(part, bytes, i), &clamp);
    lane_set(stored, bytes, i, value);
    clamped |= clamp;
  }
  return clamped;
}

/* ------------------------------------------------------------------ */
/* Status flags                                                        */
/* ------------------------------------------------------------------ */

static void flag_reset(flag_t *flag) {
  memset(flag, 0, sizeof(*flag));
  flag->last_w1c = -1;
}

static void flag_start(flag_t *flag) { flag->pending++; }

static void flag_end(flag_t *flag, long long start, long long left) {
  flag->pending--;
  flag->val = 1;
  flag->until = max_ll(flag->until, left + FLAG_SETTLE_CYCLES);
  flag->sticky = start <= flag->last_w1c;
}

static void flag_w1c(flag_t *flag, long long t, int unsure) {
  flag->sticky = flag->pending > 0 || t < flag->until || unsure;
  flag->val = 0;
  flag->last_w1c = t;
}

/* Certain value of a flag, or -1 */
static int flag_certain(const flag_t *flag, long long t, int unsure) {
  if (flag->pending > 0 || t < flag->until || unsure || flag->sticky) return -1;
  return flag->val;
}

static void flag_read(flag_t *flag, long long t, int got, int unsure, const char *name) {
  if (flag->pending > 0 || t < flag->until || unsure) {
    lenient();
    return;
  }
  if (flag->sticky) {
    flag->val = got;
    flag->sticky = 0;
    lenient();
    return;
  }
  expect(t, got == flag->val, "%s reads %d, expected %d", name, got, flag->val);
}

/* ------------------------------------------------------------------ */
/* Packets in the engine                                               */
/* ------------------------------------------------------------------ */

static int open_enabled(void) {
  if (!in_open) return 0;
  return rec[(rec_tail - 1) % REC_DEPTH].counts_busy;
}

/* Move the counts of settled packets into the committed counters */
static void settle_counts(long long t) {
  while (settle_head != settle_tail) {
    rec_t *r = &settling[settle_head % REC_DEPTH];
    if (t < r->left + BUSY_CLEAR_CYCLES) break;
    for (int i = 0; i < COUNTERS; i++) committed[i] += (uint32_t)r->delta[i];
    settle_head++;
  }
}

/* Retire the packets whose time of leaving is known */
static void settle(long long t) {
  while (rec_head != rec_tail) {
    rec_t *r = &rec[rec_head % REC_DEPTH];
    long long left;
    if (r->open) break;
    if (r->has_out) {
      if (!r->out_done) break;
      left = r->t_out;
    } else {
      left = max_ll(r->t_last, last_left) + DECIDE_CYCLES;
    }
    r->left = left;
    last_left = max_ll(last_left, left);
    counters_until = max_ll(counters_until, left + BUSY_CLEAR_CYCLES);
    if (r->counts_busy) job[r->job].busy_until = max_ll(job[r->job].busy_until, left + BUSY_CLEAR_CYCLES);
    if (r->ev_malformed) flag_end(&irq_flag[IRQ_MALFORMED], r->t_header, left);
    if (r->ev_sat) {
      flag_end(&irq_flag[IRQ_SATURATED], r->t_header, left);
      flag_end(&job[r->job].saturated, r->t_header, left);
    }
    if (settle_tail - settle_head >= REC_DEPTH) fail(t, "settling list overflow");
    settling[settle_tail % REC_DEPTH] = *r;
    settle_tail++;
    rec_head++;
  }
  settle_counts(t);
}

static int engine_empty(void) { return rec_head == rec_tail && !in_open; }

static void walk_end(int j, long long t) {
  job[j].walk_pending = 0;
  walk_floor = max_ll(walk_floor, t);
  job[j].clean = 1;
  flag_end(&irq_flag[IRQ_CLEAR_DONE], job[j].walk_queued, t);
}

/* End the walks that must have ended: the engine held no packet for long enough.
   The bound is counted up to the setup cycle of an access seen now, so a walk
   that ends in that cycle is still open for it. */
static void walks_settle(long long t) {
  long long start = max_ll(last_left, walk_floor);
  long long total = 0;
  int any = 0;
  if (!engine_empty()) return;
  for (int j = 0; j < JOBS; j++) {
    if (!job[j].walk_pending) continue;
    any = 1;
    start = max_ll(start, job[j].walk_queued);
    total += job[j].count + WALK_EXTRA_CYCLES;
  }
  if (!any || t < start + total + SETUP_CYCLES) return;
  for (int j = 0; j < JOBS; j++) {
    if (job[j].walk_pending) walk_end(j, start + total);
  }
}

static void advance(long long t) {
  settle(t);
  walks_settle(t);
}

/* BUSY in cycle t: a header taken in cycle t or later does not count yet */
static int busy3(int j, long long t) {
  int any = 0;
  for (unsigned i = rec_head; i != rec_tail; i++) {
    rec_t *r = &rec[i % REC_DEPTH];
    if (r->job != j || !r->counts_busy || r->t_header >= t) continue;
    any = 1;
    if ((r->open && !r->fault) || (r->has_out && !r->out_done)) return FRB_REDUCE_YES;
  }
  if (!any && t > job[j].busy_until) return FRB_REDUCE_NO;
  return FRB_REDUCE_MAYBE;
}

static int clearing3(int j) { return job[j].walk_pending ? FRB_REDUCE_MAYBE : FRB_REDUCE_NO; }

static int overlaps(int a, int b) {
  return a != b && job[a].base < job[b].base + job[b].count &&
         job[b].base < job[a].base + job[a].count;
}

static int overlap_active(int j, long long t) {
  int answer = FRB_REDUCE_NO;
  for (int k = 0; k < JOBS; k++) {
    if (!overlaps(j, k)) continue;
    answer = tri_or(answer, job[k].enabled ? FRB_REDUCE_YES : FRB_REDUCE_NO);
    answer = tri_or(answer, busy3(k, t));
    answer = tri_or(answer, clearing3(k));
  }
  return answer;
}

/* ------------------------------------------------------------------ */
/* Slot protocol                                                       */
/* ------------------------------------------------------------------ */

static void queue_output(long long t, rec_t *r, int kind, const beat_t *data) {
  out_pkt_t *pkt;
  uint64_t header;
  if (out_tail - out_head >= OUT_DEPTH) {
    fail(t, "expected output queue overflow");
    return;
  }
  pkt = &out_queue[out_tail % OUT_DEPTH];
  memset(pkt, 0, sizeof(*pkt));
  header = (uint64_t)r->job | ((uint64_t)r->slot << 8) | ((uint64_t)r->version << 16) |
           ((uint64_t)r->rank << 24) | ((uint64_t)kind << 32);
  for (int i = 0; i < 5; i++) pkt->beat[0].b[i] = (uint8_t)(header >> (8 * i));
  for (int b = 0; b < r->beats; b++) pkt->beat[b + 1] = data[b];
  pkt->beats = r->beats + 1;
  pkt->rec_seq = rec_tail - 1;
  out_tail++;
  r->has_out = 1;
  stat_outputs++;
}

static void take_contribution(long long t, rec_t *r) {
  int index = r->base + r->slot;
  int v = r->version;
  uint32_t bit = 1u << r->rank;
  slot_t *s = &slot[index];

  if (!s->known) fail(t, "job %d takes a part on slot %d, which no CLEAR walk has set since reset",
                      r->job, index);

  /* Resend or duplicate */
  if (s->seen[v] & bit) {
    if (s->count[v] == 0) {
      r->delta[FRB_REDUCE_CNT_RESENDS] = 1;
      queue_output(t, r, KIND_RESEND, s->data[v]);
    } else {
      r->delta[FRB_REDUCE_CNT_DUPLICATES] = 1;
    }
    return;
  }

  /* Store or combine */
  s->seen[v] |= bit;
  s->seen[!v] &= ~bit;
  if (s->count[v] == 0) {
    for (int b = 0; b < r->beats; b++) s->data[v][b] = r->payload[b];
  } else {
    int clamped = 0;
    for (int b = 0; b < r->beats; b++) clamped |= combine_beat(&s->data[v][b], &r->payload[b], r->op, r->lane);
    if (clamped && r->op == 1) {
      r->ev_sat = 1;
      flag_start(&irq_flag[IRQ_SATURATED]);
      flag_start(&job[r->job].saturated);
    }
  }
  s->count[v]++;

  /* Complete the chunk */
  if (s->count[v] >= r->workers) {
    s->count[v] = 0;
    r->delta[FRB_REDUCE_CNT_RESULTS] = 1;
    queue_output(t, r, KIND_RESULT, s->data[v]);
  }
}

static void close_packet(long long t, rec_t *r) {
  in_open = 0;
  r->open = 0;
  r->t_last = t;
  stat_packets++;
  if (!r->counts_busy) {
    r->delta[FRB_REDUCE_CNT_DISABLED] = 1;
    return;
  }
  if (r->fault || r->payload_beats != r->beats) {
    r->delta[FRB_REDUCE_CNT_MALFORMED] = 1;
    r->ev_malformed = 1;
    flag_start(&irq_flag[IRQ_MALFORMED]);
    return;
  }
  r->delta[FRB_REDUCE_CNT_ACCEPTED] = 1;
  take_contribution(t, r);
}

void frb_reduce_model_in_beat(long long t, const svBitVecVal *data, int last, int user) {
  beat_t beat;
  rec_t *r;
  advance(t);
  beat_from_sv(&beat, data);

  /* Header */
  if (!in_open) {
    int j = beat.b[0] & 7;
    if (rec_tail - rec_head >= REC_DEPTH) {
      fail(t, "packet record overflow");
      return;
    }
    r = &rec[rec_tail % REC_DEPTH];
    memset(r, 0, sizeof(*r));
    rec_tail++;
    in_open = 1;
    r->open = 1;
    r->job = j;
    r->counts_busy = job[j].enabled;
    r->base = job[j].base;
    r->count = job[j].count;
    r->workers = job[j].workers;
    r->beats = job[j].beats;
    r->op = job[j].op;
    r->lane = job[j].lane;
    r->t_header = t;
    r->slot = beat.b[1] & 0x3f;
    r->version = beat.b[2] & 1;
    r->rank = beat.b[3] & 0x1f;
    if (r->counts_busy && (r->slot >= r->count || r->rank >= r->workers)) r->fault = 1;
    if (user) r->fault = 1;
    if (last) close_packet(t, r);
    return;
  }

  /* Payload beat */
  r = &rec[(rec_tail - 1) % REC_DEPTH];
  if (r->payload_beats < MAX_BEATS) r->payload[r->payload_beats] = beat;
  r->payload_beats++;
  if (user) r->fault = 1;
  if (r->payload_beats >= r->beats && !last) r->fault = 1;
  if (last) close_packet(t, r);
}

void frb_reduce_model_out_beat(long long t, const svBitVecVal *data, int last) {
  beat_t beat;
  out_pkt_t *pkt;
  int expect_last;
  int same;
  advance(t);
  beat_from_sv(&beat, data);
  if (out_head == out_tail) {
    fail(t, "output beat %08x_%08x (last %d) with no output packet expected", data[1], data[0], last);
    return;
  }
  pkt = &out_queue[out_head % OUT_DEPTH];
  expect_last = out_pos == pkt->beats - 1;
  same = memcmp(beat.b, pkt->beat[out_pos].b, BEAT_BYTES) == 0;
  if (!same) {
    int lane = 0;
    while (lane < BEAT_WORDS && lane_get(&beat, 4, lane) == lane_get(&pkt->beat[out_pos], 4, lane)) lane++;
    expect(t, 0,
           "output packet %u (job %d slot %d version %d kind %d) beat %d: word %d is %08x, expected %08x",
           out_head, pkt->beat[0].b[0] & 7, pkt->beat[0].b[1] & 0x3f, pkt->beat[0].b[2] & 1,
           pkt->beat[0].b[4] & 3, out_pos, lane, lane_get(&beat, 4, lane),
           lane_get(&pkt->beat[out_pos], 4, lane));
  } else {
    expect(t, 1, "");
  }
  expect(t, last == expect_last, "output packet %u beat %d: TLAST %d, expected %d", out_head,
         out_pos, last, expect_last);
  out_pos++;
  if (last || out_pos == pkt->beats) {
    rec_t *r = &rec[pkt->rec_seq % REC_DEPTH];
    if (pkt->rec_seq - rec_head < rec_tail - rec_head && r->has_out) {
      r->out_done = 1;
      r->t_out = t;
    }
    out_head++;
    out_pos = 0;
  }
  settle(t);
}

/* ------------------------------------------------------------------ */
/* Registers                                                           */
/* ------------------------------------------------------------------ */

static void job_decode(job_t *jb) {
  jb->base = (int)(jb->cfg & 0x3f);
  jb->count = (int)((jb->cfg >> 8) & 0x7f);
  jb->workers = (int)((jb->cfg >> 16) & 0x3f);
  jb->beats = (int)((jb->cfg >> 24) & 0xf);
  jb->op = (int)(jb->op_reg & 7);
  jb->lane = (int)((jb->op_reg >> 4) & 3);
}

static int cfg_invalid(uint32_t value) {
  unsigned base = value & 0x3f;
  unsigned count = (value >> 8) & 0x7f;
  unsigned workers = (value >> 16) & 0x3f;
  unsigned beats = (value >> 24) & 0xf;
  return count == 0 || count > 64 || base + count > 64 || workers == 0 || workers > 32 ||
         beats == 0 || beats > 8;
}

static int op_invalid(uint32_t value) { return (value & 7) > 5 || ((value >> 4) & 3) == 3; }

static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if (strb & (1 << i)) mask |= 0xffu << (8 * i);
  }
  return mask;
}

static void registers_reset(void) {
  for (int j = 0; j < JOBS; j++) {
    memset(&job[j], 0, sizeof(job[j]));
    job[j].cfg = CFG_RESET;
    job[j].busy_until = -1;
    flag_reset(&job[j].saturated);
    job_decode(&job[j]);
  }
  for (int b = 0; b < IRQ_BITS; b++) flag_reset(&irq_flag[b]);
  irq_enable = 0;
  irq_settle = 0;
  memset(committed, 0, sizeof(committed));
  counters_until = 0;
}

/* Lowest and highest value a counter can read now */
static void counter_range(int index, long long t, uint32_t *low, uint32_t *high) {
  uint32_t extra = 0;
  settle_counts(t);
  *low = committed[index];
  for (unsigned i = settle_head; i != settle_tail; i++) extra += (uint32_t)settling[i % REC_DEPTH].delta[index];
  for (unsigned i = rec_head; i != rec_tail; i++) {
    rec_t *r = &rec[i % REC_DEPTH];
    if (!r->open) {
      extra += (uint32_t)r->delta[index];
    } else if (r->counts_busy ? index != FRB_REDUCE_CNT_DISABLED : index == FRB_REDUCE_CNT_DISABLED) {
      extra++;
    }
  }
  *high = *low + extra;
}

static void read_job_status(int j, long long t, uint32_t got) {
  int clearing = (got >> 2) & 1;
  int busy = busy3(j, t);
  char name[32];
  expect(t, (got & ~0x1fu) == 0, "JOB_STATUS%d reads %08x with reserved bits set", j, got);
  expect(t, (int)(got & 1) == job[j].enabled, "JOB_STATUS%d.ENABLED reads %d, expected %d", j,
         got & 1, job[j].enabled);

  /* A walk seen to have ended */
  if (job[j].walk_pending) {
    lenient();
    if (!clearing) walk_end(j, t);
  } else {
    expect(t, clearing == 0, "JOB_STATUS%d.CLEARING reads 1 after the walk must have ended", j);
  }
  if (job[j].walk_pending) {
    lenient();
  } else {
    expect(t, (int)((got >> 1) & 1) == job[j].clean, "JOB_STATUS%d.CLEAN reads %d, expected %d", j,
           (got >> 1) & 1, job[j].clean);
  }

  if (busy == FRB_REDUCE_MAYBE) {
    lenient();
  } else {
    expect(t, (int)((got >> 3) & 1) == busy, "JOB_STATUS%d.BUSY reads %d, expected %d", j,
           (got >> 3) & 1, busy);
  }
  snprintf(name, sizeof(name), "JOB_STATUS%d.SATURATED", j);
  flag_read(&job[j].saturated, t, (got >> 4) & 1, 0, name);
}

/* Check a read against the state of its setup cycle t */
static void read_register(long long t, int addr, uint32_t got, int slverr) {
  static const char *irq_name[IRQ_BITS] = {"IRQ_STATUS.MALFORMED", "IRQ_STATUS.SATURATED",
                                           "IRQ_STATUS.CLEAR_DONE"};
  int mapped = 1;
  if (addr == 0x000) {
    expect(t, got == ID_VALUE, "ID reads %08x", got);
  } else if (addr == 0x008) {
    expect(t, (got & ~7u) == 0, "IRQ_STATUS reads %08x with reserved bits set", got);
    for (int b = 0; b < IRQ_BITS; b++)
      flag_read(&irq_flag[b], t, (got >> b) & 1, b == IRQ_MALFORMED && open_enabled(), irq_name[b]);
  } else if (addr == 0x00C) {
    expect(t, got == irq_enable, "IRQ_ENABLE reads %08x, expected %08x", got, irq_enable);
  } else if (addr >= 0x010 && addr <= 0x024) {
    int index = (addr - 0x010) / 4;
    uint32_t low;
    uint32_t high;
    counter_range(index, t, &low, &high);
    if (low == high && t >= counters_until) {
      expect(t, got == low, "%s reads %u, expected %u", counter_name[index], got, low);
    } else {
      checks++;
      stat_lenient++;
      if (got - low > high - low) fail(t, "%s reads %u, expected %u to %u", counter_name[index], got, low, high);
    }
  } else if (addr >= 0x100 && addr < 0x180) {
    int j = (addr - 0x100) / 16;
    switch (addr & 0xc) {
      case 0x0:
        expect(t, got == job[j].cfg, "JOB_CFG%d reads %08x, expected %08x", j, got, job[j].cfg);
        break;
      case 0x4:
        expect(t, got == job[j].op_reg, "JOB_OP%d reads %08x, expected %08x", j, got, job[j].op_reg);
        break;
      case 0x8:
        expect(t, got == (uint32_t)job[j].enabled, "JOB_CTRL%d reads %08x, expected %08x", j, got,
               job[j].enabled);
        break;
      default:
        read_job_status(j, t, got);
        break;
    }
  } else {
    mapped = 0;
    expect(t, got == 0, "unmapped address %03x reads %08x", addr, got);
  }
  expect(t, slverr == !mapped, "read of %03x: PSLVERR %d, expected %d", addr, slverr, !mapped);
}

/* Decide a job register write: YES refused, NO taken, MAYBE either */
static int job_write_refused(int j, int reg, uint32_t merged, long long t) {
  int active = tri_or(job[j].enabled ? FRB_REDUCE_YES : FRB_REDUCE_NO, tri_or(busy3(j, t), clearing3(j)));
  int enable = merged & 1;
  int clear = (merged >> 1) & 1;
  switch (reg) {
    case 0x0:
      return cfg_invalid(merged) ? FRB_REDUCE_YES : active;
    case 0x4:
      return op_invalid(merged) ? FRB_REDUCE_YES : active;
    case 0x8:
      if (enable && clear) return FRB_REDUCE_YES;
      if (!enable && !clear) return FRB_REDUCE_NO;
      if (enable) {
        int unclean = job[j].walk_pending ? FRB_REDUCE_MAYBE : (job[j].clean ? FRB_REDUCE_NO : FRB_REDUCE_YES);
        if (job[j].enabled) return FRB_REDUCE_NO;
        return tri_or(tri_or(unclean, clearing3(j)), overlap_active(j, t));
      }
      return tri_or(active, overlap_active(j, t));
    default:
      return FRB_REDUCE_NO;
  }
}

/* A taken write shows that every open condition that would refuse it was false */
static void learn_taken(int j, int reg, uint32_t merged, long long t) {
  if (job[j].walk_pending) walk_end(j, t);
  if (reg != 0x8 || !(merged & 3)) return;
  for (int k = 0; k < JOBS; k++) {
    if (overlaps(j, k) && job[k].walk_pending) walk_end(k, t);
  }
}

static void apply_job_write(int j, int reg, uint32_t merged, long long t) {
  switch (reg) {
    case 0x0:
      job[j].cfg = merged & CFG_MASK;
      job[j].clean = 0;
      job_decode(&job[j]);
      break;
    case 0x4:
      job[j].op_reg = merged & OP_MASK;
      job[j].clean = 0;
      job_decode(&job[j]);
      break;
    case 0x8:
      if (merged & 3) {
        for (int k = 0; k < JOBS; k++) {
          if (overlaps(j, k)) job[k].clean = 0;
        }
      }
      if (merged & 2) {
        job[j].walk_pending = 1;
        job[j].walk_queued = t;
        flag_start(&irq_flag[IRQ_CLEAR_DONE]);
        for (int s = job[j].base; s < job[j].base + job[j].count; s++) {
          slot[s].known = 1;
          slot[s].seen[0] = slot[s].seen[1] = 0;
          slot[s].count[0] = slot[s].count[1] = 0;
        }
      } else {
        job[j].enabled = merged & 1;
      }
      break;
    default:
      if (merged & 0x10) flag_w1c(&job[j].saturated, t, 0);
      break;
  }
}

/* Check a write against the state of setup cycle ts, and apply it at the end of cycle t */
static void write_register(long long t, long long ts, int addr, uint32_t wdata, int strb,
                           int slverr) {
  uint32_t mask = strobe_mask(strb);
  int refused;
  if (addr == 0x008) {
    uint32_t ones = wdata & mask;
    expect(t, !slverr, "write of %08x to IRQ_STATUS refused", wdata);
    for (int b = 0; b < IRQ_BITS; b++) {
      if (ones & (1u << b)) flag_w1c(&irq_flag[b], t, b == IRQ_MALFORMED && open_enabled());
    }
    irq_settle = t + FLAG_SETTLE_CYCLES;
    return;
  }
  if (addr == 0x00C) {
    expect(t, !slverr, "write of %08x to IRQ_ENABLE refused", wdata);
    irq_enable = ((irq_enable & ~mask) | (wdata & mask)) & 7u;
    irq_settle = t + FLAG_SETTLE_CYCLES;
    return;
  }
  if (addr >= 0x100 && addr < 0x180) {
    int j = (addr - 0x100) / 16;
    int reg = addr & 0xc;
    uint32_t old = reg == 0x0 ? job[j].cfg : reg == 0x4 ? job[j].op_reg : reg == 0x8 ? (uint32_t)job[j].enabled : 0;
    uint32_t merged = (old & ~mask) | (wdata & mask);
    refused = job_write_refused(j, reg, merged, ts);
    if (refused == FRB_REDUCE_MAYBE) {
      lenient();
      if (slverr) return;
      learn_taken(j, reg, merged, ts);
    } else {
      expect(t, slverr == (refused == FRB_REDUCE_YES),
             "write of %08x (strobes %x, merged %08x) to job %d register %x: PSLVERR %d, expected %d "
             "(enabled %d clean %d clearing %d busy %d)",
             wdata, strb, merged, j, reg, slverr, refused == FRB_REDUCE_YES, job[j].enabled,
             job[j].clean, job[j].walk_pending, busy3(j, ts));
      if (refused == FRB_REDUCE_YES) return;
    }
    apply_job_write(j, reg, merged, t);
    return;
  }

  /* Read-only and unmapped addresses */
  expect(t, slverr, "write of %08x to %03x not refused", wdata, addr);
}

void frb_reduce_model_apb(long long t, int write, int addr, int wdata, int strb, int rdata, int slverr) {
  long long setup = t - SETUP_CYCLES;
  advance(t);
  addr &= 0xffc;
  if (write) {
    write_register(t, setup, addr, (uint32_t)wdata, strb & 0xf, slverr);
  } else {
    read_register(setup, addr, (uint32_t)rdata, slverr);
  }
}

void frb_reduce_model_irq(long long t, int irq) {
  int high = 0;
  int low = 1;
  advance(t);
  if (t < irq_settle) return;
  for (int b = 0; b < IRQ_BITS; b++) {
    int value;
    if (!(irq_enable & (1u << b))) continue;
    value = flag_certain(&irq_flag[b], t, b == IRQ_MALFORMED && open_enabled());
    if (value == 1) high = 1;
    if (value != 0) low = 0;
  }
  if (high) expect(t, irq == 1, "irq low with an enabled status bit set");
  if (low) expect(t, irq == 0, "irq high with no enabled status bit set");
}

/* ------------------------------------------------------------------ */
/* Setup and queries                                                   */
/* ------------------------------------------------------------------ */

void frb_reduce_model_reset(long long t) {
  (void)t;
  registers_reset();
  rec_head = rec_tail = 0;
  settle_head = settle_tail = 0;
  out_head = out_tail = 0;
  out_pos = 0;
  in_open = 0;
  last_left = 0;
  walk_floor = 0;

  /* Slot state survives, but packets cut by reset may or may not have changed it */
  for (int s = 0; s < SLOTS; s++) slot[s].known = 0;
}

void frb_reduce_model_init(void) {
  memset(slot, 0, sizeof(slot));
  errors = checks = exact_checks = reports = 0;
  stat_packets = stat_outputs = stat_lenient = 0;
  frb_reduce_model_reset(0);
}

int frb_reduce_model_errors(void) { return errors; }
int frb_reduce_model_checks(void) { return checks; }
int frb_reduce_model_exact_checks(void) { return exact_checks; }
int frb_reduce_model_pending_outputs(void) { return (int)(out_tail - out_head); }

int frb_reduce_model_quiet(long long t) {
  advance(t);
  if (!engine_empty() || out_head != out_tail || settle_head != settle_tail) return 0;
  if (t < counters_until) return 0;
  for (int j = 0; j < JOBS; j++) {
    if (job[j].walk_pending || busy3(j, t) != FRB_REDUCE_NO) return 0;
    if (flag_certain(&job[j].saturated, t, 0) < 0 && !job[j].saturated.sticky) return 0;
  }
  for (int b = 0; b < IRQ_BITS; b++) {
    if (flag_certain(&irq_flag[b], t, 0) < 0 && !irq_flag[b].sticky) return 0;
  }
  return 1;
}

int frb_reduce_model_job_busy(int j, long long t) {
  advance(t);
  return busy3(j & 7, t);
}

int frb_reduce_model_job_clearing(int j, long long t) {
  advance(t);
  return clearing3(j & 7);
}

int frb_reduce_model_job_enabled(int j) { return job[j & 7].enabled; }
int frb_reduce_model_job_clean(int j) { return job[j & 7].clean; }
int frb_reduce_model_counter(int index) { return (int)committed[index % COUNTERS]; }
int frb_reduce_model_slot_count(int s, int v) { return slot[s & 63].count[v & 1]; }
int frb_reduce_model_slot_seen(int s, int v) { return (int)slot[s & 63].seen[v & 1]; }

void frb_reduce_model_report(void) {
  printf("frb_reduce_model: %lld packets, %lld output packets expected, %d pending; %d checks "
         "(%d exact, %lld open to either answer), %d errors\n",
         stat_packets, stat_outputs, (int)(out_tail - out_head), checks, exact_checks,
         stat_lenient, errors);
  printf("frb_reduce_model: counters");
  for (int i = 0; i < COUNTERS; i++) printf(" %s=%u", counter_name[i], committed[i]);
  printf("\n");
  fflush(stdout);
}
