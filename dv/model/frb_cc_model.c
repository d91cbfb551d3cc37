/* Congestion-control engine reference model */

#include "frb_cc_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define FLOWS 64
#define PATHS 4
#define RATE_MAX 0xFFFFFu
#define ALPHA_ONE 65536u
#define STEP_MAX 15u
#define PATH_BYTES_MAX ((1u << 26) - 1u)
#define UNSENT_MAX 0xFFFFFFFFull
#define MSS_MIN 64u
#define MSS_MAX 9216u
#define TOKEN_SHIFT 12
#define ID_VALUE 0x46524301u

#define KIND_CNP 1
#define KIND_LOSS 2
#define KIND_TIMEOUT 3

/* Windows of the interface */
#define DB_WINDOW 8
#define FB_LEAD 2
#define CLEAR_CYCLES 80
#define ACCESS_CYCLES 64

/* The interface lets counters and status bits move a few cycles after their
   event without a bound, so this one is taken as the most a read may lag */
#define SETTLE_CYCLES 64
#define BUSY_CYCLES 32

/* Events are held this long before they are applied, so that every read whose
   setup cycle lies before them has completed and been reported */
#define HOLD_CYCLES 256

#define MAX_HYPS 64
#define MERGE_HYPS 8
#define WORK_HYPS 1024
#define MAX_PENDING 64
#define RECENT_GRANTS 8
#define OPEN_READS 4
#define MAX_CANDIDATES 2048
#define REPORT_LIMIT 500
#define NEVER (INT64_MAX / 4)

/* Register map */
#define REG_ID 0x000u
#define REG_TIME 0x004u
#define REG_IRQ_STATUS 0x008u
#define REG_IRQ_ENABLE 0x00Cu
#define REG_CNT_FIRST 0x010u
#define REG_CNT_LAST 0x034u
#define REG_PERIOD 0x040u
#define REG_RATE_MIN 0x044u
#define REG_LINE_RATE 0x048u
#define REG_BURST 0x04Cu
#define REG_RATE_AI 0x050u
#define REG_RATE_HAI 0x054u
#define REG_RATE_INIT 0x058u
#define REG_ALPHA_SHIFT 0x05Cu
#define REG_RECOVERY_STEPS 0x060u
#define REG_BYTE_SHIFT 0x064u
#define REG_HOLD_TICKS 0x068u
#define REG_STATE_SELECT 0x080u
#define REG_STATE_UNSENT 0x084u
#define REG_STATE_SEQUENCE 0x088u
#define REG_STATE_RATE_CURRENT 0x08Cu
#define REG_STATE_RATE_TARGET 0x090u
#define REG_STATE_ALPHA 0x094u
#define REG_STATE_TOKENS 0x098u
#define REG_STATE_PATH 0x09Cu
#define REG_STATE_BYTES 0x0A0u
#define REG_FLOW_BASE 0x400u
#define REG_FLOW_END 0x800u
#define REG_FLOW_CONFIG 0x0u
#define REG_FLOW_MAX_RATE 0x4u
#define REG_FLOW_CONTROL 0x8u
#define REG_FLOW_STATUS 0xCu

#define CONFIG_MASK 0x3FFF0017u
#define SELECT_MASK 0x0000033Fu

enum { ACCESS_UNMAPPED, ACCESS_RO, ACCESS_RW, ACCESS_W1C };

enum {
  CNT_DOORBELLS,
  CNT_DOORBELL_DROPS,
  CNT_GRANTS,
  CNT_GRANTED_BYTES,
  CNT_CNPS,
  CNT_LOSSES,
  CNT_TIMEOUTS,
  CNT_FEEDBACK_DROPS,
  CNT_CUTS,
  CNT_PATHS_DOWN,
  COUNTERS
};

enum { IRQ_DOORBELL_DROP, IRQ_FEEDBACK_DROP, IRQ_PATH_DOWN, IRQ_BITS };

/* Order of the events of one cycle */
enum {
  PHASE_OPEN,
  PHASE_RECORD,
  PHASE_GRANT,
  PHASE_TICK,
  PHASE_DOORBELL,
  PHASE_FEEDBACK,
  PHASE_WRITE,
  PHASE_CLOSE
};

enum {
  EVENT_OPEN,
  EVENT_FORCE,
  EVENT_RECORD,
  EVENT_GRANT,
  EVENT_DOORBELL,
  EVENT_FEEDBACK,
  EVENT_WRITE,
  EVENT_CLOSE
};

typedef struct {
  int64_t cycle;
  int phase;
  int kind;
  uint64_t order;
  int flow;
  int path;
  int value;
  int epoch;
  uint32_t bytes;
  uint32_t length;
  uint32_t sequence;
  uint32_t addr;
  uint32_t wdata;
  uint32_t wstrb;
  int pslverr;
  int64_t setup;
  int64_t shown;
  long serial;
} event_t;

typedef struct {
  int64_t setup;
  int64_t complete;
  uint32_t addr;
  uint32_t prdata;
  int slot;
  int flow;
  int path;
} read_t;

/* Values a read may return, as ranges, gathered over its setup to completing cycles */
typedef struct {
  int used;
  long read;
  int count;
  int overflow;
  int64_t lo[MAX_CANDIDATES];
  int64_t hi[MAX_CANDIDATES];
} open_read_t;

/* One counted event, visible to reads from lo on and certainly by hi; a
   grant's hi follows the cycle it was taken, known later from its serial */
typedef struct {
  int64_t lo;
  int64_t hi;
  long serial;
  uint32_t amount;
} count_note_t;

typedef struct {
  uint64_t total;
  count_note_t *notes;
  size_t head;
  size_t size;
  size_t cap;
} counter_t;

typedef struct {
  int64_t lo;
  int64_t hi;
  int certain;
} irq_note_t;

typedef struct {
  int64_t cleared;
  irq_note_t *notes;
  size_t size;
  size_t cap;
} irq_bit_t;

/* A set of doorbell application histories consistent with the grants seen:
   unsent bytes from low to high, the pending doorbells applied and those of
   them dropped for overflow, and the drops of retired doorbells on which the
   histories disagree. Most sets hold one history, with low equal to high. */
typedef struct {
  uint64_t low;
  uint64_t high;
  int applied;
  uint64_t dropped;
  uint32_t drops_low;
  uint32_t drops_high;
} hyp_t;

typedef struct {
  int64_t cycle;
  uint32_t bytes;
} pending_t;

typedef struct {
  int64_t time;
  int64_t shown;
} grant_note_t;

typedef struct {
  int up;
  uint32_t hold;
  uint32_t rc;
  uint32_t rt;
  uint32_t alpha;
  uint32_t step_i;
  uint32_t step_j;
  uint32_t bytes;
  int64_t tokens;
  int64_t stamp;
  int recorded;
} path_t;

typedef struct {
  uint32_t config;
  uint32_t max_rate;
  int enabled;
  int epoch;
  uint32_t sequence;
  int hyps;
  hyp_t hyp[MAX_HYPS];
  int pending_count;
  pending_t pending[MAX_PENDING];
  path_t path[PATHS];
  int64_t last_activity;
  long last_grant;
  int recent_next;
  grant_note_t recent[RECENT_GRANTS];
} flow_t;

typedef struct {
  uint32_t period;
  uint32_t rate_min;
  uint32_t line_rate;
  uint32_t burst;
  uint32_t rate_ai;
  uint32_t rate_hai;
  uint32_t rate_init;
  uint32_t alpha_shift;
  uint32_t recovery;
  uint32_t byte_shift;
  uint32_t hold;
} params_t;

typedef struct {
  params_t param;
  flow_t flow[FLOWS];
  uint32_t irq_enable;
  uint32_t state_select;
  counter_t counter[COUNTERS];
  irq_bit_t irq[IRQ_BITS];

  event_t *events;
  size_t event_count;
  size_t event_cap;
  read_t *reads;
  size_t read_count;
  size_t read_cap;
  open_read_t open[OPEN_READS];
  int64_t *stamps;
  size_t grant_count;
  size_t stamp_cap;
  size_t unstamped;

  uint32_t loose_drops;
  int64_t now;
  int64_t last_grant_time;
  int64_t cycle;
  int64_t processed;
  int64_t next_tick;
  uint64_t order;
  int quiet;
  int flushing;
  long unchecked_reads;
} model_t;

static model_t main_model;
static model_t *M = &main_model;
static int initialized;
static int error_count;
static int check_count;
static int printed;
static int print_errors = 1;

static const char *counter_name[COUNTERS] = {
    "CNT_DOORBELLS", "CNT_DOORBELL_DROPS", "CNT_GRANTS",         "CNT_GRANTED_BYTES",
    "CNT_CNPS",      "CNT_LOSSES",         "CNT_TIMEOUTS",       "CNT_FEEDBACK_DROPS",
    "CNT_CUTS",      "CNT_PATHS_DOWN"};

/* Report a mismatch */
static void mismatch(const char *format, ...) {
  va_list args;
  if (M->quiet) return;
  error_count++;
  if (printed >= REPORT_LIMIT) return;
  printed++;
  printf("%s", print_errors ? "ERROR: model: " : "note: model caught: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  if (printed == REPORT_LIMIT) printf("note: model: further mismatches are counted, not printed\n");
  fflush(stdout);
}

static void checked(void) {
  if (!M->quiet) check_count++;
}

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }
static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static uint32_t min32(uint32_t a, uint32_t b) { return a < b ? a : b; }
static uint32_t max32(uint32_t a, uint32_t b) { return a > b ? a : b; }

static void *grow(void *data, size_t *cap, size_t need, size_t size) {
  size_t next = *cap ? *cap : 64;
  void *bigger;
  if (need <= *cap) return data;
  while (next < need) next *= 2;
  bigger = realloc(data, next * size);
  if (!bigger) {
    printf("FATAL: model: out of memory\n");
    exit(1);
  }
  *cap = next;
  return bigger;
}

/* ------------------------------------------------------------------ */
/* Flow configuration                                                  */
/* ------------------------------------------------------------------ */

static uint32_t flow_paths(const flow_t *f) { return f->config & 7u; }
static int flow_fixed(const flow_t *f) { return (f->config >> 4) & 1u; }
static uint32_t flow_mss(const flow_t *f) { return (f->config >> 16) & 0x3FFFu; }

static uint32_t rate_share(uint32_t max_rate, uint32_t paths) {
  switch (paths) {
    case 2:
      return max_rate >> 1;
    case 3:
      return (uint32_t)(((uint64_t)max_rate * 699051u) >> 21);
    case 4:
      return max_rate >> 2;
    default:
      return max_rate;
  }
}

static int64_t burst_tokens(void) { return (int64_t)M->param.burst << TOKEN_SHIFT; }

/* Tokens of an up path at t, which is never before its stamp */
static int64_t tokens_at(const path_t *p, int64_t t) {
  int64_t value;
  if (!p->up) return p->tokens;
  value = p->tokens;
  if (t > p->stamp) value += (int64_t)p->rc * (t - p->stamp);
  if (value > burst_tokens()) value = burst_tokens();
  return value;
}

static void refill(path_t *p, int64_t t) {
  if (!p->up || t <= p->stamp) return;
  p->tokens = tokens_at(p, t);
  p->stamp = t;
}

static int tick_step_shift(void) { return (int)M->param.period - 6; }

static int is_tick_of(int flow, int64_t t) {
  int shift = tick_step_shift();
  if (t & ((INT64_C(1) << shift) - 1)) return 0;
  return (int)((t >> shift) & 63) == flow;
}

/* ------------------------------------------------------------------ */
/* Counters and interrupt status                                       */
/* ------------------------------------------------------------------ */

static int64_t note_hi(const count_note_t *note) {
  int64_t stamp;
  if (note->serial < 0) return note->hi;
  stamp = M->stamps[note->serial];
  return stamp >= NEVER ? NEVER : stamp + SETTLE_CYCLES;
}

static void count_event(int index, int64_t lo, int64_t hi, long serial, uint32_t amount) {
  counter_t *k = &M->counter[index];
  int64_t old = M->cycle - 2 * HOLD_CYCLES;
  count_note_t *note;
  k->total += amount;
  k->notes = (count_note_t *)grow(k->notes, &k->cap, k->size + 1, sizeof(count_note_t));
  note = &k->notes[k->size++];
  note->lo = lo;
  note->hi = hi;
  note->serial = serial;
  note->amount = amount;

  /* Drop notes that every later read counts */
  while (k->head < k->size && k->notes[k->head].lo < old && note_hi(&k->notes[k->head]) < old) k->head++;
  if (k->head > 1024 && k->head * 2 > k->size) {
    memmove(k->notes, k->notes + k->head, (k->size - k->head) * sizeof(count_note_t));
    k->size -= k->head;
    k->head = 0;
  }
}

/* A note settled for every read still to come, certain when the other is, and
   no earlier at either end, answers every such read as the other would */
static int dominates(const irq_note_t *a, const irq_note_t *b) {
  return a != b && a->hi <= M->cycle - HOLD_CYCLES && a->certain >= b->certain && a->lo >= b->lo && a->hi >= b->hi;
}

static void irq_event(int bit, int64_t lo, int64_t hi, int certain) {
  irq_bit_t *b = &M->irq[bit];
  const irq_note_t *latest = NULL;
  const irq_note_t *latest_certain = NULL;
  irq_note_t first;
  irq_note_t second;
  size_t kept = 0;

  b->notes = (irq_note_t *)grow(b->notes, &b->cap, b->size + 1, sizeof(irq_note_t));
  b->notes[b->size].lo = lo;
  b->notes[b->size].hi = hi;
  b->notes[b->size].certain = certain;
  b->size++;

  /* Find the settled notes that end last, of any kind and certain */
  for (size_t i = 0; i < b->size; i++) {
    const irq_note_t *n = &b->notes[i];
    if (n->hi > M->cycle - HOLD_CYCLES) continue;
    if (!latest || n->hi > latest->hi || (n->hi == latest->hi && n->lo > latest->lo)) latest = n;
    if (n->certain && (!latest_certain || n->lo > latest_certain->lo ||
                       (n->lo == latest_certain->lo && n->hi > latest_certain->hi)))
      latest_certain = n;
  }
  if (!latest) return;
  first = *latest;
  second = latest_certain ? *latest_certain : first;

  /* Drop the notes that either dominates */
  for (size_t i = 0; i < b->size; i++) {
    const irq_note_t *n = &b->notes[i];
    int same_first = n->lo == first.lo && n->hi == first.hi && n->certain == first.certain;
    int same_second = n->lo == second.lo && n->hi == second.hi && n->certain == second.certain;
    if ((!same_first && dominates(&first, n)) || (!same_second && dominates(&second, n))) continue;
    b->notes[kept++] = *n;
  }
  b->size = kept;
}

/* A clear in cycle w keeps every event of cycle w or later */
static void irq_clear(int bit, int64_t w) {
  irq_bit_t *b = &M->irq[bit];
  size_t kept = 0;
  b->cleared = w;
  for (size_t i = 0; i < b->size; i++) {
    if (b->notes[i].hi >= w) b->notes[kept++] = b->notes[i];
  }
  b->size = kept;
}

/* ------------------------------------------------------------------ */
/* Doorbell histories                                                  */
/* ------------------------------------------------------------------ */

static hyp_t work[WORK_HYPS];

static int same_doorbells(const hyp_t *a, const hyp_t *b) {
  return a->applied == b->applied && a->dropped == b->dropped;
}

static void widen(hyp_t *into, const hyp_t *h) {
  into->low = into->low < h->low ? into->low : h->low;
  into->high = into->high > h->high ? into->high : h->high;
  into->drops_low = min32(into->drops_low, h->drops_low);
  into->drops_high = max32(into->drops_high, h->drops_high);
}

/* Add a set to a list. Past a few sets, one with the same doorbells is
   widened instead, which loses only the link between unsent bytes and drops. */
static void hyp_add(hyp_t *list, int *count, int cap, int merge, const hyp_t *h) {
  for (int i = 0; i < *count; i++) {
    hyp_t *other = &list[i];
    if (!same_doorbells(other, h)) continue;
    if (other->low == h->low && other->high == h->high && other->drops_low == h->drops_low &&
        other->drops_high == h->drops_high)
      return;
    if (merge && *count >= MERGE_HYPS) {
      widen(other, h);
      return;
    }
  }
  if (*count < cap) {
    list[(*count)++] = *h;
    return;
  }
  for (int i = 0; i < *count; i++) {
    if (same_doorbells(&list[i], h)) {
      widen(&list[i], h);
      return;
    }
  }
  mismatch("model limit: more than %d doorbell histories of one flow", cap);
}

/* Apply the next pending doorbell. A set that straddles the overflow splits in two. */
static int hyp_apply(const hyp_t *h, const flow_t *f, hyp_t *parts) {
  const pending_t *e = &f->pending[h->applied];
  uint64_t room = UNSENT_MAX - e->bytes;
  int count = 0;
  if (h->low <= room) {
    parts[count] = *h;
    parts[count].low = h->low + e->bytes;
    parts[count].high = (h->high < room ? h->high : room) + e->bytes;
    parts[count].applied++;
    count++;
  }
  if (h->high > room) {
    parts[count] = *h;
    parts[count].low = h->low > room ? h->low : room + 1;
    parts[count].dropped |= UINT64_C(1) << h->applied;
    parts[count].applied++;
    count++;
  }
  return count;
}

/* Doorbell k is due by cycle limit: taken before it, or forced by then */
static int due(const flow_t *f, int k, int64_t limit, int forced) {
  if (k >= f->pending_count) return 0;
  return forced ? f->pending[k].cycle + DB_WINDOW <= limit : f->pending[k].cycle < limit;
}

static void apply_due(const flow_t *f, hyp_t *list, int *count, int cap, int64_t limit, int forced) {
  for (int i = 0; i < *count; i++) {
    while (due(f, list[i].applied, limit, forced)) {
      hyp_t parts[2];
      int split = hyp_apply(&list[i], f, parts);
      list[i] = parts[0];
      if (split > 1) hyp_add(list, count, cap, 0, &parts[1]);
    }
  }
}

/* Retire the pending doorbells that every history has applied */
static void settle_pending(flow_t *f) {
  uint32_t least;
  while (f->pending_count > 0) {
    const pending_t *e = &f->pending[0];
    int all = 1;
    int any = 0;
    for (int h = 0; h < f->hyps; h++) {
      int bit;
      if (f->hyp[h].applied == 0) goto drops;
      bit = (int)(f->hyp[h].dropped & 1u);
      all &= bit;
      any |= bit;
    }
    if (all) {
      count_event(CNT_DOORBELL_DROPS, e->cycle + 1, e->cycle + DB_WINDOW + SETTLE_CYCLES, -1, 1);
      irq_event(IRQ_DOORBELL_DROP, e->cycle + 1, e->cycle + DB_WINDOW + SETTLE_CYCLES, 1);
    } else if (any) {
      for (int h = 0; h < f->hyps; h++) {
        f->hyp[h].drops_low += (uint32_t)(f->hyp[h].dropped & 1u);
        f->hyp[h].drops_high += (uint32_t)(f->hyp[h].dropped & 1u);
      }
      irq_event(IRQ_DOORBELL_DROP, e->cycle + 1, e->cycle + DB_WINDOW + SETTLE_CYCLES, 0);
    }
    for (int h = 0; h < f->hyps; h++) {
      f->hyp[h].dropped >>= 1;
      f->hyp[h].applied--;
    }
    memmove(f->pending, f->pending + 1, (size_t)(f->pending_count - 1) * sizeof(pending_t));
    f->pending_count--;
  }

drops:
  /* Drops that every history has made are certain, though not their cycle */
  least = f->hyp[0].drops_low;
  for (int h = 1; h < f->hyps; h++) least = min32(least, f->hyp[h].drops_low);
  if (least > 0) {
    count_event(CNT_DOORBELL_DROPS, 0, M->cycle + SETTLE_CYCLES, -1, least);
    irq_event(IRQ_DOORBELL_DROP, 0, M->cycle + SETTLE_CYCLES, 1);
    for (int h = 0; h < f->hyps; h++) {
      f->hyp[h].drops_low -= least;
      f->hyp[h].drops_high -= least;
    }
  }
}

/* Apply the due doorbells in every set and store the sets back */
static void apply_pending(flow_t *f, int64_t limit, int forced) {
  int count = 0;
  for (int h = 0; h < f->hyps; h++) hyp_add(work, &count, WORK_HYPS, 0, &f->hyp[h]);
  apply_due(f, work, &count, WORK_HYPS, limit, forced);
  f->hyps = 0;
  for (int i = 0; i < count; i++) hyp_add(f->hyp, &f->hyps, MAX_HYPS, 1, &work[i]);
  settle_pending(f);
}

static void force_pending(flow_t *f, int64_t t) { apply_pending(f, t, 1); }

static void flush_pending(flow_t *f) { apply_pending(f, NEVER, 0); }

static void reset_pacing(flow_t *f) {
  uint32_t most = 0;

  /* Keep the drops on which the histories still disagree as possible ones */
  for (int h = 0; h < f->hyps; h++) most = max32(most, f->hyp[h].drops_high);
  M->loose_drops += most;
  memset(f->hyp, 0, sizeof(f->hyp));
  f->hyps = 1;
  f->pending_count = 0;
  f->sequence = 0;
}

static int flow_has_bytes(const flow_t *f) {
  if (f->pending_count > 0) return 1;
  for (int h = 0; h < f->hyps; h++) {
    if (f->hyp[h].high > 0) return 1;
  }
  return 0;
}

/* Drops that some histories made or may still make by cycle c */
static uint32_t uncertain_drops(int64_t c) {
  uint32_t total = M->loose_drops;
  for (int i = 0; i < FLOWS; i++) {
    const flow_t *f = &M->flow[i];
    uint32_t most = 0;
    uint64_t top = 0;
    uint64_t waiting = 0;
    int late = 0;
    for (int h = 0; h < f->hyps; h++) {
      const hyp_t *hyp = &f->hyp[h];
      uint32_t drops = hyp->drops_high;
      for (int k = 0; k < hyp->applied; k++) drops += (uint32_t)((hyp->dropped >> k) & 1u);
      most = max32(most, drops);
      if (hyp->high > top) top = hyp->high;
    }
    for (int k = 0; k < f->pending_count; k++) {
      if (f->pending[k].cycle >= c) continue;
      waiting += f->pending[k].bytes;
      late++;
    }
    total += most;
    if (top + waiting > UNSENT_MAX) total += (uint32_t)late;
  }
  return total;
}

/* ------------------------------------------------------------------ */
/* Event queue                                                         */
/* ------------------------------------------------------------------ */

static int event_before(const event_t *a, const event_t *b) {
  if (a->cycle != b->cycle) return a->cycle < b->cycle;
  if (a->phase != b->phase) return a->phase < b->phase;
  return a->order < b->order;
}

static void push_event(event_t *e) {
  size_t i;
  if (e->cycle <= M->processed && !M->quiet)
    mismatch("event of cycle %lld reported after the model passed cycle %lld", (long long)e->cycle,
             (long long)M->processed);
  e->order = M->order++;
  M->events = (event_t *)grow(M->events, &M->event_cap, M->event_count + 1, sizeof(event_t));
  i = M->event_count++;
  while (i > 0) {
    size_t parent = (i - 1) / 2;
    if (!event_before(e, &M->events[parent])) break;
    M->events[i] = M->events[parent];
    i = parent;
  }
  M->events[i] = *e;
}

static event_t pop_event(void) {
  event_t top = M->events[0];
  event_t last = M->events[--M->event_count];
  size_t i = 0;
  for (;;) {
    size_t child = 2 * i + 1;
    if (child >= M->event_count) break;
    if (child + 1 < M->event_count && event_before(&M->events[child + 1], &M->events[child])) child++;
    if (!event_before(&M->events[child], &last)) break;
    M->events[i] = M->events[child];
    i = child;
  }
  if (M->event_count > 0) M->events[i] = last;
  return top;
}

static void new_event(event_t *e, int64_t cycle, int phase, int kind) {
  memset(e, 0, sizeof(*e));
  e->cycle = cycle;
  e->phase = phase;
  e->kind = kind;
  e->serial = -1;
}

/* ------------------------------------------------------------------ */
/* Register reads                                                      */
/* ------------------------------------------------------------------ */

static int access_of(uint32_t addr) {
  addr &= 0xFFCu;
  if (addr == REG_ID || addr == REG_TIME) return ACCESS_RO;
  if (addr == REG_IRQ_STATUS) return ACCESS_W1C;
  if (addr == REG_IRQ_ENABLE) return ACCESS_RW;
  if (addr >= REG_CNT_FIRST && addr <= REG_CNT_LAST) return ACCESS_RO;
  if (addr >= REG_PERIOD && addr <= REG_HOLD_TICKS) return ACCESS_RW;
  if (addr == REG_STATE_SELECT) return ACCESS_RW;
  if (addr >= REG_STATE_UNSENT && addr <= REG_STATE_BYTES) return ACCESS_RO;
  if (addr >= REG_FLOW_BASE && addr < REG_FLOW_END)
    return (addr & 0xCu) == REG_FLOW_STATUS ? ACCESS_RO : ACCESS_RW;
  return ACCESS_UNMAPPED;
}

static int state_read(uint32_t addr) {
  addr &= 0xFFCu;
  return (addr >= REG_STATE_UNSENT && addr <= REG_STATE_BYTES) ||
         (addr >= REG_FLOW_BASE && addr < REG_FLOW_END);
}

static void add_candidate(open_read_t *o, int64_t lo, int64_t hi) {
  if (o->count > 0 && o->lo[o->count - 1] == lo && o->hi[o->count - 1] == hi) return;
  if (o->count >= MAX_CANDIDATES) {
    o->overflow = 1;
    return;
  }
  o->lo[o->count] = min64(lo, hi);
  o->hi[o->count] = max64(lo, hi);
  o->count++;
}

static uint32_t paths_up(const flow_t *f) {
  uint32_t mask = 0;
  for (int p = 0; p < PATHS; p++) mask |= (uint32_t)f->path[p].up << p;
  return mask;
}

/* Gather the values of a pipeline read with the state held between t0 and t1 */
static void evaluate(open_read_t *o, const read_t *r, int64_t t0, int64_t t1) {
  uint32_t addr = r->addr & 0xFFCu;
  const flow_t *f;
  const path_t *p;

  if (addr >= REG_FLOW_BASE) {
    f = &M->flow[(addr - REG_FLOW_BASE) >> 4];
    switch (addr & 0xCu) {
      case REG_FLOW_CONFIG:
        add_candidate(o, f->config, f->config);
        break;
      case REG_FLOW_MAX_RATE:
        add_candidate(o, f->max_rate, f->max_rate);
        break;
      case REG_FLOW_CONTROL:
        add_candidate(o, f->enabled, f->enabled);
        break;
      default:
        add_candidate(o, (int64_t)(f->enabled | paths_up(f) << 8), (int64_t)(f->enabled | paths_up(f) << 8));
        break;
    }
    return;
  }

  f = &M->flow[r->flow];
  p = &f->path[r->path];
  switch (addr) {
    case REG_STATE_UNSENT: {
      int count = 0;
      for (int h = 0; h < f->hyps; h++) hyp_add(work, &count, WORK_HYPS, 0, &f->hyp[h]);
      for (int i = 0; i < count; i++) {
        add_candidate(o, (int64_t)work[i].low, (int64_t)work[i].high);
        if (due(f, work[i].applied, t1, 0)) {
          hyp_t parts[2];
          int split = hyp_apply(&work[i], f, parts);
          for (int k = 0; k < split; k++) hyp_add(work, &count, WORK_HYPS, 0, &parts[k]);
        }
      }
      break;
    }
    case REG_STATE_SEQUENCE:
      add_candidate(o, f->sequence, f->sequence);
      break;
    case REG_STATE_RATE_CURRENT:
      add_candidate(o, p->rc, p->rc);
      break;
    case REG_STATE_RATE_TARGET:
      add_candidate(o, p->rt, p->rt);
      break;
    case REG_STATE_ALPHA:
      add_candidate(o, p->alpha, p->alpha);
      break;
    case REG_STATE_TOKENS:
      add_candidate(o, tokens_at(p, t0), tokens_at(p, t1));

      /* A disabled flow keeps its state, so its tokens may also read as last refilled */
      if (!f->enabled) add_candidate(o, p->tokens, p->tokens);
      break;
    case REG_STATE_PATH: {
      int64_t value = (int64_t)((uint32_t)p->up | p->hold << 8 | p->step_i << 16 | p->step_j << 20);
      add_candidate(o, value, value);
      break;
    }
    default:
      add_candidate(o, p->bytes, p->bytes);
      break;
  }
}

/* BUSY of a flow read between s and c: 0, 1, or 2 for either */
static int busy_state(int flow, int64_t s, int64_t c) {
  const flow_t *f = &M->flow[flow];
  int64_t quiet_from;
  int shift;
  int64_t first;

  for (int i = 0; i < RECENT_GRANTS; i++) {
    const grant_note_t *g = &f->recent[i];
    if (g->shown > 0 && g->time <= s && g->shown > c) return 1;
  }
  if (f->pending_count > 0) return 2;
  if (f->enabled && flow_has_bytes(f)) return 2;
  quiet_from = f->last_activity;
  if (f->last_grant >= 0) {
    int64_t stamp = M->stamps[f->last_grant];
    if (stamp >= NEVER) return 2;
    quiet_from = max64(quiet_from, stamp);
  }
  if (s < quiet_from + BUSY_CYCLES) return 2;

  /* An enabled flow may be BUSY around its own tick */
  if (f->enabled) {
    shift = (int)M->param.period;
    first = ((s - BUSY_CYCLES) >> shift << shift) + ((int64_t)flow << (shift - 6));
    if (first < s - BUSY_CYCLES) first += INT64_C(1) << shift;
    if (first <= c) return 2;
  }
  return 0;
}

static void check_counter(int index, uint32_t got, int64_t s, int64_t c) {
  const counter_t *k = &M->counter[index];
  uint64_t lower = k->total;
  uint64_t upper = k->total;
  for (size_t i = k->head; i < k->size; i++) {
    const count_note_t *n = &k->notes[i];
    if (note_hi(n) > s) lower -= n->amount;
    if (n->lo > c) upper -= n->amount;
  }
  if (index == CNT_DOORBELL_DROPS) upper += uncertain_drops(c);
  checked();
  if ((uint64_t)(uint32_t)(got - (uint32_t)lower) > upper - lower) {
    if (lower == upper)
      mismatch("%s reads %u in cycles %lld to %lld, expected %u", counter_name[index], got, (long long)s,
               (long long)c, (uint32_t)lower);
    else
      mismatch("%s reads %u in cycles %lld to %lld, expected %u to %u", counter_name[index], got,
               (long long)s, (long long)c, (uint32_t)lower, (uint32_t)upper);
  }
}

static void check_irq_status(uint32_t got, int64_t s, int64_t c) {
  checked();
  if (got & ~7u) mismatch("IRQ_STATUS reads 0x%08x with reserved bits set", got);
  for (int bit = 0; bit < IRQ_BITS; bit++) {
    const irq_bit_t *b = &M->irq[bit];
    int possible = 0;
    int certain = 0;
    int value = (int)((got >> bit) & 1u);
    for (size_t i = 0; i < b->size; i++) {
      const irq_note_t *n = &b->notes[i];
      if (n->hi >= b->cleared && n->lo <= c) possible = 1;
      if (n->certain && n->lo >= b->cleared && n->hi <= s) certain = 1;
    }
    if (certain && !value)
      mismatch("IRQ_STATUS bit %d reads 0 in cycles %lld to %lld after its event", bit, (long long)s,
               (long long)c);
    if (!possible && value)
      mismatch("IRQ_STATUS bit %d reads 1 in cycles %lld to %lld with no event to set it", bit, (long long)s,
               (long long)c);
  }
}

static uint32_t param_value(uint32_t addr) {
  const params_t *q = &M->param;
  switch (addr) {
    case REG_PERIOD:
      return q->period;
    case REG_RATE_MIN:
      return q->rate_min;
    case REG_LINE_RATE:
      return q->line_rate;
    case REG_BURST:
      return q->burst;
    case REG_RATE_AI:
      return q->rate_ai;
    case REG_RATE_HAI:
      return q->rate_hai;
    case REG_RATE_INIT:
      return q->rate_init;
    case REG_ALPHA_SHIFT:
      return q->alpha_shift;
    case REG_RECOVERY_STEPS:
      return q->recovery;
    case REG_BYTE_SHIFT:
      return q->byte_shift;
    default:
      return q->hold;
  }
}

static void open_read(const event_t *e) {
  read_t *r = &M->reads[e->serial];
  open_read_t *o = NULL;
  r->slot = -1;
  if (!state_read(r->addr)) return;
  for (int i = 0; i < OPEN_READS; i++) {
    if (!M->open[i].used) {
      o = &M->open[i];
      r->slot = i;
      break;
    }
  }
  if (!o) {
    mismatch("model limit: more than %d register reads in flight", OPEN_READS);
    return;
  }
  o->used = 1;
  o->read = e->serial;
  o->count = 0;
  o->overflow = 0;
  r->flow = (int)(M->state_select & 63u);
  r->path = (int)((M->state_select >> 8) & 3u);
  evaluate(o, r, r->setup, r->setup);
}

static const char *state_name(uint32_t addr) {
  static const char *names[] = {"STATE_UNSENT",    "STATE_SEQUENCE", "STATE_RATE_CURRENT",
                                "STATE_RATE_TARGET", "STATE_ALPHA",  "STATE_TOKENS",
                                "STATE_PATH",      "STATE_BYTES"};
  static const char *flow_names[] = {"FLOW_CONFIG", "FLOW_MAX_RATE", "FLOW_CONTROL", "FLOW_STATUS"};
  if (addr >= REG_FLOW_BASE) return flow_names[(addr & 0xCu) >> 2];
  return names[(addr - REG_STATE_UNSENT) >> 2];
}

static int read_flow(const read_t *r, uint32_t addr) {
  return addr >= REG_FLOW_BASE ? (int)((addr - REG_FLOW_BASE) >> 4) : r->flow;
}

static void close_state_read(read_t *r, uint32_t addr) {
  open_read_t *o;
  int64_t got = r->prdata;
  uint32_t busy_bit = 0;
  int found = 0;

  if (r->slot < 0) return;
  o = &M->open[r->slot];
  o->used = 0;
  evaluate(o, r, r->complete, r->complete);

  /* A reset loses the grants in flight, and with them the state of a flow with bytes to send */
  if (M->flushing && r->complete >= M->last_grant_time && flow_has_bytes(&M->flow[read_flow(r, addr)])) {
    M->unchecked_reads++;
    return;
  }
  if (o->overflow) {
    M->unchecked_reads++;
    return;
  }

  if (addr == REG_STATE_TOKENS) got = (int32_t)r->prdata;
  if (addr >= REG_FLOW_BASE && (addr & 0xCu) == REG_FLOW_STATUS) {
    int flow = (int)((addr - REG_FLOW_BASE) >> 4);
    int busy = busy_state(flow, r->setup, r->complete);
    busy_bit = (r->prdata >> 1) & 1u;
    got = r->prdata & ~2u;
    checked();
    if (busy != 2 && (int)busy_bit != busy)
      mismatch("FLOW_STATUS%d reads BUSY %u in cycles %lld to %lld, expected %d", flow, busy_bit,
               (long long)r->setup, (long long)r->complete, busy);
  }
  for (int i = 0; i < o->count && !found; i++) found = got >= o->lo[i] && got <= o->hi[i];
  checked();
  if (!found) {
    char where[48] = "";
    if (addr < REG_FLOW_BASE) snprintf(where, sizeof where, " of flow %d path %d", r->flow, r->path);
    else snprintf(where, sizeof where, "%d", (int)((addr - REG_FLOW_BASE) >> 4));
    if (o->count == 1 && o->lo[0] == o->hi[0])
      mismatch("%s%s reads 0x%08x in cycles %lld to %lld, expected 0x%08x", state_name(addr), where,
               r->prdata, (long long)r->setup, (long long)r->complete, (uint32_t)o->lo[0]);
    else
      mismatch("%s%s reads 0x%08x in cycles %lld to %lld, expected one of %d values from 0x%08x to 0x%08x",
               state_name(addr), where, r->prdata, (long long)r->setup, (long long)r->complete, o->count,
               (uint32_t)o->lo[0], (uint32_t)o->hi[o->count - 1]);
  }
}

static void close_read(const event_t *e) {
  read_t *r = &M->reads[e->serial];
  uint32_t addr = r->addr & 0xFFCu;
  uint32_t expected;

  if (access_of(addr) == ACCESS_UNMAPPED) return;
  if (state_read(addr)) {
    close_state_read(r, addr);
    return;
  }
  if (addr == REG_IRQ_STATUS) {
    check_irq_status(r->prdata, r->setup, r->complete);
    return;
  }
  if (addr >= REG_CNT_FIRST && addr <= REG_CNT_LAST) {
    check_counter((int)((addr - REG_CNT_FIRST) >> 2), r->prdata, r->setup, r->complete);
    return;
  }
  if (addr == REG_ID)
    expected = ID_VALUE;
  else if (addr == REG_TIME)
    expected = (uint32_t)r->setup;
  else if (addr == REG_IRQ_ENABLE)
    expected = M->irq_enable;
  else if (addr == REG_STATE_SELECT)
    expected = M->state_select;
  else
    expected = param_value(addr);
  checked();
  if (r->prdata != expected)
    mismatch("read of 0x%03x in cycle %lld returns 0x%08x, expected 0x%08x", addr, (long long)r->complete,
             r->prdata, expected);
}

/* ------------------------------------------------------------------ */
/* Register writes                                                     */
/* ------------------------------------------------------------------ */

static uint32_t strobe_mask(uint32_t wstrb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if (wstrb & (1u << i)) mask |= 0xFFu << (8 * i);
  }
  return mask;
}

static int any_enabled(void) {
  for (int i = 0; i < FLOWS; i++) {
    if (M->flow[i].enabled) return 1;
  }
  return 0;
}

/* Compare the response with the expected one (0 taken, 1 refused, 2 either)
   and return whether the write takes effect */
static int judge_write(int expected, int pslverr, uint32_t addr, uint32_t value, int64_t c,
                       const char *why) {
  checked();
  if (expected != 2 && expected != pslverr) {
    mismatch("write of 0x%08x to 0x%03x completing in cycle %lld was %s, expected %s%s%s", value, addr,
             (long long)c, pslverr ? "refused" : "taken", expected ? "a refusal" : "it taken",
             why[0] ? ": " : "", why);
    return 0;
  }
  return !pslverr;
}

static void enable_flow(flow_t *f, int64_t c) {
  uint32_t paths = flow_paths(f);
  uint32_t share = rate_share(f->max_rate, paths);
  uint32_t rate;

  if (flow_fixed(f))
    rate = min32(share, M->param.line_rate);
  else
    rate = min32(min32(max32(M->param.rate_init, M->param.rate_min), share), M->param.line_rate);

  flush_pending(f);
  reset_pacing(f);
  f->epoch++;
  memset(f->path, 0, sizeof(f->path));
  for (uint32_t p = 0; p < paths; p++) {
    path_t *q = &f->path[p];
    q->up = 1;
    q->rc = rate;
    q->rt = rate;
    q->alpha = ALPHA_ONE;
    q->stamp = c;
  }
  f->enabled = 1;
  f->last_activity = max64(f->last_activity, c);
}

static void write_flow(const event_t *e, uint32_t addr) {
  int index = (int)((addr - REG_FLOW_BASE) >> 4);
  flow_t *f = &M->flow[index];
  uint32_t mask = strobe_mask(e->wstrb);
  int64_t c = e->cycle;
  int busy = busy_state(index, e->setup, c);
  uint32_t value;
  int expected;
  const char *why = "";

  switch (addr & 0xCu) {
    case REG_FLOW_CONFIG: {
      uint32_t paths;
      uint32_t mss;
      value = ((f->config & ~mask) | (e->wdata & mask)) & CONFIG_MASK;
      paths = value & 7u;
      mss = (value >> 16) & 0x3FFFu;
      expected = busy;
      if (busy == 1) why = "the flow is BUSY";
      if (f->enabled) expected = 1, why = "the flow is enabled";
      if (paths < 1 || paths > 4) expected = 1, why = "PATHS out of range";
      if (mss < MSS_MIN || mss > MSS_MAX) expected = 1, why = "MSS out of range";
      if (paths >= 1 && paths <= 4 && (uint64_t)f->max_rate < (uint64_t)paths * M->param.rate_min)
        expected = 1, why = "M below K x RATE_MIN";
      if (judge_write(expected, e->pslverr, addr, e->wdata, c, why)) f->config = value;
      break;
    }
    case REG_FLOW_MAX_RATE:
      value = ((f->max_rate & ~mask) | (e->wdata & mask)) & RATE_MAX;
      expected = busy;
      if (busy == 1) why = "the flow is BUSY";
      if (f->enabled) expected = 1, why = "the flow is enabled";
      if ((uint64_t)value < (uint64_t)flow_paths(f) * M->param.rate_min)
        expected = 1, why = "M below K x RATE_MIN";
      if (judge_write(expected, e->pslverr, addr, e->wdata, c, why)) f->max_rate = value;
      break;
    case REG_FLOW_CONTROL:
      value = (((uint32_t)f->enabled & ~mask) | (e->wdata & mask)) & 1u;
      if (value == 0) {
        if (judge_write(0, e->pslverr, addr, e->wdata, c, "") && f->enabled) {
          f->enabled = 0;
          f->last_activity = max64(f->last_activity, c);
        }
        break;
      }
      expected = busy;
      if (busy == 1) why = "the flow is BUSY";
      if ((uint64_t)f->max_rate < (uint64_t)flow_paths(f) * M->param.rate_min)
        expected = 1, why = "M below K x RATE_MIN";
      if (f->enabled) expected = 1, why = "the flow is enabled";
      if (judge_write(expected, e->pslverr, addr, e->wdata, c, why)) enable_flow(f, c);
      break;
    default:
      judge_write(1, e->pslverr, addr, e->wdata, c, "FLOW_STATUS is read-only");
      break;
  }
}

static void write_param(const event_t *e, uint32_t addr) {
  params_t *q = &M->param;
  uint32_t merged = (param_value(addr) & ~strobe_mask(e->wstrb)) | (e->wdata & strobe_mask(e->wstrb));
  uint32_t value;
  uint32_t low = 0;
  uint32_t high = RATE_MAX;
  uint32_t field = RATE_MAX;
  int locked = 0;
  int expected;
  const char *why = "";

  switch (addr) {
    case REG_PERIOD:
      field = 0x1Fu, low = 10, high = 17, locked = 1;
      break;
    case REG_RATE_MIN:
      low = 1, high = q->line_rate, locked = 1;
      break;
    case REG_LINE_RATE:
      low = q->rate_min, locked = 1;
      break;
    case REG_BURST:
      field = 0xFFFFu, low = 64, high = 65535, locked = 1;
      break;
    case REG_RATE_INIT:
      low = 1;
      break;
    case REG_ALPHA_SHIFT:
      field = 0xFu, low = 1, high = 10;
      break;
    case REG_RECOVERY_STEPS:
      field = 0xFu, low = 1, high = 14;
      break;
    case REG_BYTE_SHIFT:
      field = 0x1Fu, low = 6, high = 24;
      break;
    case REG_HOLD_TICKS:
      field = 0xFFu, low = 1, high = 255;
      break;
    default:
      break;
  }
  value = merged & field;
  expected = 0;
  if (value < low || value > high) expected = 1, why = "value out of range";
  if (locked && any_enabled()) expected = 1, why = "a flow is enabled";
  if (!judge_write(expected, e->pslverr, addr, e->wdata, e->cycle, why)) return;

  switch (addr) {
    case REG_PERIOD: {
      int shift = (int)value - 6;
      q->period = value;
      M->next_tick = ((e->cycle >> shift) + 1) << shift;
      break;
    }
    case REG_RATE_MIN:
      q->rate_min = value;
      break;
    case REG_LINE_RATE:
      q->line_rate = value;
      break;
    case REG_BURST:
      q->burst = value;
      break;
    case REG_RATE_AI:
      q->rate_ai = value;
      break;
    case REG_RATE_HAI:
      q->rate_hai = value;
      break;
    case REG_RATE_INIT:
      q->rate_init = value;
      break;
    case REG_ALPHA_SHIFT:
      q->alpha_shift = value;
      break;
    case REG_RECOVERY_STEPS:
      q->recovery = value;
      break;
    case REG_BYTE_SHIFT:
      q->byte_shift = value;
      break;
    default:
      q->hold = value;
      break;
  }
}

static void process_write(const event_t *e) {
  uint32_t addr = e->addr & 0xFFCu;
  uint32_t mask = strobe_mask(e->wstrb);
  int access = access_of(addr);

  if (access == ACCESS_UNMAPPED) return;
  if (addr >= REG_FLOW_BASE) {
    write_flow(e, addr);
    return;
  }
  if (access == ACCESS_RO) {
    judge_write(1, e->pslverr, addr, e->wdata, e->cycle, "read-only register");
    return;
  }
  if (addr == REG_IRQ_STATUS) {
    if (!judge_write(0, e->pslverr, addr, e->wdata, e->cycle, "")) return;
    for (int bit = 0; bit < IRQ_BITS; bit++) {
      if ((e->wdata & mask) & (1u << bit)) irq_clear(bit, e->cycle);
    }
    return;
  }
  if (addr == REG_IRQ_ENABLE) {
    if (judge_write(0, e->pslverr, addr, e->wdata, e->cycle, ""))
      M->irq_enable = ((M->irq_enable & ~mask) | (e->wdata & mask)) & 7u;
    return;
  }
  if (addr == REG_STATE_SELECT) {
    if (judge_write(0, e->pslverr, addr, e->wdata, e->cycle, ""))
      M->state_select = ((M->state_select & ~mask) | (e->wdata & mask)) & SELECT_MASK;
    return;
  }
  write_param(e, addr);
}

/* ------------------------------------------------------------------ */
/* Streams                                                             */
/* ------------------------------------------------------------------ */

static void process_doorbell(const event_t *e) {
  flow_t *f = &M->flow[e->flow];
  event_t force;
  int64_t x = e->cycle;

  count_event(CNT_DOORBELLS, x, x + SETTLE_CYCLES, -1, 1);
  f->last_activity = max64(f->last_activity, x + DB_WINDOW);
  if (e->bytes == 0 || !f->enabled) {
    count_event(CNT_DOORBELL_DROPS, x, x + SETTLE_CYCLES, -1, 1);
    irq_event(IRQ_DOORBELL_DROP, x, x + SETTLE_CYCLES, 1);
    return;
  }
  if (f->pending_count >= MAX_PENDING) {
    mismatch("model limit: more than %d doorbells of flow %d waiting", MAX_PENDING, e->flow);
    return;
  }
  f->pending[f->pending_count].cycle = x;
  f->pending[f->pending_count].bytes = e->bytes;
  f->pending_count++;
  new_event(&force, x + DB_WINDOW, PHASE_RECORD, EVENT_FORCE);
  force.flow = e->flow;
  push_event(&force);
}

static void process_feedback(const event_t *e) {
  flow_t *f = &M->flow[e->flow];
  event_t record;
  int64_t x = e->cycle;

  if (!f->enabled || (uint32_t)e->path >= flow_paths(f) || e->value == 0) {
    count_event(CNT_FEEDBACK_DROPS, x, x + SETTLE_CYCLES, -1, 1);
    irq_event(IRQ_FEEDBACK_DROP, x, x + SETTLE_CYCLES, 1);
    return;
  }
  count_event(CNT_CNPS + e->value - KIND_CNP, x, x + SETTLE_CYCLES, -1, 1);
  new_event(&record, x + FB_LEAD, PHASE_RECORD, EVENT_RECORD);
  record.flow = e->flow;
  record.path = e->path;
  record.value = e->value;
  record.epoch = f->epoch;
  push_event(&record);
}

static void process_record(const event_t *e) {
  flow_t *f = &M->flow[e->flow];
  path_t *p = &f->path[e->path];
  if (e->epoch != f->epoch) return;
  if (e->value > p->recorded) p->recorded = e->value;
}

/* ------------------------------------------------------------------ */
/* Ticks                                                               */
/* ------------------------------------------------------------------ */

static void cut(path_t *p) {
  const params_t *q = &M->param;
  uint32_t shift = q->alpha_shift;
  uint32_t drop = (uint32_t)(((uint64_t)p->rc * p->alpha) >> 17);
  p->rt = p->rc;
  p->rc = max32(q->rate_min, p->rc - drop);
  p->alpha = p->alpha - (p->alpha >> shift) + (ALPHA_ONE >> shift);
  p->step_i = 0;
  p->step_j = 0;
  p->bytes = 0;
}

static void quiet_step(flow_t *f, path_t *p) {
  const params_t *q = &M->param;
  uint32_t block = 1u << q->byte_shift;
  uint32_t recovery = q->recovery;
  int64_t sum = 0;
  int64_t headroom;
  int64_t average;
  int64_t limited;

  p->alpha -= p->alpha >> q->alpha_shift;
  p->step_i = min32(p->step_i + 1, STEP_MAX);
  if (p->bytes >= block) {
    p->step_j = min32(p->step_j + 1, STEP_MAX);
    p->bytes -= block;
  }

  /* Increase step, with fast recovery keeping Rt */
  if (p->step_i > recovery && p->step_j > recovery)
    p->rt = min32(p->rt + q->rate_hai, q->line_rate);
  else if (max32(p->step_i, p->step_j) >= recovery)
    p->rt = min32(p->rt + q->rate_ai, q->line_rate);
  average = ((int64_t)p->rc + p->rt) >> 1;

  /* Coupled limit */
  for (uint32_t k = 0; k < flow_paths(f); k++) {
    if (f->path[k].up) sum += f->path[k].rc;
  }
  headroom = (int64_t)f->max_rate - sum;
  if (headroom < 0) headroom = 0;
  limited = min64(average, (int64_t)p->rc + headroom);
  p->rc = (uint32_t)max64(p->rc, limited);
}

static void process_tick(int64_t tau) {
  int flow = (int)((tau >> tick_step_shift()) & 63);
  flow_t *f = &M->flow[flow];
  const params_t *q = &M->param;
  uint32_t paths = flow_paths(f);
  int fixed = flow_fixed(f);
  uint32_t start;

  if (!f->enabled) return;
  for (uint32_t k = 0; k < paths; k++) refill(&f->path[k], tau);

  start = (uint32_t)((tau >> q->period) % paths);
  for (uint32_t n = 0; n < paths; n++) {
    path_t *p = &f->path[(start + n) % paths];
    int kind = p->recorded;
    p->recorded = 0;
    if (p->up && kind == KIND_TIMEOUT) {
      p->up = 0;
      p->tokens = 0;
      p->hold = q->hold;
      p->step_i = 0;
      p->step_j = 0;
      p->bytes = 0;
      if (!fixed) {
        p->rt = p->rc;
        p->rc = q->rate_min;
      }
      count_event(CNT_PATHS_DOWN, tau, tau + SETTLE_CYCLES, -1, 1);
      irq_event(IRQ_PATH_DOWN, tau, tau + SETTLE_CYCLES, 1);
    } else if (!p->up) {
      if (p->hold > 0) p->hold--;
      if (p->hold == 0) {
        p->up = 1;
        p->tokens = 0;
        p->stamp = tau;
      }
    } else if (!fixed && kind == KIND_LOSS) {
      p->alpha = ALPHA_ONE;
      cut(p);
      count_event(CNT_CUTS, tau, tau + SETTLE_CYCLES, -1, 1);
    } else if (!fixed && kind == KIND_CNP) {
      cut(p);
      count_event(CNT_CUTS, tau, tau + SETTLE_CYCLES, -1, 1);
    } else if (!fixed) {
      quiet_step(f, p);
    }
  }
}

/* ------------------------------------------------------------------ */
/* Grants                                                              */
/* ------------------------------------------------------------------ */

/* A grant of length bytes from a set, or 0 when no history in it gives that length */
static int take_grant(const hyp_t *h, uint32_t mss, uint32_t length, hyp_t *child) {
  if (h->high == 0 || length == 0) return 0;
  *child = *h;
  if (length < mss && h->low <= length && length <= h->high) {
    child->low = 0;
    child->high = 0;
    return 1;
  }
  if (length == mss && h->high >= mss) {
    child->low = (h->low > mss ? h->low : mss) - mss;
    child->high = h->high - mss;
    return 1;
  }
  return 0;
}

/* Keep the histories in which the grant took exactly its length */
static void resolve_length(flow_t *f, const event_t *e) {
  hyp_t list[MAX_HYPS];
  hyp_t child;
  int kept = 0;
  int count = 0;
  uint32_t mss = flow_mss(f);
  int64_t t = e->cycle;
  uint64_t shortest = UNSENT_MAX + 1;
  uint64_t longest = 0;

  /* Try every set with each choice of window doorbells applied */
  for (int h = 0; h < f->hyps; h++) hyp_add(work, &count, WORK_HYPS, 0, &f->hyp[h]);
  apply_due(f, work, &count, WORK_HYPS, t, 1);
  for (int i = 0; i < count; i++) {
    if (take_grant(&work[i], mss, e->length, &child)) hyp_add(list, &kept, MAX_HYPS, 1, &child);
    if (work[i].high > 0) {
      if (work[i].low < shortest) shortest = work[i].low;
      if (work[i].high > longest) longest = work[i].high;
    }
    if (due(f, work[i].applied, t, 0)) {
      hyp_t parts[2];
      int split = hyp_apply(&work[i], f, parts);
      for (int k = 0; k < split; k++) hyp_add(work, &count, WORK_HYPS, 0, &parts[k]);
    }
  }

  checked();
  if (kept == 0) {
    hyp_t last = work[count - 1];
    if (longest == 0)
      mismatch("grant of flow %d at TIME %lld has LENGTH %u, expected no grant with no bytes unsent", e->flow,
               (long long)t, e->length);
    else if (shortest == longest || (shortest >= mss && longest >= mss))
      mismatch("grant of flow %d at TIME %lld has LENGTH %u, expected %u", e->flow, (long long)t, e->length,
               (uint32_t)(longest < mss ? longest : mss));
    else
      mismatch("grant of flow %d at TIME %lld has LENGTH %u, expected %u to %u", e->flow, (long long)t, e->length,
               (uint32_t)(shortest > 0 ? (shortest < mss ? shortest : mss) : 1),
               (uint32_t)(longest < mss ? longest : mss));

    /* Carry on from the set with the most doorbells applied */
    last.low = last.low > e->length ? last.low - e->length : 0;
    last.high = last.high > e->length ? last.high - e->length : 0;
    list[kept++] = last;
  }
  memcpy(f->hyp, list, (size_t)kept * sizeof(hyp_t));
  f->hyps = kept;
  settle_pending(f);
}

static void process_grant(const event_t *e) {
  flow_t *f = &M->flow[e->flow];
  uint32_t paths = flow_paths(f);
  int64_t t = e->cycle;
  int best = -1;
  path_t *used;

  count_event(CNT_GRANTS, e->shown, 0, e->serial, 1);
  count_event(CNT_GRANTED_BYTES, e->shown, 0, e->serial, e->length);
  f->recent[f->recent_next].time = t;
  f->recent[f->recent_next].shown = e->shown;
  f->recent_next = (f->recent_next + 1) % RECENT_GRANTS;
  f->last_grant = e->serial;

  checked();
  if (!f->enabled) mismatch("grant of flow %d at TIME %lld while the flow is disabled", e->flow, (long long)t);
  if (is_tick_of(e->flow, t)) mismatch("grant of flow %d at TIME %lld, the cycle of its own tick", e->flow, (long long)t);

  /* Path with the most tokens */
  for (uint32_t k = 0; k < paths; k++) {
    path_t *p = &f->path[k];
    refill(p, t);
    if (!p->up || p->tokens < 0) continue;
    if (best < 0 || p->tokens > f->path[best].tokens) best = (int)k;
  }
  checked();
  if ((uint32_t)e->path >= paths) {
    mismatch("grant of flow %d at TIME %lld on path %d of a flow with %u paths", e->flow, (long long)t, e->path, paths);
  } else if (best < 0) {
    mismatch("grant of flow %d at TIME %lld on path %d with no eligible path", e->flow, (long long)t, e->path);
  } else if (e->path != best) {
    const path_t *p = &f->path[e->path];
    mismatch("grant of flow %d at TIME %lld on path %d (%s, tokens %lld), expected path %d (tokens %lld)", e->flow,
             (long long)t, e->path, p->up ? "up" : "down", (long long)p->tokens, best,
             (long long)f->path[best].tokens);
  }

  checked();
  if (e->sequence != f->sequence)
    mismatch("grant of flow %d at TIME %lld has SEQUENCE %u, expected %u", e->flow, (long long)t, e->sequence,
             f->sequence);
  resolve_length(f, e);

  f->sequence += e->length;
  if ((uint32_t)e->path < PATHS) {
    used = &f->path[e->path];
    used->tokens -= (int64_t)e->length << TOKEN_SHIFT;
    used->bytes = min32(used->bytes + e->length, PATH_BYTES_MAX);
  }
}

/* ------------------------------------------------------------------ */
/* Event loop                                                          */
/* ------------------------------------------------------------------ */

static void process(const event_t *e) {
  switch (e->kind) {
    case EVENT_OPEN:
      open_read(e);
      break;
    case EVENT_FORCE:
      force_pending(&M->flow[e->flow], e->cycle);
      break;
    case EVENT_RECORD:
      process_record(e);
      break;
    case EVENT_GRANT:
      process_grant(e);
      break;
    case EVENT_DOORBELL:
      process_doorbell(e);
      break;
    case EVENT_FEEDBACK:
      process_feedback(e);
      break;
    case EVENT_WRITE:
      process_write(e);
      break;
    default:
      close_read(e);
      break;
  }
}

/* Move to cycle y, gathering the values open reads may see before it */
static void move_to(int64_t y) {
  if (y <= M->cycle) return;
  for (int i = 0; i < OPEN_READS; i++) {
    if (M->open[i].used) evaluate(&M->open[i], &M->reads[M->open[i].read], M->cycle, y);
  }
  M->cycle = y;
}

/* Apply every event and tick up to the end of cycle limit */
static void advance(int64_t limit) {
  for (;;) {
    int have_event = M->event_count > 0 && M->events[0].cycle <= limit;
    int have_tick = M->next_tick <= limit;
    if (have_tick && (!have_event || M->next_tick < M->events[0].cycle ||
                      (M->next_tick == M->events[0].cycle && PHASE_TICK < M->events[0].phase))) {
      int64_t tau = M->next_tick;
      move_to(tau);
      process_tick(tau);
      M->next_tick = tau + (INT64_C(1) << tick_step_shift());
    } else if (have_event) {
      event_t e = pop_event();
      move_to(e.cycle);
      process(&e);
    } else {
      break;
    }
  }
  if (limit > M->processed) M->processed = limit;
}

/* Apply what every reported grant allows */
static void catch_up(void) {
  int64_t limit = min64(M->last_grant_time, M->now - HOLD_CYCLES);
  if (limit > M->processed) advance(limit);
}

/* ------------------------------------------------------------------ */
/* Reset and copies                                                    */
/* ------------------------------------------------------------------ */

static void free_model(model_t *m) {
  free(m->events);
  free(m->reads);
  free(m->stamps);
  for (int i = 0; i < COUNTERS; i++) free(m->counter[i].notes);
  for (int i = 0; i < IRQ_BITS; i++) free(m->irq[i].notes);
}

static void *copy_array(const void *data, size_t cap, size_t size) {
  void *copy;
  if (!data || cap == 0) return NULL;
  copy = malloc(cap * size);
  if (!copy) {
    printf("FATAL: model: out of memory\n");
    exit(1);
  }
  memcpy(copy, data, cap * size);
  return copy;
}

static void copy_model(model_t *dst, const model_t *src) {
  memcpy(dst, src, sizeof(model_t));
  dst->events = (event_t *)copy_array(src->events, src->event_cap, sizeof(event_t));
  dst->reads = (read_t *)copy_array(src->reads, src->read_cap, sizeof(read_t));
  dst->stamps = (int64_t *)copy_array(src->stamps, src->stamp_cap, sizeof(int64_t));
  for (int i = 0; i < COUNTERS; i++)
    dst->counter[i].notes = (count_note_t *)copy_array(src->counter[i].notes, src->counter[i].cap, sizeof(count_note_t));
  for (int i = 0; i < IRQ_BITS; i++)
    dst->irq[i].notes = (irq_note_t *)copy_array(src->irq[i].notes, src->irq[i].cap, sizeof(irq_note_t));
}

static void reset_state(void) {
  params_t *q = &M->param;
  free_model(M);
  memset(M, 0, sizeof(*M));
  q->period = 12;
  q->rate_min = 0x100;
  q->line_rate = RATE_MAX;
  q->burst = 0x4000;
  q->rate_ai = 0x400;
  q->rate_hai = 0x2000;
  q->rate_init = RATE_MAX;
  q->alpha_shift = 4;
  q->recovery = 5;
  q->byte_shift = 17;
  q->hold = 4;
  for (int i = 0; i < FLOWS; i++) {
    flow_t *f = &M->flow[i];
    f->config = (1024u << 16) | 1u;
    f->max_rate = RATE_MAX;
    f->hyps = 1;
    f->last_grant = -1;
    f->last_activity = -NEVER;
  }
  for (int i = 0; i < IRQ_BITS; i++) M->irq[i].cleared = -1;
  M->now = 0;
  M->last_grant_time = -1;
  M->cycle = -1;
  M->processed = -1;
  M->next_tick = 0;
}

static void ensure_init(void) {
  if (initialized) return;
  initialized = 1;
  reset_state();
}

/* Note a call in cycle z: every grant reported before it was taken by then */
static int64_t note_call(uint32_t cycle) {
  int64_t z = M->now + (int32_t)(cycle - (uint32_t)M->now);
  for (size_t i = M->unstamped; i < M->grant_count; i++) M->stamps[i] = z;
  M->unstamped = M->grant_count;
  if (z > M->now) M->now = z;
  return z;
}

static int64_t unwrap(uint32_t cycle, int64_t near) { return near + (int32_t)(cycle - (uint32_t)near); }

/* ------------------------------------------------------------------ */
/* Interface                                                           */
/* ------------------------------------------------------------------ */

void frb_cc_model_reset(void) {
  ensure_init();
  if (M->event_count > 0) {
    M->flushing = 1;
    advance(M->now);
    if (M->unchecked_reads)
      printf("note: model: %ld state reads left unchecked at reset, since grants in flight were lost\n",
             M->unchecked_reads);
  }
  reset_state();
}

void frb_cc_model_doorbell(uint32_t cycle, uint32_t flow, uint32_t bytes) {
  event_t e;
  ensure_init();
  new_event(&e, note_call(cycle), PHASE_DOORBELL, EVENT_DOORBELL);
  e.flow = (int)(flow & 63u);
  e.bytes = bytes;
  push_event(&e);
  catch_up();
}

void frb_cc_model_feedback(uint32_t cycle, uint32_t tdata) {
  event_t e;
  ensure_init();
  new_event(&e, note_call(cycle), PHASE_FEEDBACK, EVENT_FEEDBACK);
  e.flow = (int)(tdata & 63u);
  e.path = (int)((tdata >> 8) & 3u);
  e.value = (int)((tdata >> 12) & 3u);
  push_event(&e);
  catch_up();
}

void frb_cc_model_apb(uint32_t setup, uint32_t complete, int write, uint32_t addr, uint32_t wdata,
                      uint32_t wstrb, uint32_t prdata, int pslverr) {
  int64_t c;
  int64_t s;
  uint32_t reg = addr & 0xFFCu;
  int access;
  int waits;
  event_t e;

  ensure_init();
  c = note_call(complete);
  s = unwrap(setup, c);
  access = access_of(reg);
  pslverr = pslverr ? 1 : 0;

  /* Response fields that need no state */
  checked();
  if (write && prdata != 0)
    mismatch("write to 0x%03x completing in cycle %lld drives PRDATA 0x%08x", reg, (long long)c, prdata);
  if (!write && access == ACCESS_UNMAPPED && (prdata != 0 || !pslverr))
    mismatch("read of unmapped 0x%03x returns 0x%08x with PSLVERR %d, expected zero with PSLVERR 1", reg, prdata,
             pslverr);
  if (!write && access != ACCESS_UNMAPPED && pslverr)
    mismatch("read of 0x%03x completing in cycle %lld sets PSLVERR", reg, (long long)c);
  if (write && access == ACCESS_UNMAPPED && !pslverr)
    mismatch("write to unmapped 0x%03x completing in cycle %lld is taken", reg, (long long)c);

  /* Wait states: 1 through the pipeline, 0 none, 2 either */
  waits = 0;
  if (reg >= REG_FLOW_BASE && reg < REG_FLOW_END) {
    waits = 1;
    if (write && (reg & 0xCu) == REG_FLOW_CONTROL) waits = (wstrb & 1u) ? ((wdata & 1u) ? 1 : 0) : 2;
    if (write && (reg & 0xCu) == REG_FLOW_STATUS) waits = 2;
  } else if (reg >= REG_STATE_UNSENT && reg <= REG_STATE_BYTES) {
    waits = write ? 2 : 1;
  }
  checked();
  if (c <= s) {
    mismatch("access to 0x%03x completes in cycle %lld, not after its setup cycle %lld", reg, (long long)c,
             (long long)s);
  } else if (waits == 0 && c != s + 1) {
    mismatch("access to 0x%03x with setup in cycle %lld completes in cycle %lld, expected no wait states", reg,
             (long long)s, (long long)c);
  } else if (waits != 0 && c > max64(s, CLEAR_CYCLES) + ACCESS_CYCLES) {
    mismatch("access to 0x%03x with setup in cycle %lld completes in cycle %lld, later than %d cycles", reg,
             (long long)s, (long long)c, ACCESS_CYCLES);
  }

  if (write) {
    new_event(&e, c, PHASE_WRITE, EVENT_WRITE);
    e.addr = reg;
    e.wdata = wdata;
    e.wstrb = wstrb & 15u;
    e.pslverr = pslverr;
    e.setup = s;
    push_event(&e);
  } else if (access != ACCESS_UNMAPPED) {
    read_t *r;
    M->reads = (read_t *)grow(M->reads, &M->read_cap, M->read_count + 1, sizeof(read_t));
    r = &M->reads[M->read_count];
    memset(r, 0, sizeof(*r));
    r->setup = s;
    r->complete = c;
    r->addr = reg;
    r->prdata = prdata;
    r->slot = -1;
    new_event(&e, s, PHASE_OPEN, EVENT_OPEN);
    e.serial = (long)M->read_count;
    push_event(&e);
    new_event(&e, c, PHASE_CLOSE, EVENT_CLOSE);
    e.serial = (long)M->read_count;
    push_event(&e);
    M->read_count++;
  }
  catch_up();
}

void frb_cc_model_grant(uint32_t shown, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3) {
  int64_t seen;
  int64_t t;
  event_t e;

  ensure_init();
  seen = note_call(shown);
  t = unwrap(w2, seen);

  checked();
  if ((w0 & 0xC000FCC0u) != 0 || w3 != 0)
    mismatch("grant at TIME %lld has reserved bits set: 0x%08x_%08x_%08x_%08x", (long long)t, w3, w2, w1, w0);
  checked();
  if (t >= seen)
    mismatch("grant at TIME %lld first shown in cycle %lld, not after its TIME", (long long)t, (long long)seen);
  checked();
  if (t <= M->last_grant_time) {
    mismatch("grant at TIME %lld after a grant at TIME %lld, TIME must rise", (long long)t,
             (long long)M->last_grant_time);
    return;
  }

  new_event(&e, t, PHASE_GRANT, EVENT_GRANT);
  e.flow = (int)(w0 & 63u);
  e.path = (int)((w0 >> 8) & 3u);
  e.length = (w0 >> 16) & 0x3FFFu;
  e.sequence = w1;
  e.shown = seen;
  checked();
  if (e.length < 1 || e.length > MSS_MAX) mismatch("grant at TIME %lld has LENGTH %u", (long long)t, e.length);

  M->stamps = (int64_t *)grow(M->stamps, &M->stamp_cap, M->grant_count + 1, sizeof(int64_t));
  M->stamps[M->grant_count] = NEVER;
  e.serial = (long)M->grant_count++;
  M->last_grant_time = t;
  push_event(&e);
  catch_up();
}

void frb_cc_model_cycle(uint32_t cycle) {
  ensure_init();
  note_call(cycle);
  catch_up();
}

void frb_cc_model_finish(uint32_t cycle, int drained) {
  int64_t end;
  ensure_init();
  end = note_call(cycle);
  advance(end);

  if (drained) {
    for (int i = 0; i < FLOWS; i++) {
      flow_t *f = &M->flow[i];
      uint64_t least = UNSENT_MAX + 1;
      if (!f->enabled) continue;
      flush_pending(f);
      for (int h = 0; h < f->hyps; h++) {
        if (f->hyp[h].low < least) least = f->hyp[h].low;
      }
      checked();
      if (least != 0) mismatch("flow %d ends with %llu applied bytes never granted", i, (unsigned long long)least);
    }
  }
  printf("model: finished at cycle %lld with %d checks and %d mismatches", (long long)end, check_count,
         error_count);
  if (M->unchecked_reads) printf(", %ld state reads unchecked", M->unchecked_reads);
  printf("\n");
  fflush(stdout);
}

int frb_cc_model_errors(void) { return error_count; }

int frb_cc_model_checks(void) { return check_count; }

/* Run a quiet copy of the model up to a cycle, so a query leaves the model as it was */
static model_t *enter_copy(model_t **saved) {
  model_t *copy;

  ensure_init();
  copy = (model_t *)malloc(sizeof(model_t));
  if (!copy) {
    printf("FATAL: model: out of memory\n");
    exit(1);
  }
  copy_model(copy, M);
  *saved = M;
  M = copy;
  M->quiet = 1;
  return copy;
}

static void leave_copy(model_t *copy, model_t *saved) {
  free_model(copy);
  free(copy);
  M = saved;
}

uint32_t frb_cc_model_expected_rate(uint32_t flow, uint32_t path, int target) {
  model_t *saved;
  model_t *copy = enter_copy(&saved);
  const path_t *p;
  uint32_t rate;

  advance(M->now);
  p = &M->flow[flow & 63u].path[path & 3u];
  rate = target ? p->rt : p->rc;
  leave_copy(copy, saved);
  return rate;
}

uint32_t frb_cc_model_unsent(uint32_t flow, uint32_t cycle, int most) {
  model_t *saved;
  model_t *copy = enter_copy(&saved);
  const flow_t *f;
  uint64_t value;

  advance(unwrap(cycle, M->now));

  /* Count the doorbells that a history has yet to apply as unsent in its most */
  f = &M->flow[flow & 63u];
  value = most ? 0 : UNSENT_MAX;
  for (int h = 0; h < f->hyps; h++) {
    uint64_t high = f->hyp[h].high;
    for (int k = f->hyp[h].applied; k < f->pending_count; k++) high += f->pending[k].bytes;
    value = most ? (high > value ? high : value) : (f->hyp[h].low < value ? f->hyp[h].low : value);
  }
  leave_copy(copy, saved);
  return (uint32_t)(value < UNSENT_MAX ? value : UNSENT_MAX);
}

void frb_cc_model_print_errors(int on) { print_errors = on; }

uint32_t frb_cc_model_wait(uint32_t deficit, uint32_t rate) {
  int lead = 19;
  uint32_t k;
  uint64_t q;
  rate &= RATE_MAX;
  if (rate == 0) return 0xFFFFFFFFu;
  while (!(rate >> lead)) lead--;
  k = (uint32_t)((((uint64_t)rate << 8) >> lead) & 255u);
  q = (UINT64_C(1) << 24) / (257u + k);
  return (uint32_t)(((uint64_t)deficit * q + (UINT64_C(1) << (16 + lead)) - 1) >> (16 + lead));
}
