/* ============================================================================
 * svr_sb.h : host memory image and scoreboard C interface
 * ============================================================================
 */

#ifndef SVR_SB_H
#define SVR_SB_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Responses */
#define SVR_RESP_OKAY   0
#define SVR_RESP_EXOKAY 1
#define SVR_RESP_SLVERR 2
#define SVR_RESP_DECERR 3

/* Region modes */
#define SVR_MODE_BYPASS 0
#define SVR_MODE_CIP    1
#define SVR_MODE_TIERED 2

/* Options for svr_sb_set_option */
#define SVR_SB_OPT_POISON_WINDOW  0  /* cycles after a write error with either outcome */
#define SVR_SB_OPT_REQUIRE_REPORT 1  /* a data read error must reach a host response */
#define SVR_SB_OPT_VERBOSE        2  /* print each mismatch as it is found */
#define SVR_SB_OPT_MAX_HISTORY    3  /* writes kept per line before forced folding */

/* ============================================================================
 * Setup
 * ============================================================================
 */

void svr_sb_init(void);
int svr_sb_set_option(int option, int64_t value);
int svr_sb_set_region(int index, int enable, int mode, uint64_t base_page, uint64_t limit_page,
                      uint32_t frame_base, uint32_t desc_base);
void svr_sb_preload_line(uint64_t dram_addr, const uint8_t data[64]);
void svr_sb_clear(uint64_t cycle, uint64_t host_addr);

/* ============================================================================
 * Port handshakes; each returns the number of new mismatches
 * ============================================================================
 */

int svr_sb_on_aw(uint64_t cycle, int id, uint64_t addr, int len, int size, int burst, int user);
int svr_sb_on_w(uint64_t cycle, const uint8_t data[64], uint64_t strb, int last);
int svr_sb_on_b(uint64_t cycle, int id, int resp);
int svr_sb_on_ar(uint64_t cycle, int id, uint64_t addr, int len, int size, int burst, int user);
int svr_sb_on_r(uint64_t cycle, int id, const uint8_t data[64], int resp, int last);

/* Downstream error injected on a memory-port response at a DRAM address */
int svr_sb_on_inject(uint64_t cycle, uint64_t dram_addr, int is_write);

/* ============================================================================
 * Status
 * ============================================================================
 */

int svr_sb_error_count(void);
const char *svr_sb_next_message(void);
int svr_sb_pending(void);
int svr_sb_check_overdue(uint64_t cycle, uint64_t bound);
int svr_sb_final_check(void);
/* R beats checked, writes applied, B checked, injects, forced folds,
 * collapsed value sets, walk lines checked, walk pages skipped */
void svr_sb_stats(uint64_t counts[8]);

/* ============================================================================
 * Quiescence walk
 * ============================================================================
 */

int svr_walk_begin(void);
uint64_t svr_walk_addr(int index);
void svr_walk_put(int index, const uint8_t data[64]);
int svr_walk_end(void);

#ifdef __cplusplus
}
#endif

#endif
