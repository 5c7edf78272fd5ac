/* ============================================================================
 * svr_walk.c : quiescence walk of descriptors and stored lines
 * ============================================================================
 */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svr_sb_int.h"

/* ============================================================================
 * Walk items
 * ============================================================================
 */

/* A compress-in-place page needs its descriptor and 64 home slots, a bypass
 * line its own DRAM line */
typedef struct {
  uint64_t key;       /* host page (CIP) or host line (bypass) */
  int      cip;
  int      first;     /* index of its first DRAM line */
} walk_item_t;

static walk_item_t *items;
static int          item_count;
static uint64_t    *addrs;
static uint8_t     *lines;
static uint8_t     *have;
static int          addr_count;

static int key_compare(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

static void walk_reset(void) {
  free(items);
  free(addrs);
  free(lines);
  free(have);
  items = NULL;
  addrs = NULL;
  lines = NULL;
  have = NULL;
  item_count = addr_count = 0;
}

int svr_walk_begin(void) {
  walk_reset();

  /* Keys with bit 63 set are compress-in-place pages */
  int total = sb_line_count();
  uint64_t *keys = (uint64_t *)malloc((size_t)(total + 1) * sizeof(uint64_t));
  int nkeys = 0;
  if (!keys) abort();
  for (int i = 0; i < total; i++) {
    sb_line_t *line = sb_line_at(i);
    if (line->map.region < 0) continue;
    if (line->map.mode == SVR_MODE_CIP) {
      keys[nkeys++] = (line->key >> 6) | (UINT64_C(1) << 63);
    } else if (line->map.mode == SVR_MODE_BYPASS) {
      keys[nkeys++] = line->key;
    }
  }
  qsort(keys, (size_t)nkeys, sizeof(uint64_t), key_compare);

  items = (walk_item_t *)malloc((size_t)(nkeys + 1) * sizeof(walk_item_t));
  addrs = (uint64_t *)malloc((size_t)(65 * nkeys + 1) * sizeof(uint64_t));
  if (!items || !addrs) abort();
  for (int k = 0; k < nkeys; k++) {
    if (k > 0 && keys[k] == keys[k - 1]) continue;
    walk_item_t *item = &items[item_count++];
    item->cip = (int)(keys[k] >> 63);
    item->key = keys[k] & ~(UINT64_C(1) << 63);
    item->first = addr_count;
    if (item->cip) {
      sb_map_t map = sb_map_host_line(item->key << 6);
      addrs[addr_count++] = map.desc_addr;
      for (int i = 0; i < SVR_PAGE_LINES; i++) {
        addrs[addr_count++] = sb_map_host_line((item->key << 6) | (uint64_t)i).data_addr;
      }
    } else {
      addrs[addr_count++] = sb_map_host_line(item->key).data_addr;
    }
  }
  free(keys);

  lines = (uint8_t *)calloc((size_t)addr_count + 1, SVR_LINE_BYTES);
  have = (uint8_t *)calloc((size_t)addr_count + 1, 1);
  if (!lines || !have) abort();
  return addr_count;
}

uint64_t svr_walk_addr(int index) {
  return index >= 0 && index < addr_count ? addrs[index] : 0;
}

void svr_walk_put(int index, const uint8_t data[SVR_LINE_BYTES]) {
  if (index < 0 || index >= addr_count) return;
  memcpy(lines + (size_t)index * SVR_LINE_BYTES, data, SVR_LINE_BYTES);
  have[index] = 1;
}

/* ============================================================================
 * Checks
 * ============================================================================
 */

static int first_difference(const uint8_t *a, const uint8_t *b, int count) {
  for (int i = 0; i < count; i++) {
    if (a[i] != b[i]) return i;
  }
  return -1;
}

static int set_matches(const sb_valset_t *set, const uint8_t data[SVR_LINE_BYTES]) {
  for (int k = 0; k < set->n; k++) {
    if (sb_value_matches(&set->v[k], data)) return 1;
  }
  return 0;
}

static void walk_bypass_line(const walk_item_t *item) {
  sb_line_t *line = sb_line_get(item->key);
  sb_valset_t set;
  const uint8_t *dram = lines + (size_t)item->first * SVR_LINE_BYTES;

  sb_values_final(line, &set);
  sb_stat_add(6, 1);
  if (!set_matches(&set, dram)) {
    int diff = first_difference(dram, set.v[0].data, SVR_LINE_BYTES);
    sb_report("walk: bypass line 0x%llx at DRAM 0x%09llx differs from the image at byte %d",
              (unsigned long long)(item->key << 6), (unsigned long long)addrs[item->first],
              diff);
  }
}

/* Descriptor bits other than cls and poison keep the value read */
static void walk_desc_fields(uint64_t host_page, const uint8_t *desc, const uint8_t *initial) {
  for (unsigned bit = 256; bit < 512; bit++) {
    if (bit == 257) continue;
    if (svr_bits_get(desc, bit, 1) != svr_bits_get(initial, bit, 1)) {
      sb_report("walk: page 0x%llx descriptor bit %u changed in compress-in-place mode",
                (unsigned long long)host_page, bit);
      return;
    }
  }
}

static void walk_cip_line(uint64_t host_page, int index, int cls, const uint8_t *home) {
  sb_line_t *line = sb_line_get((host_page << 6) | (uint64_t)index);
  sb_valset_t set;
  uint8_t stored[SVR_LINE_BYTES], decoded[SVR_LINE_BYTES], payload[SVR_LINE_BYTES];
  unsigned long long addr = (unsigned long long)((host_page << 12) | ((uint64_t)index << 6));

  /* Narrow classes occupy bytes 0 to 31 of the home slot */
  memcpy(stored, home, SVR_LINE_BYTES);
  if (cls >= 1 && cls <= 4) memset(stored + 32, 0, 32);
  int decode_error = svr_decode(cls, stored, decoded);

  sb_values_final(line, &set);
  sb_stat_add(6, 1);
  int err_allowed = 0;
  for (int k = 0; k < set.n; k++) err_allowed |= set.v[k].err;

  if (decode_error) {
    if (!err_allowed) {
      sb_report("walk: line 0x%llx class %d home slot fails to decode (byte 0 = %02x)", addr,
                cls, stored[0]);
    }
    return;
  }

  /* One fully known value: class, content and stored bytes are exact */
  if (set.n == 1 && set.v[0].known == SB_ALL_BYTES && !set.v[0].err) {
    int expected = svr_encode(set.v[0].data, payload);
    if (cls != expected) {
      sb_report("walk: line 0x%llx has class %d, expected %d for its final value", addr, cls,
                expected);
      return;
    }
    int diff = first_difference(decoded, set.v[0].data, SVR_LINE_BYTES);
    if (diff >= 0) {
      sb_report("walk: line 0x%llx decodes with byte %d = %02x, expected %02x", addr, diff,
                decoded[diff], set.v[0].data[diff]);
      return;
    }
    diff = first_difference(stored, payload, 8 * cls);
    if (diff >= 0) {
      sb_report("walk: line 0x%llx class %d stored byte %d = %02x, natural encoding has %02x",
                addr, cls, diff, stored[diff], payload[diff]);
    }
    return;
  }

  /* Several candidates: the content must be one of them at its own class */
  if (!set_matches(&set, decoded)) {
    sb_report("walk: line 0x%llx decodes to none of %d possible values", addr, set.n);
  } else if (svr_class(decoded) != cls) {
    sb_report("walk: line 0x%llx has class %d, its content has class %d", addr, cls,
              svr_class(decoded));
  }
}

static void walk_cip_page(const walk_item_t *item, uint64_t *skipped) {
  uint64_t host_page = item->key;
  sb_map_t map = sb_map_host_line(host_page << 6);
  sb_page_t *page = sb_page_get(host_page, &map);
  const uint8_t *desc = lines + (size_t)item->first * SVR_LINE_BYTES;

  /* A failed write-back leaves DRAM stale by design */
  if (page->wb_error) {
    (*skipped)++;
    sb_stat_add(7, 1);
    return;
  }

  int poisoned = page->poison_cycle != SB_NEVER;
  if ((int)svr_desc_get(desc, SVR_DF_POISON, 0) != poisoned) {
    sb_report("walk: page 0x%llx poison bit is %d, expected %d",
              (unsigned long long)host_page, (int)svr_desc_get(desc, SVR_DF_POISON, 0),
              poisoned);
  }
  walk_desc_fields(host_page, desc, page->initial_desc);
  if (poisoned) return;

  for (int i = 0; i < SVR_PAGE_LINES; i++) {
    int cls = (int)svr_desc_get(desc, SVR_DF_CLS, i);
    if (cls > SVR_CLASS_RAW) {
      sb_report("walk: line 0x%llx has reserved class %d",
                (unsigned long long)((host_page << 12) | ((uint64_t)i << 6)), cls);
      continue;
    }
    walk_cip_line(host_page, i, cls, lines + (size_t)(item->first + 1 + i) * SVR_LINE_BYTES);
  }
}

int svr_walk_end(void) {
  int before = svr_sb_error_count();
  uint64_t skipped = 0;

  if (svr_sb_pending() > 0) {
    sb_report("walk: %d bursts still outstanding", svr_sb_pending());
  }
  for (int i = 0; i < addr_count; i++) {
    if (!have[i]) {
      sb_report("walk: DRAM line 0x%09llx was not supplied", (unsigned long long)addrs[i]);
      walk_reset();
      return svr_sb_error_count() - before;
    }
  }

  for (int k = 0; k < item_count; k++) {
    if (items[k].cip) {
      walk_cip_page(&items[k], &skipped);
    } else {
      walk_bypass_line(&items[k]);
    }
  }

  if (skipped) printf("svr_sb: walk skipped %llu pages after write-back errors\n",
                      (unsigned long long)skipped);
  walk_reset();
  return svr_sb_error_count() - before;
}
