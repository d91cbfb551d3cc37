/* Congestion-control model cases */

#include <stdint.h>
#include <stdio.h>

#include "../../model/frb_cc_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int cc_model_cases(void);
#ifdef __cplusplus
}
#endif

#define REG_ID 0x000u
#define REG_TIME 0x004u
#define REG_IRQ_STATUS 0x008u
#define REG_CNT_DOORBELLS 0x010u
#define REG_CNT_DOORBELL_DROPS 0x014u
#define REG_CNT_GRANTS 0x018u
#define REG_CNT_GRANTED_BYTES 0x01Cu
#define REG_CNT_CNPS 0x020u
#define REG_CNT_LOSSES 0x024u
#define REG_CNT_TIMEOUTS 0x028u
#define REG_CNT_FEEDBACK_DROPS 0x02Cu
#define REG_CNT_CUTS 0x030u
#define REG_CNT_PATHS_DOWN 0x034u
#define REG_PERIOD 0x040u
#define REG_RATE_MIN 0x044u
#define REG_BURST 0x04Cu
#define REG_RATE_AI 0x050u
#define REG_RATE_INIT 0x058u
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

#define FLOW_CONFIG(f) (0x400u + 16u * (f))
#define FLOW_MAX_RATE(f) (0x404u + 16u * (f))
#define FLOW_CONTROL(f) (0x408u + 16u * (f))
#define FLOW_STATUS(f) (0x40Cu + 16u * (f))

#define CNP 1u
#define LOSS 2u
#define TIMEOUT 3u

/* Pipeline accesses are reported with two wait states */
#define WAITS 2u

static uint32_t cycle;
static int case_errors;
static int planted;
static int failures;
static int cases;

static uint32_t config(uint32_t paths, uint32_t fixed, uint32_t mss) { return paths | fixed << 4 | mss << 16; }

static uint32_t select_path(uint32_t flow, uint32_t path) { return flow | path << 8; }

static void at(uint32_t next) {
  if (next < cycle) printf("ERROR: case timeline goes back from cycle %u to %u\n", cycle, next);
  cycle = next;
  frb_cc_model_cycle(cycle);
}

static void write_reg(uint32_t addr, uint32_t data, int refused) {
  frb_cc_model_apb(cycle, cycle + 1, 1, addr, data, 0xF, 0, refused);
  cycle += 2;
}

static void write_flow(uint32_t addr, uint32_t data, int refused) {
  frb_cc_model_apb(cycle, cycle + 1 + WAITS, 1, addr, data, 0xF, 0, refused);
  cycle += 2 + WAITS;
}

static void read_reg(uint32_t addr, uint32_t value) {
  frb_cc_model_apb(cycle, cycle + 1, 0, addr, 0, 0, value, 0);
  cycle += 2;
}

static void read_flow(uint32_t addr, uint32_t value) {
  frb_cc_model_apb(cycle, cycle + 1 + WAITS, 0, addr, 0, 0, value, 0);
  cycle += 2 + WAITS;
}

static void doorbell(uint32_t when, uint32_t flow, uint32_t bytes) {
  at(when);
  frb_cc_model_doorbell(when, flow, bytes);
}

static void feedback(uint32_t when, uint32_t flow, uint32_t path, uint32_t kind) {
  at(when);
  frb_cc_model_feedback(when, flow | path << 8 | kind << 12);
}

static void grant(uint32_t time, uint32_t flow, uint32_t path, uint32_t length, uint32_t sequence) {
  at(time + 2);
  frb_cc_model_grant(time + 2, flow | path << 8 | length << 16, sequence, time, 0);
}

static void grant_shown(uint32_t time, uint32_t shown, uint32_t flow, uint32_t path, uint32_t length,
                        uint32_t sequence) {
  at(shown);
  frb_cc_model_grant(shown, flow | path << 8 | length << 16, sequence, time, 0);
}

static void enable(uint32_t flow) { write_flow(FLOW_CONTROL(flow), 1, 0); }

/* Report a wrong value on purpose: the model must count exactly one more
   mismatch. It checks some time later, so its lines are notes until the case ends. */
static void plant(void) {
  planted++;
  frb_cc_model_print_errors(0);
}

static void begin_case(const char *name) {
  printf("case %s\n", name);
  frb_cc_model_reset();
  case_errors = frb_cc_model_errors();
  planted = 0;
  cycle = 100;
  cases++;
}

static void end_case(const char *name, uint32_t last, int drained) {
  int caught;
  at(last);
  frb_cc_model_finish(last, drained);
  frb_cc_model_print_errors(1);
  caught = frb_cc_model_errors() - case_errors;
  if (caught != planted) {
    failures++;
    printf("ERROR: case %s: the model counted %d mismatches, %d planted\n", name, caught, planted);
  } else {
    printf("case %s passed with %d planted mismatches caught\n", name, planted);
  }
}

static void expect_rate(uint32_t flow, uint32_t path, int target, uint32_t value) {
  uint32_t got = frb_cc_model_expected_rate(flow, path, target);
  if (got != value) {
    failures++;
    printf("ERROR: expected_rate(%u, %u, %d) is %u, worked by hand as %u\n", flow, path, target, got, value);
  }
}

/* CNP cut after one quiet step, then fast recovery */
static void case_cnp_cut(void) {
  begin_case("cnp_cut");

  /* Flow 0 ticks at 4096 n. K = 1, M = 400000, so Rc = Rt = min(0xFFFFF, 400000) = 400000 */
  write_flow(FLOW_MAX_RATE(0), 400000, 0);
  enable(0);

  /* Tick 4096 is a quiet step: alpha = 65536 - 4096 = 61440, i = 1, fast
     recovery, A = 400000, headroom 0, so Rc stays 400000 */
  at(4500);
  write_reg(REG_STATE_SELECT, select_path(0, 0), 0);
  read_flow(REG_STATE_ALPHA, 61440);
  read_flow(REG_STATE_PATH, 1u | 1u << 16);

  /* Tick 8192 cuts with alpha 61440: (400000 x 61440) >> 17 = 187500, so
     Rc = 212500, Rt = 400000, alpha = 61440 - 3840 + 4096 = 61696 */
  feedback(5000, 0, 0, CNP);
  at(9000);
  read_flow(REG_STATE_RATE_CURRENT, 212500);
  read_flow(REG_STATE_RATE_TARGET, 400000);
  read_flow(REG_STATE_ALPHA, 61696);
  read_flow(REG_STATE_PATH, 1u);
  read_reg(REG_CNT_CNPS, 1);
  read_reg(REG_CNT_CUTS, 1);
  expect_rate(0, 0, 0, 212500);
  plant();
  read_flow(REG_STATE_ALPHA, 61440);

  /* Tick 12288 recovers fast: alpha = 61696 - 3856 = 57840, i = 1,
     A = (212500 + 400000) >> 1 = 306250, headroom 400000 - 212500 = 187500 */
  at(13000);
  read_flow(REG_STATE_RATE_CURRENT, 306250);
  read_flow(REG_STATE_ALPHA, 57840);
  expect_rate(0, 0, 1, 400000);
  end_case("cnp_cut", 14000, 1);
}

/* LOSS sets alpha to one, so Rc halves rounding up */
static void case_loss(void) {
  begin_case("loss");

  /* Flow 1 ticks at 64 + 4096 n, first after its enable at 4160 */
  write_flow(FLOW_MAX_RATE(1), 300001, 0);
  enable(1);
  feedback(3000, 1, 0, LOSS);

  /* Rc = 300001 - (300001 >> 1) = 150001, Rt = 300001, alpha = 65536 */
  at(5000);
  write_reg(REG_STATE_SELECT, select_path(1, 0), 0);
  read_flow(REG_STATE_RATE_CURRENT, 150001);
  read_flow(REG_STATE_RATE_TARGET, 300001);
  read_flow(REG_STATE_ALPHA, 65536);
  read_reg(REG_CNT_LOSSES, 1);
  read_reg(REG_CNT_CUTS, 1);
  plant();
  read_flow(REG_STATE_RATE_CURRENT, 150000);
  end_case("loss", 6000, 1);
}

/* Additive then hyper increase with F = 1 and a 64-byte byte counter step */
static void case_increase(void) {
  begin_case("increase");
  write_reg(REG_RECOVERY_STEPS, 1, 0);
  write_reg(REG_BYTE_SHIFT, 6, 0);
  write_reg(REG_RATE_INIT, 100000, 0);

  /* Flow 8 ticks at 512 + 4096 n. Rc = Rt = 100000 */
  enable(8);
  doorbell(200, 8, 200);
  grant(300, 8, 0, 200, 0);

  /* Tick 512: i = 1, byte counter 200 - 64 = 136 with j = 1, additive:
     Rt = 101024, Rc = (100000 + 101024) >> 1 = 100512 */
  at(1000);
  write_reg(REG_STATE_SELECT, select_path(8, 0), 0);
  read_flow(REG_STATE_RATE_TARGET, 101024);
  read_flow(REG_STATE_RATE_CURRENT, 100512);
  read_flow(REG_STATE_BYTES, 136);

  /* Tick 4608: i = 2, j = 2 with 72 bytes left, hyper: Rt = 101024 + 8192
     = 109216, Rc = (100512 + 109216) >> 1 = 104864, alpha 57600 */
  at(5000);
  read_flow(REG_STATE_RATE_TARGET, 109216);
  read_flow(REG_STATE_RATE_CURRENT, 104864);
  read_flow(REG_STATE_PATH, 1u | 2u << 16 | 2u << 20);
  read_flow(REG_STATE_BYTES, 72);
  read_flow(REG_STATE_ALPHA, 57600);
  read_flow(REG_STATE_SEQUENCE, 200);
  read_flow(REG_STATE_UNSENT, 0);
  read_reg(REG_CNT_GRANTS, 1);
  read_reg(REG_CNT_GRANTED_BYTES, 200);
  plant();
  read_flow(REG_STATE_RATE_TARGET, 109215);
  end_case("increase", 6000, 1);
}

/* Coupled limit, K = 2, M = 1000, RATE_MIN 10, with a path held down */
static void case_coupled(void) {
  begin_case("coupled");
  write_reg(REG_RATE_MIN, 10, 0);
  write_reg(REG_RATE_AI, 1000, 0);
  write_reg(REG_RECOVERY_STEPS, 1, 0);
  write_reg(REG_HOLD_TICKS, 3, 0);

  /* Flow 16 ticks at 1024 + 4096 n. Both paths start at share(1000, 2) = 500 */
  write_flow(FLOW_CONFIG(16), config(2, 0, 1024), 0);
  write_flow(FLOW_MAX_RATE(16), 1000, 0);
  enable(16);
  feedback(900, 16, 0, TIMEOUT);

  /* Tick 1024 takes path 0 then 1. Path 0 goes down: Rt = 500, Rc = 10,
     hold 3. Path 1: Rt = 1500, A = 1000, S = 500, so Rc = 1000 */
  at(2000);
  write_reg(REG_STATE_SELECT, select_path(16, 0), 0);
  read_flow(REG_STATE_PATH, 3u << 8);
  read_flow(REG_STATE_RATE_CURRENT, 10);
  read_flow(REG_STATE_RATE_TARGET, 500);
  write_reg(REG_STATE_SELECT, select_path(16, 1), 0);
  read_flow(REG_STATE_RATE_CURRENT, 1000);
  read_flow(REG_STATE_RATE_TARGET, 1500);
  read_flow(FLOW_STATUS(16), 1u | 2u << 8);
  read_reg(REG_CNT_TIMEOUTS, 1);
  read_reg(REG_CNT_PATHS_DOWN, 1);
  read_reg(REG_IRQ_STATUS, 4);

  /* Ticks 5120, 9216 and 13312 count the hold down, and path 0 comes back at Rc 10 */
  at(14000);
  write_reg(REG_STATE_SELECT, select_path(16, 0), 0);
  read_flow(REG_STATE_PATH, 1);
  read_flow(REG_STATE_RATE_CURRENT, 10);

  /* Tick 17408 takes path 0 first: Rt = 1500, A = 755, S = 10 + 1000, so
     the headroom is negative, taken as 0, and Rc stays 10. Path 1 keeps
     1000 with Rt = 5500 after five additive steps */
  at(18000);
  read_flow(REG_STATE_RATE_CURRENT, 10);
  read_flow(REG_STATE_RATE_TARGET, 1500);
  write_reg(REG_STATE_SELECT, select_path(16, 1), 0);
  read_flow(REG_STATE_RATE_CURRENT, 1000);
  read_flow(REG_STATE_RATE_TARGET, 5500);
  read_flow(FLOW_STATUS(16), 1u | 3u << 8);
  plant();
  read_flow(REG_STATE_RATE_CURRENT, 990);

  /* Tick 21504 takes path 1 first. Its alpha after five quiet steps is
     47461, so Rc = 1000 - (1000 x 47461 >> 17) = 1000 - 362 = 638 and
     alpha = 47461 - 2966 + 4096 = 48591. Path 0 then has A = 1255 and
     headroom 1000 - 648 = 352, so Rc = 362 with Rt = 2500 */
  feedback(20000, 16, 1, CNP);
  at(22000);
  read_flow(REG_STATE_RATE_CURRENT, 638);
  read_flow(REG_STATE_RATE_TARGET, 1000);
  read_flow(REG_STATE_ALPHA, 48591);
  write_reg(REG_STATE_SELECT, select_path(16, 0), 0);
  read_flow(REG_STATE_RATE_CURRENT, 362);
  read_flow(REG_STATE_RATE_TARGET, 2500);
  read_reg(REG_CNT_CUTS, 1);
  expect_rate(16, 0, 0, 362);
  expect_rate(16, 1, 0, 638);
  end_case("coupled", 23000, 1);
}

/* Fixed rate with K = 3, a time-out, its hold down and come-back */
static void case_fixed_three(void) {
  begin_case("fixed_three");

  /* Flow 32 ticks at 2048 + 4096 n. share(1000000, 3) = floor(1000000 / 3) = 333333 */
  write_flow(FLOW_CONFIG(32), config(3, 1, 1024), 0);
  write_flow(FLOW_MAX_RATE(32), 1000000, 0);
  enable(32);
  at(1000);
  write_reg(REG_STATE_SELECT, select_path(32, 2), 0);
  read_flow(REG_STATE_RATE_CURRENT, 333333);
  read_flow(REG_STATE_RATE_TARGET, 333333);
  write_reg(REG_STATE_SELECT, select_path(32, 3), 0);
  read_flow(REG_STATE_RATE_CURRENT, 0);
  read_flow(REG_STATE_PATH, 0);
  read_flow(FLOW_STATUS(32), 1u | 7u << 8);

  /* Tick 2048 takes path 1 down with hold 4 and leaves the CNP without effect */
  feedback(1500, 32, 1, TIMEOUT);
  feedback(1600, 32, 0, CNP);
  at(3000);
  write_reg(REG_STATE_SELECT, select_path(32, 1), 0);
  read_flow(REG_STATE_PATH, 4u << 8);
  read_flow(REG_STATE_RATE_CURRENT, 333333);
  read_flow(REG_STATE_TOKENS, 0);
  read_flow(FLOW_STATUS(32), 1u | 5u << 8);
  read_reg(REG_CNT_CNPS, 1);
  read_reg(REG_CNT_CUTS, 0);
  read_reg(REG_CNT_PATHS_DOWN, 1);

  /* Ticks 6144, 10240 and 14336 leave hold 1; tick 18432 brings it back at
     its share, and 568 cycles later the tokens are capped at BURST:
     16384 x 2^12 = 0x4000000 */
  at(15000);
  read_flow(REG_STATE_PATH, 1u << 8);
  at(19000);
  read_flow(REG_STATE_PATH, 1);
  read_flow(REG_STATE_RATE_CURRENT, 333333);
  read_flow(REG_STATE_TOKENS, 0x4000000);
  read_flow(FLOW_STATUS(32), 1u | 7u << 8);
  plant();
  read_flow(REG_STATE_PATH, 0);
  end_case("fixed_three", 20000, 1);
}

/* Tied tokens go to the lowest path */
static void grant_pair(int wrong) {
  /* Flow 5 ticks at 320 + 4096 n. Fixed, K = 2, M = 8192, MSS 64, so each
     path runs at 4096, one byte a cycle */
  write_flow(FLOW_CONFIG(5), config(2, 1, 64), 0);
  write_flow(FLOW_MAX_RATE(5), 8192, 0);
  enable(5);
  doorbell(120, 5, 128);

  /* Both paths hold 29 x 4096 tokens at TIME 140 */
  if (wrong) plant();
  grant(140, 5, wrong ? 1 : 0, 64, 0);

  /* The granted path has 29 - 64 + 1 = -34 bytes at TIME 141, the other 30 */
  grant(141, 5, wrong ? 0 : 1, 64, 64);
  at(300);
  read_reg(REG_CNT_GRANTS, 2);
  read_reg(REG_CNT_GRANTED_BYTES, 128);
}

static void case_tied_tokens(void) {
  begin_case("tied_tokens");
  grant_pair(0);
  end_case("tied_tokens", 500, 1);

  begin_case("tied_tokens_wrong_path");
  grant_pair(1);
  end_case("tied_tokens_wrong_path", 500, 1);
}

/* Doorbells of flow 3 at 300 (first bytes) and 310 (second bytes), a grant in the window at TIME 313 */
static void expect_unsent(uint32_t flow, uint32_t when, uint32_t least, uint32_t most) {
  uint32_t low = frb_cc_model_unsent(flow, when, 0);
  uint32_t high = frb_cc_model_unsent(flow, when, 1);
  if (low != least || high != most) {
    failures++;
    printf("ERROR: unsent(%u, %u) is %u to %u, worked by hand as %u to %u\n", flow, when, low, high, least,
           most);
  }
}

static void window_start(uint32_t first, uint32_t second) {
  write_flow(FLOW_CONFIG(3), config(1, 1, 1000), 0);
  enable(3);
  doorbell(300, 3, first);
  doorbell(310, 3, second);
}

static void case_doorbell_window(void) {
  /* The grant did not see the second doorbell: 300 bytes, then the 500 */
  begin_case("window_unseen");
  window_start(300, 500);
  grant(313, 3, 0, 300, 0);
  grant(330, 3, 0, 500, 300);
  expect_unsent(3, 320, 500, 500);
  expect_unsent(3, 340, 0, 0);
  end_case("window_unseen", 600, 1);

  /* The grant saw it: 800 bytes at once */
  begin_case("window_seen");
  window_start(300, 500);
  expect_unsent(3, 312, 300, 800);
  grant(313, 3, 0, 800, 0);
  expect_unsent(3, 340, 0, 0);
  end_case("window_seen", 600, 1);

  /* 500 bytes match neither */
  begin_case("window_neither");
  window_start(300, 500);
  plant();
  grant(313, 3, 0, 500, 0);
  end_case("window_neither", 600, 0);

  /* A full MSS leaves both open: 2000 + 500 bytes in grants of 1000, 1000, 500 */
  begin_case("window_full_mss");
  window_start(2000, 500);
  grant(313, 3, 0, 1000, 0);
  grant(314, 3, 0, 1000, 1000);
  grant(330, 3, 0, 500, 2000);
  end_case("window_full_mss", 600, 1);

  /* A grant before the second doorbell is taken cannot see it */
  begin_case("window_too_early");
  write_flow(FLOW_CONFIG(3), config(1, 1, 1000), 0);
  enable(3);
  doorbell(300, 3, 300);
  plant();
  grant(305, 3, 0, 800, 0);
  doorbell(310, 3, 500);
  end_case("window_too_early", 600, 0);

  /* With the second doorbell applied at the end, 500 bytes were never granted */
  begin_case("window_undrained");
  window_start(300, 500);
  grant(313, 3, 0, 300, 0);
  expect_unsent(3, 340, 500, 500);
  plant();
  end_case("window_undrained", 600, 1);
}

/* An overflow drop inside the window goes either way. The first doorbell
   leaves 500 bytes of room; the second, of 1000 bytes, is dropped when it is
   applied before the grant of 1000 bytes and taken after it */
static void overflow_case(const char *name, uint32_t drops, uint32_t unsent, int wrong) {
  begin_case(name);
  window_start(0xFFFFFFFFu - 500u, 1000);
  grant(313, 3, 0, 1000, 0);
  at(500);
  write_reg(REG_STATE_SELECT, select_path(3, 0), 0);
  read_flow(REG_STATE_UNSENT, unsent);
  read_reg(REG_IRQ_STATUS, drops ? 1 : 0);
  if (wrong) plant();
  read_reg(REG_CNT_DOORBELL_DROPS, drops);
  end_case(name, 600, 0);
}

static void case_overflow(void) {
  overflow_case("overflow_dropped", 1, 0xFFFFFFFFu - 1500u, 0);
  overflow_case("overflow_applied", 0, 0xFFFFFFFFu - 500u, 0);
  overflow_case("overflow_twice", 2, 0xFFFFFFFFu - 500u, 1);
}

/* A grant held in the FIFO keeps a disabled flow BUSY */
static void case_busy(void) {
  begin_case("busy");

  /* Flow 6 ticks at 384 + 4096 n */
  write_flow(FLOW_CONFIG(6), config(1, 1, 64), 0);
  enable(6);
  doorbell(200, 6, 64);

  /* The grant decided at 250 waits until 400, so the write from 310 to 313 must be refused */
  at(300);
  write_reg(FLOW_CONTROL(6), 0, 0);
  at(310);
  plant();
  write_flow(FLOW_CONFIG(6), config(2, 1, 64), 0);
  grant_shown(250, 400, 6, 0, 64, 0);
  at(402);

  /* More than 32 cycles after the grant and the disable, the flow is idle */
  at(500);
  read_flow(FLOW_STATUS(6), 1u << 8);
  plant();
  write_flow(FLOW_CONFIG(6), config(2, 1, 64), 1);
  write_flow(FLOW_CONFIG(6), config(2, 1, 64), 0);
  read_flow(FLOW_CONFIG(6), config(2, 1, 64));
  end_case("busy", 700, 1);
}

/* Grant order, TIME and SEQUENCE rules */
static void case_grant_rules(void) {
  begin_case("grant_rules");

  /* Flow 2 ticks at 128 + 4096 n. 256 bytes make four grants of 64 */
  write_flow(FLOW_CONFIG(2), config(1, 1, 64), 0);
  enable(2);
  doorbell(110, 2, 256);
  plant();
  grant(128, 2, 0, 64, 0);
  grant(150, 2, 0, 64, 64);
  plant();
  frb_cc_model_grant(cycle, 2u | 64u << 16, 128, 150, 0);
  plant();
  grant(160, 2, 0, 64, 100);
  plant();
  grant_shown(170, 170, 2, 0, 64, 192);
  end_case("grant_rules", 300, 1);
}

/* A tick refills at the old rate before a LOSS halves path 1 */
static void rate_change(int wrong) {
  /* Flow 4 ticks at 256 + 4096 n. DCQCN, K = 2, M = 8192, so both paths
     start at 4096, one byte a cycle, with tokens 0 at the enable in 111 */
  write_flow(FLOW_CONFIG(4), config(2, 0, 64), 0);
  write_flow(FLOW_MAX_RATE(4), 8192, 0);
  enable(4);
  feedback(200, 4, 1, LOSS);
  doorbell(300, 4, 192);

  /* Tick 256 leaves both at 145 bytes and path 1 at 2048. At 320 path 0
     holds 209 bytes and path 1 145 + 64 / 2 = 177 */
  grant(320, 4, 0, 64, 0);

  /* Path 0 now holds 146 bytes at 321 and path 1 177.5 */
  if (wrong) plant();
  grant(321, 4, wrong ? 0 : 1, 64, 64);

  /* Path 0 holds 147 at 322, path 1 114; after a grant on path 0 at 321 it would be 83 against 178 */
  grant(322, 4, wrong ? 1 : 0, 64, 128);
}

static void case_rate_change(void) {
  begin_case("rate_change");
  rate_change(0);
  end_case("rate_change", 500, 1);
  begin_case("rate_change_wrong_path");
  rate_change(1);
  end_case("rate_change_wrong_path", 500, 1);
}

/* Eligibility wait by the reciprocal table */
static void expect_wait(uint32_t deficit, uint32_t rate, uint32_t cycles) {
  uint32_t got = frb_cc_model_wait(deficit, rate);
  if (got != cycles) {
    failures++;
    printf("ERROR: wait for %u at rate %u is %u, worked by hand as %u\n", deficit, rate, got, cycles);
  }
}

static void case_wait(void) {
  printf("case wait\n");
  cases++;

  /* R = 4096: n = 12, k = 0, Q = floor(2^24 / 257) = 65280, and
     (40960 x 65280 + 2^28 - 1) >> 28 = 10 */
  expect_wait(40960, 4096, 10);

  /* R = 3: n = 1, k = 128, Q = floor(2^24 / 385) = 43577, and
     (10 x 43577 + 2^17 - 1) >> 17 = 4 */
  expect_wait(10, 3, 4);

  /* R = 0xFFFFF: n = 19, k = 255, Q = 2^15. D = 9 x 2^22 gives exactly 36
     against a true 37 */
  expect_wait(9u << 22, 0xFFFFF, 36);
}

/* Register responses, drops and the interrupt status */
static void case_registers(void) {
  uint32_t time_setup;
  begin_case("registers");
  read_reg(REG_ID, 0x46524301u);
  time_setup = cycle;
  read_reg(REG_TIME, time_setup);
  frb_cc_model_apb(cycle, cycle + 1, 0, 0x038, 0, 0, 0, 1);
  cycle += 2;
  frb_cc_model_apb(cycle, cycle + 1, 1, 0x900, 5, 0xF, 0, 1);
  cycle += 2;
  write_reg(REG_ID, 1, 1);
  write_reg(REG_PERIOD, 9, 1);
  write_reg(REG_PERIOD, 18, 1);

  /* Bit 5 is reserved, so 0x2C writes P = 12 */
  write_reg(REG_PERIOD, 0x2C, 0);
  read_reg(REG_PERIOD, 12);
  write_reg(REG_RATE_MIN, 0, 1);

  /* MSS 63, K = 5 and M below K x RATE_MIN = 256 are refused */
  write_flow(FLOW_CONFIG(0), config(1, 0, 63), 1);
  write_flow(FLOW_CONFIG(0), config(5, 0, 1024), 1);
  write_flow(FLOW_MAX_RATE(0), 255, 1);
  read_flow(FLOW_CONFIG(0), config(1, 0, 1024));
  read_flow(FLOW_MAX_RATE(0), 0xFFFFF);

  /* Only the byte with its strobe set changes: 0x04000001 becomes 0x04000003 */
  frb_cc_model_apb(cycle, cycle + 1 + WAITS, 1, FLOW_CONFIG(0), 0xFFFFFF03u, 0x1, 0, 0);
  cycle += 2 + WAITS;
  read_flow(FLOW_CONFIG(0), config(3, 0, 1024));
  plant();
  write_reg(REG_PERIOD, 9, 0);

  /* An enabled flow locks the time base and its own configuration */
  enable(0);
  read_flow(FLOW_CONTROL(0), 1);
  write_reg(REG_RATE_MIN, 300, 1);
  write_reg(REG_BURST, 1000, 1);
  write_reg(REG_RATE_AI, 7, 0);
  write_flow(FLOW_CONFIG(0), config(1, 0, 1024), 1);
  write_flow(FLOW_CONTROL(0), 1, 1);

  /* Disable completes without wait states */
  write_reg(FLOW_CONTROL(0), 0, 0);
  read_flow(FLOW_CONTROL(0), 0);

  /* A doorbell for the disabled flow 7 and a feedback of kind 0 are dropped */
  doorbell(400, 7, 100);
  feedback(410, 7, 0, 0);
  at(500);
  read_reg(REG_CNT_DOORBELLS, 1);
  read_reg(REG_CNT_DOORBELL_DROPS, 1);
  read_reg(REG_CNT_FEEDBACK_DROPS, 1);
  read_reg(REG_IRQ_STATUS, 3);
  write_reg(REG_IRQ_STATUS, 1, 0);
  read_reg(REG_IRQ_STATUS, 2);
  plant();
  read_reg(REG_CNT_DOORBELLS, 2);
  end_case("registers", 600, 1);
}

int cc_model_cases(void) {
  failures = 0;
  cases = 0;
  case_cnp_cut();
  case_loss();
  case_increase();
  case_coupled();
  case_fixed_three();
  case_tied_tokens();
  case_doorbell_window();
  case_registers();
  case_overflow();
  case_busy();
  case_grant_rules();
  case_rate_change();
  case_wait();
  printf("%d cases, %d failed\n", cases, failures);
  return failures;
}
