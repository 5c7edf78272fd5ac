/* ============================================================================
 * tb_move_lines.c : test lines of a given natural class
 * ============================================================================
 */

#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "svr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

void tb_move_seed(int seed) {
  state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed << 17);
  if (state == 0) state = 1;
  for (int i = 0; i < 16; i++) (void)next_random();
}

static void put_le(uint8_t *bytes, int size, uint64_t value) {
  for (int b = 0; b < size; b++) bytes[b] = (uint8_t)(value >> (8 * b));
}

/* Base plus deltas that fit d bytes, over elements of k bytes */
static void base_delta(uint8_t line[SVR_LINE_BYTES], int k, int d) {
  uint64_t base = next_random();
  put_le(line, k, base);
  for (int j = 1; j < SVR_LINE_BYTES / k; j++) {
    int64_t delta = (int64_t)(next_random() << (64 - 8 * d)) >> (64 - 8 * d);
    put_le(line + k * j, k, base + (uint64_t)delta);
  }
}

/* Line of natural class cls; returns 0, or -1 when none was found */
int tb_move_line(int cls, svBitVecVal *vec) {
  uint8_t line[SVR_LINE_BYTES];
  for (int tries = 0; tries < 1000; tries++) {
    memset(line, 0, sizeof(line));
    switch (cls) {
      case 0:
        break;
      case 1: {
        uint64_t value = next_random();
        for (int j = 0; j < 8; j++) put_le(line + 8 * j, 8, value);
        break;
      }
      case 2:
        base_delta(line, 8, 1);
        break;
      case 3:
        if (next_random() & 1) base_delta(line, 8, 2);
        else base_delta(line, 4, 1);
        break;
      case 5:
        switch (next_random() % 3) {
          case 0: base_delta(line, 8, 4); break;
          case 1: base_delta(line, 4, 2); break;
          default: base_delta(line, 2, 1); break;
        }
        break;
      default:
        for (int j = 0; j < 8; j++) put_le(line + 8 * j, 8, next_random());
        break;
    }
    if (svr_class(line) == cls) {
      svr_bytes_to_vec(line, vec);
      return 0;
    }
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
