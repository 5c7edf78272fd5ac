/* ============================================================================
 * svr_sb_int.h : scoreboard internal state
 * ============================================================================
 */

#ifndef SVR_SB_INT_H
#define SVR_SB_INT_H

#include <stdint.h>

#include "svr_model.h"
#include "svr_sb.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SB_NUM_REGIONS   16
#define SB_NUM_IDS       256
#define SB_DRAM_MASK     ((UINT64_C(1) << 36) - 1)
#define SB_NEVER         UINT64_MAX
#define SB_ALL_BYTES     UINT64_MAX
#define SB_MAX_VALUES    64

/* ============================================================================
 * Regions
 * ============================================================================
 */

typedef struct {
  int      enable;
  int      mode;
  uint64_t base_page;
  uint64_t limit_page;
  uint32_t frame_base;
  uint32_t desc_base;
} sb_region_t;

/* Where a host line lives */
typedef struct {
  int      region;      /* -1: no enabled region */
  int      mode;
  uint64_t page_index;
  int      line_index;
  uint64_t data_addr;   /* bypass line or home slot */
  uint64_t desc_addr;   /* compress in place only */
} sb_map_t;

/* ============================================================================
 * Line values and write history
 * ============================================================================
 */

/* A possible content of a line; unknown bytes match anything, and err marks
 * a stored line that fails to decode */
typedef struct {
  uint8_t  data[SVR_LINE_BYTES];
  uint64_t known;
  int      err;
} sb_value_t;

enum { SB_WS_PENDING, SB_WS_APPLIED, SB_WS_DROPPED, SB_WS_UNCERTAIN };
enum { SB_WK_WRITE, SB_WK_TAINT };

typedef struct {
  uint64_t serial;
  uint64_t cycle;
  uint64_t burst;
  uint64_t strb;
  int      kind;
  int      status;
  uint8_t  data[SVR_LINE_BYTES];
} sb_entry_t;

typedef struct {
  uint64_t    key;        /* host line number */
  sb_map_t    map;
  sb_value_t  base;       /* after every folded write */
  sb_entry_t *hist;
  int         nhist;
  int         caphist;
  uint64_t   *reads;      /* AR cycles of read beats in flight */
  int         nreads;
  int         capreads;
} sb_line_t;

typedef struct {
  uint64_t key;           /* host page number */
  uint64_t poison_cycle;  /* SB_NEVER when not poisoned */
  int      poison_hard;   /* poisoned before traffic */
  int      wb_error;
  uint8_t  initial_desc[SVR_LINE_BYTES];
  uint64_t taint_cycle;   /* tiered: may be poisoned from here, SB_NEVER if not */
  uint32_t writers;       /* tiered: partitions that wrote the page */
} sb_page_t;

/* Candidate values of a line, deduplicated */
typedef struct {
  sb_value_t v[SB_MAX_VALUES];
  int        n;
  int        collapsed;
} sb_valset_t;

/* ============================================================================
 * Tiered-mode configuration and status for the walk
 * ============================================================================
 */

#define SB_NUM_PARTS   16
#define SB_NUM_STACKS  51
#define SB_FRAME_LISTS 17

typedef struct {
  int      pool_set;
  uint32_t frame_base, frame_limit;
  uint32_t chunk_base, chunk_limit;
  uint32_t stack_base;
  int      stack_size;
  int      bank_lsb;
  uint32_t ring_base[SB_NUM_PARTS];
  uint32_t ring_size[SB_NUM_PARTS];
  uint32_t quota[2][SB_NUM_PARTS];     /* frames, chunks */
  uint32_t rsv[2][SB_NUM_PARTS];
  uint64_t pushed[2];
  int      status_set;
  uint32_t stack_count[SB_NUM_STACKS];
  uint32_t stack_lost[SB_NUM_STACKS];
  int      usage_set[SB_NUM_PARTS];
  uint32_t usage[2][SB_NUM_PARTS];
  int64_t  space_err;
  int64_t  ring_lost;
} sb_tier_t;

extern sb_tier_t sb_tier;

/* ============================================================================
 * Shared between the scoreboard and the walk
 * ============================================================================
 */

extern sb_region_t sb_regions[SB_NUM_REGIONS];

sb_map_t sb_map_host_line(uint64_t host_line);
sb_line_t *sb_line_get(uint64_t host_line);
sb_page_t *sb_page_get(uint64_t host_page, const sb_map_t *map);
int sb_line_count(void);
sb_line_t *sb_line_at(int index);
const uint8_t *sb_preload_get(uint64_t dram_addr);
void sb_values_final(sb_line_t *line, sb_valset_t *set);
int sb_value_matches(const sb_value_t *value, const uint8_t data[SVR_LINE_BYTES]);
int sb_reads_outstanding(void);
void sb_stat_add(int index, uint64_t count);
void sb_report(const char *fmt, ...)
#ifdef __GNUC__
    __attribute__((format(printf, 1, 2)))
#endif
    ;

#ifdef __cplusplus
}
#endif

#endif
