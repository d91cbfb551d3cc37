/* Fribourg-LLC stream model */

#include "frb_model_streams.h"

#include "frb_model.h"

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LINE_BYTES 64
#define BUS_BYTES 32
#define NUM_SLOTS 2
#define NUM_ROWS 4
#define SLOT_WORDS 64
#define K_MIN 6
#define K_MAX 12
#define MAX_COUNTERS (1 << K_MAX)
#define WORD_BASE_LO 0x00
#define WORD_BASE_HI 0x01
#define WORD_GEOMETRY 0x02
#define WORD_SIGN_SEED 0x04
#define WORD_H3 0x10
#define H3_WORDS 12
#define RECORD_BYTES 128
#define RECORD_BEATS 4
#define REPORT_LIMIT 8
#define ADDR_LIMIT (1ULL << 40)

/* ------------------------------------------------------------------ */
/* Sketch engine                                                       */
/* ------------------------------------------------------------------ */

typedef struct {
  uint32_t word[SLOT_WORDS];
  int state;
  int lane_w;
  int add_mode;
  int k;
  int count_sketch;
  uint64_t base;
  uint64_t value[NUM_ROWS][MAX_COUNTERS];
  int64_t sum[NUM_ROWS][MAX_COUNTERS];
} slot_t;

static struct {
  slot_t slot[NUM_SLOTS];
  int next;
  int enable;
  int epoch;
  int hold_updates;
  int held;
  uint64_t held_data;
  long long digest_drops;
  long long update_drops;
  long long swaps;
  long long starts;
} sketch;

static int word_reserved(int word) {
  return word == 0x03 || (word >= 0x08 && word < WORD_H3);
}

static int lane_bytes(int lane_w) { return 1 << lane_w; }

static uint64_t bank_bytes(const slot_t *slot, int lane_w) {
  return (uint64_t)NUM_ROWS * (uint64_t)lane_bytes(lane_w) << slot->k;
}

static void slot_clear_counters(slot_t *slot) {
  memset(slot->value, 0, sizeof(slot->value));
  memset(slot->sum, 0, sizeof(slot->sum));
}

void frb_sketch_reset(void) {
  int s;
  for (s = 0; s < NUM_SLOTS; s++) {
    slot_t *slot = &sketch.slot[s];
    slot->word[WORD_BASE_LO] = 0;
    slot->word[WORD_BASE_HI] = 0;
    slot->word[WORD_GEOMETRY] = K_MIN;
    slot->state = FRB_SLOT_IDLE;
    slot_clear_counters(slot);
  }
  sketch.next = 0;
  sketch.enable = 0;
  sketch.epoch = 0;
  sketch.hold_updates = 0;
  sketch.held = 0;
  sketch.held_data = 0;
  sketch.digest_drops = 0;
  sketch.update_drops = 0;
  sketch.swaps = 0;
  sketch.starts = 0;
}

/* Return 1 when the write is refused */
int frb_sketch_slot_write(int slot, int word, int value) {
  slot_t *entry = &sketch.slot[slot & 1];
  uint32_t data = (uint32_t)value;
  word &= SLOT_WORDS - 1;
  if (entry->state != FRB_SLOT_IDLE || word_reserved(word)) return 1;
  switch (word) {
    case WORD_BASE_LO:
      entry->word[word] = data & 0xffffff00u;
      break;
    case WORD_BASE_HI:
      entry->word[word] = data & 0xffu;
      break;
    case WORD_GEOMETRY:
      if ((data & 0xf) < K_MIN || (data & 0xf) > K_MAX) return 1;
      entry->word[word] = (entry->word[word] & 0x000f0000u) | (data & 0x71fu);
      break;
    default:
      entry->word[word] = data;
      break;
  }
  return 0;
}

/* Return 1 when the read is refused */
int frb_sketch_slot_read(int slot, int word, int *value) {
  word &= SLOT_WORDS - 1;
  if (word_reserved(word)) {
    *value = 0;
    return 1;
  }
  *value = (int)sketch.slot[slot & 1].word[word];
  return 0;
}

static uint64_t slot_base(const slot_t *slot) {
  return ((uint64_t)slot->word[WORD_BASE_HI] << 32) | slot->word[WORD_BASE_LO];
}

int frb_sketch_arm(int slot, int mask, int lane_w, int add_mode) {
  slot_t *entry = &sketch.slot[slot & 1];
  uint32_t geometry = entry->word[WORD_GEOMETRY];
  int count_sketch = (geometry >> 4) & 1;
  if (entry->state != FRB_SLOT_IDLE || (mask & 0xffff) == 0) return 1;
  if (count_sketch && add_mode == FRB_ADD_USAT) return 1;
  entry->k = geometry & 0xf;
  if (slot_base(entry) + bank_bytes(entry, lane_w) > ADDR_LIMIT) return 1;
  entry->lane_w = lane_w;
  entry->add_mode = add_mode;
  entry->count_sketch = count_sketch;
  entry->base = slot_base(entry);
  entry->word[WORD_GEOMETRY] =
      (geometry & 0x71fu) | ((uint32_t)lane_w << 16) | ((uint32_t)add_mode << 18);
  entry->state = FRB_SLOT_CLEARING;
  slot_clear_counters(entry);
  return 0;
}

int frb_sketch_retire(int slot) {
  slot_t *entry = &sketch.slot[slot & 1];
  if (entry->state != FRB_SLOT_ACTIVE || sketch.enable) return 1;
  entry->state = FRB_SLOT_RETIRING;
  return 0;
}

/* Clearing ENABLE drops the held digest and counts it */
void frb_sketch_set_enable(int on) {
  sketch.enable = on & 1;
  if (!sketch.enable && sketch.held) {
    sketch.held = 0;
    sketch.digest_drops++;
  }
}

int frb_sketch_set_epoch(int epoch) {
  if (sketch.enable) return 1;
  sketch.epoch = epoch & 0xffff;
  return 0;
}

int frb_sketch_state(int slot) { return sketch.slot[slot & 1].state; }
int frb_sketch_next(void) { return sketch.next; }
int frb_sketch_epoch(void) { return sketch.epoch; }

static void release_held(void);

/* Take the READY and IDLE events seen on the registers; 1 when unexpected.
   A held digest's swap runs once slot NEXT is READY. */
int frb_sketch_slot_ready(int slot) {
  slot_t *entry = &sketch.slot[slot & 1];
  if (entry->state == FRB_SLOT_CLEARING) {
    entry->state = FRB_SLOT_READY;
    if (sketch.held && (slot & 1) == sketch.next) release_held();
    return 0;
  }
  return entry->state == FRB_SLOT_IDLE || entry->state == FRB_SLOT_RETIRING;
}

int frb_sketch_slot_idle(int slot) {
  slot_t *entry = &sketch.slot[slot & 1];
  if (entry->state != FRB_SLOT_RETIRING) return 1;
  entry->state = FRB_SLOT_IDLE;
  return 0;
}

static int parity32(uint32_t x) {
  x ^= x >> 16;
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return (int)(x & 1);
}

static uint32_t h3_entry(const slot_t *slot, int row, int bit) {
  uint32_t entry = 0;
  int j;
  for (j = 0; j < 12; j++) {
    int index = 12 * bit + j;
    uint32_t word = slot->word[WORD_H3 + H3_WORDS * row + index / 32];
    entry |= ((word >> (index % 32)) & 1u) << j;
  }
  return entry;
}

static uint64_t lane_update(uint64_t old, int64_t increment, int lane_w,
                            int add_mode) {
  int bits = 8 << lane_w;
  uint64_t mask = (1ULL << bits) - 1;
  int64_t max_signed = (int64_t)(mask >> 1);
  int64_t min_signed = -max_signed - 1;
  int64_t value;
  switch (add_mode) {
    case FRB_ADD_USAT:
      if (old == mask) return old;
      value = (int64_t)old + increment;
      if (value < 0) value = 0;
      if (value > (int64_t)mask) value = (int64_t)mask;
      return (uint64_t)value;
    case FRB_ADD_SSAT:
      value = (int64_t)old;
      if (value > max_signed) value -= (int64_t)mask + 1;
      if (value == max_signed || value == min_signed) return old;
      value += increment;
      if (value > max_signed) value = max_signed;
      if (value < min_signed) value = min_signed;
      return (uint64_t)value & mask;
    default:
      return (old + (uint64_t)increment) & mask;
  }
}

static void apply_digest(slot_t *slot, uint32_t flow, int bytes) {
  int row;
  int bit;
  for (row = 0; row < NUM_ROWS; row++) {
    uint32_t hash = 0;
    int64_t increment = bytes;
    int counter;
    for (bit = 0; bit < 32; bit++) {
      if ((flow >> bit) & 1) hash ^= h3_entry(slot, row, bit);
    }
    counter = (int)(hash & ((1u << slot->k) - 1));
    if (slot->count_sketch && parity32(flow & slot->word[WORD_SIGN_SEED + row])) {
      increment = -increment;
    }

    /* Updates dropped for an empty mask reach no counter */
    if (sketch.hold_updates) {
      sketch.update_drops++;
      continue;
    }
    slot->value[row][counter] =
        lane_update(slot->value[row][counter], increment, slot->lane_w, slot->add_mode);
    slot->sum[row][counter] += increment;
  }
}

static int active_slot(void) {
  int s;
  for (s = 0; s < NUM_SLOTS; s++) {
    if (sketch.slot[s].state == FRB_SLOT_ACTIVE) return s;
  }
  return -1;
}

/* Swap or start in one step, then apply the digest to the new bank */
static int swap_to_next(uint64_t data) {
  int active = active_slot();
  int next = sketch.next;
  if (active >= 0) sketch.slot[active].state = FRB_SLOT_RETIRING;
  sketch.slot[next].state = FRB_SLOT_ACTIVE;
  sketch.next = next ^ 1;
  sketch.epoch = (int)((data >> 48) & 0xffff);
  apply_digest(&sketch.slot[next], (uint32_t)data, (int)((data >> 32) & 0xffff));
  if (active >= 0) {
    sketch.swaps++;
    return FRB_DIGEST_SWAPPED;
  }
  sketch.starts++;
  return FRB_DIGEST_STARTED;
}

static void release_held(void) {
  sketch.held = 0;
  (void)swap_to_next(sketch.held_data);
}

int frb_sketch_digest(long long tdata) {
  uint64_t data = (uint64_t)tdata;
  uint32_t flow = (uint32_t)data;
  int bytes = (int)((data >> 32) & 0xffff);
  int epoch = (int)((data >> 48) & 0xffff);
  int distance;
  int active;
  int next_state;

  /* The port holds every digest behind a held one until the swap has run,
     and the swap runs only once slot NEXT is READY: a later digest means a
     clearing slot NEXT has finished */
  if (sketch.held) {
    next_state = sketch.slot[sketch.next].state;
    if (next_state != FRB_SLOT_CLEARING && next_state != FRB_SLOT_READY) {
      return FRB_DIGEST_OVERTAKE;
    }
    sketch.slot[sketch.next].state = FRB_SLOT_READY;
    release_held();
  }

  distance = (epoch - sketch.epoch) & 0xffff;
  if (!sketch.enable || distance >= 32768) {
    sketch.digest_drops++;
    return FRB_DIGEST_DROPPED;
  }
  active = active_slot();
  if (distance == 0 && active >= 0) {
    apply_digest(&sketch.slot[active], flow, bytes);
    return FRB_DIGEST_APPLIED;
  }

  /* A swap or start takes the digest into the engine and holds it until slot NEXT is READY */
  if (sketch.slot[sketch.next].state != FRB_SLOT_READY) {
    sketch.held = 1;
    sketch.held_data = data;
    return FRB_DIGEST_HELD;
  }
  return swap_to_next(data);
}

int frb_sketch_held(void) { return sketch.held; }
long long frb_sketch_swaps(void) { return sketch.swaps; }
long long frb_sketch_starts(void) { return sketch.starts; }

void frb_sketch_hold_updates(int on) { sketch.hold_updates = on; }
long long frb_sketch_digest_drops(void) { return sketch.digest_drops; }
long long frb_sketch_update_drops(void) { return sketch.update_drops; }

int frb_sketch_slice(long long la) {
  uint64_t line = (uint64_t)la;
  int slice = 0;
  int group;
  for (group = 0; group < 17; group++) slice ^= (int)((line >> (2 * group)) & 3);
  return slice;
}

long long frb_sketch_counter_addr(long long base, int k, int lane_w, int row,
                                  int counter) {
  uint64_t byte = (uint64_t)counter * (uint64_t)lane_bytes(lane_w);
  uint64_t group = byte >> 6;
  uint64_t offset = byte & 63;
  uint64_t first = ((uint64_t)base >> 6) + 4 * group;
  int slice = frb_sketch_slice((long long)first);
  (void)k;
  return (long long)((((first | (uint64_t)(row ^ slice)) << 6) + offset) & (ADDR_LIMIT - 1));
}

long long frb_sketch_bank_bytes(int slot) {
  slot_t *entry = &sketch.slot[slot & 1];
  return (long long)bank_bytes(entry, entry->lane_w);
}

long long frb_sketch_bank_base(int slot) { return (long long)sketch.slot[slot & 1].base; }

/* Compare every counter of a bank with memory; return the mismatches */
int frb_sketch_check_bank(int slot, int *counters, int *saturated) {
  slot_t *entry = &sketch.slot[slot & 1];
  int bytes = lane_bytes(entry->lane_w);
  uint64_t mask = (8 * bytes == 64) ? ~0ULL : (1ULL << (8 * bytes)) - 1;
  uint64_t cached = ~0ULL;
  uint8_t line[LINE_BYTES];
  svBitVecVal half[BUS_BYTES / 4];
  int mismatches = 0;
  int row;
  int counter;
  *counters = 0;
  *saturated = 0;
  for (row = 0; row < NUM_ROWS; row++) {
    for (counter = 0; counter < (1 << entry->k); counter++) {
      uint64_t addr = (uint64_t)frb_sketch_counter_addr((long long)entry->base, entry->k,
                                                        entry->lane_w, row, counter);
      uint64_t la = addr >> 6;
      uint64_t seen = 0;
      uint64_t expected = entry->value[row][counter];
      int b;
      int h;
      int w;

      /* Read the line from the memory image */
      if (la != cached) {
        for (h = 0; h < 2; h++) {
          frb_model_mem_read((long long)la, h, half);
          for (w = 0; w < BUS_BYTES; w++) {
            line[h * BUS_BYTES + w] = (uint8_t)(half[w / 4] >> (8 * (w % 4)));
          }
        }
        cached = la;
      }
      for (b = 0; b < bytes; b++) seen |= (uint64_t)line[(addr & 63) + b] << (8 * b);
      (*counters)++;
      if (entry->add_mode != FRB_ADD_WRAP &&
          (expected == mask || (entry->add_mode == FRB_ADD_SSAT &&
                                (expected == mask >> 1 || expected == (mask >> 1) + 1)))) {
        (*saturated)++;
      }
      if (seen != expected) {
        if (mismatches < REPORT_LIMIT) {
          printf("frb_model_streams: slot %d row %d counter %d at %010" PRIx64
                 " holds %" PRIx64 ", expected %" PRIx64 " (exact sum %" PRId64 ")\n",
                 slot, row, counter, addr, seen, expected, entry->sum[row][counter]);
        }
        mismatches++;
      }
    }
  }
  fflush(stdout);
  return mismatches;
}

/* ------------------------------------------------------------------ */
/* Stash engine                                                        */
/* ------------------------------------------------------------------ */

static struct {
  int enabled;
  uint64_t base;
  int size_log2;
  uint32_t issued;
  uint32_t cons;
  uint32_t prod_seen;
  uint8_t *records;
  size_t capacity;
  int in_packet;
  int beat;
  int accepted;
  uint32_t record;
  long long drops;
  long long malformed;
} stash;

static uint8_t *record_bytes(uint32_t record) {
  if (record >= stash.capacity) {
    size_t capacity = stash.capacity ? stash.capacity : 1024;
    while (capacity <= record) capacity *= 2;
    stash.records = (uint8_t *)realloc(stash.records, capacity * RECORD_BYTES);
    memset(stash.records + stash.capacity * RECORD_BYTES, 0,
           (capacity - stash.capacity) * RECORD_BYTES);
    stash.capacity = capacity;
  }
  return stash.records + (size_t)record * RECORD_BYTES;
}

void frb_stash_reset(void) {
  stash.enabled = 0;
  stash.issued = 0;
  stash.cons = 0;
  stash.prod_seen = 0;
  stash.in_packet = 0;
  stash.drops = 0;
  stash.malformed = 0;
}

void frb_stash_enable(long long base, int size_log2) {
  stash.enabled = 1;
  stash.base = (uint64_t)base;
  stash.size_log2 = size_log2;
  stash.issued = 0;
  stash.cons = 0;
  stash.prod_seen = 0;
  if (stash.records) memset(stash.records, 0, stash.capacity * RECORD_BYTES);
}

void frb_stash_disable(void) { stash.enabled = 0; }

/* Take one beat at its handshake and return its events */
int frb_stash_beat(const svBitVecVal *data, int last) {
  int events = 0;
  int b;
  if (!stash.in_packet) {
    uint32_t used = (stash.issued - stash.cons) & 0xffff;
    stash.in_packet = 1;
    stash.beat = 0;
    stash.accepted = stash.enabled && used != (1u << stash.size_log2);
    if (stash.accepted) {
      stash.record = stash.issued++;
      memset(record_bytes(stash.record), 0, RECORD_BYTES);
      events |= FRB_STASH_ACCEPTED;
    } else {
      stash.drops++;
      events |= FRB_STASH_DROPPED;
    }
  }
  if (stash.accepted && stash.beat < RECORD_BEATS) {
    uint8_t *bytes = record_bytes(stash.record) + BUS_BYTES * stash.beat;
    for (b = 0; b < BUS_BYTES; b++) bytes[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
  }
  stash.beat++;
  if (last) {
    if (stash.beat != RECORD_BEATS) {
      stash.malformed++;
      events |= FRB_STASH_MALFORMED;
    }
    stash.in_packet = 0;
    events |= FRB_STASH_RECORD_END;
  }
  return events;
}

/* Return 1 when the write must be refused, given STASH_PROD in its cycle */
int frb_stash_cons_write(int value, int prod) {
  uint32_t next = (uint32_t)value & 0xffff;
  uint32_t ahead = (next - stash.cons) & 0xffff;
  uint32_t room = ((uint32_t)prod - stash.cons) & 0xffff;
  if (ahead > room) return 1;
  stash.cons = next;
  return 0;
}

/* Return 1 when STASH_PROD went back or past the records issued */
int frb_stash_prod_check(int prod) {
  uint32_t value = (uint32_t)prod & 0xffff;
  uint32_t step = (value - stash.prod_seen) & 0xffff;
  uint32_t limit = (stash.issued - stash.prod_seen) & 0xffff;
  if (step > limit) return 1;
  stash.prod_seen = value;
  return 0;
}

int frb_stash_issued(void) { return (int)stash.issued; }
int frb_stash_cons(void) { return (int)stash.cons; }
long long frb_stash_drops(void) { return stash.drops; }
long long frb_stash_malformed(void) { return stash.malformed; }

int frb_stash_record_beat(int record, int beat, svBitVecVal *data) {
  const uint8_t *bytes;
  int w;
  if (record < 0 || (uint32_t)record >= stash.issued) return 1;
  bytes = record_bytes((uint32_t)record) + BUS_BYTES * (beat & 3);
  for (w = 0; w < BUS_BYTES / 4; w++) {
    data[w] = (uint32_t)bytes[4 * w] | ((uint32_t)bytes[4 * w + 1] << 8) |
              ((uint32_t)bytes[4 * w + 2] << 16) | ((uint32_t)bytes[4 * w + 3] << 24);
  }
  return 0;
}

static int line_matches(const uint8_t *expected, const svBitVecVal *low,
                        const svBitVecVal *high) {
  int b;
  for (b = 0; b < LINE_BYTES; b++) {
    const svBitVecVal *half = b < BUS_BYTES ? low : high;
    int index = b % BUS_BYTES;
    if ((uint8_t)(half[index / 4] >> (8 * (index % 4))) != expected[b]) return 0;
  }
  return 1;
}

/* A ring line read through AXI holds one whole record line: the newest that was
   complete before the read or a later one. Return 1 when it holds neither. */
int frb_stash_line_check(long long la, const svBitVecVal *low,
                         const svBitVecVal *high, int prod_before) {
  static const uint8_t zero[LINE_BYTES] = {0};
  uint64_t offset = (uint64_t)la * LINE_BYTES - stash.base;
  uint32_t entries = 1u << stash.size_log2;
  uint32_t entry = (uint32_t)(offset / RECORD_BYTES);
  int half = (int)((offset / LINE_BYTES) & 1);
  uint32_t prod_full = stash.issued - ((stash.issued - (uint32_t)prod_before) & 0xffff);
  uint32_t first = entry;
  uint32_t record;
  if (offset >= (uint64_t)entries * RECORD_BYTES) return 1;

  /* Start at the newest record of this entry that was complete before the read */
  if (prod_full > entry) {
    first = entry + ((prod_full - 1 - entry) / entries) * entries;
  } else if (line_matches(zero, low, high)) {
    return 0;
  }
  for (record = first; record < stash.issued; record += entries) {
    if (line_matches(record_bytes(record) + half * LINE_BYTES, low, high)) return 0;
  }
  return 1;
}

/* ------------------------------------------------------------------ */
/* Maintenance                                                         */
/* ------------------------------------------------------------------ */

#define MAINT_REG_CMD 0x100
#define MAINT_REG_START_LO 0x104
#define MAINT_REG_START_HI 0x108
#define MAINT_REG_END_LO 0x10c
#define MAINT_REG_END_HI 0x110
#define MAINT_REG_STATUS 0x114
#define MAINT_CMD_FIELDS 0x713u
#define MAINT_CMD_START 0x80000000u
#define MAINT_PORT_WRITE 2
#define MAINT_PORT_CHECK 3
#define MAINT_MAX_LINES 65536

typedef struct {
  uint64_t la;
  int handle;
} maint_line_t;

static struct {
  uint32_t cmd;
  uint32_t start_lo;
  uint32_t start_hi;
  uint32_t end_lo;
  uint32_t end_hi;
  int busy;
  int done;
  int err;
  int op;
  int part;
  int64_t t_start;
  maint_line_t *lines;
  int num_lines;
  int capacity;
} maint;

static const svBitVecVal maint_full_strb[1] = {0xffffffffu};

void frb_maint_reset(void) {
  maint.cmd = 0;
  maint.start_lo = 0;
  maint.start_hi = 0;
  maint.end_lo = 0;
  maint.end_hi = 0;
  maint.busy = 0;
  maint.done = 0;
  maint.err = 0;
  maint.num_lines = 0;
}

static uint32_t strobe_merge(uint32_t old, uint32_t value, int strb) {
  uint32_t keep = 0;
  int b;
  for (b = 0; b < 4; b++) {
    if (!((strb >> b) & 1)) keep |= 0xffu << (8 * b);
  }
  return (old & keep) | (value & ~keep);
}

/* Return 1 for a refused write and 2 for a write that starts a command */
int frb_maint_reg_write(int addr, int value, int strb, long long t) {
  uint32_t data;
  if (maint.busy) return 1;
  switch (addr) {
    case MAINT_REG_CMD:
      data = strobe_merge(maint.cmd, (uint32_t)value, strb);
      maint.cmd = data & MAINT_CMD_FIELDS;
      if (data & MAINT_CMD_START) {
        maint.busy = 1;
        maint.done = 0;
        maint.err = 0;
        maint.op = (int)(maint.cmd & 3);
        maint.part = (int)((maint.cmd >> 8) & 7);
        maint.t_start = t;
        maint.num_lines = 0;
        return 2;
      }
      return 0;
    case MAINT_REG_START_LO:
      maint.start_lo = strobe_merge(maint.start_lo, (uint32_t)value, strb) & ~0x3fu;
      return 0;
    case MAINT_REG_START_HI:
      maint.start_hi = strobe_merge(maint.start_hi, (uint32_t)value, strb) & 0xffu;
      return 0;
    case MAINT_REG_END_LO:
      maint.end_lo = strobe_merge(maint.end_lo, (uint32_t)value, strb) & ~0x3fu;
      return 0;
    case MAINT_REG_END_HI:
      maint.end_hi = strobe_merge(maint.end_hi, (uint32_t)value, strb) & 0x1ffu;
      return 0;
    default:
      return 1;
  }
}

int frb_maint_reg_read(int addr) {
  switch (addr) {
    case MAINT_REG_CMD: return (int)maint.cmd;
    case MAINT_REG_START_LO: return (int)maint.start_lo;
    case MAINT_REG_START_HI: return (int)maint.start_hi;
    case MAINT_REG_END_LO: return (int)maint.end_lo;
    case MAINT_REG_END_HI: return (int)maint.end_hi;
    case MAINT_REG_STATUS: return maint.busy | (maint.done << 1) | (maint.err << 2);
    default: return 0;
  }
}

/* Lines of the range scope: [start, end) in line addresses, empty when end <= start */
long long frb_maint_first_line(void) {
  return (long long)((((uint64_t)maint.start_hi << 32) | maint.start_lo) >> 6);
}

long long frb_maint_range_lines(void) {
  uint64_t first = (((uint64_t)maint.start_hi << 32) | maint.start_lo) >> 6;
  uint64_t end = (((uint64_t)maint.end_hi << 32) | maint.end_lo) >> 6;
  /* Bit 8 of MAINT_END_HI is address bit 40: the end is then 2^40 */
  if (maint.end_hi & 0x100u) end = ADDR_LIMIT >> 6;
  return end > first ? (long long)(end - first) : 0;
}

static maint_line_t *maint_line_add(uint64_t la) {
  if (maint.num_lines == maint.capacity) {
    maint.capacity = maint.capacity ? maint.capacity * 2 : 256;
    maint.lines = (maint_line_t *)realloc(maint.lines, maint.capacity * sizeof(maint_line_t));
  }
  maint.lines[maint.num_lines].la = la;
  maint.lines[maint.num_lines].handle = -1;
  return &maint.lines[maint.num_lines++];
}

/* Open a whole-line write from the maintenance source, issued at the start */
static int maint_write_open(uint64_t la, const uint8_t *bytes, int64_t t) {
  svBitVecVal half[BUS_BYTES / 4];
  int handle = frb_model_wr_begin(MAINT_PORT_WRITE, 0, (long long)(la * LINE_BYTES), 1, 5, 1,
                                  maint.part, 0, 0);
  int h;
  int w;
  for (h = 0; h < 2; h++) {
    for (w = 0; w < BUS_BYTES / 4; w++) {
      const uint8_t *at = bytes + h * BUS_BYTES + 4 * w;
      half[w] = (uint32_t)at[0] | ((uint32_t)at[1] << 8) | ((uint32_t)at[2] << 16) |
                ((uint32_t)at[3] << 24);
    }
    frb_model_wr_data(handle, h, half, maint_full_strb);
  }
  frb_model_wr_issue(handle, t);
  return handle;
}

/* Name one line in scope. A ZERO writes a zero line unless the line is
   missing and the mask of PART is zero, which sets ERR instead. */
void frb_maint_line(long long la, int resident, int mask) {
  static const uint8_t zero[LINE_BYTES] = {0};
  maint_line_t *line;
  if (!maint.busy) return;
  if (maint.op == 3 && !resident && (mask & 0xffff) == 0) {
    maint.err = 1;
    return;
  }
  line = maint_line_add((uint64_t)la);
  if (maint.op == 3) line->handle = maint_write_open((uint64_t)la, zero, maint.t_start);
}

/* Compare the memory image of a line with the model's latest value at t */
int frb_maint_mem_check(long long la, int part, long long t) {
  svBitVecVal half[BUS_BYTES / 4];
  int handle = frb_model_rd_begin(MAINT_PORT_CHECK, 0, la * LINE_BYTES, 1, 5, 1, part, 0, t);
  int errors = 0;
  int h;
  for (h = 0; h < 2; h++) {
    frb_model_mem_read(la, h, half);
    errors += frb_model_rd_beat(handle, h, half, FRB_RESP_OKAY, t);
  }
  frb_model_rd_end(handle);
  if (errors) {
    printf("frb_model_streams: memory line %010" PRIx64 " does not hold the latest data\n",
           (uint64_t)la * LINE_BYTES);
    fflush(stdout);
  }
  return errors;
}

/* Complete the command at t: check memory for the cleans, replace dropped
   lines by their memory image and close the zero lines. Return errors. */
int frb_maint_complete(long long t) {
  uint8_t image[LINE_BYTES];
  svBitVecVal half[BUS_BYTES / 4];
  int errors = 0;
  int i;
  int h;
  int b;
  if (!maint.busy) return 0;
  for (i = 0; i < maint.num_lines; i++) {
    maint_line_t *line = &maint.lines[i];
    if (maint.op == 0 || maint.op == 2) errors += frb_maint_mem_check((long long)line->la,
                                                                      maint.part, t) != 0;
    if (maint.op == 1 || maint.op == 2) {
      for (h = 0; h < 2; h++) {
        frb_model_mem_read((long long)line->la, h, half);
        for (b = 0; b < BUS_BYTES; b++) {
          image[h * BUS_BYTES + b] = (uint8_t)(half[b / 4] >> (8 * (b % 4)));
        }
      }
      line->handle = maint_write_open(line->la, image, maint.t_start);
    }
    if (line->handle >= 0) frb_model_wr_resp(line->handle, FRB_RESP_OKAY, t);
  }
  maint.num_lines = 0;
  maint.busy = 0;
  maint.done = 1;
  return errors;
}

/* A reset drops the command and its open lines */
void frb_maint_drop(void) {
  maint.num_lines = 0;
  frb_maint_reset();
}

int frb_maint_busy(void) { return maint.busy; }
int frb_maint_lines(void) { return maint.num_lines; }
