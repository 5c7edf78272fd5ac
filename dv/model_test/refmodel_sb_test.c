/* ============================================================================
 * refmodel_sb_test.c : unit test of the scoreboard and walk
 * ============================================================================
 */

#include <stdio.h>
#include <string.h>

#include "svr_sb_int.h"

static int sb_failures;
static int sb_checks;

/* Expect a call to report exactly `expected` new mismatches */
static void expect(const char *what, int seen, int expected) {
  sb_checks++;
  if (seen != expected) {
    sb_failures++;
    fprintf(stderr, "  mismatch: %s: %d new scoreboard reports, expected %d\n", what, seen,
            expected);
  }
  for (const char *msg = svr_sb_next_message(); msg[0]; msg = svr_sb_next_message()) {
    if (seen != expected) fprintf(stderr, "    %s\n", msg);
  }
}

/* ============================================================================
 * Address map of the test
 * ============================================================================
 */

/* Region 0: compress in place, host pages 0x100..0x1ff, frames from 0x1000,
 * descriptors at frame 0x800. Region 1: bypass, host pages 0x200..0x2ff,
 * frames from 0x2000. */
#define CIP_ADDR(page, line)    ((((uint64_t)0x100 + (page)) << 12) | ((uint64_t)(line) << 6))
#define BYP_ADDR(page, line)    ((((uint64_t)0x200 + (page)) << 12) | ((uint64_t)(line) << 6))
#define CIP_HOME(page, line)    (((uint64_t)0x1000 + (page)) * 4096 + 64 * (uint64_t)(line))
#define CIP_DESC(page)          ((uint64_t)0x800 * 4096 + 64 * (uint64_t)(page))
#define BYP_DRAM(page, line)    (((uint64_t)0x2000 + (page)) * 4096 + 64 * (uint64_t)(line))
#define ALL                     UINT64_MAX

static void setup(void) {
  svr_sb_init();
  svr_sb_set_option(SVR_SB_OPT_POISON_WINDOW, 100);
  svr_sb_set_option(SVR_SB_OPT_REQUIRE_REPORT, 1);
  svr_sb_set_option(SVR_SB_OPT_MAX_HISTORY, 256);
  svr_sb_set_region(0, 1, SVR_MODE_CIP, 0x100, 0x1ff, 0x1000, 0x800);
  svr_sb_set_region(1, 1, SVR_MODE_BYPASS, 0x200, 0x2ff, 0x2000, 0);
}

static void fill(uint8_t *line, uint8_t value) { memset(line, value, SVR_LINE_BYTES); }

/* Single-beat helpers */
static int write_line(uint64_t cycle, int id, uint64_t addr, const uint8_t *data, uint64_t strb) {
  int errors = svr_sb_on_aw(cycle, id, addr, 0, 6, 1, 0);
  errors += svr_sb_on_w(cycle + 1, data, strb, 1);
  return errors;
}

/* ============================================================================
 * Data and ordering on one line
 * ============================================================================
 */

static void test_basic(void) {
  uint8_t zero[64], a[64], b[64], mixed[64];
  fill(zero, 0);
  fill(a, 0xaa);
  fill(b, 0xbb);

  setup();

  /* A fresh compress-in-place line reads as zeros */
  expect("ar fresh", svr_sb_on_ar(1, 3, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r fresh zero", svr_sb_on_r(5, 3, zero, SVR_RESP_OKAY, 1), 0);
  expect("ar fresh 2", svr_sb_on_ar(6, 3, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r fresh wrong", svr_sb_on_r(9, 3, a, SVR_RESP_OKAY, 1), 1);

  /* Write, B, then a read must see it */
  expect("write a", write_line(10, 1, CIP_ADDR(0, 0), a, ALL), 0);
  expect("b a", svr_sb_on_b(14, 1, SVR_RESP_OKAY), 0);
  expect("ar after a", svr_sb_on_ar(15, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r old after a", svr_sb_on_r(20, 2, zero, SVR_RESP_OKAY, 1), 1);
  expect("ar after a 2", svr_sb_on_ar(21, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r a", svr_sb_on_r(25, 2, a, SVR_RESP_OKAY, 1), 0);

  /* W accepted before AR is ordered even without its B */
  expect("aw b", svr_sb_on_aw(30, 1, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("w b", svr_sb_on_w(31, b, ALL, 1), 0);
  expect("ar after w b", svr_sb_on_ar(32, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r stale a", svr_sb_on_r(36, 2, a, SVR_RESP_OKAY, 1), 1);
  expect("b b", svr_sb_on_b(37, 1, SVR_RESP_OKAY), 0);

  /* Read overlapping a write: either value, in both directions */
  expect("ar overlap", svr_sb_on_ar(40, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("ar overlap 2", svr_sb_on_ar(40, 4, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("write a again", write_line(41, 1, CIP_ADDR(0, 0), a, ALL), 0);
  expect("r overlap old", svr_sb_on_r(45, 2, b, SVR_RESP_OKAY, 1), 0);
  expect("r overlap new", svr_sb_on_r(45, 4, a, SVR_RESP_OKAY, 1), 0);
  expect("b a again", svr_sb_on_b(46, 1, SVR_RESP_OKAY), 0);

  /* AR and W in one cycle: either value */
  expect("aw same", svr_sb_on_aw(50, 1, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("w same", svr_sb_on_w(51, b, ALL, 1), 0);
  expect("ar same", svr_sb_on_ar(51, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r same old", svr_sb_on_r(55, 2, a, SVR_RESP_OKAY, 1), 0);
  expect("b same", svr_sb_on_b(56, 1, SVR_RESP_OKAY), 0);

  /* Strobes keep unselected bytes; a mix of two writes is never allowed */
  memcpy(mixed, b, 64);
  mixed[0] = 0x11;
  mixed[63] = 0x22;
  uint8_t partial[64];
  fill(partial, 0x5a);
  partial[0] = 0x11;
  partial[63] = 0x22;
  expect("partial write", write_line(60, 1, CIP_ADDR(0, 0), partial, 1 | (UINT64_C(1) << 63)), 0);
  expect("b partial", svr_sb_on_b(63, 1, SVR_RESP_OKAY), 0);
  expect("ar partial", svr_sb_on_ar(64, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r merged", svr_sb_on_r(70, 2, mixed, SVR_RESP_OKAY, 1), 0);

  /* Prefixes in W order only: old, +w1, +w1+w2, never w2 alone */
  uint8_t w1[64], w2[64], w2only[64];
  fill(w1, 0x31);
  fill(w2, 0x32);
  memcpy(w2only, mixed, 64);
  w2only[5] = 0x32;
  expect("ar prefix", svr_sb_on_ar(80, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("ar prefix 2", svr_sb_on_ar(80, 4, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("ar prefix 3", svr_sb_on_ar(80, 5, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("ar prefix 4", svr_sb_on_ar(80, 6, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("w1", write_line(81, 1, CIP_ADDR(0, 0), w1, ALL), 0);
  expect("w2", write_line(83, 1, CIP_ADDR(0, 0), w2, UINT64_C(1) << 5), 0);
  uint8_t w1w2[64];
  memcpy(w1w2, w1, 64);
  w1w2[5] = 0x32;
  expect("r prefix 0", svr_sb_on_r(90, 2, mixed, SVR_RESP_OKAY, 1), 0);
  expect("r prefix 1", svr_sb_on_r(90, 4, w1, SVR_RESP_OKAY, 1), 0);
  expect("r prefix 2", svr_sb_on_r(90, 5, w1w2, SVR_RESP_OKAY, 1), 0);
  expect("r w2 alone", svr_sb_on_r(90, 6, w2only, SVR_RESP_OKAY, 1), 1);
  expect("b w1", svr_sb_on_b(91, 1, SVR_RESP_OKAY), 0);
  expect("b w2", svr_sb_on_b(92, 1, SVR_RESP_OKAY), 0);

  /* A write accepted after the R beat is not visible to that read */
  expect("ar before late w", svr_sb_on_ar(100, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r sees late w", svr_sb_on_r(104, 2, a, SVR_RESP_OKAY, 1), 1);
  expect("late w", write_line(105, 1, CIP_ADDR(0, 0), a, ALL), 0);
  expect("b late", svr_sb_on_b(108, 1, SVR_RESP_OKAY), 0);

  /* A read in flight keeps the older value legal after the write's B */
  expect("ar before folded w", svr_sb_on_ar(110, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("w folded", write_line(111, 1, CIP_ADDR(0, 0), b, ALL), 0);
  expect("b folded", svr_sb_on_b(113, 1, SVR_RESP_OKAY), 0);
  expect("r older after b", svr_sb_on_r(115, 2, a, SVR_RESP_OKAY, 1), 0);
  expect("ar after folded", svr_sb_on_ar(116, 2, CIP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r older after fold", svr_sb_on_r(118, 2, a, SVR_RESP_OKAY, 1), 1);

  /* History folds once no read is in flight */
  sb_checks++;
  if (sb_line_get(CIP_ADDR(0, 0) >> 6)->nhist != 0) {
    sb_failures++;
    fprintf(stderr, "  mismatch: history not folded (%d entries)\n",
            sb_line_get(CIP_ADDR(0, 0) >> 6)->nhist);
  }
  int before = svr_sb_error_count();
  svr_sb_final_check();
  expect("final basic", svr_sb_error_count() - before, 0);
}

/* ============================================================================
 * Bursts, IDs and static errors
 * ============================================================================
 */

static void test_bursts(void) {
  uint8_t lines[4][64], zero[64];
  fill(zero, 0);
  setup();

  /* Distinct content in lines 0 to 3 of a bypass page */
  for (int i = 0; i < 4; i++) fill(lines[i], (uint8_t)(0x40 + i));
  expect("aw incr", svr_sb_on_aw(1, 7, BYP_ADDR(0, 0), 3, 6, 1, 0), 0);
  for (int i = 0; i < 4; i++) expect("w incr", svr_sb_on_w(2 + (uint64_t)i, lines[i], ALL, i == 3), 0);
  expect("b incr", svr_sb_on_b(9, 7, SVR_RESP_OKAY), 0);

  /* WRAP of 4 beats from line 2: lines 2, 3, 0, 1 */
  expect("ar wrap", svr_sb_on_ar(10, 9, BYP_ADDR(0, 2), 3, 6, 2, 0), 0);
  expect("r wrap 0", svr_sb_on_r(20, 9, lines[2], SVR_RESP_OKAY, 0), 0);
  expect("r wrap 1", svr_sb_on_r(21, 9, lines[3], SVR_RESP_OKAY, 0), 0);
  expect("r wrap 2", svr_sb_on_r(22, 9, lines[0], SVR_RESP_OKAY, 0), 0);
  expect("r wrap 3", svr_sb_on_r(23, 9, lines[1], SVR_RESP_OKAY, 1), 0);

  /* Narrow INCR of 4-byte beats stays on one line, each beat is that line */
  expect("ar narrow", svr_sb_on_ar(30, 9, BYP_ADDR(0, 1) + 8, 3, 2, 1, 0), 0);
  for (int i = 0; i < 4; i++) {
    expect("r narrow", svr_sb_on_r(31 + (uint64_t)i, 9, lines[1], SVR_RESP_OKAY, i == 3), 0);
  }

  /* Per-ID order: two reads of one ID return in AR order; other IDs may
   * overtake */
  expect("ar id order 1", svr_sb_on_ar(40, 5, BYP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("ar id order 2", svr_sb_on_ar(41, 5, BYP_ADDR(0, 3), 0, 6, 1, 0), 0);
  expect("ar other id", svr_sb_on_ar(42, 6, BYP_ADDR(0, 2), 0, 6, 1, 0), 0);
  expect("r other id first", svr_sb_on_r(45, 6, lines[2], SVR_RESP_OKAY, 1), 0);
  expect("r out of order", svr_sb_on_r(46, 5, lines[3], SVR_RESP_OKAY, 1), 1);
  expect("r second", svr_sb_on_r(47, 5, lines[3], SVR_RESP_OKAY, 1), 0);

  /* RLAST on the wrong beat */
  expect("ar rlast", svr_sb_on_ar(50, 5, BYP_ADDR(0, 0), 1, 6, 1, 0), 0);
  expect("r early rlast", svr_sb_on_r(52, 5, lines[0], SVR_RESP_OKAY, 1), 1);
  expect("r late rlast", svr_sb_on_r(53, 5, lines[1], SVR_RESP_OKAY, 0), 1);

  /* Static errors: no region, reserved burst, WRAP of 3, size 128,
   * INCR across 4 KiB, unaligned WRAP */
  expect("ar decerr", svr_sb_on_ar(60, 1, 0x900000, 1, 6, 1, 0), 0);
  expect("r decerr 0", svr_sb_on_r(61, 1, zero, SVR_RESP_DECERR, 0), 0);
  expect("r decerr okay", svr_sb_on_r(62, 1, zero, SVR_RESP_OKAY, 1), 1);
  expect("ar decerr junk", svr_sb_on_ar(62, 1, 0x900000, 0, 6, 1, 0), 0);
  expect("r decerr junk", svr_sb_on_r(62, 1, lines[0], SVR_RESP_DECERR, 1), 1);
  expect("ar malformed unmapped", svr_sb_on_ar(62, 1, 0x900000, 0, 6, 3, 0), 0);
  expect("r malformed decerr", svr_sb_on_r(62, 1, zero, SVR_RESP_DECERR, 1), 1);
  expect("ar malformed unmapped 2", svr_sb_on_ar(62, 1, 0x900000, 0, 6, 3, 0), 0);
  expect("r malformed slverr", svr_sb_on_r(62, 1, zero, SVR_RESP_SLVERR, 1), 0);
  expect("ar unaligned incr", svr_sb_on_ar(62, 1, BYP_ADDR(0, 1) + 4, 1, 3, 1, 0), 0);
  expect("r unaligned incr 0", svr_sb_on_r(62, 1, lines[1], SVR_RESP_OKAY, 0), 0);
  expect("r unaligned incr 1", svr_sb_on_r(62, 1, lines[1], SVR_RESP_OKAY, 1), 0);
  expect("ar burst 3", svr_sb_on_ar(63, 1, BYP_ADDR(0, 0), 0, 6, 3, 0), 0);
  expect("r burst 3", svr_sb_on_r(64, 1, zero, SVR_RESP_SLVERR, 1), 0);
  expect("ar wrap 3 beats", svr_sb_on_ar(65, 1, BYP_ADDR(0, 0), 2, 6, 2, 0), 0);
  for (int i = 0; i < 3; i++) expect("r wrap 3", svr_sb_on_r(66, 1, zero, SVR_RESP_SLVERR, i == 2), 0);
  expect("ar size 7", svr_sb_on_ar(70, 1, BYP_ADDR(0, 0), 0, 7, 1, 0), 0);
  expect("r size 7 okay", svr_sb_on_r(71, 1, lines[0], SVR_RESP_OKAY, 1), 1);
  expect("ar cross 4k", svr_sb_on_ar(72, 1, BYP_ADDR(0, 62), 3, 6, 1, 0), 0);
  for (int i = 0; i < 4; i++) expect("r cross", svr_sb_on_r(73, 1, zero, SVR_RESP_SLVERR, i == 3), 0);
  expect("ar unaligned wrap", svr_sb_on_ar(74, 1, BYP_ADDR(0, 0) + 4, 3, 3, 2, 0), 0);
  for (int i = 0; i < 4; i++) expect("r unaligned wrap", svr_sb_on_r(75, 1, zero, SVR_RESP_SLVERR, i == 3), 0);

  /* Error writes change nothing and answer once */
  expect("aw decerr", svr_sb_on_aw(80, 2, 0x900000, 0, 6, 1, 0), 0);
  expect("w decerr", svr_sb_on_w(81, zero, ALL, 1), 0);
  expect("b decerr okay", svr_sb_on_b(82, 2, SVR_RESP_OKAY), 1);
  expect("aw cross", svr_sb_on_aw(83, 2, BYP_ADDR(0, 63), 1, 6, 1, 0), 0);
  expect("w cross 0", svr_sb_on_w(84, zero, ALL, 0), 0);
  expect("w cross 1", svr_sb_on_w(85, zero, ALL, 1), 0);
  expect("b cross", svr_sb_on_b(86, 2, SVR_RESP_SLVERR), 0);
  expect("ar after error write", svr_sb_on_ar(87, 2, BYP_ADDR(0, 63), 0, 6, 1, 0), 0);
  expect("r unchanged", svr_sb_on_r(88, 2, zero, SVR_RESP_OKAY, 1), 0);

  /* Write channel protocol: B early, B without a write, W without AW,
   * WLAST wrong */
  expect("aw two beats", svr_sb_on_aw(90, 3, BYP_ADDR(1, 0), 1, 6, 1, 0), 0);
  expect("w first", svr_sb_on_w(91, lines[0], ALL, 0), 0);
  expect("b early", svr_sb_on_b(92, 3, SVR_RESP_OKAY), 1);
  expect("b none", svr_sb_on_b(93, 3, SVR_RESP_OKAY), 1);
  expect("w no aw", svr_sb_on_w(94, lines[0], ALL, 1), 1);
  expect("aw wlast", svr_sb_on_aw(95, 3, BYP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("w wlast", svr_sb_on_w(96, lines[0], ALL, 0), 1);
  expect("b wlast", svr_sb_on_b(97, 3, SVR_RESP_OKAY), 0);
  expect("b slverr", svr_sb_on_b(98, 3, SVR_RESP_SLVERR), 1);

  /* FIXED burst writes one line twice in beat order */
  expect("aw fixed", svr_sb_on_aw(100, 4, BYP_ADDR(2, 5), 1, 6, 0, 0), 0);
  expect("w fixed 0", svr_sb_on_w(101, lines[0], ALL, 0), 0);
  expect("w fixed 1", svr_sb_on_w(102, lines[1], 1, 1), 0);
  expect("b fixed", svr_sb_on_b(103, 4, SVR_RESP_OKAY), 0);
  uint8_t fixed[64];
  memcpy(fixed, lines[0], 64);
  fixed[0] = lines[1][0];
  expect("ar fixed", svr_sb_on_ar(104, 4, BYP_ADDR(2, 5), 0, 6, 1, 0), 0);
  expect("r fixed", svr_sb_on_r(105, 4, fixed, SVR_RESP_OKAY, 1), 0);

  /* Open bursts are reported at the end and when overdue */
  expect("ar left open", svr_sb_on_ar(110, 8, BYP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("overdue none", svr_sb_check_overdue(200, 1000), 0);
  int before = svr_sb_error_count();
  svr_sb_check_overdue(2000, 1000);
  expect("overdue", svr_sb_error_count() - before, 1);
  before = svr_sb_error_count();
  svr_sb_final_check();
  expect("final open", svr_sb_error_count() - before, 1);
}

/* ============================================================================
 * Injected downstream errors
 * ============================================================================
 */

static void test_injects(void) {
  uint8_t zero[64], a[64], b[64], junk[64];
  fill(zero, 0);
  fill(a, 0xaa);
  fill(b, 0xbb);
  fill(junk, 0xee);
  setup();

  /* Read error: SLVERR with zero data */
  expect("write a", write_line(1, 1, CIP_ADDR(1, 0), a, ALL), 0);
  expect("b a", svr_sb_on_b(3, 1, SVR_RESP_OKAY), 0);
  expect("ar", svr_sb_on_ar(4, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("inject rd", svr_sb_on_inject(8, CIP_HOME(1, 0), 0), 0);
  expect("r slverr zero", svr_sb_on_r(10, 2, zero, SVR_RESP_SLVERR, 1), 0);

  expect("ar 2", svr_sb_on_ar(11, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("inject rd 2", svr_sb_on_inject(12, CIP_HOME(1, 0), 0), 0);
  expect("r slverr junk", svr_sb_on_r(14, 2, junk, SVR_RESP_SLVERR, 1), 1);

  /* Read error swallowed by an OKAY response */
  expect("ar 3", svr_sb_on_ar(15, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("inject rd 3", svr_sb_on_inject(16, CIP_HOME(1, 0), 0), 0);
  expect("r okay after error", svr_sb_on_r(18, 2, a, SVR_RESP_OKAY, 1), 1);

  /* SLVERR with no cause */
  expect("ar 4", svr_sb_on_ar(20, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("r slverr uncaused", svr_sb_on_r(22, 2, zero, SVR_RESP_SLVERR, 1), 1);

  /* Merge read error on a partial write: SLVERR and the line is unchanged */
  expect("aw partial", svr_sb_on_aw(30, 1, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("w partial", svr_sb_on_w(31, b, 0xff, 1), 0);
  expect("inject merge", svr_sb_on_inject(33, CIP_HOME(1, 0), 0), 0);
  expect("ar during merge", svr_sb_on_ar(34, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("r during merge old", svr_sb_on_r(35, 2, a, SVR_RESP_OKAY, 1), 0);
  expect("b partial slverr", svr_sb_on_b(36, 1, SVR_RESP_SLVERR), 0);
  expect("ar after merge", svr_sb_on_ar(37, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  uint8_t merged[64];
  memcpy(merged, a, 64);
  memset(merged, 0xbb, 8);
  expect("r merged dropped", svr_sb_on_r(40, 2, merged, SVR_RESP_OKAY, 1), 1);
  expect("ar after merge 2", svr_sb_on_ar(41, 2, CIP_ADDR(1, 0), 0, 6, 1, 0), 0);
  expect("r unchanged", svr_sb_on_r(44, 2, a, SVR_RESP_OKAY, 1), 0);

  /* Descriptor fetch error: the waiting write may fail */
  expect("aw desc", svr_sb_on_aw(50, 1, CIP_ADDR(2, 3), 0, 6, 1, 0), 0);
  expect("w desc", svr_sb_on_w(51, b, ALL, 1), 0);
  expect("inject desc", svr_sb_on_inject(55, CIP_DESC(2), 0), 0);
  expect("b desc slverr", svr_sb_on_b(58, 1, SVR_RESP_SLVERR), 0);
  expect("ar desc", svr_sb_on_ar(59, 2, CIP_ADDR(2, 3), 0, 6, 1, 0), 0);
  expect("r desc old", svr_sb_on_r(62, 2, zero, SVR_RESP_OKAY, 1), 0);

  /* Write error on a compress-in-place line poisons its page */
  expect("write p", write_line(70, 1, CIP_ADDR(3, 0), a, ALL), 0);
  expect("b p", svr_sb_on_b(72, 1, SVR_RESP_OKAY), 0);
  expect("ar in window", svr_sb_on_ar(74, 2, CIP_ADDR(3, 9), 0, 6, 1, 0), 0);
  expect("inject wr", svr_sb_on_inject(80, CIP_HOME(3, 0), 1), 0);
  expect("r window slverr", svr_sb_on_r(82, 2, zero, SVR_RESP_SLVERR, 1), 0);
  expect("ar window junk", svr_sb_on_ar(83, 2, CIP_ADDR(3, 9), 0, 6, 1, 0), 0);
  expect("r window slverr junk", svr_sb_on_r(85, 2, junk, SVR_RESP_SLVERR, 1), 1);
  expect("ar in window 2", svr_sb_on_ar(90, 2, CIP_ADDR(3, 9), 0, 6, 1, 0), 0);
  expect("r window okay", svr_sb_on_r(95, 2, zero, SVR_RESP_OKAY, 1), 0);
  expect("ar poisoned", svr_sb_on_ar(300, 2, CIP_ADDR(3, 9), 0, 6, 1, 0), 0);
  expect("r poisoned okay", svr_sb_on_r(305, 2, zero, SVR_RESP_OKAY, 1), 1);
  expect("ar poisoned 2", svr_sb_on_ar(306, 2, CIP_ADDR(3, 9), 0, 6, 1, 0), 0);
  expect("r poisoned slverr", svr_sb_on_r(310, 2, zero, SVR_RESP_SLVERR, 1), 0);
  expect("write poisoned", write_line(320, 1, CIP_ADDR(3, 1), a, ALL), 0);
  expect("b poisoned okay", svr_sb_on_b(325, 1, SVR_RESP_OKAY), 1);

  /* Page clear: zeros and no poison */
  svr_sb_clear(400, CIP_ADDR(3, 0));
  expect("ar cleared", svr_sb_on_ar(401, 2, CIP_ADDR(3, 0), 0, 6, 1, 0), 0);
  expect("r cleared", svr_sb_on_r(405, 2, zero, SVR_RESP_OKAY, 1), 0);

  /* Bypass write error: the line content becomes unknown, no poison */
  expect("write byp", write_line(500, 1, BYP_ADDR(0, 0), a, ALL), 0);
  expect("b byp", svr_sb_on_b(502, 1, SVR_RESP_OKAY), 0);
  expect("inject byp wr", svr_sb_on_inject(510, BYP_DRAM(0, 0), 1), 0);
  expect("ar byp", svr_sb_on_ar(900, 2, BYP_ADDR(0, 0), 0, 6, 1, 0), 0);
  expect("r byp any", svr_sb_on_r(905, 2, junk, SVR_RESP_OKAY, 1), 0);

  /* Unmapped DRAM address */
  expect("inject nowhere", svr_sb_on_inject(910, 0x7ff000000ull, 0), 1);
}

/* ============================================================================
 * Preloaded DRAM and decode errors
 * ============================================================================
 */

static void test_preload(void) {
  uint8_t desc[64], home[64], line[64], zero[64], raw[64];
  fill(zero, 0);
  setup();

  /* Page 4 line 0 at class 2: base 0x10, element 1 is 0x0f */
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_CLS, 0, 2);
  svr_desc_set(desc, SVR_DF_CLS, 1, 3);
  memset(home, 0, 64);
  home[0] = 0x01;
  home[1] = 0x10;
  home[9] = 0xff;
  svr_sb_preload_line(CIP_DESC(4), desc);
  svr_sb_preload_line(CIP_HOME(4, 0), home);
  memset(line, 0, 64);
  for (int j = 0; j < 8; j++) line[8 * j] = 0x10;
  line[8] = 0x0f;
  expect("ar preload", svr_sb_on_ar(1, 1, CIP_ADDR(4, 0), 0, 6, 1, 0), 0);
  expect("r preload", svr_sb_on_r(5, 1, line, SVR_RESP_OKAY, 1), 0);

  /* Line 1 at class 3 with a reserved header reads SLVERR with zero data */
  memset(home, 0, 64);
  home[0] = 0x07;
  svr_sb_preload_line(CIP_HOME(4, 1), home);
  expect("ar decode error", svr_sb_on_ar(6, 1, CIP_ADDR(4, 1), 0, 6, 1, 0), 0);
  expect("r decode error", svr_sb_on_r(9, 1, zero, SVR_RESP_SLVERR, 1), 0);
  expect("ar decode error 2", svr_sb_on_ar(10, 1, CIP_ADDR(4, 1), 0, 6, 1, 0), 0);
  expect("r decode error okay", svr_sb_on_r(13, 1, zero, SVR_RESP_OKAY, 1), 1);

  /* A partial write cannot merge into it: SLVERR, line unchanged */
  fill(line, 0x66);
  expect("partial on error okay", write_line(14, 1, CIP_ADDR(4, 1), line, 0xf), 0);
  expect("b partial on error okay", svr_sb_on_b(16, 1, SVR_RESP_OKAY), 1);
  expect("partial on error", write_line(17, 1, CIP_ADDR(4, 1), line, 0xf), 0);
  expect("b partial on error", svr_sb_on_b(19, 1, SVR_RESP_SLVERR), 0);
  expect("ar still error", svr_sb_on_ar(19, 1, CIP_ADDR(4, 1), 0, 6, 1, 0), 0);
  expect("r still error", svr_sb_on_r(19, 1, zero, SVR_RESP_SLVERR, 1), 0);

  /* A full write repairs it */
  fill(line, 0x77);
  expect("write repair", write_line(20, 1, CIP_ADDR(4, 1), line, ALL), 0);
  expect("b repair", svr_sb_on_b(22, 1, SVR_RESP_OKAY), 0);
  expect("ar repaired", svr_sb_on_ar(23, 1, CIP_ADDR(4, 1), 0, 6, 1, 0), 0);
  expect("r repaired", svr_sb_on_r(26, 1, line, SVR_RESP_OKAY, 1), 0);

  /* A bypass line reads its raw DRAM content */
  for (int i = 0; i < 64; i++) raw[i] = (uint8_t)(3 * i + 1);
  svr_sb_preload_line(BYP_DRAM(5, 7), raw);
  expect("ar raw", svr_sb_on_ar(30, 1, BYP_ADDR(5, 7), 0, 6, 1, 0), 0);
  expect("r raw", svr_sb_on_r(33, 1, raw, SVR_RESP_OKAY, 1), 0);

  /* A page poisoned before traffic answers SLVERR at once */
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_POISON, 0, 1);
  svr_sb_preload_line(CIP_DESC(6), desc);
  expect("ar preload poison", svr_sb_on_ar(40, 1, CIP_ADDR(6, 0), 0, 6, 1, 0), 0);
  expect("r preload poison", svr_sb_on_r(43, 1, zero, SVR_RESP_OKAY, 1), 1);

  /* A region change derives idle lines again from the new DRAM location,
   * and a line with a read in flight becomes unknown */
  uint8_t moved[64];
  fill(moved, 0x3c);
  svr_sb_preload_line(((uint64_t)0x3000 + 5) * 4096 + 64 * 7, moved);
  expect("ar in flight", svr_sb_on_ar(48, 2, BYP_ADDR(5, 8), 0, 6, 1, 0), 0);
  svr_sb_set_region(1, 1, SVR_MODE_BYPASS, 0x200, 0x2ff, 0x3000, 0);
  expect("r in flight any", svr_sb_on_r(49, 2, moved, SVR_RESP_OKAY, 1), 0);
  expect("ar remapped", svr_sb_on_ar(50, 1, BYP_ADDR(5, 7), 0, 6, 1, 0), 0);
  expect("r remapped", svr_sb_on_r(53, 1, moved, SVR_RESP_OKAY, 1), 0);
  expect("ar remapped 2", svr_sb_on_ar(54, 1, BYP_ADDR(5, 7), 0, 6, 1, 0), 0);
  expect("r remapped old", svr_sb_on_r(57, 1, raw, SVR_RESP_OKAY, 1), 1);

  /* A switch to compress in place reads the descriptors as they are */
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_CLS, 7, 8);
  svr_sb_preload_line(0x900 * 4096 + 64 * 5, desc);
  svr_sb_set_region(1, 1, SVR_MODE_CIP, 0x200, 0x2ff, 0x3000, 0x900);
  expect("ar switched", svr_sb_on_ar(60, 1, BYP_ADDR(5, 7), 0, 6, 1, 0), 0);
  expect("r switched", svr_sb_on_r(63, 1, moved, SVR_RESP_OKAY, 1), 0);
  expect("ar switched 2", svr_sb_on_ar(64, 1, BYP_ADDR(5, 6), 0, 6, 1, 0), 0);
  expect("r switched class 0", svr_sb_on_r(67, 1, zero, SVR_RESP_OKAY, 1), 0);
}

/* ============================================================================
 * Region changes after traffic
 * ============================================================================
 */

/* Full write, B, then a read that checks it and leaves the line idle */
static void write_and_settle(uint64_t cycle, uint64_t addr, const uint8_t *data) {
  expect("write settle", write_line(cycle, 1, addr, data, ALL), 0);
  expect("b settle", svr_sb_on_b(cycle + 3, 1, SVR_RESP_OKAY), 0);
  expect("ar settle", svr_sb_on_ar(cycle + 4, 2, addr, 0, 6, 1, 0), 0);
  expect("r settle", svr_sb_on_r(cycle + 8, 2, data, SVR_RESP_OKAY, 1), 0);
  sb_checks++;
  if (sb_line_get(addr >> 6)->nhist != 0) {
    sb_failures++;
    fprintf(stderr, "  mismatch: history of an idle line was not folded\n");
  }
}

static void test_remap_written(void) {
  uint8_t desc[64], preload[64], data[64], stored[64], zero[64];
  fill(zero, 0);
  setup();

  /* Page 10 line 3 preloaded raw, then written and folded */
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_CLS, 3, 8);
  for (int i = 0; i < 64; i++) preload[i] = (uint8_t)(0xbf - i);
  svr_sb_preload_line(CIP_DESC(10), desc);
  svr_sb_preload_line(CIP_HOME(10, 3), preload);
  expect("ar preloaded", svr_sb_on_ar(1, 2, CIP_ADDR(10, 3), 0, 6, 1, 0), 0);
  expect("r preloaded", svr_sb_on_r(4, 2, preload, SVR_RESP_OKAY, 1), 0);
  for (int i = 0; i < 64; i++) data[i] = (uint8_t)(i < 8 ? 0 : 5 * i + 1);
  write_and_settle(10, CIP_ADDR(10, 3), data);

  /* Compress in place to bypass exposes the stored encoding of the write */
  svr_sb_set_region(0, 1, SVR_MODE_BYPASS, 0x100, 0x1ff, 0x1000, 0);
  memset(stored, 0, 64);
  svr_encode(data, stored);
  expect("ar exposed", svr_sb_on_ar(2000, 2, CIP_ADDR(10, 3), 0, 6, 1, 0), 0);
  expect("r exposed", svr_sb_on_r(2004, 2, stored, SVR_RESP_OKAY, 1), 0);

  /* An untouched line of the page still reads its preload */
  svr_sb_preload_line(CIP_HOME(10, 4), preload);
  expect("ar untouched", svr_sb_on_ar(2010, 2, CIP_ADDR(10, 4), 0, 6, 1, 0), 0);
  expect("r untouched", svr_sb_on_r(2014, 2, preload, SVR_RESP_OKAY, 1), 0);
  expect("ar untouched 2", svr_sb_on_ar(2015, 2, CIP_ADDR(10, 4), 0, 6, 1, 0), 0);
  expect("r untouched wrong", svr_sb_on_r(2019, 2, zero, SVR_RESP_OKAY, 1), 1);

  /* A descriptor preload keeps the line written since the data preload */
  setup();
  for (int i = 0; i < 64; i++) data[i] = (uint8_t)(7 * i + 3);
  write_and_settle(10, CIP_ADDR(11, 2), data);
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_CLS, 2, 8);
  svr_sb_preload_line(CIP_DESC(11), desc);
  memset(stored, 0, 64);
  svr_encode(data, stored);
  expect("ar new desc", svr_sb_on_ar(30, 2, CIP_ADDR(11, 2), 0, 6, 1, 0), 0);
  expect("r new desc", svr_sb_on_r(34, 2, stored, SVR_RESP_OKAY, 1), 0);

  /* A moved bypass frame carries the data written through the old mapping,
   * and the frame it leaves keeps its preload */
  setup();
  fill(data, 0x4d);
  write_and_settle(10, BYP_ADDR(12, 0), data);
  svr_sb_set_region(1, 1, SVR_MODE_BYPASS, 0x200, 0x2ff, 0x2001, 0);
  expect("ar moved", svr_sb_on_ar(40, 2, BYP_ADDR(11, 0), 0, 6, 1, 0), 0);
  expect("r moved", svr_sb_on_r(44, 2, data, SVR_RESP_OKAY, 1), 0);
  expect("ar left", svr_sb_on_ar(45, 2, BYP_ADDR(12, 0), 0, 6, 1, 0), 0);
  expect("r left", svr_sb_on_r(49, 2, zero, SVR_RESP_OKAY, 1), 0);
  expect("ar left 2", svr_sb_on_ar(50, 2, BYP_ADDR(12, 0), 0, 6, 1, 0), 0);
  expect("r left stale", svr_sb_on_r(54, 2, data, SVR_RESP_OKAY, 1), 1);

  /* Mapped back, the frame is derived from its preload again unless a data
   * preload replaced it */
  svr_sb_set_region(1, 1, SVR_MODE_BYPASS, 0x200, 0x2ff, 0x2000, 0);
  expect("ar back", svr_sb_on_ar(60, 2, BYP_ADDR(12, 0), 0, 6, 1, 0), 0);
  expect("r back", svr_sb_on_r(64, 2, data, SVR_RESP_OKAY, 1), 0);
  svr_sb_preload_line(BYP_DRAM(12, 0), preload);
  expect("ar reloaded", svr_sb_on_ar(70, 2, BYP_ADDR(12, 0), 0, 6, 1, 0), 0);
  expect("r reloaded", svr_sb_on_r(74, 2, preload, SVR_RESP_OKAY, 1), 0);
  expect("ar reloaded 2", svr_sb_on_ar(75, 2, BYP_ADDR(12, 0), 0, 6, 1, 0), 0);
  expect("r reloaded stale", svr_sb_on_r(79, 2, data, SVR_RESP_OKAY, 1), 1);

  /* A cleared descriptor stays zero when its page moves to other frames */
  setup();
  memset(desc, 0, 64);
  svr_desc_set(desc, SVR_DF_CLS, 5, 8);
  svr_desc_set(desc, SVR_DF_CLS, 6, 8);
  svr_sb_preload_line(CIP_DESC(13), desc);
  svr_sb_preload_line(((uint64_t)0x1100 + 13) * 4096 + 64 * 5, preload);
  svr_sb_preload_line(((uint64_t)0x1100 + 13) * 4096 + 64 * 6, preload);
  expect("ar before clear", svr_sb_on_ar(10, 2, CIP_ADDR(13, 5), 0, 6, 1, 0), 0);
  expect("r before clear", svr_sb_on_r(14, 2, zero, SVR_RESP_OKAY, 1), 0);
  svr_sb_clear(20, CIP_ADDR(13, 0));
  svr_sb_set_region(0, 1, SVR_MODE_CIP, 0x100, 0x1ff, 0x1100, 0x800);
  expect("ar cleared moved", svr_sb_on_ar(30, 2, CIP_ADDR(13, 5), 0, 6, 1, 0), 0);
  expect("r cleared moved", svr_sb_on_r(34, 2, zero, SVR_RESP_OKAY, 1), 0);
  expect("ar cleared untracked", svr_sb_on_ar(35, 2, CIP_ADDR(13, 6), 0, 6, 1, 0), 0);
  expect("r cleared untracked", svr_sb_on_r(39, 2, preload, SVR_RESP_OKAY, 1), 1);
}

/* ============================================================================
 * History bound
 * ============================================================================
 */

static void test_history(void) {
  uint8_t data[64];
  setup();
  svr_sb_set_option(SVR_SB_OPT_MAX_HISTORY, 8);

  /* A long read keeps writes unfolded up to the bound */
  expect("ar long", svr_sb_on_ar(1, 1, CIP_ADDR(7, 0), 0, 6, 1, 0), 0);
  for (int k = 0; k < 40; k++) {
    fill(data, (uint8_t)(k + 1));
    expect("write many", write_line(2 + 3 * (uint64_t)k, 2, CIP_ADDR(7, 0), data, ALL), 0);
    expect("b many", svr_sb_on_b(4 + 3 * (uint64_t)k, 2, SVR_RESP_OKAY), 0);
  }
  sb_checks++;
  if (sb_line_get(CIP_ADDR(7, 0) >> 6)->nhist > 8) {
    sb_failures++;
    fprintf(stderr, "  mismatch: history above its bound\n");
  }
  fill(data, 40);
  expect("r long latest", svr_sb_on_r(200, 1, data, SVR_RESP_OKAY, 1), 0);
  fill(data, 0x99);
  expect("ar after many", svr_sb_on_ar(201, 1, CIP_ADDR(7, 0), 0, 6, 1, 0), 0);
  expect("r after many wrong", svr_sb_on_r(205, 1, data, SVR_RESP_OKAY, 1), 1);
}

/* ============================================================================
 * Quiescence walk
 * ============================================================================
 */

typedef struct {
  uint64_t addr;
  uint8_t  data[64];
} dram_line_t;

static dram_line_t dram[512];
static int dram_count;

static uint8_t *dram_at(uint64_t addr) {
  for (int i = 0; i < dram_count; i++) {
    if (dram[i].addr == addr) return dram[i].data;
  }
  dram[dram_count].addr = addr;
  memset(dram[dram_count].data, 0, 64);
  return dram[dram_count++].data;
}

/* Store a compress-in-place line as the design should */
static void dram_store_cip(int page, int line, const uint8_t *value) {
  uint8_t payload[64];
  int cls = svr_encode(value, payload);
  svr_desc_set(dram_at(CIP_DESC(page)), SVR_DF_CLS, line, (uint64_t)cls);
  memcpy(dram_at(CIP_HOME(page, line)), payload, 64);
}

static int run_walk(void) {
  int count = svr_walk_begin();
  for (int i = 0; i < count; i++) svr_walk_put(i, dram_at(svr_walk_addr(i)));
  return svr_walk_end();
}

static void test_walk(void) {
  uint8_t v1[64], v2[64], v3[64];
  setup();
  dram_count = 0;

  for (int j = 0; j < 8; j++) {
    for (int b = 0; b < 8; b++) v1[8 * j + b] = (uint8_t)(b == 0 ? 100 + j : 0);
  }
  fill(v2, 0x5c);
  for (int i = 0; i < 64; i++) v3[i] = (uint8_t)(i * 7 + 3);

  expect("walk w1", write_line(1, 1, CIP_ADDR(8, 0), v1, ALL), 0);
  expect("walk w2", write_line(3, 1, CIP_ADDR(8, 5), v2, ALL), 0);
  expect("walk w3", write_line(5, 1, BYP_ADDR(8, 2), v3, ALL), 0);
  for (int k = 0; k < 3; k++) expect("walk b", svr_sb_on_b(10 + (uint64_t)k, 1, SVR_RESP_OKAY), 0);

  dram_store_cip(8, 0, v1);
  dram_store_cip(8, 5, v2);
  memcpy(dram_at(BYP_DRAM(8, 2)), v3, 64);
  expect("walk clean", run_walk(), 0);

  /* Wrong class */
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_CLS, 5, 8);
  expect("walk class", run_walk(), 1);
  dram_store_cip(8, 5, v2);

  /* Wrong stored byte within the class */
  dram_at(CIP_HOME(8, 0))[3] ^= 1;
  expect("walk stored", run_walk(), 1);
  dram_at(CIP_HOME(8, 0))[3] ^= 1;

  /* Padding beyond the class is not checked */
  dram_at(CIP_HOME(8, 0))[40] = 0x12;
  expect("walk padding", run_walk(), 0);
  dram_at(CIP_HOME(8, 0))[40] = 0;

  /* Stray class on an untouched line, set poison bit, changed part */
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_CLS, 9, 1);
  expect("walk stray", run_walk(), 1);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_CLS, 9, 0);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_POISON, 0, 1);
  expect("walk poison", run_walk(), 1);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_POISON, 0, 0);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_PART, 0, 3);
  expect("walk part", run_walk(), 1);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_PART, 0, 0);

  /* Bypass line */
  dram_at(BYP_DRAM(8, 2))[63] ^= 0x80;
  expect("walk bypass", run_walk(), 1);
  dram_at(BYP_DRAM(8, 2))[63] ^= 0x80;

  /* Reserved class and a decode error */
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_CLS, 0, 12);
  expect("walk reserved class", run_walk(), 1);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_CLS, 0, 2);
  dram_at(CIP_HOME(8, 0))[0] = 0x03;
  expect("walk decode error", run_walk(), 1);
  dram_store_cip(8, 0, v1);
  expect("walk clean again", run_walk(), 0);

  /* A poisoned page needs its bit set and is otherwise skipped */
  expect("walk inject", svr_sb_on_inject(50, CIP_HOME(8, 5), 1), 0);
  expect("walk poison missing", run_walk(), 1);
  svr_desc_set(dram_at(CIP_DESC(8)), SVR_DF_POISON, 0, 1);
  memset(dram_at(CIP_HOME(8, 5)), 0x66, 64);
  expect("walk poisoned page", run_walk(), 0);
}

/* ============================================================================
 * Random traffic against a simple memory that follows the ordering rules
 * ============================================================================
 */

static uint64_t sb_rng = 0x2545f4914f6cdd1dull;

static uint32_t rand_below(uint32_t limit) {
  sb_rng ^= sb_rng << 13;
  sb_rng ^= sb_rng >> 7;
  sb_rng ^= sb_rng << 17;
  return (uint32_t)(sb_rng % limit);
}

#define RT_LINES 8
#define RT_IDS   4
#define RT_QUEUE 64

typedef struct {
  uint64_t due;
  uint64_t addr;
  int      sample_late;
  uint8_t  data[64];
} rt_op_t;

typedef struct {
  rt_op_t op[RT_QUEUE];
  int     head;
  int     count;
} rt_queue_t;

static uint64_t rt_addr(int index) {
  return index < RT_LINES / 2 ? CIP_ADDR(9, index) : BYP_ADDR(9, index);
}

static int rt_index(uint64_t addr) {
  for (int i = 0; i < RT_LINES; i++) {
    if (rt_addr(i) == addr) return i;
  }
  return 0;
}

/* Returns the number of mismatches; corrupt selects one R beat to damage */
static int random_traffic(int cycles, int corrupt) {
  static uint8_t memory[RT_LINES][64];
  rt_queue_t reads[RT_IDS], writes[RT_IDS];
  uint64_t last_r[RT_IDS] = {0}, last_b[RT_IDS] = {0};
  int r_beats = 0;

  setup();
  memset(memory, 0, sizeof(memory));
  memset(reads, 0, sizeof(reads));
  memset(writes, 0, sizeof(writes));
  int before = svr_sb_error_count();

  for (uint64_t cycle = 1; cycle < (uint64_t)cycles; cycle++) {
    /* Write: AW and W in one call pair, the data takes effect at W */
    if (rand_below(3) == 0) {
      int id = (int)rand_below(RT_IDS);
      rt_queue_t *queue = &writes[id];
      if (queue->count < RT_QUEUE) {
        int index = (int)rand_below(RT_LINES);
        uint8_t data[64];
        uint64_t strb = rand_below(2) ? ALL : ((uint64_t)rand_below(0xffff) << rand_below(48));
        for (int i = 0; i < 64; i++) data[i] = (uint8_t)rand_below(256);
        svr_sb_on_aw(cycle, id, rt_addr(index), 0, 6, 1, 0);
        svr_sb_on_w(cycle, data, strb, 1);
        for (int i = 0; i < 64; i++) {
          if ((strb >> i) & 1) memory[index][i] = data[i];
        }
        rt_op_t *op = &queue->op[(queue->head + queue->count++) % RT_QUEUE];
        uint64_t due = cycle + 1 + rand_below(30);
        op->due = due > last_b[id] ? due : last_b[id] + 1;
        last_b[id] = op->due;
      }
    }

    /* Reads sample early (at AR) or late (at R) */
    for (int id = 0; id < RT_IDS; id++) {
      rt_queue_t *queue = &reads[id];
      while (queue->count && queue->op[queue->head].due == cycle) {
        rt_op_t *op = &queue->op[queue->head];
        if (op->sample_late) memcpy(op->data, memory[rt_index(op->addr)], 64);
        if (corrupt && ++r_beats == corrupt) op->data[rand_below(64)] ^= 0x01;
        svr_sb_on_r(cycle, id, op->data, SVR_RESP_OKAY, 1);
        queue->head = (queue->head + 1) % RT_QUEUE;
        queue->count--;
      }
      rt_queue_t *wqueue = &writes[id];
      while (wqueue->count && wqueue->op[wqueue->head].due == cycle) {
        svr_sb_on_b(cycle, id, SVR_RESP_OKAY);
        wqueue->head = (wqueue->head + 1) % RT_QUEUE;
        wqueue->count--;
      }
    }

    if (rand_below(2) == 0) {
      int id = (int)rand_below(RT_IDS);
      rt_queue_t *queue = &reads[id];
      if (queue->count < RT_QUEUE) {
        int index = (int)rand_below(RT_LINES);
        rt_op_t *op = &queue->op[(queue->head + queue->count++) % RT_QUEUE];
        uint64_t due = cycle + 1 + rand_below(40);
        op->due = due > last_r[id] ? due : last_r[id] + 1;
        last_r[id] = op->due;
        op->addr = rt_addr(index);
        op->sample_late = (int)rand_below(2);
        memcpy(op->data, memory[index], 64);
        svr_sb_on_ar(cycle, id, op->addr, 0, 6, 1, 0);
      }
    }
  }

  /* Drain */
  for (uint64_t cycle = (uint64_t)cycles; svr_sb_pending() > 0 && cycle < (uint64_t)cycles + 200;
       cycle++) {
    for (int id = 0; id < RT_IDS; id++) {
      rt_queue_t *queue = &reads[id];
      while (queue->count && queue->op[queue->head].due <= cycle) {
        rt_op_t *op = &queue->op[queue->head];
        if (op->sample_late) memcpy(op->data, memory[rt_index(op->addr)], 64);
        svr_sb_on_r(cycle, id, op->data, SVR_RESP_OKAY, 1);
        queue->head = (queue->head + 1) % RT_QUEUE;
        queue->count--;
      }
      rt_queue_t *wqueue = &writes[id];
      while (wqueue->count && wqueue->op[wqueue->head].due <= cycle) {
        svr_sb_on_b(cycle, id, SVR_RESP_OKAY);
        wqueue->head = (wqueue->head + 1) % RT_QUEUE;
        wqueue->count--;
      }
    }
  }
  svr_sb_final_check();

  /* The final image must match the memory in a walk of the same content */
  int count = svr_walk_begin();
  for (int i = 0; i < count; i++) {
    uint64_t addr = svr_walk_addr(i);
    uint8_t line[64] = {0};
    for (int index = 0; index < RT_LINES; index++) {
      if (index < RT_LINES / 2 && addr == CIP_HOME(9, index)) svr_encode(memory[index], line);
      if (index >= RT_LINES / 2 && addr == BYP_DRAM(9, index)) memcpy(line, memory[index], 64);
    }
    if (addr == CIP_DESC(9)) {
      for (int index = 0; index < RT_LINES / 2; index++) {
        svr_desc_set(line, SVR_DF_CLS, index, (uint64_t)svr_class(memory[index]));
      }
    }
    svr_walk_put(i, line);
  }
  svr_walk_end();

  int found = svr_sb_error_count() - before;
  for (const char *msg = svr_sb_next_message(); msg[0]; msg = svr_sb_next_message()) {
    if (!corrupt) fprintf(stderr, "    %s\n", msg);
  }
  return found;
}

static void test_random_traffic(void) {
  int found = random_traffic(20000, 0);
  sb_checks++;
  if (found != 0) {
    sb_failures++;
    fprintf(stderr, "  mismatch: random traffic gave %d false reports\n", found);
  }

  /* One damaged byte in one R beat must be caught */
  for (int trial = 0; trial < 20; trial++) {
    int beat = 1 + (int)rand_below(2000);
    found = random_traffic(5000, beat);
    sb_checks++;
    if (found != 1) {
      sb_failures++;
      fprintf(stderr, "  mismatch: damaged beat %d gave %d reports, expected 1\n", beat, found);
    }
  }
}

/* ============================================================================
 * Entry
 * ============================================================================
 */

int refmodel_sb_tests(int *checks) {
  test_basic();
  test_bursts();
  test_injects();
  test_preload();
  test_remap_written();
  test_history();
  test_walk();
  test_random_traffic();
  *checks = sb_checks;
  return sb_failures;
}
