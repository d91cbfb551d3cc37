/* Register header checks */

#include <stdio.h>
#include <stdint.h>
#include "../../../sw/frb_regs.h"

struct addr_case {
  uint64_t base;
  unsigned k;
  unsigned lane_bytes;
  unsigned row;
  uint32_t counter;
  uint64_t expect;
};

/* Worked by hand from the formula of section Banks and rows */
static const struct addr_case cases[] = {
  {0x0000000000ull, 6, 4, 0, 0, 0x0000000000ull},
  {0x0000000000ull, 6, 4, 1, 0, 0x0000000040ull},
  {0x0000000000ull, 6, 4, 3, 17, 0x0000000184ull},
  {0x0000001000ull, 8, 2, 2, 100, 0x0000001308ull},
  {0xFFFFFFFF00ull, 6, 1, 0, 63, 0xFFFFFFFF3Full},
  {0xFFFFFFFF00ull, 6, 1, 2, 63, 0xFFFFFFFFBFull},
  {0x0000000000ull, 6, 4, 3, 17 + 64, 0x0000000184ull},
};

static unsigned errors;

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" int frb_regs_h_check(void);
#endif

static void expect(int cond, const char *what)
{
  if (!cond) {
    errors++;
    printf("ERROR: %s\n", what);
  }
}

int frb_regs_h_check(void)
{
  uint64_t seed = 1;

  printf("frb_regs.h: register offsets and fields\n");
  expect(FRB_REG_STASH_CONS == 0x0D4u, "STASH_CONS offset");
  expect(FRB_REG_PART_MODE(7) == 0x05Cu, "PART_MODE7 offset");
  expect(FRB_REG_CNT_UPDATE_DROP == 0x198u, "CNT_UPDATE_DROP offset");
  expect(FRB_SLOT_WORD_H3(3, 11) == 0x3Fu, "last H3 word");
  expect(FRB_IRQ_UPDATE_DROP == 0x100u, "UPDATE_DROP bit");
  expect(FRB_PART_MODE(FRB_LANE_32, FRB_ADD_WRAP) == FRB_PART_MODE_RESET, "PART_MODE reset");
  expect(FRB_MAINT_CMD(FRB_MAINT_ZERO, FRB_MAINT_SCOPE_RANGE, 5) == 0x80000513u, "MAINT_CMD");

  printf("frb_regs.h: maintenance range words up to an end of 2^40\n");
  expect(FRB_MAINT_START_HI_MASK == 0xFFu, "MAINT_START_HI holds address bits 39:32");
  expect(FRB_MAINT_END_HI_MASK == 0x1FFu, "MAINT_END_HI holds address bits 40:32");
  expect(FRB_MAINT_END_HI_TOP == 0x100u, "MAINT_END_HI bit 8 is address bit 40");
  expect(frb_maint_hi(1ull << 40) == FRB_MAINT_END_HI_TOP, "end of 2^40");
  expect(frb_maint_hi(0xFFFFFFFFC0ull) == 0xFFu, "last line below 2^40");
  expect(frb_maint_hi(0x12345678C0ull) == 0x12u, "address bits 39:32");
  expect(((uint32_t)(1ull << 40) & FRB_MAINT_ADDR_LO_MASK) == 0u, "end of 2^40 has a zero low word");

  printf("frb_regs.h: %u hand-worked counter addresses\n",
         (unsigned)(sizeof cases / sizeof cases[0]));
  for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    const struct addr_case *c = &cases[i];
    uint64_t got = frb_sketch_counter_addr(c->base, c->k, c->lane_bytes, c->row, c->counter);
    if (got != c->expect) {
      errors++;
      printf("ERROR: case %u gives 0x%010llx, expected 0x%010llx\n", i,
             (unsigned long long)got, (unsigned long long)c->expect);
    }
  }

  /* Every counter lands in the slice of its row, inside the bank */
  printf("frb_regs.h: 4000 drawn counters against slice and bank bounds\n");
  for (unsigned i = 0; i < 4000; i++) {
    unsigned k;
    unsigned lane_bytes;
    unsigned row;
    uint32_t counter;
    uint64_t base;
    uint64_t addr;
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    k = 6u + (unsigned)((seed >> 33) % 7u);
    lane_bytes = 1u << ((seed >> 40) % 3u);
    row = (unsigned)(seed >> 44) & 3u;
    counter = (uint32_t)(seed >> 20) & ((1u << k) - 1u);
    base = ((seed >> 8) & 0xFFFFFFFFFFull) & ~(uint64_t)0xFF;
    base &= ~(((uint64_t)1 << 39));
    addr = frb_sketch_counter_addr(base, k, lane_bytes, row, counter);
    if (frb_slice_of(addr >> 6) != row ||
        addr < base || addr >= base + (uint64_t)FRB_SKETCH_ROWS * lane_bytes * (1u << k) ||
        addr % lane_bytes != 0) {
      errors++;
      printf("ERROR: base 0x%010llx k %u lane %u row %u counter %u gives 0x%010llx\n",
             (unsigned long long)base, k, lane_bytes, row, counter, (unsigned long long)addr);
      if (errors > 10) break;
    }
  }
  return (int)errors;
}
