/* ============================================================================
 * refmodel_tier_test.c : unit test of tiered layouts, scoreboard and walk
 * ============================================================================
 */

#include <stdio.h>
#include <string.h>

#include "svr_sb_int.h"

static int tier_failures;
static int tier_checks;

static void expect(const char *what, int seen, int expected) {
  tier_checks++;
  if (seen != expected) {
    tier_failures++;
    fprintf(stderr, "  mismatch: %s: %d new reports, expected %d\n", what, seen, expected);
  }
  for (const char *msg = svr_sb_next_message(); msg[0]; msg = svr_sb_next_message()) {
    if (seen != expected) fprintf(stderr, "    %s\n", msg);
  }
}

static uint64_t rng_state = 0x2545f4914f6cdd1dull;

static uint64_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

/* Lines of the four kinds of the traffic generators */
static void make_line(int kind, uint8_t line[64]) {
  memset(line, 0, 64);
  uint64_t base = rng() & 0xffff;
  for (int w = 0; w < 8; w++) {
    uint64_t value = 0;
    switch (kind) {
      case 0: value = 0; break;
      case 1: value = 0x1122334455667788ull; break;
      case 2: value = base + rng() % 100; break;
      case 3: value = 0x00007f0000000000ull + ((rng() % 30000) & ~7ull); break;
      default: value = rng(); break;
    }
    for (int b = 0; b < 8; b++) line[8 * w + b] = (uint8_t)(value >> (8 * b));
  }
}

/* ============================================================================
 * Address map: region 2 tiered, host pages 0x400.., descriptors at frame
 * 0x900, frame pool 0x4000..0x40ff, chunk pool 0x80000..0x803ff (bank bit 13
 * is bit 4 of a chunk pointer), stacks at frame 0x8000 with 2^10 entries
 * ============================================================================
 */

#define T_PAGE(p)        ((uint64_t)0x400 + (p))
#define T_ADDR(p, l)     ((T_PAGE(p) << 12) | ((uint64_t)(l) << 6))
#define T_DESC(p)        ((uint64_t)0x900 * 4096 + 64 * (uint64_t)(p))
#define T_PAGES          8
#define ALL              UINT64_MAX

typedef struct {
  uint64_t addr;
  uint8_t  data[64];
} tline_t;

static tline_t dram[4096];
static int dram_count;

static uint8_t *dram_at(uint64_t addr) {
  for (int i = 0; i < dram_count; i++) {
    if (dram[i].addr == addr) return dram[i].data;
  }
  dram[dram_count].addr = addr;
  memset(dram[dram_count].data, 0, 64);
  return dram[dram_count++].data;
}

static void setup(void) {
  svr_sb_init();
  svr_sb_set_region(2, 1, SVR_MODE_TIERED, T_PAGE(0), T_PAGE(T_PAGES - 1), 0, 0x900);
  svr_sb_tier_pool(0x4000, 0x40ff, 0x80000, 0x803ff, 0x8000, 10, 13);
  svr_sb_tier_ring(1, 0x7000, 64);
  svr_sb_tier_ring(2, 0x7001, 64);
  svr_sb_tier_quota(1, 16, 0, 64, 0);
  svr_sb_tier_quota(2, 16, 0, 64, 0);
  dram_count = 0;
  for (int p = 0; p < T_PAGES; p++) dram_at(T_DESC(p));
}

static void put_stack(int stack, uint32_t entry, uint32_t ptr) {
  uint64_t addr = (uint64_t)0x8000 * 4096 + ((uint64_t)stack << 12) + 4 * (uint64_t)entry;
  uint8_t *line = dram_at(addr & ~63ull);
  for (int b = 0; b < 4; b++) line[(addr & 63) + (uint64_t)b] = (uint8_t)(ptr >> (8 * b));
}

static int run_walk(void) {
  int count = svr_walk_begin();
  for (int i = 0; i < count; i++) svr_walk_put(i, dram_at(svr_walk_addr(i)));
  int more = svr_walk_more();
  for (int i = count; i < more; i++) svr_walk_put(i, dram_at(svr_walk_addr(i)));
  return svr_walk_end();
}

static int write_line(uint64_t cycle, int part, uint64_t addr, const uint8_t *data) {
  int errors = svr_sb_on_aw(cycle, 1, addr, 0, 6, 1, part);
  errors += svr_sb_on_w(cycle + 1, data, ALL, 1);
  errors += svr_sb_on_b(cycle + 2, 1, SVR_RESP_OKAY);
  return errors;
}

static int read_line(uint64_t cycle, int part, uint64_t addr, const uint8_t *data, int resp) {
  int errors = svr_sb_on_ar(cycle, 2, addr, 0, 6, 1, part);
  errors += svr_sb_on_r(cycle + 1, 2, data, resp, 1);
  return errors;
}

/* ============================================================================
 * Layout build and decode
 * ============================================================================
 */

static void test_layout(void) {
  uint8_t lines[64][64], desc[64], storage[7 * 512], out[64];
  int layout[64], slots[4];
  uint32_t ptr[8] = {0x80000, 0x80010, 0x80001, 0x80011, 0x80002, 0x80012, 0x80003, 0};
  char text[256];

  for (int trial = 0; trial < 200; trial++) {
    int raw_budget = 0;
    for (int i = 0; i < 64; i++) {
      make_line((int)(rng() % 5), lines[i]);
      layout[i] = -1;
      if (svr_class(lines[i]) == 8 && ++raw_budget > 20) make_line(2, lines[i]);
    }
    for (int k = 0; k < 4; k++) slots[k] = -1;
    /* Two lines held in slots with a smaller layout class */
    slots[0] = (int)(rng() % 64);
    layout[slots[0]] = 0;
    make_line(4, lines[slots[0]]);
    slots[1] = (slots[0] + 1 + (int)(rng() % 63)) % 64;
    layout[slots[1]] = 1;
    make_line(4, lines[slots[1]]);

    int status = svr_tier_build((const uint8_t(*)[64])lines, layout, slots, 7, ptr, 3, desc,
                                storage);
    tier_checks++;
    if (status != 0) {
      tier_failures++;
      fprintf(stderr, "  mismatch: layout trial %d does not fit\n", trial);
      continue;
    }
    expect("layout check", svr_tier_layout_check(desc, text, sizeof(text)), 0);
    for (int i = 0; i < 64; i++) {
      tier_checks++;
      if (svr_tier_line(desc, storage, i, out) || memcmp(out, lines[i], 64)) {
        tier_failures++;
        fprintf(stderr, "  mismatch: layout trial %d line %d decodes wrong\n", trial, i);
        break;
      }
    }
  }

  /* A page of raw lines does not fit seven chunks */
  for (int i = 0; i < 64; i++) {
    make_line(4, lines[i]);
    layout[i] = -1;
  }
  for (int k = 0; k < 4; k++) slots[k] = -1;
  expect("raw page refused",
         svr_tier_build((const uint8_t(*)[64])lines, layout, slots, 7, ptr, 0, desc, storage), -1);

  /* A slot below the packed end is a layout fault */
  for (int i = 0; i < 64; i++) {
    make_line(2, lines[i]);
    layout[i] = 2;
  }
  slots[0] = 5;
  layout[5] = 2;
  expect("slot fits",
         svr_tier_build((const uint8_t(*)[64])lines, layout, slots, 3, ptr, 0, desc, storage), 0);
  for (int i = 54; i < 64; i++) svr_desc_set(desc, SVR_DF_CLS, i, 8);
  expect("slot overlapped", svr_tier_layout_check(desc, text, sizeof(text)) > 0, 1);
}

/* ============================================================================
 * Scoreboard and walk on a tiered region
 * ============================================================================
 */

/* Page 0: preloaded compressed page of partition 1 in chunks 0x80000 and
 * 0x80010. Page 1: fresh, written by partition 2 into frame 0x4001. The free
 * lists hold frames 0x4002..0x4009 (shared) and chunks 0x80001, 0x80011. */
static uint8_t page0[64][64];
static uint8_t p1_line[64];

static void build_world(void) {
  uint8_t desc[64], storage[7 * 512];
  int layout[64], slots[4] = {-1, -1, -1, -1};
  uint32_t ptr[8] = {0x80000, 0x80010, 0, 0, 0, 0, 0, 0};

  setup();
  for (int i = 0; i < 64; i++) {
    make_line(i % 3, page0[i]);
    layout[i] = -1;
  }
  make_line(4, page0[9]);
  layout[9] = 2;
  slots[0] = 9;
  if (svr_tier_build((const uint8_t(*)[64])page0, layout, slots, 2, ptr, 1, desc, storage)) {
    tier_failures++;
    fprintf(stderr, "  mismatch: world page does not fit\n");
  }
  for (int k = 0; k < 2; k++) {
    for (int j = 0; j < 8; j++) {
      uint64_t addr = (uint64_t)ptr[k] * 512 + 64 * (uint64_t)j;
      memcpy(dram_at(addr), storage + 512 * k + 64 * j, 64);
      svr_sb_preload_line(addr, storage + 512 * k + 64 * j);
    }
  }
  memcpy(dram_at(T_DESC(0)), desc, 64);
  svr_sb_preload_line(T_DESC(0), desc);

  /* Frame stacks, chunk stacks; chunk pool half of 0x80011 is 1 */
  for (uint32_t f = 0; f < 8; f++) put_stack(16, f, (0x4002 + f) * 8);
  put_stack(17 + 2 * 16 + 0, 0, 0x80001);
  put_stack(17 + 2 * 16 + 1, 0, 0x80011);
  svr_sb_tier_pushed(0, 9);
  svr_sb_tier_pushed(1, 4);
  svr_sb_tier_stack(16, 8, 0);
  svr_sb_tier_stack(17 + 32, 1, 0);
  svr_sb_tier_stack(17 + 33, 1, 0);
  for (int p = 0; p < 16; p++) svr_sb_tier_usage(p, 0, 0);
  svr_sb_tier_usage(1, 0, 2);
  svr_sb_tier_usage(2, 1, 0);

  /* The design's view after partition 2 wrote line 3 of page 1 */
  make_line(4, p1_line);
  uint8_t d1[64];
  memset(d1, 0, 64);
  svr_desc_set(d1, SVR_DF_TIER, 0, 1);
  svr_desc_set(d1, SVR_DF_PART, 0, 2);
  svr_desc_set(d1, SVR_DF_RING, 0, 1);
  svr_desc_set(d1, SVR_DF_CHUNK, 0, 0x4001 * 8);
  svr_desc_set(d1, SVR_DF_CLS, 3, 8);
  memcpy(dram_at(T_DESC(1)), d1, 64);
  memcpy(dram_at((uint64_t)0x4001 * 4096 + 3 * 64), p1_line, 64);
  /* Old content of the reused frame on a never-written line */
  memset(dram_at((uint64_t)0x4001 * 4096 + 4 * 64), 0xa5, 64);
}

static void test_tier_scoreboard(void) {
  uint8_t zero[64], other[64];
  memset(zero, 0, 64);

  build_world();
  expect("read preloaded packed line", read_line(10, 1, T_ADDR(0, 4), page0[4], 0), 0);
  expect("read preloaded slot line", read_line(20, 1, T_ADDR(0, 9), page0[9], 0), 0);
  expect("wrong preloaded data", read_line(30, 1, T_ADDR(0, 5), page0[6], 0),
         memcmp(page0[5], page0[6], 64) != 0);
  expect("write fresh page", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  expect("read written line", read_line(50, 2, T_ADDR(1, 3), p1_line, 0), 0);
  expect("never-written line of a reused frame is zero", read_line(60, 2, T_ADDR(1, 4), zero, 0), 0);
  memset(other, 0xa5, 64);
  expect("old frame content leaks", read_line(70, 2, T_ADDR(1, 4), other, 0), 1);
  expect("unexplained SLVERR", read_line(80, 2, T_ADDR(1, 5), zero, SVR_RESP_SLVERR), 1);
  expect("clean walk", run_walk(), 0);

  /* Corruptions the walk must find */
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  put_stack(16, 7, 0x4001 * 8);
  expect("frame owned by a page and a stack", run_walk() >= 1, 1);

  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_usage(2, 2, 0);
  expect("charge differs from the pages held", run_walk(), 2);

  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  dram_at((uint64_t)0x4001 * 4096 + 3 * 64)[17] ^= 1;
  expect("stale uncompressed line", run_walk(), 1);

  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_desc_set(dram_at(T_DESC(1)), SVR_DF_PART, 0, 1);
  expect("wrong owner", run_walk() >= 1, 1);

  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_desc_set(dram_at(T_DESC(1)), SVR_DF_RING, 0, 0);
  expect("ring bit clear", run_walk(), 1);

  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_desc_set(dram_at(T_DESC(1)), SVR_DF_POISON, 0, 1);
  expect("poison with no error", run_walk(), 1);

  /* The same poison is legal after an error aimed at the page */
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_taint(45, T_ADDR(1, 3), 1);
  expect("SLVERR after taint", read_line(50, 2, T_ADDR(1, 3), zero, SVR_RESP_SLVERR), 0);
  svr_desc_set(dram_at(T_DESC(1)), SVR_DF_POISON, 0, 1);
  expect("poison after an error", run_walk(), 0);

  /* Chunks swapped between halves */
  build_world();
  {
    uint8_t *desc = dram_at(T_DESC(0));
    svr_desc_set(desc, SVR_DF_CHUNK, 0, 0x80010);
    svr_desc_set(desc, SVR_DF_CHUNK, 1, 0x80000);
  }
  expect("chunk halves", run_walk() >= 2, 1);

  /* Accounting: an entry missing from the stacks */
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_stack(16, 7, 0);
  expect("frame pool does not close", run_walk(), 1);
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_stack(16, 7, 1);
  expect("lost entry closes the pool", run_walk(), 0);

  /* Quota */
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_quota(2, 0, 0, 64, 0);
  expect("no quota check at zero", run_walk(), 0);
  build_world();
  svr_sb_tier_quota(1, 16, 0, 1, 0);
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  expect("chunk quota exceeded", run_walk(), 1);

  /* Reservation of 9 frames with 8 shared free and 1 in use: intact */
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_quota(2, 16, 9, 64, 0);
  expect("reservation intact", run_walk(), 0);
  build_world();
  expect("setup write", write_line(40, 2, T_ADDR(1, 3), p1_line), 0);
  svr_sb_tier_quota(2, 16, 10, 64, 0);
  expect("reservation lent", run_walk(), 1);

  /* A cleared page reads as zeros */
  build_world();
  svr_sb_clear(100, T_ADDR(0, 0));
  expect("cleared page", read_line(110, 1, T_ADDR(0, 4), zero, 0), 0);
}

int refmodel_tier_tests(int *checks) {
  test_layout();
  test_tier_scoreboard();
  *checks = tier_checks;
  return tier_failures;
}
