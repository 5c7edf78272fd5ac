/* ============================================================================
 * svr_sb_dpi.c : DPI-C glue for the scoreboard and walk
 * ============================================================================
 */

#include "svdpi.h"
#include "svr_model.h"
#include "svr_sb.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Setup
 * ============================================================================
 */

void svr_sb_reset(void) { svr_sb_init(); }

int svr_sb_option(int option, long long value) { return svr_sb_set_option(option, value); }

int svr_sb_region(int index, int enable, int mode, long long base_page, long long limit_page,
                  int frame_base, int desc_base) {
  return svr_sb_set_region(index, enable, mode, (uint64_t)base_page, (uint64_t)limit_page,
                           (uint32_t)frame_base, (uint32_t)desc_base);
}

void svr_sb_preload(long long dram_addr, const svBitVecVal *data) {
  uint8_t bytes[SVR_LINE_BYTES];
  svr_vec_to_bytes(data, bytes);
  svr_sb_preload_line((uint64_t)dram_addr, bytes);
}

void svr_sb_page_clear(long long cycle, long long host_addr) {
  svr_sb_clear((uint64_t)cycle, (uint64_t)host_addr);
}

/* ============================================================================
 * Port handshakes
 * ============================================================================
 */

int svr_sb_aw(long long cycle, int id, long long addr, int len, int size, int burst, int user) {
  return svr_sb_on_aw((uint64_t)cycle, id, (uint64_t)addr, len, size, burst, user);
}

int svr_sb_w(long long cycle, const svBitVecVal *data, long long strb, int last) {
  uint8_t bytes[SVR_LINE_BYTES];
  svr_vec_to_bytes(data, bytes);
  return svr_sb_on_w((uint64_t)cycle, bytes, (uint64_t)strb, last);
}

int svr_sb_b(long long cycle, int id, int resp) { return svr_sb_on_b((uint64_t)cycle, id, resp); }

int svr_sb_ar(long long cycle, int id, long long addr, int len, int size, int burst, int user) {
  return svr_sb_on_ar((uint64_t)cycle, id, (uint64_t)addr, len, size, burst, user);
}

int svr_sb_r(long long cycle, int id, const svBitVecVal *data, int resp, int last) {
  uint8_t bytes[SVR_LINE_BYTES];
  svr_vec_to_bytes(data, bytes);
  return svr_sb_on_r((uint64_t)cycle, id, bytes, resp, last);
}

int svr_sb_inject(long long cycle, long long dram_addr, int is_write) {
  return svr_sb_on_inject((uint64_t)cycle, (uint64_t)dram_addr, is_write);
}

/* ============================================================================
 * Tiered mode
 * ============================================================================
 */

void svr_sb_tier_pool_set(int frame_base, int frame_limit, int chunk_base, int chunk_limit,
                          int stack_base, int stack_size, int bank_lsb) {
  svr_sb_tier_pool((uint32_t)frame_base, (uint32_t)frame_limit, (uint32_t)chunk_base,
                   (uint32_t)chunk_limit, (uint32_t)stack_base, stack_size, bank_lsb);
}

void svr_sb_tier_ring_set(int part, int base, int size) {
  svr_sb_tier_ring(part, (uint32_t)base, (uint32_t)size);
}

void svr_sb_tier_quota_set(int part, int frame_quota, int frame_rsv, int chunk_quota,
                           int chunk_rsv) {
  svr_sb_tier_quota(part, (uint32_t)frame_quota, (uint32_t)frame_rsv, (uint32_t)chunk_quota,
                    (uint32_t)chunk_rsv);
}

void svr_sb_tier_push(int chunk_pool, long long count) {
  svr_sb_tier_pushed(chunk_pool, (uint64_t)count);
}

void svr_sb_tier_may_poison(long long cycle, long long host_addr, int line_lost) {
  svr_sb_tier_taint((uint64_t)cycle, (uint64_t)host_addr, line_lost);
}

void svr_sb_tier_stack_set(int stack, int count, int lost) {
  svr_sb_tier_stack(stack, (uint32_t)count, (uint32_t)lost);
}

void svr_sb_tier_usage_set(int part, int frames, int chunks) {
  svr_sb_tier_usage(part, (uint32_t)frames, (uint32_t)chunks);
}

/* ============================================================================
 * Status
 * ============================================================================
 */

int svr_sb_errors(void) { return svr_sb_error_count(); }

const char *svr_sb_message(void) { return svr_sb_next_message(); }

int svr_sb_outstanding(void) { return svr_sb_pending(); }

int svr_sb_overdue(long long cycle, long long bound) {
  return svr_sb_check_overdue((uint64_t)cycle, (uint64_t)bound);
}

long long svr_sb_wr_longest(void) {
  uint64_t over;
  return (long long)svr_sb_write_waits(0, &over);
}

int svr_sb_wr_over(long long bound) {
  uint64_t over;
  svr_sb_write_waits((uint64_t)bound, &over);
  return (int)over;
}

int svr_sb_final(void) { return svr_sb_final_check(); }

long long svr_sb_count(int which) {
  uint64_t counts[8];
  svr_sb_stats(counts);
  return which >= 0 && which < 8 ? (long long)counts[which] : -1;
}

/* ============================================================================
 * Quiescence walk
 * ============================================================================
 */

int svr_sb_walk_begin(void) { return svr_walk_begin(); }

long long svr_sb_walk_addr(int index) { return (long long)svr_walk_addr(index); }

void svr_sb_walk_put(int index, const svBitVecVal *data) {
  uint8_t bytes[SVR_LINE_BYTES];
  svr_vec_to_bytes(data, bytes);
  svr_walk_put(index, bytes);
}

int svr_sb_walk_more(void) { return svr_walk_more(); }

int svr_sb_walk_end(void) { return svr_walk_end(); }

#ifdef __cplusplus
}
#endif
