/* ============================================================================
 * svr_desc.c : page descriptor pack and unpack
 * ============================================================================
 */

#include <stdio.h>
#include <string.h>

#include "svr_model.h"

/* ============================================================================
 * Field positions
 * ============================================================================
 */

#define DESC_CLS_LSB     0
#define DESC_CLS_W       4
#define DESC_TIER_BIT    256
#define DESC_POISON_BIT  257
#define DESC_SPARE_BIT   258
#define DESC_PART_LSB    259
#define DESC_PART_W      4
#define DESC_HOT_LSB     263
#define DESC_HOT_W       4
#define DESC_SLOT_LSB    267
#define DESC_SLOT_W      7
#define DESC_CHUNK_LSB   295
#define DESC_CHUNK_W     27
#define DESC_RSVD_BIT    511

/* ============================================================================
 * Bit access
 * ============================================================================
 */

uint64_t svr_bits_get(const uint8_t *bytes, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; b++) {
    unsigned pos = lsb + b;
    value |= (uint64_t)((bytes[pos / 8] >> (pos % 8)) & 1) << b;
  }
  return value;
}

void svr_bits_set(uint8_t *bytes, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    unsigned pos = lsb + b;
    uint8_t bit = (uint8_t)(1u << (pos % 8));
    if ((value >> b) & 1) {
      bytes[pos / 8] |= bit;
    } else {
      bytes[pos / 8] &= (uint8_t)~bit;
    }
  }
}

/* ============================================================================
 * Field table
 * ============================================================================
 */

/* Position of one field instance; returns 0 for an unknown field or index */
static int field_pos(int field, int index, unsigned *lsb, unsigned *width) {
  switch (field) {
    case SVR_DF_CLS:
      if (index < 0 || index >= SVR_PAGE_LINES) return 0;
      *lsb = DESC_CLS_LSB + DESC_CLS_W * (unsigned)index;
      *width = DESC_CLS_W;
      return 1;
    case SVR_DF_TIER:
      *lsb = DESC_TIER_BIT;
      *width = 1;
      return 1;
    case SVR_DF_POISON:
      *lsb = DESC_POISON_BIT;
      *width = 1;
      return 1;
    case SVR_DF_SPARE:
      *lsb = DESC_SPARE_BIT;
      *width = 1;
      return 1;
    case SVR_DF_PART:
      *lsb = DESC_PART_LSB;
      *width = DESC_PART_W;
      return 1;
    case SVR_DF_HOTNESS:
      *lsb = DESC_HOT_LSB;
      *width = DESC_HOT_W;
      return 1;
    case SVR_DF_SLOT_VALID:
      if (index < 0 || index >= SVR_NUM_SLOTS) return 0;
      *lsb = DESC_SLOT_LSB + DESC_SLOT_W * (unsigned)index + 6;
      *width = 1;
      return 1;
    case SVR_DF_SLOT_LINE:
      if (index < 0 || index >= SVR_NUM_SLOTS) return 0;
      *lsb = DESC_SLOT_LSB + DESC_SLOT_W * (unsigned)index;
      *width = 6;
      return 1;
    case SVR_DF_CHUNK:
      if (index < 0 || index >= SVR_NUM_CHUNKS) return 0;
      *lsb = DESC_CHUNK_LSB + DESC_CHUNK_W * (unsigned)index;
      *width = DESC_CHUNK_W;
      return 1;
    case SVR_DF_RSVD:
      *lsb = DESC_RSVD_BIT;
      *width = 1;
      return 1;
    default:
      return 0;
  }
}

int64_t svr_desc_get(const uint8_t raw[SVR_LINE_BYTES], int field, int index) {
  unsigned lsb, width;
  if (!field_pos(field, index, &lsb, &width)) return -1;
  return (int64_t)svr_bits_get(raw, lsb, width);
}

int svr_desc_set(uint8_t raw[SVR_LINE_BYTES], int field, int index, uint64_t value) {
  unsigned lsb, width;
  if (!field_pos(field, index, &lsb, &width)) return -1;
  svr_bits_set(raw, lsb, width, value);
  return 0;
}

/* ============================================================================
 * Whole descriptor
 * ============================================================================
 */

void svr_desc_unpack(const uint8_t raw[SVR_LINE_BYTES], svr_desc_t *desc) {
  memset(desc, 0, sizeof(*desc));
  for (int i = 0; i < SVR_PAGE_LINES; i++) {
    desc->cls[i] = (uint8_t)svr_desc_get(raw, SVR_DF_CLS, i);
  }
  desc->tier = (uint8_t)svr_desc_get(raw, SVR_DF_TIER, 0);
  desc->poison = (uint8_t)svr_desc_get(raw, SVR_DF_POISON, 0);
  desc->spare = (uint8_t)svr_desc_get(raw, SVR_DF_SPARE, 0);
  desc->part = (uint8_t)svr_desc_get(raw, SVR_DF_PART, 0);
  desc->hotness = (uint8_t)svr_desc_get(raw, SVR_DF_HOTNESS, 0);
  for (int k = 0; k < SVR_NUM_SLOTS; k++) {
    desc->slot_valid[k] = (uint8_t)svr_desc_get(raw, SVR_DF_SLOT_VALID, k);
    desc->slot_line[k] = (uint8_t)svr_desc_get(raw, SVR_DF_SLOT_LINE, k);
  }
  for (int k = 0; k < SVR_NUM_CHUNKS; k++) {
    desc->chunk[k] = (uint32_t)svr_desc_get(raw, SVR_DF_CHUNK, k);
  }
  desc->rsvd = (uint8_t)svr_desc_get(raw, SVR_DF_RSVD, 0);
}

void svr_desc_pack(const svr_desc_t *desc, uint8_t raw[SVR_LINE_BYTES]) {
  memset(raw, 0, SVR_LINE_BYTES);
  for (int i = 0; i < SVR_PAGE_LINES; i++) {
    svr_desc_set(raw, SVR_DF_CLS, i, desc->cls[i]);
  }
  svr_desc_set(raw, SVR_DF_TIER, 0, desc->tier);
  svr_desc_set(raw, SVR_DF_POISON, 0, desc->poison);
  svr_desc_set(raw, SVR_DF_SPARE, 0, desc->spare);
  svr_desc_set(raw, SVR_DF_PART, 0, desc->part);
  svr_desc_set(raw, SVR_DF_HOTNESS, 0, desc->hotness);
  for (int k = 0; k < SVR_NUM_SLOTS; k++) {
    svr_desc_set(raw, SVR_DF_SLOT_VALID, k, desc->slot_valid[k]);
    svr_desc_set(raw, SVR_DF_SLOT_LINE, k, desc->slot_line[k]);
  }
  for (int k = 0; k < SVR_NUM_CHUNKS; k++) {
    svr_desc_set(raw, SVR_DF_CHUNK, k, desc->chunk[k]);
  }
  svr_desc_set(raw, SVR_DF_RSVD, 0, desc->rsvd);
}

/* ============================================================================
 * Text form
 * ============================================================================
 */

void svr_desc_format(const uint8_t raw[SVR_LINE_BYTES], char *text, size_t size) {
  svr_desc_t desc;
  size_t used = 0;

  svr_desc_unpack(raw, &desc);
  used += (size_t)snprintf(text + used, size - used, "tier=%u poison=%u part=%u hot=%u cls=",
                           desc.tier, desc.poison, desc.part, desc.hotness);
  for (int i = SVR_PAGE_LINES - 1; i >= 0 && used < size; i--) {
    used += (size_t)snprintf(text + used, size - used, "%x", desc.cls[i]);
  }
  for (int k = 0; k < SVR_NUM_SLOTS && used < size; k++) {
    used += (size_t)snprintf(text + used, size - used, " slot%d=%s%u", k,
                             desc.slot_valid[k] ? "v" : "-", desc.slot_line[k]);
  }
  for (int k = 0; k < SVR_NUM_CHUNKS && used < size; k++) {
    used += (size_t)snprintf(text + used, size - used, " chunk%d=%07x", k, desc.chunk[k]);
  }
}
