/* Congestion-control engine emulation against the model */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/frb_cc_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int cc_model_emulation(uint32_t seed, uint32_t cycles);
#ifdef __cplusplus
}
#endif

/* The emulation takes every freedom the interface gives at random: doorbells
   applied 1 to 8 cycles after they are taken, counters and status bits that
   move up to 8 cycles late, reads that sample the state anywhere between
   setup and completion, wait states, and grants held by backpressure. A
   correct model reports nothing. */

#define FLOWS 8
#define PATHS 4
#define FIFO_DEPTH 8
#define MAX_QUEUE 64
#define MAX_LATE 100000
#define MAX_RECORDS 10000
#define COUNT_LAG 8
#define UNSENT_MAX 0xFFFFFFFFull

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
  int64_t taken;
  int64_t applied;
  uint32_t bytes;
} doorbell_t;

typedef struct {
  uint32_t config;
  uint32_t max_rate;
  int enabled;
  uint32_t sequence;
  uint64_t unsent;
  path_t path[PATHS];
  doorbell_t queue[MAX_QUEUE];
  int queued;
  int64_t last_applied;
  int64_t last_activity;
  int in_fifo;
} flow_t;

typedef struct {
  int64_t taken;
  int flow;
  int path;
  int kind;
} record_t;

typedef struct {
  int64_t time;
  int64_t shown;
  uint32_t word0;
  uint32_t sequence;
  int flow;
} grant_t;

/* A counter or status event that becomes visible later */
typedef struct {
  int64_t visible;
  int counter;
  uint32_t amount;
  uint32_t status;
} late_t;

typedef struct {
  int active;
  int64_t setup;
  int64_t complete;
  int64_t sample;
  int write;
  uint32_t addr;
  uint32_t wdata;
  uint32_t value;
} access_t;

static uint64_t state;
static int64_t now;
static uint64_t grants;
static flow_t flow[64];
static record_t records[MAX_RECORDS];
static int record_count;
static grant_t fifo[FIFO_DEPTH];
static int fifo_count;
static late_t late[MAX_LATE];
static int late_count;
static uint32_t counter[10];
static uint32_t irq_status;
static uint32_t visible_now;
static uint32_t irq_enable;
static uint32_t state_select;
static access_t access;
static uint32_t period;
static uint32_t burst;
static uint32_t rate_min;
static uint32_t line_rate;
static uint32_t rate_ai;
static uint32_t rate_hai;
static uint32_t rate_init;
static uint32_t alpha_shift;
static uint32_t recovery;
static uint32_t byte_shift;
static uint32_t hold_ticks;

static uint32_t draw(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return (uint32_t)(state >> 11);
}

static uint32_t draw_range(uint32_t low, uint32_t high) { return low + draw() % (high - low + 1); }

static uint32_t min32(uint32_t a, uint32_t b) { return a < b ? a : b; }
static uint32_t max32(uint32_t a, uint32_t b) { return a > b ? a : b; }

static uint32_t paths_of(const flow_t *f) { return f->config & 7u; }
static int fixed_of(const flow_t *f) { return (int)((f->config >> 4) & 1u); }
static uint32_t mss_of(const flow_t *f) { return (f->config >> 16) & 0x3FFFu; }

static void count_late(int index, uint32_t amount, uint32_t status, int64_t when) {
  if (late_count >= MAX_LATE) return;
  late[late_count].visible = when + draw_range(0, COUNT_LAG);
  late[late_count].counter = index;
  late[late_count].amount = amount;
  late[late_count].status = status;
  late_count++;
}

static uint32_t share(uint32_t max_rate, uint32_t paths) {
  if (paths == 2) return max_rate >> 1;
  if (paths == 3) return (uint32_t)(((uint64_t)max_rate * 699051u) >> 21);
  if (paths == 4) return max_rate >> 2;
  return max_rate;
}

static int64_t tokens_at(const path_t *p, int64_t t) {
  int64_t value;
  int64_t cap = (int64_t)burst << 12;
  if (!p->up || t <= p->stamp) return p->tokens;
  value = p->tokens + (int64_t)p->rc * (t - p->stamp);
  return value > cap ? (p->tokens > cap ? p->tokens : cap) : value;
}

static void refill(path_t *p, int64_t t) {
  if (!p->up || t <= p->stamp) return;
  p->tokens = tokens_at(p, t);
  p->stamp = t;
}

static int tick_flow(int64_t t) {
  if (t & ((INT64_C(1) << (period - 6)) - 1)) return -1;
  return (int)((t >> (period - 6)) & 63);
}

static int busy(int index) {
  const flow_t *f = &flow[index];
  return f->in_fifo > 0 || f->queued > 0 || now < f->last_activity + 8 || (f->enabled && f->unsent > 0);
}

static int any_enabled(void) {
  for (int i = 0; i < FLOWS; i++) {
    if (flow[i].enabled) return 1;
  }
  return 0;
}

/* Tick of one flow */
static void quiet_step(flow_t *f, path_t *p) {
  int64_t sum = 0;
  int64_t headroom;
  int64_t average;
  p->alpha -= p->alpha >> alpha_shift;
  p->step_i = min32(p->step_i + 1, 15);
  if (p->bytes >= (1u << byte_shift)) {
    p->step_j = min32(p->step_j + 1, 15);
    p->bytes -= 1u << byte_shift;
  }
  if (p->step_i > recovery && p->step_j > recovery)
    p->rt = min32(p->rt + rate_hai, line_rate);
  else if (max32(p->step_i, p->step_j) >= recovery)
    p->rt = min32(p->rt + rate_ai, line_rate);
  average = ((int64_t)p->rc + p->rt) >> 1;
  for (uint32_t k = 0; k < paths_of(f); k++) {
    if (f->path[k].up) sum += f->path[k].rc;
  }
  headroom = (int64_t)f->max_rate - sum;
  if (headroom < 0) headroom = 0;
  if (average > (int64_t)p->rc + headroom) average = (int64_t)p->rc + headroom;
  if (average > (int64_t)p->rc) p->rc = (uint32_t)average;
}

static void tick(int index) {
  flow_t *f = &flow[index];
  uint32_t paths = paths_of(f);
  uint32_t start;

  if (!f->enabled) return;
  for (int i = 0; i < record_count; i++) {
    if (records[i].flow == index && records[i].taken <= now - 2) {
      path_t *p = &f->path[records[i].path];
      if (records[i].kind > p->recorded) p->recorded = records[i].kind;
      records[i--] = records[--record_count];
    }
  }
  for (uint32_t k = 0; k < paths; k++) refill(&f->path[k], now);

  start = (uint32_t)((now >> period) % paths);
  for (uint32_t n = 0; n < paths; n++) {
    path_t *p = &f->path[(start + n) % paths];
    int kind = p->recorded;
    p->recorded = 0;
    if (p->up && kind == 3) {
      p->up = 0;
      p->tokens = 0;
      p->hold = hold_ticks;
      p->step_i = 0;
      p->step_j = 0;
      p->bytes = 0;
      if (!fixed_of(f)) {
        p->rt = p->rc;
        p->rc = rate_min;
      }
      count_late(9, 1, 4, now);
    } else if (!p->up) {
      if (--p->hold == 0) {
        p->up = 1;
        p->tokens = 0;
        p->stamp = now;
      }
    } else if (!fixed_of(f) && kind != 0) {
      if (kind == 2) p->alpha = 65536;
      p->rt = p->rc;
      p->rc = max32(rate_min, p->rc - (uint32_t)(((uint64_t)p->rc * p->alpha) >> 17));
      p->alpha = p->alpha - (p->alpha >> alpha_shift) + (65536u >> alpha_shift);
      p->step_i = 0;
      p->step_j = 0;
      p->bytes = 0;
      count_late(8, 1, 0, now);
    } else if (!fixed_of(f)) {
      quiet_step(f, p);
    }
  }
}

/* Register reads */
static uint32_t sample(uint32_t addr) {
  const flow_t *f;
  const path_t *p;
  if (addr >= 0x400) {
    int index = (int)((addr - 0x400) >> 4);
    uint32_t up = 0;
    f = &flow[index];
    for (int k = 0; k < PATHS; k++) up |= (uint32_t)f->path[k].up << k;
    switch (addr & 0xCu) {
      case 0x0:
        return f->config;
      case 0x4:
        return f->max_rate;
      case 0x8:
        return (uint32_t)f->enabled;
      default:
        return (uint32_t)f->enabled | (uint32_t)busy(index) << 1 | up << 8;
    }
  }
  f = &flow[state_select & 63u];
  p = &f->path[(state_select >> 8) & 3u];
  switch (addr) {
    case 0x84:
      return (uint32_t)f->unsent;
    case 0x88:
      return f->sequence;
    case 0x8C:
      return p->rc;
    case 0x90:
      return p->rt;
    case 0x94:
      return p->alpha;
    case 0x98:
      return (uint32_t)(int32_t)tokens_at(p, now);
    case 0x9C:
      return (uint32_t)p->up | p->hold << 8 | p->step_i << 16 | p->step_j << 20;
    default:
      return p->bytes;
  }
}

static int mapped(uint32_t addr) {
  return addr <= 0x34 || (addr >= 0x40 && addr <= 0x68) || (addr >= 0x80 && addr <= 0xA0) ||
         (addr >= 0x400 && addr < 0x800);
}

static uint32_t global_value(uint32_t addr) {
  switch (addr) {
    case 0x00:
      return 0x46524301u;
    case 0x04:
      return (uint32_t)access.setup;
    case 0x08:
      return irq_status;
    case 0x0C:
      return irq_enable;
    case 0x40:
      return period;
    case 0x44:
      return rate_min;
    case 0x48:
      return line_rate;
    case 0x4C:
      return burst;
    case 0x50:
      return rate_ai;
    case 0x54:
      return rate_hai;
    case 0x58:
      return rate_init;
    case 0x5C:
      return alpha_shift;
    case 0x60:
      return recovery;
    case 0x64:
      return byte_shift;
    case 0x68:
      return hold_ticks;
    case 0x80:
      return state_select;
    default:
      return counter[(addr - 0x10) >> 2];
  }
}

/* Register writes */
static int write_parameter(uint32_t addr, uint32_t value) {
  uint32_t *field = NULL;
  uint32_t low = 0;
  uint32_t high = 0xFFFFF;
  uint32_t mask = 0xFFFFF;
  int locked = 0;
  switch (addr) {
    case 0x40:
      field = &period, mask = 31, low = 10, high = 17, locked = 1;
      break;
    case 0x44:
      field = &rate_min, low = 1, high = line_rate, locked = 1;
      break;
    case 0x4C:
      field = &burst, mask = 0xFFFF, low = 64, high = 65535, locked = 1;
      break;
    case 0x48:
      field = &line_rate, low = rate_min, locked = 1;
      break;
    case 0x50:
      field = &rate_ai;
      break;
    case 0x54:
      field = &rate_hai;
      break;
    case 0x58:
      field = &rate_init, low = 1;
      break;
    case 0x5C:
      field = &alpha_shift, mask = 15, low = 1, high = 10;
      break;
    case 0x60:
      field = &recovery, mask = 15, low = 1, high = 14;
      break;
    case 0x64:
      field = &byte_shift, mask = 31, low = 6, high = 24;
      break;
    default:
      field = &hold_ticks, mask = 255, low = 1, high = 255;
      break;
  }
  value &= mask;
  if (value < low || value > high || (locked && any_enabled())) return 1;
  *field = value;
  return 0;
}

static void enable(int index) {
  flow_t *f = &flow[index];
  uint32_t paths = paths_of(f);
  uint32_t rate = min32(share(f->max_rate, paths), line_rate);
  if (!fixed_of(f)) rate = min32(rate, max32(rate_init, rate_min));
  memset(f->path, 0, sizeof(f->path));
  for (uint32_t k = 0; k < paths; k++) {
    f->path[k].up = 1;
    f->path[k].rc = rate;
    f->path[k].rt = rate;
    f->path[k].alpha = 65536;
    f->path[k].stamp = now;
  }
  f->unsent = 0;
  f->sequence = 0;
  f->enabled = 1;
  f->last_activity = now;
  for (int i = 0; i < record_count; i++) {
    if (records[i].flow == index) records[i--] = records[--record_count];
  }
}

static int write_flow(uint32_t addr, uint32_t value) {
  int index = (int)((addr - 0x400) >> 4);
  flow_t *f = &flow[index];
  switch (addr & 0xCu) {
    case 0x0: {
      uint32_t paths = value & 7u;
      uint32_t mss = (value >> 16) & 0x3FFFu;
      if (f->enabled || busy(index) || paths < 1 || paths > 4 || mss < 64 || mss > 9216 ||
          f->max_rate < paths * rate_min)
        return 1;
      f->config = value & 0x3FFF0017u;
      return 0;
    }
    case 0x4:
      value &= 0xFFFFFu;
      if (f->enabled || busy(index) || value < paths_of(f) * rate_min) return 1;
      f->max_rate = value;
      return 0;
    default:
      if (!(value & 1u)) {
        if (f->enabled) f->last_activity = now;
        f->enabled = 0;
        return 0;
      }
      if (f->enabled || busy(index) || f->max_rate < paths_of(f) * rate_min) return 1;
      enable(index);
      return 0;
  }
}

static void complete_write(void) {
  uint32_t addr = access.addr;
  uint32_t value = access.wdata;
  int refused = 0;
  if (!mapped(addr)) {
    refused = 1;
  } else if (addr == 0x08) {
    irq_status &= ~(value & 7u & ~visible_now);
  } else if (addr == 0x0C) {
    irq_enable = value & 7u;
  } else if (addr == 0x80) {
    state_select = value & 0x33Fu;
  } else if (addr < 0x400) {
    refused = write_parameter(addr, value);
  } else {
    refused = write_flow(addr, value);
  }
  frb_cc_model_apb((uint32_t)access.setup, (uint32_t)access.complete, 1, addr, value, 0xF, 0, refused);
}

static void complete_read(void) {
  uint32_t addr = access.addr;
  uint32_t value;
  if (!mapped(addr)) {
    frb_cc_model_apb((uint32_t)access.setup, (uint32_t)access.complete, 0, addr, 0, 0, 0, 1);
    return;
  }
  value = addr >= 0x400 || (addr >= 0x84 && addr <= 0xA0) ? access.value : global_value(addr);
  frb_cc_model_apb((uint32_t)access.setup, (uint32_t)access.complete, 0, addr, 0, 0, value, 0);
}

static uint32_t draw_write_value(uint32_t addr) {
  if (addr >= 0x400) {
    switch (addr & 0xCu) {
      case 0x0:
        return draw_range(0, 5) | (draw() % 2) << 4 | draw_range(60, 2000) << 16;
      case 0x4:
        return draw_range(100, 0xFFFFF);
      default:
        return draw() % 3 ? 1 : 0;
    }
  }
  switch (addr) {
    case 0x08:
    case 0x0C:
      return draw_range(0, 7);
    case 0x40:
      return draw_range(9, 18);
    case 0x44:
      return draw_range(0, 600);
    case 0x4C:
      return draw() % 2 ? draw_range(50, 70000) : draw_range(1000, 5000);
    case 0x5C:
      return draw_range(0, 12);
    case 0x60:
      return draw_range(0, 15);
    case 0x64:
      return draw_range(4, 26);
    case 0x68:
      return draw_range(0, 6);
    case 0x80:
      return draw_range(0, FLOWS - 1) | draw_range(0, 3) << 8;
    default:
      return draw_range(0, 0x3000);
  }
}

static void start_access(void) {
  static const uint32_t globals[] = {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C,
                                     0x30, 0x34, 0x38, 0x40, 0x44, 0x48, 0x4C, 0x50, 0x54, 0x58, 0x5C, 0x60,
                                     0x64, 0x68, 0x80, 0x84, 0x88, 0x8C, 0x90, 0x94, 0x98, 0x9C, 0xA0};
  uint32_t addr;
  int pipeline;
  memset(&access, 0, sizeof(access));
  access.active = 1;
  access.setup = now;

  /* Now and then disable every flow and change the time base */
  if (now % 50000 >= 40000 && now % 50000 < 42000) {
    for (int index = 0; index < FLOWS && !access.write; index++) {
      if (!flow[index].enabled) continue;
      access.addr = 0x400 + 16 * (uint32_t)index + 0x8;
      access.write = 1;
    }
    if (!access.write) {
      access.addr = draw() % 2 ? 0x40 : 0x4C;
      access.write = 1;
      access.wdata = draw_write_value(access.addr);
    }
    access.complete = now + 1;
    return;
  }

  if (draw() % 2)
    addr = 0x400 + 16 * draw_range(0, FLOWS - 1) + 4 * draw_range(0, 3);
  else
    addr = globals[draw() % (sizeof(globals) / sizeof(globals[0]))];
  access.addr = addr;
  access.write = draw() % 2 && !(addr >= 0x84 && addr <= 0xA0) && (addr & 0xCu) != 0xCu && addr > 0x04 &&
                 !(addr >= 0x10 && addr <= 0x34);
  if (access.write) access.wdata = draw_write_value(addr);
  pipeline = addr >= 0x400 || (addr >= 0x84 && addr <= 0xA0);
  if (pipeline && !(access.write && (addr & 0xCu) == 0x8u && !(access.wdata & 1u)))
    access.complete = now + 1 + draw_range(0, 30);
  else
    access.complete = now + 1;
  access.sample = draw_range((uint32_t)access.setup, (uint32_t)access.complete);
}

/* One cycle of the engine */
static void make_visible(void) {
  visible_now = 0;
  for (int i = 0; i < late_count; i++) {
    if (late[i].visible > now) continue;
    counter[late[i].counter] += late[i].amount;
    irq_status |= late[i].status;
    visible_now |= late[i].status;
    late[i--] = late[--late_count];
  }
}

static void apply_doorbells(void) {
  for (int index = 0; index < FLOWS; index++) {
    flow_t *f = &flow[index];
    while (f->queued > 0 && f->queue[0].applied <= now) {
      if (f->unsent + f->queue[0].bytes > UNSENT_MAX)
        count_late(1, 1, 1, now);
      else
        f->unsent += f->queue[0].bytes;
      f->last_activity = now;
      memmove(f->queue, f->queue + 1, sizeof(doorbell_t) * (size_t)--f->queued);
    }
  }
}

static void decide_grant(void) {
  int first = (int)(draw() % FLOWS);
  if (fifo_count >= FIFO_DEPTH || draw() % 3 == 0) return;
  for (int n = 0; n < FLOWS; n++) {
    int index = (first + n) % FLOWS;
    flow_t *f = &flow[index];
    int best = -1;
    uint32_t length;
    if (!f->enabled || f->unsent == 0 || tick_flow(now) == index) continue;
    for (uint32_t k = 0; k < paths_of(f); k++) {
      path_t *p = &f->path[k];
      refill(p, now);
      if (p->up && p->tokens >= 0 && (best < 0 || p->tokens > f->path[best].tokens)) best = (int)k;
    }
    if (best < 0) continue;
    length = (uint32_t)(f->unsent < mss_of(f) ? f->unsent : mss_of(f));
    fifo[fifo_count].time = now;
    fifo[fifo_count].shown = -1;
    fifo[fifo_count].flow = index;
    fifo[fifo_count].word0 = (uint32_t)index | (uint32_t)best << 8 | length << 16;
    fifo[fifo_count].sequence = f->sequence;
    fifo_count++;
    f->sequence += length;
    f->unsent -= length;
    f->path[best].tokens -= (int64_t)length << 12;
    f->path[best].bytes = min32(f->path[best].bytes + length, (1u << 26) - 1);
    f->in_fifo++;
    f->last_activity = now;
    return;
  }
}

static void send_grant(void) {
  grant_t *g = &fifo[0];
  if (fifo_count == 0 || g->time >= now) return;
  if (g->shown < 0) g->shown = now;

  /* Hold grants back in two thirds of every 15,000 cycles */
  if (draw() % 4 != 0 && (now / 5000) % 3 == 0) return;
  frb_cc_model_grant((uint32_t)g->shown, g->word0, g->sequence, (uint32_t)g->time, 0);
  counter[2]++;
  counter[3] += g->word0 >> 16;
  grants++;
  flow[g->flow].in_fifo--;
  flow[g->flow].last_activity = now;
  memmove(fifo, fifo + 1, sizeof(grant_t) * (size_t)--fifo_count);
}

static void take_doorbell(void) {
  int index = (int)draw_range(0, FLOWS - 1);
  flow_t *f = &flow[index];
  uint32_t bytes = draw_range(1, 6000);
  if (draw() % 50 == 0) bytes = 0;
  if (draw() % 200 == 0) bytes = 0xFFFFFF00u;
  count_late(0, 1, 0, now);
  if (bytes == 0 || !f->enabled) {
    count_late(1, 1, 1, now);
  } else if (f->queued < MAX_QUEUE) {
    int64_t applied = now + draw_range(1, 8);
    if (applied < f->last_applied) applied = f->last_applied;
    f->last_applied = applied;
    f->queue[f->queued].taken = now;
    f->queue[f->queued].applied = applied;
    f->queue[f->queued].bytes = bytes;
    f->queued++;
  }
  frb_cc_model_doorbell((uint32_t)now, (uint32_t)index, bytes);
}

static void take_feedback(void) {
  int index = (int)draw_range(0, FLOWS - 1);
  const flow_t *f = &flow[index];
  uint32_t path = draw_range(0, 3);
  uint32_t kind = draw() % 10 == 0 ? 3 : draw_range(1, 2);
  if (draw() % 20 == 0) kind = 0;
  if (!f->enabled || path >= paths_of(f) || kind == 0) {
    count_late(7, 1, 2, now);
  } else if (record_count < MAX_RECORDS) {
    count_late(3 + (int)kind, 1, 0, now);
    records[record_count].taken = now;
    records[record_count].flow = index;
    records[record_count].path = (int)path;
    records[record_count].kind = (int)kind;
    record_count++;
  }
  frb_cc_model_feedback((uint32_t)now, (uint32_t)index | path << 8 | kind << 12);
}

static void step_access(void) {
  if (!access.active && draw() % 8 == 0) start_access();
  if (access.active && !access.write && access.sample == now) access.value = sample(access.addr);
  if (!access.active || access.complete != now) return;
  access.active = 0;
  if (access.write)
    complete_write();
  else
    complete_read();
}

static void reset_engine(void) {
  memset(flow, 0, sizeof(flow));
  for (int i = 0; i < 64; i++) {
    flow[i].config = 1024u << 16 | 1u;
    flow[i].max_rate = 0xFFFFF;
    flow[i].last_activity = -1000;
  }
  memset(counter, 0, sizeof(counter));
  record_count = 0;
  fifo_count = 0;
  late_count = 0;
  irq_status = 0;
  irq_enable = 0;
  state_select = 0;
  memset(&access, 0, sizeof(access));
  period = 12;
  burst = 0x4000;
  rate_min = 0x100;
  line_rate = 0xFFFFF;
  rate_ai = 0x400;
  rate_hai = 0x2000;
  rate_init = 0xFFFFF;
  alpha_shift = 4;
  recovery = 5;
  byte_shift = 17;
  hold_ticks = 4;
}

int cc_model_emulation(uint32_t seed, uint32_t cycles) {
  int errors_before;
  uint32_t resets = 0;

  state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 17) ^ seed;
  if (state == 0) state = 1;
  grants = 0;
  reset_engine();
  frb_cc_model_reset();
  errors_before = frb_cc_model_errors();
  now = 0;

  for (uint32_t cycle = 0; cycle < cycles; cycle++, now++) {
    int flow_tick = tick_flow(now);
    uint32_t feedback_odds = (cycle / 100000) % 2 ? 40 : 400;

    /* Reset under traffic now and then, which restarts the time counter */
    if (cycle % 300000 == 299999) {
      frb_cc_model_reset();
      reset_engine();
      now = 0;
      resets++;
      continue;
    }

    /* Shorten the tick period and the burst while every flow is disabled */
    if (now == 2) {
      frb_cc_model_apb(0, 1, 1, 0x40, 10, 0xF, 0, 0);
      frb_cc_model_apb(2, 3, 1, 0x4C, 4000, 0xF, 0, 0);
      period = 10;
      burst = 4000;
    }

    make_visible();
    if (flow_tick >= 0 && flow_tick < FLOWS) tick(flow_tick);
    apply_doorbells();
    decide_grant();
    send_grant();
    if (now > 4 && draw() % 6 == 0) take_doorbell();
    if (now > 4 && draw() % feedback_odds == 0) take_feedback();
    if (now > 4) step_access();
    frb_cc_model_cycle((uint32_t)now);
    if (cycle % 100000 == 0)
      printf("emulation: cycle %u, %llu grants, %u resets, %d model checks\n", cycle, (unsigned long long)grants,
             resets, frb_cc_model_checks());
  }
  frb_cc_model_finish((uint32_t)now, 0);
  return frb_cc_model_errors() - errors_before;
}
