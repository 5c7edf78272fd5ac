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
#define SVR_SB_OPT_TIER_SPACE     4  /* a tiered write may be refused for space (code 13) */
#define SVR_SB_OPT_TIER_RING_LOST 5  /* ring entries may be lost, ring bits are not checked */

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
/* Longest AW-to-B wait of the completed writes, and how many exceeded bound */
uint64_t svr_sb_write_waits(uint64_t bound, uint64_t *over);
int svr_sb_final_check(void);
/* R beats checked, writes applied, B checked, injects, forced folds,
 * collapsed value sets, walk lines checked, walk pages skipped */
void svr_sb_stats(uint64_t counts[8]);

/* ============================================================================
 * Tiered mode
 * ============================================================================
 */

/* Pools, stacks and rings as programmed; tiered descriptors are read as
 * software sees them, so these only feed the walk's accounting */
void svr_sb_tier_pool(uint32_t frame_base, uint32_t frame_limit, uint32_t chunk_base,
                      uint32_t chunk_limit, uint32_t stack_base, int stack_size, int bank_lsb);
void svr_sb_tier_ring(int part, uint32_t base, uint32_t size);
void svr_sb_tier_quota(int part, uint32_t frame_quota, uint32_t frame_rsv, uint32_t chunk_quota,
                       uint32_t chunk_rsv);
void svr_sb_tier_pushed(int chunk_pool, uint64_t count);

/* A page that may be poisoned from this cycle on (an error injected on its
 * storage); line_lost also makes the addressed line unknown */
void svr_sb_tier_taint(uint64_t cycle, uint64_t host_addr, int line_lost);

/* Status read after CMD_POOL_SYNC, before the walk */
void svr_sb_tier_stack(int stack, uint32_t count, uint32_t lost);
void svr_sb_tier_usage(int part, uint32_t frames, uint32_t chunks);

/* ============================================================================
 * Quiescence walk
 * ============================================================================
 */

int svr_walk_begin(void);
uint64_t svr_walk_addr(int index);
void svr_walk_put(int index, const uint8_t data[64]);
/* Storage lines of tiered pages and stack lines, once the descriptors are
 * in; returns the new address count */
int svr_walk_more(void);
int svr_walk_end(void);

#ifdef __cplusplus
}
#endif

#endif
