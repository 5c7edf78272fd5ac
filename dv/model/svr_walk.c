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
 * line its own DRAM line. A tiered page needs its descriptor first and its
 * frame or chunks in a second round. */
enum { WALK_BYPASS, WALK_CIP, WALK_TIER };

typedef struct {
  uint64_t key;       /* host page (CIP, tiered) or host line (bypass) */
  int      kind;
  int      first;     /* index of its first DRAM line */
  int      storage;   /* tiered: index of its first storage line, -1 before the round */
  int      region;
} walk_item_t;

/* Stack lines follow the tiered storage lines */
static int stack_first[SB_NUM_STACKS];
static int more_done;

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
  more_done = 0;
}

static void *walk_grow(void *ptr, size_t count, size_t elem) {
  void *grown = realloc(ptr, (count + 1) * elem);
  if (!grown) abort();
  return grown;
}

/* Tiered regions are walked whole, up to a bound on their size */
#define WALK_TIER_MAX_PAGES 65536

static int tier_pages(int r) {
  const sb_region_t *region = &sb_regions[r];
  if (!region->enable || region->mode != SVR_MODE_TIERED) return 0;
  uint64_t pages = region->limit_page - region->base_page + 1;
  return pages > WALK_TIER_MAX_PAGES ? WALK_TIER_MAX_PAGES : (int)pages;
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

  int tier_total = 0;
  for (int r = 0; r < SB_NUM_REGIONS; r++) tier_total += tier_pages(r);

  items = (walk_item_t *)malloc((size_t)(nkeys + tier_total + 1) * sizeof(walk_item_t));
  addrs = (uint64_t *)malloc((size_t)(65 * nkeys + tier_total + 1) * sizeof(uint64_t));
  if (!items || !addrs) abort();
  for (int k = 0; k < nkeys; k++) {
    if (k > 0 && keys[k] == keys[k - 1]) continue;
    walk_item_t *item = &items[item_count++];
    item->kind = (int)(keys[k] >> 63) ? WALK_CIP : WALK_BYPASS;
    item->key = keys[k] & ~(UINT64_C(1) << 63);
    item->first = addr_count;
    item->storage = -1;
    item->region = -1;
    if (item->kind == WALK_CIP) {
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

  /* Every descriptor of every tiered region; an overlapped page belongs to
   * the lower entry */
  for (int r = 0; r < SB_NUM_REGIONS; r++) {
    int pages = tier_pages(r);
    for (int page = 0; page < pages; page++) {
      uint64_t host_page = sb_regions[r].base_page + (uint64_t)page;
      sb_map_t map = sb_map_host_line(host_page << 6);
      if (map.region != r) continue;
      walk_item_t *item = &items[item_count++];
      item->kind = WALK_TIER;
      item->key = host_page;
      item->first = addr_count;
      item->storage = -1;
      item->region = r;
      addrs[addr_count++] = map.desc_addr;
    }
  }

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

static uint64_t stack_addr(int stack, uint32_t entry) {
  return ((uint64_t)sb_tier.stack_base * 4096 + ((uint64_t)stack << (sb_tier.stack_size + 2)) +
          4 * (uint64_t)entry) & SB_DRAM_MASK;
}

int svr_walk_more(void) {
  int before = addr_count;
  int extra = 0;

  if (more_done) return addr_count;
  more_done = 1;
  for (int k = 0; k < item_count; k++) {
    if (items[k].kind != WALK_TIER) continue;
    const uint8_t *desc = lines + (size_t)items[k].first * SVR_LINE_BYTES;
    if (!have[items[k].first]) continue;
    extra += svr_desc_get(desc, SVR_DF_TIER, 0) ? SVR_PAGE_LINES : 8 * SVR_NUM_CHUNKS;
  }
  for (int s = 0; s < SB_NUM_STACKS; s++) extra += (int)((sb_tier.stack_count[s] + 15) / 16);

  addrs = (uint64_t *)walk_grow(addrs, (size_t)(addr_count + extra), sizeof(uint64_t));
  for (int k = 0; k < item_count; k++) {
    walk_item_t *item = &items[k];
    if (item->kind != WALK_TIER || !have[item->first]) continue;
    const uint8_t *desc = lines + (size_t)item->first * SVR_LINE_BYTES;
    item->storage = addr_count;
    if (svr_desc_get(desc, SVR_DF_TIER, 0)) {
      uint64_t frame = (uint64_t)svr_desc_get(desc, SVR_DF_CHUNK, 0) * SVR_CHUNK_BYTES;
      for (int i = 0; i < SVR_PAGE_LINES; i++) {
        addrs[addr_count++] = (frame + 64 * (uint64_t)i) & SB_DRAM_MASK;
      }
    } else {
      for (int c = 0; c < SVR_NUM_CHUNKS; c++) {
        uint64_t chunk = (uint64_t)svr_desc_get(desc, SVR_DF_CHUNK, c) * SVR_CHUNK_BYTES;
        for (int j = 0; j < 8; j++) addrs[addr_count++] = (chunk + 64 * (uint64_t)j) & SB_DRAM_MASK;
      }
    }
  }
  for (int s = 0; s < SB_NUM_STACKS; s++) {
    stack_first[s] = addr_count;
    for (uint32_t line = 0; line < (sb_tier.stack_count[s] + 15) / 16; line++) {
      addrs[addr_count++] = stack_addr(s, 16 * line);
    }
  }

  lines = (uint8_t *)walk_grow(lines, (size_t)addr_count * SVR_LINE_BYTES, 1);
  have = (uint8_t *)walk_grow(have, (size_t)addr_count, 1);
  memset(have + before, 0, (size_t)(addr_count - before));
  return addr_count;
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

/* ============================================================================
 * Tiered pages and allocator accounting
 * ============================================================================
 */

/* Storage owned by a descriptor or held in a stack, in 512-byte units */
typedef struct {
  uint64_t unit;
  uint64_t owner;   /* host page, or stack number with bit 63 set */
} walk_own_t;

static walk_own_t *owns;
static int         own_count;
static int         own_cap;

static void own_add(uint64_t unit, uint64_t owner) {
  if (own_count == own_cap) {
    own_cap = own_cap ? 2 * own_cap : 1024;
    owns = (walk_own_t *)walk_grow(owns, (size_t)own_cap, sizeof(walk_own_t));
  }
  owns[own_count].unit = unit;
  owns[own_count].owner = owner;
  own_count++;
}

static int own_compare(const void *a, const void *b) {
  const walk_own_t *x = (const walk_own_t *)a, *y = (const walk_own_t *)b;
  return x->unit < y->unit ? -1 : x->unit > y->unit;
}

static const char *owner_text(uint64_t owner, char *text, size_t size) {
  if (owner >> 63) {
    snprintf(text, size, "stack %d", (int)(owner & 0xff));
  } else {
    snprintf(text, size, "page 0x%llx", (unsigned long long)owner);
  }
  return text;
}

static int chunk_half(uint32_t ptr) {
  if (sb_tier.bank_lsb < 9) return 0;
  return (int)((((uint64_t)ptr * SVR_CHUNK_BYTES) >> sb_tier.bank_lsb) & 1);
}

static int frame_in_pool(uint32_t ptr) {
  uint32_t frame = ptr >> 3;
  return (ptr & 7u) == 0 && frame >= sb_tier.frame_base && frame <= sb_tier.frame_limit;
}

static int chunk_in_pool(uint32_t ptr) {
  return ptr >= sb_tier.chunk_base && ptr <= sb_tier.chunk_limit;
}

typedef struct {
  uint32_t frames[SB_NUM_PARTS];
  uint32_t chunks[SB_NUM_PARTS];
  uint32_t ringed[SB_NUM_PARTS];
  int      unsure;   /* pages skipped after write-back errors */
} walk_tier_sum_t;

static void walk_tier_line(uint64_t host_page, int index, const uint8_t *desc,
                           const uint8_t *storage) {
  sb_line_t *line = sb_line_get((host_page << 6) | (uint64_t)index);
  sb_valset_t set;
  uint8_t decoded[SVR_LINE_BYTES];
  unsigned long long addr = (unsigned long long)((host_page << 12) | ((uint64_t)index << 6));

  int decode_error = svr_tier_line(desc, storage, index, decoded);
  sb_values_final(line, &set);
  sb_stat_add(6, 1);
  int err_allowed = 0;
  for (int k = 0; k < set.n; k++) err_allowed |= set.v[k].err;
  if (decode_error) {
    if (!err_allowed) {
      sb_report("walk: tiered line 0x%llx (tier %d, class %d) fails to decode", addr,
                (int)svr_desc_get(desc, SVR_DF_TIER, 0), (int)svr_desc_get(desc, SVR_DF_CLS, index));
    }
    return;
  }
  if (!set_matches(&set, decoded)) {
    const sb_value_t *value = &set.v[0];
    int first = -1;
    for (int i = 0; i < SVR_LINE_BYTES && first < 0; i++) {
      if (((value->known >> i) & 1) && value->data[i] != decoded[i]) first = i;
    }
    sb_report("walk: tiered line 0x%llx (tier %d, class %d) decodes to none of %d values, "
              "byte %d = %02x expected %02x",
              addr, (int)svr_desc_get(desc, SVR_DF_TIER, 0),
              (int)svr_desc_get(desc, SVR_DF_CLS, index), set.n, first,
              first >= 0 ? decoded[first] : 0, first >= 0 ? value->data[first] : 0);
  }
}

static void walk_tier_page(const walk_item_t *item, walk_tier_sum_t *sum) {
  uint64_t host_page = item->key;
  sb_map_t map = sb_map_host_line(host_page << 6);
  sb_page_t *page = sb_page_get(host_page, &map);
  const uint8_t *desc = lines + (size_t)item->first * SVR_LINE_BYTES;
  static uint8_t storage[SVR_NUM_CHUNKS * SVR_CHUNK_BYTES];
  char text[512];

  if (page->wb_error) {
    sum->unsure = 1;
    sb_stat_add(7, 1);
    return;
  }

  int tier = (int)svr_desc_get(desc, SVR_DF_TIER, 0);
  int part = (int)svr_desc_get(desc, SVR_DF_PART, 0);
  int chunks = tier ? 1 : svr_tier_chunk_count(desc);
  int ring = (int)svr_desc_get(desc, SVR_DF_RING, 0);
  if (svr_tier_layout_check(desc, text, sizeof(text))) {
    sb_report("walk: tiered page 0x%llx layout: %s", (unsigned long long)host_page, text);
    return;
  }

  /* Owner, ring bit and storage ownership */
  if (tier || chunks > 0) {
    uint32_t allowed = page->writers;
    if ((svr_desc_get(page->initial_desc, SVR_DF_TIER, 0) ||
         svr_tier_chunk_count(page->initial_desc) > 0)) {
      allowed |= 1u << svr_desc_get(page->initial_desc, SVR_DF_PART, 0);
    }
    if (!((allowed >> part) & 1)) {
      sb_report("walk: tiered page 0x%llx is owned by partition %d, written by mask 0x%04x",
                (unsigned long long)host_page, part, allowed);
    }
  }
  if (!sb_tier.ring_lost) {
    if (tier && !ring) {
      sb_report("walk: uncompressed page 0x%llx has its ring bit clear",
                (unsigned long long)host_page);
    }
    if (!tier && ring) {
      sb_report("walk: compressed page 0x%llx has its ring bit set", (unsigned long long)host_page);
    }
  }
  if (tier && ring) sum->ringed[part]++;

  if (tier) {
    uint32_t frame = (uint32_t)svr_desc_get(desc, SVR_DF_CHUNK, 0);
    if (sb_tier.pool_set && !frame_in_pool(frame)) {
      sb_report("walk: page 0x%llx frame pointer 0x%x outside the frame pool",
                (unsigned long long)host_page, frame);
    }
    for (int u = 0; u < 8; u++) own_add((uint64_t)frame + (uint64_t)u, host_page);
    sum->frames[part]++;
  } else {
    for (int k = 0; k < chunks; k++) {
      uint32_t ptr = (uint32_t)svr_desc_get(desc, SVR_DF_CHUNK, k);
      if (sb_tier.pool_set && !chunk_in_pool(ptr)) {
        sb_report("walk: page 0x%llx chunk %d pointer 0x%x outside the chunk pool",
                  (unsigned long long)host_page, k, ptr);
      }
      if (sb_tier.pool_set && chunk_half(ptr) != k % 2 && sb_tier.bank_lsb >= 9) {
        sb_report("walk: page 0x%llx chunk %d (pointer 0x%x) is in half %d", (unsigned long long)host_page,
                  k, ptr, chunk_half(ptr));
      }
      own_add(ptr, host_page);
    }
    sum->chunks[part] += (uint32_t)chunks;
  }

  /* Poison: only after an error the test named */
  if (svr_desc_get(desc, SVR_DF_POISON, 0)) {
    if (!page->poison_hard && page->taint_cycle == SB_NEVER) {
      sb_report("walk: tiered page 0x%llx is poisoned with no error behind it",
                (unsigned long long)host_page);
    }
    return;
  }
  if (page->poison_hard) {
    sb_report("walk: tiered page 0x%llx lost its poison", (unsigned long long)host_page);
    return;
  }

  /* Lines */
  if (item->storage < 0) {
    sb_report("walk: tiered page 0x%llx storage not listed", (unsigned long long)host_page);
    return;
  }
  int storage_lines = tier ? SVR_PAGE_LINES : 8 * SVR_NUM_CHUNKS;
  for (int j = 0; j < storage_lines; j++) {
    memcpy(storage + 64 * j, lines + (size_t)(item->storage + j) * SVR_LINE_BYTES, SVR_LINE_BYTES);
  }
  for (int i = 0; i < SVR_PAGE_LINES; i++) walk_tier_line(host_page, i, desc, storage);
}

static void walk_stacks(uint32_t free_count[2], uint32_t list_free[2][SB_FRAME_LISTS]) {
  char text[64];
  for (int s = 0; s < SB_NUM_STACKS; s++) {
    int chunk = s >= SB_FRAME_LISTS;
    int list = chunk ? (s - SB_FRAME_LISTS) / 2 : s;
    int half = chunk ? (s - SB_FRAME_LISTS) % 2 : 0;
    free_count[chunk] += sb_tier.stack_count[s];
    list_free[chunk][list] += sb_tier.stack_count[s];
    for (uint32_t e = 0; e < sb_tier.stack_count[s]; e++) {
      const uint8_t *line = lines + (size_t)(stack_first[s] + (int)(e / 16)) * SVR_LINE_BYTES;
      uint32_t word = (uint32_t)line[4 * (e % 16)] | ((uint32_t)line[4 * (e % 16) + 1] << 8) |
                      ((uint32_t)line[4 * (e % 16) + 2] << 16) |
                      ((uint32_t)line[4 * (e % 16) + 3] << 24);
      uint32_t ptr = word & 0x07ffffffu;
      if (!chunk) {
        if (!frame_in_pool(ptr)) {
          sb_report("walk: stack %d entry %u holds 0x%x, not a frame of the pool", s, e, ptr);
          continue;
        }
        for (int u = 0; u < 8; u++) own_add((uint64_t)ptr + (uint64_t)u, (UINT64_C(1) << 63) | (uint64_t)s);
      } else {
        if (!chunk_in_pool(ptr)) {
          sb_report("walk: stack %d entry %u holds 0x%x, not a chunk of the pool", s, e, ptr);
          continue;
        }
        if (sb_tier.bank_lsb >= 9 && chunk_half(ptr) != half) {
          sb_report("walk: stack %d (half %d) entry %u holds chunk 0x%x of half %d", s, half, e,
                    ptr, chunk_half(ptr));
        }
        own_add(ptr, (UINT64_C(1) << 63) | (uint64_t)s);
      }
    }
  }
  (void)text;
}

static void walk_accounting(const walk_tier_sum_t *sum) {
  static const char *pool_name[2] = {"frame", "chunk"};
  uint32_t free_count[2] = {0, 0};
  uint32_t list_free[2][SB_FRAME_LISTS];
  char a[64], b[64];

  memset(list_free, 0, sizeof(list_free));
  walk_stacks(free_count, list_free);

  /* Nothing owned twice */
  qsort(owns, (size_t)own_count, sizeof(walk_own_t), own_compare);
  int shown = 0;
  for (int k = 1; k < own_count; k++) {
    if (owns[k].unit == owns[k - 1].unit && shown < 8) {
      shown++;
      sb_report("walk: storage unit 0x%llx held by %s and %s", (unsigned long long)owns[k].unit,
                owner_text(owns[k - 1].owner, a, sizeof(a)), owner_text(owns[k].owner, b, sizeof(b)));
    }
  }

  if (!sb_tier.status_set) return;
  for (int pool = 0; pool < 2; pool++) {
    uint64_t charged = 0, lost = 0, owed = 0;
    int any_lost = 0;
    for (int s = pool ? SB_FRAME_LISTS : 0; s < (pool ? SB_NUM_STACKS : SB_FRAME_LISTS); s++) {
      lost += sb_tier.stack_lost[s];
      any_lost |= sb_tier.stack_lost[s] != 0;
    }
    for (int p = 0; p < SB_NUM_PARTS; p++) {
      if (!sb_tier.usage_set[p]) continue;
      uint32_t used = sb_tier.usage[pool][p];
      uint32_t owned = pool ? sum->chunks[p] : sum->frames[p];
      charged += used;
      if (!sum->unsure && used != owned) {
        sb_report("walk: partition %d is charged %u %ss, its pages hold %u", p, used,
                  pool_name[pool], owned);
      }
      if (sb_tier.quota[pool][p] && used > sb_tier.quota[pool][p]) {
        sb_report("walk: partition %d uses %u %ss over its quota of %u", p, used, pool_name[pool],
                  sb_tier.quota[pool][p]);
      }
      if (sb_tier.rsv[pool][p] > used + list_free[pool][p]) {
        owed += sb_tier.rsv[pool][p] - used - list_free[pool][p];
      }
    }
    if (free_count[pool] + charged + lost != sb_tier.pushed[pool]) {
      sb_report("walk: %s pool: %u free + %llu charged + %llu lost, but %llu pushed",
                pool_name[pool], free_count[pool], (unsigned long long)charged,
                (unsigned long long)lost, (unsigned long long)sb_tier.pushed[pool]);
    }
    if (!any_lost && owed > list_free[pool][SB_FRAME_LISTS - 1]) {
      sb_report("walk: %s pool: %llu reserved entries owed, %u shared entries free",
                pool_name[pool], (unsigned long long)owed, list_free[pool][SB_FRAME_LISTS - 1]);
    }
  }
  for (int p = 0; p < SB_NUM_PARTS; p++) {
    if (sb_tier.ring_size[p] && sum->ringed[p] > sb_tier.ring_size[p]) {
      sb_report("walk: partition %d has %u ringed pages for a ring of %u entries", p,
                sum->ringed[p], sb_tier.ring_size[p]);
    }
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

  walk_tier_sum_t sum;
  int tiered = 0;
  memset(&sum, 0, sizeof(sum));
  own_count = 0;
  for (int k = 0; k < item_count; k++) {
    if (items[k].kind == WALK_CIP) {
      walk_cip_page(&items[k], &skipped);
    } else if (items[k].kind == WALK_TIER) {
      walk_tier_page(&items[k], &sum);
      tiered = 1;
    } else {
      walk_bypass_line(&items[k]);
    }
  }
  if (tiered || sb_tier.status_set) {
    if (!more_done) sb_report("walk: tiered storage not read (svr_walk_more not called)");
    else walk_accounting(&sum);
  }

  if (skipped) printf("svr_sb: walk skipped %llu pages after write-back errors\n",
                      (unsigned long long)skipped);
  walk_reset();
  return svr_sb_error_count() - before;
}
