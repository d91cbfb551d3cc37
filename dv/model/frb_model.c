/* Fribourg-LLC reference model */

#include "frb_model.h"

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LINE_BYTES 64
#define BUS_BYTES 32
#define NUM_PARTS 8
#define T_NEVER INT64_MAX
#define MAX_VISITS 300
#define REPORT_LIMIT 8
#define ADDR_MASK ((1ULL << 40) - 1)
#define MAX_NODES 256
#define NODE_WORDS (MAX_NODES / 64)
#define MAX_SEARCH 20000

/* ------------------------------------------------------------------ */
/* Line map                                                            */
/* ------------------------------------------------------------------ */

typedef struct {
  uint64_t key;
  void *value;
  int used;
} map_slot_t;

typedef struct {
  map_slot_t *slots;
  size_t capacity;
  size_t count;
} line_map_t;

static size_t map_hash(uint64_t key, size_t capacity) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdULL;
  key ^= key >> 33;
  return (size_t)(key & (capacity - 1));
}

static void map_grow(line_map_t *map);

static map_slot_t *map_find(line_map_t *map, uint64_t key, int create) {
  size_t index;
  if (map->capacity == 0) {
    if (!create) return NULL;
    map_grow(map);
  }
  if (create && (map->count + 1) * 2 > map->capacity) map_grow(map);
  index = map_hash(key, map->capacity);
  while (map->slots[index].used) {
    if (map->slots[index].key == key) return &map->slots[index];
    index = (index + 1) & (map->capacity - 1);
  }
  if (!create) return NULL;
  map->slots[index].used = 1;
  map->slots[index].key = key;
  map->slots[index].value = NULL;
  map->count++;
  return &map->slots[index];
}

static void map_grow(line_map_t *map) {
  map_slot_t *old = map->slots;
  size_t old_capacity = map->capacity;
  size_t i;
  map->capacity = old_capacity ? old_capacity * 2 : 1024;
  map->slots = (map_slot_t *)calloc(map->capacity, sizeof(map_slot_t));
  map->count = 0;
  for (i = 0; i < old_capacity; i++) {
    if (old[i].used) {
      map_slot_t *slot = map_find(map, old[i].key, 1);
      slot->value = old[i].value;
    }
  }
  free(old);
}

static void map_clear(line_map_t *map, int free_values) {
  size_t i;
  for (i = 0; i < map->capacity; i++) {
    if (map->slots[i].used && free_values) free(map->slots[i].value);
  }
  free(map->slots);
  map->slots = NULL;
  map->capacity = 0;
  map->count = 0;
}

/* ------------------------------------------------------------------ */
/* State                                                               */
/* ------------------------------------------------------------------ */

/* One write as seen by one line: its bytes, when it may have taken
   effect, and per byte when a later write definitely replaced it. */
typedef struct {
  uint8_t data[LINE_BYTES];
  uint64_t mask;
  int64_t issue;
  int64_t done;
  int64_t kill[LINE_BYTES];
  int stream;
  uint64_t seq;
  int uncertain;
  int wild;
  uint64_t first_visit;
} record_t;

typedef struct {
  record_t *records;
  int count;
  int capacity;
  int64_t resident_time;
  int64_t last_close;
} ref_line_t;

typedef struct {
  uint64_t la;
  uint64_t mask;
  int full;
} visit_t;

typedef struct {
  int used;
  int is_write;
  int port;
  int id;
  uint64_t addr;
  int len;
  int size;
  int burst;
  int part;
  int lock;
  int atop;
  int64_t start;
  uint64_t seq;
  uint8_t *wdata;
  uint32_t *wstrb;
  int issued;
  int num_visits;
  visit_t visits[MAX_VISITS];
  int refused;
  int amo_known;
  int amo_ambiguous;
  int amo_recorded;
  int needs_r;
  int got_r;
  int got_b;
  uint8_t amo_old[8];
  int counter;
  int counter_entry;
  int64_t visit_first;
  uint64_t visit_mask;
  uint8_t visit_data[LINE_BYTES];
  int visit_skip;
} txn_t;

/* One atomic on a counter, for the order-free check at the end */
typedef struct {
  int port;
  int is_load;
  int64_t t_req;
  int64_t t_b;
  int64_t t_r;
  int resp_b;
  int resp_r;
  int has_old;
  uint64_t operand;
  uint64_t old;
} counter_op_t;

typedef struct {
  uint64_t addr;
  int size;
  int op;
  int lane_w;
  int add_mode;
  uint64_t init;
  int spoiled;
  counter_op_t *ops;
  int count;
  int capacity;
} counter_t;

static struct {
  int seed;
  line_map_t mem;
  line_map_t ref;
  line_map_t rd_err;
  int part_mask[NUM_PARTS];
  int part_lane[NUM_PARTS];
  int part_mode[NUM_PARTS];
  int amo_built;
  txn_t *txns;
  int num_txns;
  uint64_t next_seq;
  int64_t now;
  uint64_t *touched;
  int num_touched;
  uint64_t bytes_checked;
  uint64_t bytes_free;
  uint64_t candidates_seen;
  int candidates_max;
  int amo_strict;
  int part_unsettled[NUM_PARTS];
  int part_lanes[NUM_PARTS];
  uint64_t amo_old_checks;
  uint64_t amo_unpredicted;
  uint64_t counter_checks;
  counter_t *counters;
  int num_counters;
  uint64_t visits_checked;
  uint64_t visit_groups;
  int visit_nodes_max;
} model;

/* ------------------------------------------------------------------ */
/* Helpers                                                             */
/* ------------------------------------------------------------------ */

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static uint8_t *mem_line(uint64_t la) {
  map_slot_t *slot = map_find(&model.mem, la, 1);
  if (!slot->value) {
    uint8_t *bytes = (uint8_t *)malloc(LINE_BYTES);
    int word;
    for (word = 0; word < LINE_BYTES / 8; word++) {
      uint64_t value = mix64((la << 3) ^ (uint64_t)word ^
                             ((uint64_t)(uint32_t)model.seed << 44));
      memcpy(bytes + word * 8, &value, 8);
    }
    slot->value = bytes;
  }
  return (uint8_t *)slot->value;
}

static ref_line_t *ref_line(uint64_t la) {
  map_slot_t *slot = map_find(&model.ref, la, 1);
  if (!slot->value) {
    ref_line_t *line = (ref_line_t *)calloc(1, sizeof(ref_line_t));
    record_t *base;
    int b;
    line->capacity = 4;
    line->records = (record_t *)calloc(line->capacity, sizeof(record_t));
    line->count = 1;
    line->resident_time = T_NEVER;
    base = &line->records[0];
    memcpy(base->data, mem_line(la), LINE_BYTES);
    base->mask = ~0ULL;
    base->issue = 0;
    base->done = 0;
    base->stream = -1;
    base->seq = 0;
    for (b = 0; b < LINE_BYTES; b++) base->kill[b] = T_NEVER;
    slot->value = line;
  }
  return (ref_line_t *)slot->value;
}

static void ref_clear(void) {
  size_t i;
  for (i = 0; i < model.ref.capacity; i++) {
    if (model.ref.slots[i].used) {
      ref_line_t *line = (ref_line_t *)model.ref.slots[i].value;
      free(line->records);
    }
  }
  map_clear(&model.ref, 1);
}

static record_t *record_add(ref_line_t *line) {
  record_t *record;
  int b;
  if (line->count == line->capacity) {
    line->capacity *= 2;
    line->records = (record_t *)realloc(line->records,
                                        line->capacity * sizeof(record_t));
  }
  record = &line->records[line->count++];
  memset(record, 0, sizeof(*record));
  for (b = 0; b < LINE_BYTES; b++) record->kill[b] = T_NEVER;
  record->done = T_NEVER;
  return record;
}

static int record_find(ref_line_t *line, uint64_t seq, int stream) {
  int i;
  for (i = 0; i < line->count; i++) {
    if (line->records[i].seq == seq && line->records[i].stream == stream)
      return i;
  }
  return -1;
}

static void record_remove(ref_line_t *line, int index) {
  line->records[index] = line->records[line->count - 1];
  line->count--;
}

static txn_t *txn_get(int handle) {
  if (handle < 0 || handle >= model.num_txns || !model.txns[handle].used) {
    printf("frb_model: bad transaction handle %d\n", handle);
    fflush(stdout);
    return NULL;
  }
  return &model.txns[handle];
}

static int txn_new(void) {
  int i;
  for (i = 0; i < model.num_txns; i++) {
    if (!model.txns[i].used) break;
  }
  if (i == model.num_txns) {
    int old = model.num_txns;
    model.num_txns = old ? old * 2 : 64;
    model.txns =
        (txn_t *)realloc(model.txns, model.num_txns * sizeof(txn_t));
    memset(model.txns + old, 0, (model.num_txns - old) * sizeof(txn_t));
  }
  memset(&model.txns[i], 0, sizeof(txn_t));
  model.txns[i].used = 1;
  return i;
}

static void txn_free(txn_t *txn) {
  free(txn->wdata);
  free(txn->wstrb);
  memset(txn, 0, sizeof(*txn));
}

static int64_t oldest_start(void) {
  int64_t oldest = model.now;
  int i;
  for (i = 0; i < model.num_txns; i++) {
    if (model.txns[i].used && model.txns[i].start < oldest)
      oldest = model.txns[i].start;
  }
  return oldest;
}

/* Drop records that no read can still observe */
static void line_prune(ref_line_t *line) {
  int64_t horizon = oldest_start();
  int i = 0;
  while (i < line->count) {
    record_t *record = &line->records[i];
    int live = 0;
    int b;
    for (b = 0; b < LINE_BYTES && !live; b++) {
      if (((record->mask >> b) & 1) && record->kill[b] >= horizon) live = 1;
    }
    if (!live)
      record_remove(line, i);
    else
      i++;
  }
}

/* ------------------------------------------------------------------ */
/* AXI beat addressing                                                 */
/* ------------------------------------------------------------------ */

/* Give the bus-aligned address of a beat and its active byte lanes */
static void beat_lanes(const txn_t *txn, int beat, uint64_t *bus_addr,
                       int *low, int *high) {
  uint64_t bytes = 1ULL << txn->size;
  uint64_t aligned = txn->addr & ~(bytes - 1);
  uint64_t addr;
  if (txn->burst == 0 || beat == 0) {
    addr = txn->addr;
    *low = (int)(addr % BUS_BYTES);
    *high = (int)((aligned % BUS_BYTES) + bytes - 1);
  } else {
    addr = aligned + (uint64_t)beat * bytes;
    if (txn->burst == 2) {
      uint64_t total = bytes * (uint64_t)(txn->len + 1);
      uint64_t boundary = (txn->addr / total) * total;
      if (addr >= boundary + total) addr -= total;
    }
    *low = (int)(addr % BUS_BYTES);
    *high = *low + (int)bytes - 1;
  }
  addr &= ADDR_MASK;
  *bus_addr = addr & ~(uint64_t)(BUS_BYTES - 1);
}

static uint64_t beat_line(const txn_t *txn, int beat) {
  uint64_t bus_addr;
  int low;
  int high;
  beat_lanes(txn, beat, &bus_addr, &low, &high);
  return bus_addr >> 6;
}

/* Split the burst into line visits: runs of beats in one line */
static void build_visits(txn_t *txn) {
  int beat;
  int wrap_len = txn->len == 1 || txn->len == 3 || txn->len == 7 || txn->len == 15;
  txn->num_visits = 0;
  txn->refused = txn->burst == 3 || txn->size > 5 ||
                 (txn->burst == 2 &&
                  (!wrap_len || txn->addr % (1ULL << txn->size) != 0));
  if (txn->refused) return;
  for (beat = 0; beat <= txn->len; beat++) {
    uint64_t bus_addr;
    int low;
    int high;
    int lane;
    uint64_t la;
    visit_t *visit;
    beat_lanes(txn, beat, &bus_addr, &low, &high);
    la = bus_addr >> 6;
    if (txn->num_visits == 0 || txn->visits[txn->num_visits - 1].la != la) {
      if (txn->num_visits == MAX_VISITS) {
        printf("ERROR: frb_model: burst at %010" PRIx64 " has too many visits\n",
               txn->addr);
        fflush(stdout);
        return;
      }
      visit = &txn->visits[txn->num_visits++];
      visit->la = la;
      visit->mask = 0;
      visit->full = 0;
    }
    visit = &txn->visits[txn->num_visits - 1];
    for (lane = low; lane <= high; lane++) {
      int offset = (int)((bus_addr % LINE_BYTES) + lane);
      int enabled = 1;
      if (txn->is_write) enabled = (txn->wstrb[beat] >> lane) & 1;
      if (enabled) visit->mask |= 1ULL << offset;
    }
  }
  for (beat = 0; beat < txn->num_visits; beat++) {
    txn->visits[beat].full = txn->visits[beat].mask == ~0ULL;
  }
}

/* ------------------------------------------------------------------ */
/* Response classes                                                    */
/* ------------------------------------------------------------------ */

/* Tell whether another open transaction visits the line */
static int other_open_on_line(const txn_t *self, uint64_t la) {
  int i;
  int v;
  for (i = 0; i < model.num_txns; i++) {
    const txn_t *txn = &model.txns[i];
    if (!txn->used || txn == self) continue;
    for (v = 0; v < txn->num_visits; v++) {
      if (txn->visits[v].la == la) return 1;
    }
  }
  return 0;
}

/* 0: cannot fail, 1: may fail, 2: must fail with SLVERR. A FULL write
   needs no fill of its own but fails with a fill that it merged into. */
static int visit_fail_class(const txn_t *txn, uint64_t la, int full) {
  int empty_mask = model.part_mask[txn->part] == 0;
  map_slot_t *error_slot = map_find(&model.rd_err, la, 0);
  int fill_error = error_slot != NULL && error_slot->value != NULL;
  ref_line_t *line;
  if (!empty_mask && !fill_error) return 0;
  line = ref_line(la);
  /* A full write that met another operation on the line may have parked
     behind its failing fill */
  if (!empty_mask && full)
    return other_open_on_line(txn, la) || line->last_close >= txn->start ? 1 : 0;
  return line->resident_time == T_NEVER ? 2 : 1;
}

static int visit_allocates(int part, uint64_t la, int needs_fill) {
  map_slot_t *error_slot = map_find(&model.rd_err, la, 0);
  if (model.part_mask[part] == 0) return 0;
  return !(needs_fill && error_slot != NULL && error_slot->value != NULL);
}

static void mark_resident(uint64_t la, long long t) {
  ref_line_t *line = ref_line(la);
  if (line->resident_time == T_NEVER) line->resident_time = t;
}

/* ------------------------------------------------------------------ */
/* Atomics                                                             */
/* ------------------------------------------------------------------ */

static int lane_bits(int lane_w) {
  return lane_w == FRB_LANE_8 ? 8 : lane_w == FRB_LANE_16 ? 16 : 32;
}

uint64_t frb_model_amo_alu(uint64_t old, uint64_t operand, int bytes, int op,
                           int lane_w, int add_mode) {
  int width = lane_bits(lane_w);
  int lanes = bytes * 8 / width;
  uint64_t lane_mask = (1ULL << width) - 1;
  uint64_t result = old;
  int i;
  for (i = 0; i < lanes; i++) {
    int shift = i * width;
    uint64_t a = (old >> shift) & lane_mask;
    uint64_t b = (operand >> shift) & lane_mask;
    int64_t sa = (int64_t)(a << (64 - width)) >> (64 - width);
    int64_t sb = (int64_t)(b << (64 - width)) >> (64 - width);
    uint64_t value;
    if (op == FRB_AMO_ADD) {
      int64_t top = (int64_t)(lane_mask >> 1);
      if (add_mode == FRB_ADD_USAT) {
        /* Saturation is sticky: a lane at its maximum keeps it */
        value = a + b;
        if (a == lane_mask || value > lane_mask) value = lane_mask;
      } else if (add_mode == FRB_ADD_SSAT) {
        int64_t sum = sa + sb;
        if (sum > top) sum = top;
        if (sum < -top - 1) sum = -top - 1;
        if (sa == top || sa == -top - 1) sum = sa;
        value = (uint64_t)sum & lane_mask;
        /* A lane at either limit keeps it */
        if (sa == top || sa == -top - 1) value = a;
      } else {
        value = (a + b) & lane_mask;
      }
    } else if (op == FRB_AMO_SMAX) {
      value = sa >= sb ? a : b;
    } else {
      value = a >= b ? a : b;
    }
    result = (result & ~(lane_mask << shift)) | (value << shift);
  }
  return result;
}

/* Response that the atomic fixes for a given lane width in bits */
static int amo_resp_width(int atop, long long addr, int len, int size,
                          int burst, int width) {
  int type = (atop >> 4) & 3;
  int op = atop & 7;
  if (type != 1 && type != 2) return FRB_RESP_SLVERR;
  if ((atop >> 3) & 1) return FRB_RESP_SLVERR;
  if (op != FRB_AMO_ADD && op != FRB_AMO_SMAX && op != FRB_AMO_UMAX)
    return FRB_RESP_SLVERR;
  if (len != 0 || size > 3 || burst != 1) return FRB_RESP_SLVERR;
  if ((uint64_t)addr % (1ULL << size)) return FRB_RESP_SLVERR;
  if ((8 << size) < width) return FRB_RESP_SLVERR;
  return FRB_RESP_OKAY;
}

/* Response that the atomic itself fixes, before its line is looked up */
int frb_model_amo_resp(int atop, long long addr, int len, int size, int burst,
                       int part) {
  return amo_resp_width(atop, addr, len, size, burst,
                        lane_bits(model.part_lane[part & (NUM_PARTS - 1)]));
}

/* Tell whether the atomic is refused under one or every lane width that its
   partition may apply. A partition being rewritten may apply several. */
static int amo_refused_lanes(const txn_t *txn, int every) {
  int part = txn->part & (NUM_PARTS - 1);
  int lanes = model.part_lanes[part];
  int lane;
  int refused = every;
  if (!model.amo_built) return 1;
  if (!lanes) lanes = 1 << model.part_lane[part];
  for (lane = 0; lane < 3; lane++) {
    int r;
    if (!((lanes >> lane) & 1)) continue;
    r = amo_resp_width(txn->atop, (long long)txn->addr, txn->len, txn->size,
                       txn->burst, lane_bits(lane)) != FRB_RESP_OKAY;
    refused = every ? refused && r : refused || r;
  }
  return refused;
}

/* Refused whichever lane width applies */
static int amo_refused(const txn_t *txn) { return amo_refused_lanes(txn, 1); }

/* Refused under at least one lane width that may apply */
static int amo_may_refuse(const txn_t *txn) {
  return amo_refused_lanes(txn, 0);
}

/* Values a byte may hold at time t for a read that began at start */
static int byte_candidates(ref_line_t *line, int offset, int64_t start,
                           int64_t t, uint8_t *values, int limit) {
  int count = 0;
  int i;
  for (i = 0; i < line->count; i++) {
    record_t *record = &line->records[i];
    int j;
    int seen = 0;
    if (!((record->mask >> offset) & 1)) continue;
    if (record->issue > t || record->kill[offset] < start) continue;
    if (record->wild) return -1;
    for (j = 0; j < count; j++) {
      if (values[j] == record->data[offset]) seen = 1;
    }
    if (!seen && count < limit) values[count++] = record->data[offset];
  }
  return count;
}

/* ------------------------------------------------------------------ */
/* Line versions                                                       */
/* ------------------------------------------------------------------ */

/* One write visit of a line, as an operation in the line's serial order */
typedef struct {
  const record_t *record;
  uint64_t mask;
  int optional;
} node_t;

typedef uint64_t node_set_t[NODE_WORDS];

typedef struct {
  node_t nodes[MAX_NODES];
  int count;
  uint8_t before[MAX_NODES][MAX_NODES];
  node_set_t forced;
  int64_t start;
  int num_groups;
  uint64_t group_bytes[LINE_BYTES];
  node_set_t group_cover[LINE_BYTES];
  int group_choices[LINE_BYTES][MAX_NODES];
  int group_count[LINE_BYTES];
  int order[LINE_BYTES];
  int winner[LINE_BYTES];
  int steps;
} version_search_t;

static version_search_t search;

static int set_has(const node_set_t set, int i) { return (int)((set[i / 64] >> (i % 64)) & 1); }

static void set_add(node_set_t set, int i) { set[i / 64] |= 1ULL << (i % 64); }

/* Tell whether operation a must take effect before operation b: b's address
   handshake came after a's response, or both come from one source in that
   order and share a byte */
static int node_before(const node_t *a, const node_t *b) {
  if (a->record == b->record) return 0;
  if (a->record->done != T_NEVER && a->record->done < b->record->issue) return 1;
  return a->record->stream >= 0 && a->record->stream == b->record->stream &&
         a->record->seq < b->record->seq && (a->mask & b->mask) != 0;
}

/* Tell whether the winners chosen for the first groups fit one serial order.
   The visit sees every chosen winner, everything that must come before one,
   and every operation that completed before its AR handshake. Each other
   operation seen on a group's bytes must then be ordered before its winner. */
static int versions_fit(int assigned) {
  static uint8_t edge[MAX_NODES][MAX_NODES];
  node_set_t seen;
  int stack[MAX_NODES];
  int state[MAX_NODES];
  int depth = 0;
  int i;
  int j;
  int g;
  memset(seen, 0, sizeof(seen));
  for (i = 0; i < search.count; i++) {
    if (set_has(search.forced, i)) {
      set_add(seen, i);
      stack[depth++] = i;
    }
  }
  for (g = 0; g < assigned; g++) {
    int w = search.winner[search.order[g]];
    if (!set_has(seen, w)) {
      set_add(seen, w);
      stack[depth++] = w;
    }
  }

  /* Close the seen set downward, leaving out writes that may never have happened */
  while (depth > 0) {
    int n = stack[--depth];
    for (i = 0; i < search.count; i++) {
      if (set_has(seen, i) || !search.before[i][n] || search.nodes[i].optional) continue;
      set_add(seen, i);
      stack[depth++] = i;
    }
  }

  for (i = 0; i < search.count; i++) {
    for (j = 0; j < search.count; j++) {
      edge[i][j] = set_has(seen, i) && set_has(seen, j) && search.before[i][j];
    }
  }
  for (g = 0; g < assigned; g++) {
    int group = search.order[g];
    int w = search.winner[group];
    for (i = 0; i < search.count; i++) {
      if (i == w || !set_has(seen, i) || !set_has(search.group_cover[group], i)) continue;
      if (search.before[w][i]) return 0;
      edge[i][w] = 1;
    }
  }

  /* Look for a cycle with an iterative depth-first search */
  memset(state, 0, sizeof(state));
  for (i = 0; i < search.count; i++) {
    int next[MAX_NODES];
    if (state[i] || !set_has(seen, i)) continue;
    depth = 0;
    stack[depth] = i;
    next[depth] = 0;
    state[i] = 1;
    depth++;
    while (depth > 0) {
      int n = stack[depth - 1];
      int m = next[depth - 1]++;
      if (m >= search.count) {
        state[n] = 2;
        depth--;
        continue;
      }
      if (!edge[n][m]) continue;
      if (state[m] == 1) return 0;
      if (state[m] == 0) {
        state[m] = 1;
        stack[depth] = m;
        next[depth] = 0;
        depth++;
      }
    }
  }
  return 1;
}

/* Try the winners of the groups in order, pruning as soon as a prefix fails */
static int versions_search(int assigned) {
  int group;
  int k;
  if (++search.steps > MAX_SEARCH) return -1;
  if (!versions_fit(assigned)) return 0;
  if (assigned == search.num_groups) return 1;
  group = search.order[assigned];
  for (k = 0; k < search.group_count[group]; k++) {
    int found;
    search.winner[group] = search.group_choices[group][k];
    found = versions_search(assigned + 1);
    if (found != 0) return found;
  }
  return 0;
}

/* Check that the bytes of one read visit show one state of the line: the
   state after some set of its write visits, closed under the ordering
   rules, applied in an order those rules allow. Return the errors. */
static int visit_version_check(const txn_t *txn, uint64_t la) {
  ref_line_t *line = ref_line(la);
  int i;
  int j;
  int b;
  int g;
  int found;
  search.count = 0;
  search.start = txn->start;
  memset(search.forced, 0, sizeof(search.forced));

  /* Gather the write visits that the read may see */
  for (i = 0; i < line->count; i++) {
    const record_t *record = &line->records[i];
    uint64_t parts[2];
    int num_parts = 1;
    int p;
    if (record->issue > txn->visit_first) continue;
    parts[0] = record->mask;
    if (record->first_visit && record->first_visit != record->mask) {
      parts[0] = record->first_visit;
      parts[1] = record->mask & ~record->first_visit;
      num_parts = 2;
    }
    for (p = 0; p < num_parts; p++) {
      node_t *node;
      if (search.count == MAX_NODES) {
        printf("frb_model: port %d id %02x addr %010" PRIx64
               ": more than %d writes open on line %09" PRIx64 ", visit not checked\n",
               txn->port, txn->id, txn->addr, MAX_NODES, la);
        fflush(stdout);
        return 1;
      }
      node = &search.nodes[search.count];
      node->record = record;
      node->mask = parts[p];
      node->optional = record->uncertain;
      if (!node->optional && record->done != T_NEVER && record->done < txn->start)
        set_add(search.forced, search.count);
      search.count++;
    }
  }
  for (i = 0; i < search.count; i++) {
    for (j = 0; j < search.count; j++) {
      search.before[i][j] = node_before(&search.nodes[i], &search.nodes[j]);
    }
  }
  if (search.count > model.visit_nodes_max) model.visit_nodes_max = search.count;

  /* Group the bytes that the same writes cover, each group with one winner */
  search.num_groups = 0;
  for (b = 0; b < LINE_BYTES; b++) {
    node_set_t cover;
    if (!((txn->visit_mask >> b) & 1)) continue;
    memset(cover, 0, sizeof(cover));
    for (i = 0; i < search.count; i++) {
      if ((search.nodes[i].mask >> b) & 1) set_add(cover, i);
    }
    for (g = 0; g < search.num_groups; g++) {
      if (!memcmp(cover, search.group_cover[g], sizeof(cover))) break;
    }
    if (g == search.num_groups) {
      memcpy(search.group_cover[g], cover, sizeof(cover));
      search.group_bytes[g] = 0;
      search.num_groups++;
    }
    search.group_bytes[g] |= 1ULL << b;
  }

  /* A winner must hold the bytes read in all of its group */
  for (g = 0; g < search.num_groups; g++) {
    search.group_count[g] = 0;
    for (i = 0; i < search.count; i++) {
      const node_t *node = &search.nodes[i];
      int match = 1;
      if (!set_has(search.group_cover[g], i)) continue;
      for (b = 0; b < LINE_BYTES && match && !node->record->wild; b++) {
        if (((search.group_bytes[g] >> b) & 1) && node->record->data[b] != txn->visit_data[b])
          match = 0;
      }
      if (match) search.group_choices[g][search.group_count[g]++] = i;
    }
    search.order[g] = g;
  }
  for (g = 1; g < search.num_groups; g++) {
    int key = search.order[g];
    for (j = g; j > 0 && search.group_count[search.order[j - 1]] > search.group_count[key]; j--)
      search.order[j] = search.order[j - 1];
    search.order[j] = key;
  }

  search.steps = 0;
  found = versions_search(0);
  model.visits_checked++;
  model.visit_groups += (uint64_t)search.num_groups;
  if (found == 1) return 0;

  printf("frb_model: port %d id %02x addr %010" PRIx64
         " len %d size %d burst %d: visit of line %09" PRIx64 " %s\n",
         txn->port, txn->id, txn->addr, txn->len, txn->size, txn->burst, la,
         found < 0 ? "not decided within the search limit"
                   : "mixes bytes of several states of the line");
  for (g = 0; g < search.num_groups; g++) {
    printf("frb_model:   bytes %016" PRIx64 " may come from %d of", search.group_bytes[g],
           search.group_count[g]);
    for (i = 0; i < search.count; i++) {
      const record_t *record = search.nodes[i].record;
      if (!set_has(search.group_cover[g], i)) continue;
      printf(" [source %d seq %" PRIu64 " issued %" PRId64 " done %" PRId64 "%s]",
             record->stream, record->seq, record->issue,
             record->done == T_NEVER ? (int64_t)-1 : record->done,
             set_has(search.forced, i) ? " seen" : "");
    }
    printf("\n");
  }
  fflush(stdout);
  return 1;
}

/* ------------------------------------------------------------------ */
/* Counters                                                            */
/* ------------------------------------------------------------------ */

static int amo_overlaps(const txn_t *a, uint64_t la, uint64_t mask);

static void counters_clear(void) {
  int i;
  for (i = 0; i < model.num_counters; i++) free(model.counters[i].ops);
  free(model.counters);
  model.counters = NULL;
  model.num_counters = 0;
}

static uint64_t counter_mask(const counter_t *c) {
  int bytes = 1 << c->size;
  return (bytes >= 64 ? ~0ULL : ((1ULL << bytes) - 1)) << (c->addr % LINE_BYTES);
}

static void counter_spoil(counter_t *c, const char *why) {
  if (!c->spoiled) {
    printf("frb_model: counter at %010" PRIx64 " %s\n", c->addr, why);
    fflush(stdout);
  }
  c->spoiled = 1;
}

/* Start a counter on bytes that hold a known value. Every later atomic on
   exactly these bytes is logged, and anything else that writes them spoils
   the counter. */
int frb_model_counter_open(long long addr, int size, int part, long long t) {
  ref_line_t *line = ref_line((uint64_t)addr >> 6);
  int offset = (int)((uint64_t)addr % LINE_BYTES);
  uint64_t init = 0;
  counter_t *c;
  int b;
  if (size < 0 || size > 3 || offset % (1 << size)) {
    printf("ERROR: frb_model: counter at %010llx size %d is not aligned\n", addr, size);
    fflush(stdout);
    return -1;
  }
  for (b = 0; b < (1 << size); b++) {
    uint8_t values[8];
    int count = byte_candidates(line, offset + b, t + 1, t, values, 8);
    if (count != 1) {
      printf("ERROR: frb_model: counter at %010llx has no settled value\n", addr);
      fflush(stdout);
      return -1;
    }
    init |= (uint64_t)values[0] << (8 * b);
  }
  model.counters = (counter_t *)realloc(
      model.counters, (size_t)(model.num_counters + 1) * sizeof(counter_t));
  c = &model.counters[model.num_counters];
  memset(c, 0, sizeof(*c));
  c->addr = (uint64_t)addr;
  c->size = size;
  c->op = -1;
  c->lane_w = model.part_lane[part & (NUM_PARTS - 1)];
  c->add_mode = model.part_mode[part & (NUM_PARTS - 1)];
  c->init = init;
  return model.num_counters++;
}

long long frb_model_counter_init(int id) {
  if (id < 0 || id >= model.num_counters) return 0;
  return (long long)model.counters[id].init;
}

static void counter_log_issue(txn_t *txn, long long t) {
  int i;
  int v;
  for (i = 0; i < model.num_counters; i++) {
    counter_t *c = &model.counters[i];
    uint64_t la = c->addr >> 6;
    uint64_t mask = counter_mask(c);
    if (txn->atop != 0) {
      counter_op_t *entry;
      int lane = (int)(txn->addr % BUS_BYTES);
      int b;
      if (amo_refused(txn)) continue;
      if (txn->addr != c->addr || txn->size != c->size) {
        if (amo_overlaps(txn, la, mask))
          counter_spoil(c, "was hit by an atomic of another shape");
        continue;
      }
      if (c->op < 0) c->op = txn->atop & 7;
      if (c->op != (txn->atop & 7))
        counter_spoil(c, "was used with two operations");
      if (model.part_lane[txn->part] != c->lane_w ||
          model.part_mode[txn->part] != c->add_mode)
        counter_spoil(c, "was used in two lane modes");
      if (c->count == c->capacity) {
        c->capacity = c->capacity ? 2 * c->capacity : 64;
        c->ops = (counter_op_t *)realloc(c->ops, (size_t)c->capacity * sizeof(counter_op_t));
      }
      entry = &c->ops[c->count];
      memset(entry, 0, sizeof(*entry));
      entry->port = txn->port;
      entry->is_load = txn->needs_r;
      entry->t_req = t;
      entry->t_b = T_NEVER;
      entry->t_r = T_NEVER;
      entry->resp_b = -1;
      entry->resp_r = -1;
      for (b = 0; b < (1 << c->size); b++)
        entry->operand |= (uint64_t)txn->wdata[lane + b] << (8 * b);
      txn->counter = i + 1;
      txn->counter_entry = c->count++;
    } else if (!txn->refused) {
      for (v = 0; v < txn->num_visits; v++) {
        if (txn->visits[v].la == la && (txn->visits[v].mask & mask))
          counter_spoil(c, "was written by a normal write");
      }
    }
  }
}

static void counter_log_b(const txn_t *txn, int resp, long long t) {
  counter_op_t *entry;
  if (!txn->counter) return;
  entry = &model.counters[txn->counter - 1].ops[txn->counter_entry];
  entry->resp_b = resp;
  entry->t_b = t;
}

static void counter_log_r(const txn_t *txn, const svBitVecVal *data, int resp,
                          long long t) {
  counter_op_t *entry;
  counter_t *c;
  int lane = (int)(txn->addr % BUS_BYTES);
  int b;
  if (!txn->counter) return;
  c = &model.counters[txn->counter - 1];
  entry = &c->ops[txn->counter_entry];
  entry->resp_r = resp;
  entry->t_r = t;
  if (resp != FRB_RESP_OKAY) return;
  entry->has_old = 1;
  entry->old = 0;
  for (b = 0; b < (1 << c->size); b++) {
    int at = lane + b;
    entry->old |= (uint64_t)(uint8_t)(data[at / 4] >> (8 * (at % 4))) << (8 * b);
  }
}

static int64_t lane_signed(uint64_t value, int width) {
  return (int64_t)(value << (64 - width)) >> (64 - width);
}

/* Y must take effect before X: same port and earlier AW, or a response of
   Y came before the AW of X */
static int op_must_precede(const counter_op_t *y, const counter_op_t *x) {
  int64_t y_seen = y->t_b < y->t_r ? y->t_b : y->t_r;
  if (y->port == x->port && y->t_req < x->t_req) return 1;
  return y_seen < x->t_req;
}

static int op_may_precede(const counter_op_t *y, const counter_op_t *x) {
  int64_t x_seen = x->t_b < x->t_r ? x->t_b : x->t_r;
  if (y->port == x->port && y->t_req > x->t_req) return 0;
  return !(y->t_req > x_seen);
}

/* Range of lane values that a monotone counter may have shown to load x */
static void counter_old_range(const counter_t *c, int x, int shift, int width,
                              int64_t *low, int64_t *high, int is_signed) {
  uint64_t lane_mask = (1ULL << width) - 1;
  int64_t top = is_signed ? (int64_t)(lane_mask >> 1) : (int64_t)lane_mask;
  int64_t bottom = is_signed ? -top - 1 : 0;
  uint64_t raw = (c->init >> shift) & lane_mask;
  int64_t o = is_signed ? lane_signed(raw, width) : (int64_t)raw;
  int64_t must = o;
  int64_t may = o;
  int y;
  for (y = 0; y < c->count; y++) {
    const counter_op_t *op = &c->ops[y];
    uint64_t a_raw = (op->operand >> shift) & lane_mask;
    int64_t a = is_signed ? lane_signed(a_raw, width) : (int64_t)a_raw;
    if (y == x || op->resp_b != FRB_RESP_OKAY) continue;
    if (c->op == FRB_AMO_ADD) {
      if (op_must_precede(op, &c->ops[x])) must += a;
      if (op_may_precede(op, &c->ops[x])) may += a;
    } else {
      if (op_must_precede(op, &c->ops[x]) && a > must) must = a;
      if (op_may_precede(op, &c->ops[x]) && a > may) may = a;
    }
  }
  if (c->op == FRB_AMO_ADD && c->add_mode != FRB_ADD_WRAP &&
      (o == top || (is_signed && o == bottom))) {
    must = o;
    may = o;
  }
  if (must > top) must = top;
  if (may > top) may = top;
  if (must < bottom) must = bottom;
  if (may < bottom) may = bottom;
  *low = must < may ? must : may;
  *high = must < may ? may : must;
}

/* Check a counter's final value, and every old value its loads returned,
   against what any order of its atomics allows */
int frb_model_counter_check(int id, long long final_value) {
  counter_t *c;
  int errors = 0;
  int width;
  int lanes;
  int shift;
  int x;
  int y;
  int loads = 0;
  int old_checked = 0;
  if (id < 0 || id >= model.num_counters) {
    printf("frb_model: no counter %d\n", id);
    fflush(stdout);
    return 1;
  }
  c = &model.counters[id];
  width = lane_bits(c->lane_w);
  lanes = (8 << c->size) / width;
  if (c->spoiled) errors++;
  for (x = 0; x < c->count; x++) {
    const counter_op_t *op = &c->ops[x];
    if (op->resp_b < 0 || (op->is_load && op->resp_r < 0)) {
      printf("frb_model: counter at %010" PRIx64 ": atomic %d still open\n", c->addr, x);
      errors++;
    }
    if (op->is_load && op->resp_r >= 0 && op->resp_r != op->resp_b) {
      printf("frb_model: counter at %010" PRIx64 ": atomic %d answered B %d and R %d\n",
             c->addr, x, op->resp_b, op->resp_r);
      errors++;
    }
    if (op->is_load && op->has_old) loads++;
  }

  for (shift = 0; shift < lanes * width; shift += width) {
    uint64_t lane_mask = (1ULL << width) - 1;
    int64_t top = (int64_t)(lane_mask >> 1);
    int64_t bottom = -top - 1;
    uint64_t o = (c->init >> shift) & lane_mask;
    uint64_t got = ((uint64_t)final_value >> shift) & lane_mask;
    uint64_t sum = 0;
    int64_t s_sum = 0;
    int64_t s_pos = 0;
    int64_t s_neg = 0;
    uint64_t u_max = o;
    int64_t s_max = lane_signed(o, width);
    int ok = 0;
    int monotone = 1;
    int all_positive = 1;
    int wraps;

    /* Sum the applied operands of this lane */
    for (x = 0; x < c->count; x++) {
      uint64_t a = (c->ops[x].operand >> shift) & lane_mask;
      int64_t sa = lane_signed(a, width);
      if (c->ops[x].resp_b != FRB_RESP_OKAY) continue;
      sum += a;
      s_sum += sa;
      if (sa > 0) s_pos += sa;
      if (sa < 0) s_neg += sa;
      if (a > u_max) u_max = a;
      if (sa > s_max) s_max = sa;
      if (a == 0) all_positive = 0;
    }
    wraps = o + sum > lane_mask;

    /* Final value */
    if (c->op < 0) {
      ok = got == o;
    } else if (c->op == FRB_AMO_UMAX) {
      ok = got == u_max;
    } else if (c->op == FRB_AMO_SMAX) {
      ok = got == ((uint64_t)s_max & lane_mask);
    } else if (c->add_mode == FRB_ADD_WRAP) {
      ok = got == ((o + sum) & lane_mask);
    } else if (c->add_mode == FRB_ADD_USAT) {
      ok = got == (o == lane_mask || wraps ? lane_mask : o + sum);
    } else {
      int64_t so = lane_signed(o, width);
      int64_t sg = lane_signed(got, width);
      int64_t exact = so + s_sum;
      if (so == top || so == bottom) {
        ok = sg == so;
      } else if (s_neg == 0) {
        ok = sg == (exact > top ? top : exact);
      } else if (s_pos == 0) {
        ok = sg == (exact < bottom ? bottom : exact);
      } else {
        /* Mixed signs: the exact sum, or a bound that some order reaches */
        monotone = 0;
        ok = (sg == exact && exact <= top && exact >= bottom) ||
             (sg == top && so + s_pos >= top) ||
             (sg == bottom && so + s_neg <= bottom);
      }
    }
    model.counter_checks++;
    if (!ok) {
      printf("frb_model: counter at %010" PRIx64 " size %d lane %d: final %0" PRIx64
             ", initial %0" PRIx64 ", %d atomics\n",
             c->addr, 1 << c->size, shift / width, got, o, c->count);
      errors++;
    }

    /* Old values of loads, where the counter only moves one way */
    if (c->op == FRB_AMO_ADD && c->add_mode == FRB_ADD_WRAP && wraps) monotone = 0;
    if (!monotone) continue;
    for (x = 0; x < c->count; x++) {
      const counter_op_t *op = &c->ops[x];
      int is_signed = c->op == FRB_AMO_SMAX ||
                      (c->op == FRB_AMO_ADD && c->add_mode == FRB_ADD_SSAT);
      int64_t low;
      int64_t high;
      uint64_t raw;
      int64_t old;
      if (!op->has_old) continue;
      raw = (op->old >> shift) & lane_mask;
      old = is_signed ? lane_signed(raw, width) : (int64_t)raw;
      if (is_signed && c->op == FRB_AMO_ADD && s_pos == 0 && s_neg != 0) {
        /* A falling counter: mirror the range */
        int64_t must = lane_signed(o, width);
        int64_t may = must;
        for (y = 0; y < c->count; y++) {
          int64_t a = lane_signed((c->ops[y].operand >> shift) & lane_mask, width);
          if (y == x || c->ops[y].resp_b != FRB_RESP_OKAY) continue;
          if (op_must_precede(&c->ops[y], op)) must += a;
          if (op_may_precede(&c->ops[y], op)) may += a;
        }
        if (lane_signed(o, width) == bottom || lane_signed(o, width) == top)
          must = may = lane_signed(o, width);
        low = may < bottom ? bottom : may;
        high = must < bottom ? bottom : must;
      } else {
        counter_old_range(c, x, shift, width, &low, &high, is_signed);
      }
      model.counter_checks++;
      old_checked++;
      if (old < low || old > high) {
        if (errors < REPORT_LIMIT)
          printf("frb_model: counter at %010" PRIx64 " lane %d: load %d returned %" PRId64
                 ", outside %" PRId64 " to %" PRId64 " that its order allows\n",
                 c->addr, shift / width, x, old, low, high);
        errors++;
      }

      /* A strictly rising sum shows each value once */
      if (c->op == FRB_AMO_ADD && c->add_mode == FRB_ADD_WRAP && all_positive) {
        for (y = 0; y < x; y++) {
          if (c->ops[y].has_old && ((c->ops[y].old >> shift) & lane_mask) == raw) {
            if (errors < REPORT_LIMIT)
              printf("frb_model: counter at %010" PRIx64 " lane %d: loads %d and %d both "
                     "returned %0" PRIx64 "\n",
                     c->addr, shift / width, y, x, raw);
            errors++;
          }
        }
      }
    }
  }
  printf("frb_model: counter at %010" PRIx64 " size %d: %d atomics, %d loads, %d old "
         "values checked, final %0llx, %s\n",
         c->addr, 1 << c->size, c->count, loads, old_checked,
         (unsigned long long)final_value, errors ? "WRONG" : "ok");
  fflush(stdout);
  return errors;
}

int frb_model_counter_checks(void) { return (int)model.counter_checks; }

int frb_model_amo_old_checks(void) { return (int)model.amo_old_checks; }

/* ------------------------------------------------------------------ */
/* Setup                                                               */
/* ------------------------------------------------------------------ */

void frb_model_init(int seed) {
  int p;
  ref_clear();
  map_clear(&model.mem, 1);
  map_clear(&model.rd_err, 0);
  for (p = 0; p < model.num_txns; p++) {
    if (model.txns[p].used) txn_free(&model.txns[p]);
  }
  model.seed = seed;
  for (p = 0; p < NUM_PARTS; p++) {
    model.part_mask[p] = 0xffff;
    model.part_lane[p] = FRB_LANE_32;
    model.part_mode[p] = FRB_ADD_WRAP;
  }
  model.amo_built = 1;
  model.amo_strict = 1;
  for (p = 0; p < NUM_PARTS; p++) {
    model.part_unsettled[p] = 0;
    model.part_lanes[p] = 1 << FRB_LANE_32;
  }
  model.amo_old_checks = 0;
  model.amo_unpredicted = 0;
  model.counter_checks = 0;
  model.bytes_free = 0;
  counters_clear();
  model.next_seq = 1;
  model.now = 0;
  model.bytes_checked = 0;
  model.candidates_seen = 0;
  model.candidates_max = 0;
  model.visits_checked = 0;
  model.visit_groups = 0;
  model.visit_nodes_max = 0;
}

/* Drop every cached value: memory alone holds the data after a reset */
void frb_model_reset(void) {
  int i;
  for (i = 0; i < model.num_txns; i++) {
    if (model.txns[i].used) txn_free(&model.txns[i]);
  }
  ref_clear();
  counters_clear();
}

void frb_model_set_part(int part, int mask, int lane_w, int add_mode) {
  if (part < 0 || part >= NUM_PARTS) return;
  model.part_mask[part] = mask & 0xffff;
  model.part_lane[part] = lane_w;
  model.part_mode[part] = add_mode;
  if (model.part_unsettled[part]) model.part_lanes[part] |= 1 << (lane_w & 3);
  else model.part_lanes[part] = 1 << (lane_w & 3);
}

void frb_model_set_rd_err(long long la, int on) {
  map_slot_t *slot = map_find(&model.rd_err, (uint64_t)la, 1);
  slot->value = on ? (void *)1 : NULL;
}

void frb_model_set_amo_built(int on) { model.amo_built = on; }

void frb_model_set_amo_strict(int on) { model.amo_strict = on; }

/* While a partition is unsettled its atomics take any lane mode that it had
   since, and their results are not predicted */
void frb_model_set_part_unsettled(int part, int on) {
  if (part < 0 || part >= NUM_PARTS) return;
  model.part_unsettled[part] = on;
  model.part_lanes[part] = 1 << (model.part_lane[part] & 3);
}

/* Add a lane width that an unsettled partition's atomics may apply, ahead of
   the register write that sets it */
void frb_model_allow_part_lane(int part, int lane_w) {
  if (part < 0 || part >= NUM_PARTS || !model.part_unsettled[part]) return;
  model.part_lanes[part] |= 1 << (lane_w & 3);
}

/* ------------------------------------------------------------------ */
/* Memory store                                                        */
/* ------------------------------------------------------------------ */

void frb_model_mem_read(long long la, int half, svBitVecVal *data) {
  uint8_t *bytes = mem_line((uint64_t)la) + (half ? BUS_BYTES : 0);
  int w;
  for (w = 0; w < BUS_BYTES / 4; w++) {
    data[w] = (uint32_t)bytes[4 * w] | ((uint32_t)bytes[4 * w + 1] << 8) |
              ((uint32_t)bytes[4 * w + 2] << 16) |
              ((uint32_t)bytes[4 * w + 3] << 24);
  }
}

void frb_model_mem_write(long long la, int half, const svBitVecVal *data,
                         const svBitVecVal *strb) {
  uint8_t *bytes = mem_line((uint64_t)la) + (half ? BUS_BYTES : 0);
  int b;
  for (b = 0; b < BUS_BYTES; b++) {
    if ((strb[0] >> b) & 1) bytes[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
  }
}

/* A failed write-back leaves memory as it was, and the cache no longer
   holds the line, so the memory contents become the newest value. */
void frb_model_wb_lost(long long la, long long t_aw, long long t_b) {
  ref_line_t *line = ref_line((uint64_t)la);
  record_t *lost;
  int i;
  int b;
  model.now = t_b;
  lost = record_add(line);
  memcpy(lost->data, mem_line((uint64_t)la), LINE_BYTES);
  lost->mask = ~0ULL;
  lost->issue = t_aw;
  lost->done = t_b;
  lost->stream = -1;
  lost->seq = model.next_seq++;
  for (i = 0; i < line->count - 1; i++) {
    record_t *record = &line->records[i];
    if (record->done != T_NEVER && record->done < t_aw) {
      for (b = 0; b < LINE_BYTES; b++) {
        if (record->kill[b] == T_NEVER) record->kill[b] = t_b;
      }
    }
  }
  line_prune(line);
}

/* ------------------------------------------------------------------ */
/* Reads                                                               */
/* ------------------------------------------------------------------ */

int frb_model_rd_begin(int port, int id, long long addr, int len, int size,
                       int burst, int part, int lock, long long t) {
  int handle = txn_new();
  txn_t *txn = &model.txns[handle];
  int v;
  model.now = t;
  txn->port = port;
  txn->id = id;
  txn->addr = (uint64_t)addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->part = part & (NUM_PARTS - 1);
  txn->lock = lock;
  txn->start = t;
  build_visits(txn);
  for (v = 0; v < txn->num_visits; v++) {
    if (visit_allocates(txn->part, txn->visits[v].la, 1))
      mark_resident(txn->visits[v].la, t);
  }
  return handle;
}

int frb_model_rd_beat(int handle, int beat, const svBitVecVal *data, int resp,
                      long long t) {
  txn_t *txn = txn_get(handle);
  uint64_t bus_addr;
  int low;
  int high;
  int lane;
  int errors = 0;
  int fail_class;
  int visit_end;
  int twice = 0;
  uint64_t la;
  ref_line_t *line;
  if (!txn) return 1;
  model.now = t;
  if (txn->refused) {
    if (resp == FRB_RESP_SLVERR) return 0;
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " len %d size %d burst %d: illegal burst answered %d, not SLVERR\n",
           txn->port, txn->id, txn->addr, txn->len, txn->size, txn->burst,
           resp);
    fflush(stdout);
    return 1;
  }
  beat_lanes(txn, beat, &bus_addr, &low, &high);
  la = bus_addr >> 6;
  if (beat == 0 || beat_line(txn, beat - 1) != la) {
    txn->visit_first = t;
    txn->visit_mask = 0;
    txn->visit_skip = 0;
  }
  visit_end = beat == txn->len || beat_line(txn, beat + 1) != la;
  fail_class = visit_fail_class(txn, la, 0);
  if (resp != FRB_RESP_OKAY) txn->visit_skip = 1;
  if (resp == FRB_RESP_SLVERR) {
    if (fail_class == 0) {
      printf("frb_model: port %d id %02x addr %010" PRIx64
             " beat %d: SLVERR where OKAY is required\n",
             txn->port, txn->id, txn->addr, beat);
      errors++;
    }
    fflush(stdout);
    return errors;
  }
  if (resp != FRB_RESP_OKAY) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " beat %d: response %d not allowed\n",
           txn->port, txn->id, txn->addr, beat, resp);
    fflush(stdout);
    return 1;
  }
  if (fail_class == 2) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " beat %d: OKAY where SLVERR is required\n",
           txn->port, txn->id, txn->addr, beat);
    errors++;
  }
  line = ref_line(la);
  for (lane = low; lane <= high; lane++) {
    int offset = (int)((bus_addr % LINE_BYTES) + lane);
    uint8_t got = (uint8_t)(data[lane / 4] >> (8 * (lane % 4)));
    uint8_t values[256];
    int count = byte_candidates(line, offset, txn->start, t, values, 256);
    int j;
    int match = 0;

    /* Keep the byte for the visit's version check */
    if (((txn->visit_mask >> offset) & 1) && txn->visit_data[offset] != got && !twice) {
      printf("frb_model: port %d id %02x addr %010" PRIx64
             " beat %d: byte %010" PRIx64 " read %02x and %02x in one visit\n",
             txn->port, txn->id, txn->addr, beat, (bus_addr + (uint64_t)lane),
             txn->visit_data[offset], got);
      twice = 1;
    }
    txn->visit_mask |= 1ULL << offset;
    txn->visit_data[offset] = got;
    if (count < 0) {
      model.bytes_free++;
      continue;
    }
    model.bytes_checked++;
    model.candidates_seen += (uint64_t)count;
    if (count > model.candidates_max) model.candidates_max = count;
    for (j = 0; j < count; j++) {
      if (values[j] == got) match = 1;
    }
    if (!match) {
      if (errors < REPORT_LIMIT) {
        printf("frb_model: port %d id %02x addr %010" PRIx64
               " len %d size %d burst %d beat %d: byte %010" PRIx64
               " read %02x, expected",
               txn->port, txn->id, txn->addr, txn->len, txn->size,
               txn->burst, beat, (bus_addr + (uint64_t)lane), got);
        for (j = 0; j < count && j < 16; j++) printf(" %02x", values[j]);
        printf(count > 16 ? " and %d more\n" : "\n", count - 16);
      }
      errors++;
      txn->visit_skip = 1;
    }
  }

  if (twice) {
    errors++;
    txn->visit_skip = 1;
  }

  /* Memory images read by the maintenance check are not read visits */
  if (visit_end && !txn->visit_skip && txn->port <= 1)
    errors += visit_version_check(txn, la);
  fflush(stdout);
  return errors;
}

void frb_model_rd_end(int handle) {
  txn_t *txn = txn_get(handle);
  int v;
  if (!txn) return;
  for (v = 0; v < txn->num_visits; v++) ref_line(txn->visits[v].la)->last_close = model.now;
  txn_free(txn);
}

/* ------------------------------------------------------------------ */
/* Writes and atomics                                                  */
/* ------------------------------------------------------------------ */

int frb_model_wr_begin(int port, int id, long long addr, int len, int size,
                       int burst, int part, int lock, int atop) {
  int handle = txn_new();
  txn_t *txn = &model.txns[handle];
  txn->is_write = 1;
  txn->port = port;
  txn->id = id;
  txn->addr = (uint64_t)addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->part = part & (NUM_PARTS - 1);
  txn->lock = lock;
  txn->atop = atop;
  txn->start = T_NEVER;
  txn->needs_r = ((atop >> 4) & 3) >= 2;
  txn->wdata = (uint8_t *)calloc((size_t)(len + 1) * BUS_BYTES, 1);
  txn->wstrb = (uint32_t *)calloc((size_t)(len + 1), sizeof(uint32_t));
  return handle;
}

void frb_model_wr_data(int handle, int beat, const svBitVecVal *data,
                       const svBitVecVal *strb) {
  txn_t *txn = txn_get(handle);
  int b;
  if (!txn || beat > txn->len) return;
  for (b = 0; b < BUS_BYTES; b++) {
    txn->wdata[beat * BUS_BYTES + b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
  }
  txn->wstrb[beat] = strb[0];
}

/* Tell whether record a takes effect before record b on a shared byte */
static int record_before(const record_t *a, const record_t *b) {
  if (a->done != T_NEVER && a->done < b->issue) return 1;
  return a->stream >= 0 && a->stream == b->stream && a->seq < b->seq;
}

/* Values a byte may hold just before an atomic takes effect. Earlier
   writes and atomics of its own port come first, so they hide whatever
   they are known to follow. Gives -1 when any value is possible. */
static int amo_byte_candidates(ref_line_t *line, int offset, const txn_t *txn,
                               int64_t t, uint8_t *values, int limit) {
  int count = 0;
  int i;
  int k;
  for (i = 0; i < line->count; i++) {
    record_t *record = &line->records[i];
    int hidden = 0;
    int j;
    int seen = 0;
    if (!((record->mask >> offset) & 1)) continue;
    if (record->issue > t || record->kill[offset] < t) continue;
    if (record->stream == txn->port && record->seq == txn->seq) continue;
    for (k = 0; k < line->count && !hidden; k++) {
      record_t *later = &line->records[k];
      if (k == i || !((later->mask >> offset) & 1)) continue;
      if (later->stream != txn->port || later->seq >= txn->seq) continue;
      if (later->issue > t) continue;
      if (record_before(record, later)) hidden = 1;
    }
    if (hidden) continue;
    if (record->wild) return -1;
    for (j = 0; j < count; j++) {
      if (values[j] == record->data[offset]) seen = 1;
    }
    if (!seen && count < limit) values[count++] = record->data[offset];
  }
  return count;
}

static uint64_t amo_mask(const txn_t *a) {
  int bytes = 1 << (a->size > 3 ? 3 : a->size);
  return ((1ULL << bytes) - 1) << (a->addr % LINE_BYTES);
}

static int amo_overlaps(const txn_t *a, uint64_t la, uint64_t mask) {
  return (a->addr >> 6) == la && (amo_mask(a) & mask) != 0;
}

/* Make an open atomic's result unknown, because another operation may now
   reach its bytes first */
static void amo_unsettle(txn_t *a) {
  ref_line_t *line;
  int index;
  if (!a->amo_recorded) return;
  line = ref_line(a->addr >> 6);
  index = record_find(line, a->seq, a->port);
  if (index >= 0) line->records[index].wild = 1;
  a->amo_known = 0;
  a->amo_ambiguous = 1;
}

/* An operation that meets open atomics of other ports on its bytes may take
   effect ahead of them */
static void amo_unsettle_others(const txn_t *txn, uint64_t la, uint64_t mask,
                                int same_port_later) {
  int i;
  for (i = 0; i < model.num_txns; i++) {
    txn_t *a = &model.txns[i];
    if (!a->used || a == txn || !a->is_write || a->atop == 0 || !a->issued)
      continue;
    if (a->got_b || a->got_r) continue;
    if (same_port_later) {
      if (a->port != txn->port || a->seq <= txn->seq) continue;
    } else if (a->port == txn->port) {
      continue;
    }
    if (amo_overlaps(a, la, mask)) amo_unsettle(a);
  }
}

static void amo_issue(txn_t *txn, long long t) {
  int bytes = 1 << txn->size;
  int offset = (int)(txn->addr % LINE_BYTES);
  int lane = (int)(txn->addr % BUS_BYTES);
  ref_line_t *line = ref_line(txn->addr >> 6);
  uint64_t old = 0;
  uint64_t operand = 0;
  uint64_t result = 0;
  record_t *record;
  int known = 1;
  int b;
  if (amo_refused(txn)) return;
  amo_unsettle_others(txn, txn->addr >> 6, amo_mask(txn), 0);

  /* Take the old value, which must be unique to be predicted */
  for (b = 0; b < bytes; b++) {
    uint8_t values[8];
    int count = amo_byte_candidates(line, offset + b, txn, t, values, 8);
    operand |= (uint64_t)txn->wdata[lane + b] << (8 * b);
    if (count != 1) {
      known = 0;
      continue;
    }
    txn->amo_old[b] = values[0];
    old |= (uint64_t)values[0] << (8 * b);
  }
  txn->amo_known = known;
  if (!known) {
    txn->amo_ambiguous = 1;
    model.amo_unpredicted++;
  } else {
    result = frb_model_amo_alu(old, operand, bytes, txn->atop & 7,
                               model.part_lane[txn->part],
                               model.part_mode[txn->part]);
  }

  /* Record the new value like a write */
  record = record_add(line);
  for (b = 0; b < bytes; b++) {
    record->data[offset + b] = (uint8_t)(result >> (8 * b));
    record->mask |= 1ULL << (offset + b);
  }
  record->issue = t;
  record->stream = txn->port;
  record->seq = txn->seq;
  record->wild = !known || model.part_unsettled[txn->part];
  txn->amo_recorded = 1;
}

void frb_model_wr_issue(int handle, long long t) {
  txn_t *txn = txn_get(handle);
  int v;
  if (!txn || txn->issued) return;
  model.now = t;
  txn->issued = 1;
  txn->start = t;
  txn->seq = model.next_seq++;
  build_visits(txn);

  /* Mark lines that this write may allocate */
  for (v = 0; v < txn->num_visits && !(txn->atop != 0 && amo_refused(txn));
       v++) {
    int needs_fill = txn->atop != 0 || !txn->visits[v].full;
    if (visit_allocates(txn->part, txn->visits[v].la, needs_fill))
      mark_resident(txn->visits[v].la, t);
  }

  if (txn->atop != 0) {
    amo_issue(txn, t);
    counter_log_issue(txn, t);
    return;
  }
  counter_log_issue(txn, t);
  if (!txn->refused) {
    for (v = 0; v < txn->num_visits; v++) {
      if (txn->visits[v].mask)
        amo_unsettle_others(txn, txn->visits[v].la, txn->visits[v].mask, 0);
    }
  }

  /* Add one record for each line written */
  for (v = 0; v < txn->num_visits; v++) {
    ref_line_t *line = ref_line(txn->visits[v].la);
    int index = record_find(line, txn->seq, txn->port);
    record_t *record;
    if (!txn->visits[v].mask) continue;
    if (index < 0) {
      record = record_add(line);
      record->issue = t;
      record->stream = txn->port;
      record->seq = txn->seq;
    } else {
      /* A burst that returns to a line visits it twice, and a read may see
         one visit without the other */
      record = &line->records[index];
      if (!record->first_visit) record->first_visit = record->mask;
    }
    record->mask |= txn->visits[v].mask;
  }

  /* Apply beats in order, so a FIXED burst keeps its last beat */
  for (v = 0; v <= txn->len; v++) {
    uint64_t bus_addr;
    int low;
    int high;
    int lane;
    ref_line_t *line;
    int index;
    beat_lanes(txn, v, &bus_addr, &low, &high);
    line = ref_line(bus_addr >> 6);
    index = record_find(line, txn->seq, txn->port);
    if (index < 0) continue;
    for (lane = low; lane <= high; lane++) {
      if ((txn->wstrb[v] >> lane) & 1) {
        line->records[index].data[(bus_addr % LINE_BYTES) + lane] =
            txn->wdata[v * BUS_BYTES + lane];
      }
    }
  }
}

/* Close a record at its response and let it replace older records */
static void record_complete(ref_line_t *line, int index, int uncertain,
                            long long t) {
  record_t *done = &line->records[index];
  int i;
  int b;
  done->done = t;
  done->uncertain = uncertain;
  if (uncertain) return;
  for (i = 0; i < line->count; i++) {
    record_t *record = &line->records[i];
    int ordered;
    if (i == index) continue;
    ordered = (record->done != T_NEVER && record->done < done->issue) ||
              (record->stream >= 0 && record->stream == done->stream &&
               record->seq < done->seq);
    if (!ordered) continue;
    for (b = 0; b < LINE_BYTES; b++) {
      if (((record->mask & done->mask) >> b) & 1) {
        if (record->kill[b] == T_NEVER) record->kill[b] = t;
      }
    }
  }
}

int frb_model_wr_resp(int handle, int resp, long long t) {
  txn_t *txn = txn_get(handle);
  int must_fail = 0;
  int may_fail = 0;
  int errors = 0;
  int classes[MAX_VISITS];
  int v;
  if (!txn) return 1;
  model.now = t;
  if (!txn->issued) {
    printf("frb_model: port %d id %02x: write response before its address\n",
           txn->port, txn->id);
    fflush(stdout);
    txn_free(txn);
    return 1;
  }

  /* Work out which responses are allowed */
  for (v = 0; v < txn->num_visits; v++) {
    int needs_fill = txn->atop != 0 || !txn->visits[v].full;
    classes[v] = visit_fail_class(txn, txn->visits[v].la, !needs_fill);
    if (classes[v] == 2) must_fail = 1;
    if (classes[v] >= 1) may_fail = 1;
  }
  if (txn->refused) {
    must_fail = 1;
    may_fail = 1;
  }
  if (txn->atop != 0) {
    if (amo_refused(txn)) {
      must_fail = 1;
      may_fail = 1;
    } else if (amo_may_refuse(txn)) {
      may_fail = 1;
    }
    if (txn->amo_ambiguous && model.amo_strict) {
      printf("frb_model: port %d id %02x addr %010" PRIx64
             ": atomic on a byte with several possible values, result "
             "cannot be predicted\n",
             txn->port, txn->id, txn->addr);
      errors++;
    }
  }
  if (resp == FRB_RESP_OKAY && must_fail) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " atop %02x: BRESP OKAY where SLVERR is required\n",
           txn->port, txn->id, txn->addr, txn->atop);
    errors++;
  } else if (resp == FRB_RESP_SLVERR && !may_fail) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " atop %02x: BRESP SLVERR where OKAY is required\n",
           txn->port, txn->id, txn->addr, txn->atop);
    errors++;
  } else if (resp != FRB_RESP_OKAY && resp != FRB_RESP_SLVERR) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           ": BRESP %d not allowed\n",
           txn->port, txn->id, txn->addr, resp);
    errors++;
  }

  /* Close the records: a refused visit changes nothing */
  for (v = 0; v < txn->num_visits; v++) {
    ref_line_t *line = ref_line(txn->visits[v].la);
    int index = record_find(line, txn->seq, txn->port);
    if (index < 0) continue;
    if (resp == FRB_RESP_SLVERR && (classes[v] == 2 || txn->atop != 0)) {
      record_remove(line, index);
      if (txn->atop != 0)
        amo_unsettle_others(txn, txn->visits[v].la, amo_mask(txn), 1);
    } else {
      record_complete(line, index, resp == FRB_RESP_SLVERR && classes[v] == 1,
                      t);
    }
  }
  for (v = 0; v < txn->num_visits; v++) {
    ref_line_t *line = ref_line(txn->visits[v].la);
    line->last_close = t;
    line_prune(line);
  }
  counter_log_b(txn, resp, t);
  txn->got_b = 1;
  if (!txn->needs_r || txn->got_r) txn_free(txn);
  fflush(stdout);
  return errors;
}

/* Check an R beat of an atomic: an AtomicLoad carries the old value */
int frb_model_amo_rdata(int handle, int beat, const svBitVecVal *data,
                        int resp, int last, long long t) {
  txn_t *txn = txn_get(handle);
  int errors = 0;
  int beats;
  int bytes;
  int lane;
  int b;
  int fail_class;
  if (!txn) return 1;
  beats = ((txn->atop >> 4) & 3) == 3 && (txn->atop & 0xf) == 1
              ? (txn->len + 2) / 2
              : txn->len + 1;
  if (!txn->needs_r || txn->got_r || beat >= beats) {
    printf("frb_model: port %d id %02x: unexpected atomic R beat %d\n",
           txn->port, txn->id, beat);
    fflush(stdout);
    return 1;
  }
  if (last != (beat == beats - 1)) {
    printf("frb_model: port %d id %02x: atomic RLAST %d on beat %d of %d\n",
           txn->port, txn->id, last, beat, beats);
    errors++;
  }
  if (beat == beats - 1) txn->got_r = 1;
  bytes = 1 << (txn->size > 3 ? 3 : txn->size);
  lane = (int)(txn->addr % BUS_BYTES);
  fail_class = amo_refused(txn) || txn->refused
                   ? 2
                   : visit_fail_class(txn, txn->addr >> 6, 0);
  if (fail_class == 0 && amo_may_refuse(txn)) fail_class = 1;
  if (resp == FRB_RESP_OKAY && fail_class == 2) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " atop %02x: RRESP OKAY where SLVERR is required\n",
           txn->port, txn->id, txn->addr, txn->atop);
    errors++;
  } else if (resp == FRB_RESP_SLVERR && fail_class == 0) {
    printf("frb_model: port %d id %02x addr %010" PRIx64
           " atop %02x: RRESP SLVERR where OKAY is required\n",
           txn->port, txn->id, txn->addr, txn->atop);
    errors++;
  } else if (resp != FRB_RESP_OKAY && resp != FRB_RESP_SLVERR) {
    printf("frb_model: port %d id %02x: RRESP %d not allowed\n", txn->port,
           txn->id, resp);
    errors++;
  }
  if (beat == 0) counter_log_r(txn, data, resp, t);
  if (resp == FRB_RESP_OKAY && txn->amo_known && beat == 0) {
    model.amo_old_checks++;
    for (b = 0; b < bytes; b++) {
      int at = lane + b;
      uint8_t got = (uint8_t)(data[at / 4] >> (8 * (at % 4)));
      if (got != txn->amo_old[b]) {
        printf("frb_model: port %d id %02x addr %010" PRIx64
               ": AtomicLoad byte %d returned %02x, old value %02x\n",
               txn->port, txn->id, txn->addr, b, got, txn->amo_old[b]);
        errors++;
      }
    }
  }
  if (txn->got_r && txn->got_b) txn_free(txn);
  fflush(stdout);
  return errors;
}

/* ------------------------------------------------------------------ */
/* Queries                                                             */
/* ------------------------------------------------------------------ */

int frb_model_outstanding(void) {
  int count = 0;
  int i;
  for (i = 0; i < model.num_txns; i++) count += model.txns[i].used;
  return count;
}

/* Snapshot the lines that the model holds, for the final read-back */
int frb_model_touched_count(void) {
  size_t i;
  free(model.touched);
  model.touched = (uint64_t *)malloc((model.ref.count + 1) * sizeof(uint64_t));
  model.num_touched = 0;
  for (i = 0; i < model.ref.capacity; i++) {
    if (model.ref.slots[i].used) model.touched[model.num_touched++] = model.ref.slots[i].key;
  }
  return model.num_touched;
}

long long frb_model_touched_la(int index) {
  if (index < 0 || index >= model.num_touched) return -1;
  return (int64_t)model.touched[index];
}

/* Say how many values the checked bytes were allowed to hold */
void frb_model_report(void) {
  printf("frb_model: %" PRIu64 " read bytes checked, %.3f allowed values a byte on average, "
         "%d at most\n",
         model.bytes_checked,
         model.bytes_checked ? (double)model.candidates_seen / (double)model.bytes_checked : 0.0,
         model.candidates_max);
  printf("frb_model: %" PRIu64 " read visits checked against one state of their line, "
         "%.2f byte groups a visit, %d write visits on a line at most\n",
         model.visits_checked,
         model.visits_checked ? (double)model.visit_groups / (double)model.visits_checked : 0.0,
         model.visit_nodes_max);
  if (model.bytes_free || model.amo_old_checks || model.amo_unpredicted ||
      model.counter_checks) {
    printf("frb_model: %" PRIu64 " read bytes free to hold any value, %" PRIu64
           " atomic old values checked, %" PRIu64
           " atomics left to the counter check, %" PRIu64 " counter checks\n",
           model.bytes_free, model.amo_old_checks, model.amo_unpredicted,
           model.counter_checks);
  }
  fflush(stdout);
}
