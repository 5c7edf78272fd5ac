/* ============================================================================
 * svr_format.c : line compression format reference
 * ============================================================================
 */

#include <string.h>

#include "svr_model.h"

/* ============================================================================
 * Base-plus-delta forms, in table order
 * ============================================================================
 */

typedef struct {
  int hdr;
  int base;
  int delta;
  int bytes;
  int cls;
} svr_form_t;

static const svr_form_t svr_forms[] = {
    /* hdr          base  delta  bytes  cls */
    {SVR_HDR_B8D1, 8, 1, 16, 2},
    {SVR_HDR_B8D2, 8, 2, 23, 3},
    {SVR_HDR_B8D4, 8, 4, 37, 5},
    {SVR_HDR_B4D1, 4, 1, 20, 3},
    {SVR_HDR_B4D2, 4, 2, 35, 5},
    {SVR_HDR_B2D1, 2, 1, 34, 5},
};

#define SVR_NUM_FORMS ((int)(sizeof(svr_forms) / sizeof(svr_forms[0])))

static const svr_form_t *form_of_header(int hdr) {
  for (int f = 0; f < SVR_NUM_FORMS; f++) {
    if (svr_forms[f].hdr == hdr) return &svr_forms[f];
  }
  return NULL;
}

int svr_form_bytes(int hdr) {
  const svr_form_t *form = form_of_header(hdr);
  if (form) return form->bytes;
  if (hdr == SVR_HDR_ZERO) return 1;
  if (hdr == SVR_HDR_REPEAT) return 9;
  return 0;
}

/* ============================================================================
 * Element access
 * ============================================================================
 */

static uint64_t get_le(const uint8_t *bytes, int size) {
  uint64_t value = 0;
  for (int i = size - 1; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

static void put_le(uint8_t *bytes, int size, uint64_t value) {
  for (int i = 0; i < size; i++) {
    bytes[i] = (uint8_t)(value & 0xff);
    value >>= 8;
  }
}

static uint64_t size_mask(int size) {
  return size >= 8 ? ~(uint64_t)0 : (((uint64_t)1 << (8 * size)) - 1);
}

/* Sign-extend a size-byte value to 64 bits */
static int64_t sign_extend(uint64_t value, int size) {
  if (size >= 8) return (int64_t)value;
  uint64_t sign = (uint64_t)1 << (8 * size - 1);
  value &= size_mask(size);
  return (int64_t)((value ^ sign) - sign);
}

/* ============================================================================
 * Classification
 * ============================================================================
 */

static int is_zero(const uint8_t line[SVR_LINE_BYTES]) {
  for (int i = 0; i < SVR_LINE_BYTES; i++) {
    if (line[i]) return 0;
  }
  return 1;
}

static int is_repeat(const uint8_t line[SVR_LINE_BYTES]) {
  for (int i = 8; i < SVR_LINE_BYTES; i++) {
    if (line[i] != line[i % 8]) return 0;
  }
  return 1;
}

static int form_applies(const svr_form_t *form, const uint8_t line[SVR_LINE_BYTES]) {
  int elements = SVR_LINE_BYTES / form->base;
  uint64_t mask = size_mask(form->base);
  uint64_t base = get_le(line, form->base);
  int64_t low = -((int64_t)1 << (8 * form->delta - 1));
  int64_t high = ((int64_t)1 << (8 * form->delta - 1)) - 1;

  for (int j = 1; j < elements; j++) {
    uint64_t element = get_le(line + form->base * j, form->base);
    int64_t delta = sign_extend((element - base) & mask, form->base);
    if (delta < low || delta > high) return 0;
  }
  return 1;
}

/* Chosen form: smallest class, then first in the table */
static const svr_form_t *best_form(const uint8_t line[SVR_LINE_BYTES]) {
  const svr_form_t *best = NULL;
  for (int f = 0; f < SVR_NUM_FORMS; f++) {
    if (best && svr_forms[f].cls >= best->cls) continue;
    if (form_applies(&svr_forms[f], line)) best = &svr_forms[f];
  }
  return best;
}

int svr_class(const uint8_t line[SVR_LINE_BYTES]) {
  uint8_t payload[SVR_LINE_BYTES];
  return svr_encode(line, payload);
}

int svr_header(const uint8_t line[SVR_LINE_BYTES]) {
  if (is_zero(line) || is_repeat(line)) return 0;
  const svr_form_t *form = best_form(line);
  return form ? form->hdr : 0;
}

/* ============================================================================
 * Encode
 * ============================================================================
 */

static void encode_form(const svr_form_t *form, const uint8_t line[SVR_LINE_BYTES],
                        uint8_t payload[SVR_LINE_BYTES]) {
  int elements = SVR_LINE_BYTES / form->base;
  uint64_t mask = size_mask(form->base);
  uint64_t base = get_le(line, form->base);
  int pos = 1;

  payload[0] = (uint8_t)form->hdr;
  put_le(payload + pos, form->base, base);
  pos += form->base;
  for (int j = 1; j < elements; j++) {
    uint64_t element = get_le(line + form->base * j, form->base);
    put_le(payload + pos, form->delta, (element - base) & mask);
    pos += form->delta;
  }
}

int svr_encode(const uint8_t line[SVR_LINE_BYTES], uint8_t payload[SVR_LINE_BYTES]) {
  memset(payload, 0, SVR_LINE_BYTES);

  if (is_zero(line)) return 0;

  if (is_repeat(line)) {
    memcpy(payload, line, 8);
    return 1;
  }

  const svr_form_t *form = best_form(line);
  if (form) {
    encode_form(form, line, payload);
    return form->cls;
  }

  memcpy(payload, line, SVR_LINE_BYTES);
  return SVR_CLASS_RAW;
}

/* ============================================================================
 * Decode
 * ============================================================================
 */

static void decode_form(const svr_form_t *form, const uint8_t stored[SVR_LINE_BYTES],
                        uint8_t line[SVR_LINE_BYTES]) {
  int elements = SVR_LINE_BYTES / form->base;
  uint64_t mask = size_mask(form->base);
  uint64_t base = get_le(stored + 1, form->base);
  int pos = 1 + form->base;

  put_le(line, form->base, base);
  for (int j = 1; j < elements; j++) {
    int64_t delta = sign_extend(get_le(stored + pos, form->delta), form->delta);
    put_le(line + form->base * j, form->base, (base + (uint64_t)delta) & mask);
    pos += form->delta;
  }
}

int svr_decode(int cls, const uint8_t stored[SVR_LINE_BYTES], uint8_t line[SVR_LINE_BYTES]) {
  memset(line, 0, SVR_LINE_BYTES);

  if (cls == 0) return 0;

  if (cls == 1) {
    for (int i = 0; i < SVR_LINE_BYTES; i++) line[i] = stored[i % 8];
    return 0;
  }

  if (cls == SVR_CLASS_RAW) {
    memcpy(line, stored, SVR_LINE_BYTES);
    return 0;
  }

  if (cls < 2 || cls > 7) return 1;

  int hdr = stored[0];
  int bytes = svr_form_bytes(hdr);
  if (bytes == 0 || bytes > 8 * cls) return 1;

  if (hdr == SVR_HDR_ZERO) return 0;

  if (hdr == SVR_HDR_REPEAT) {
    for (int i = 0; i < SVR_LINE_BYTES; i++) line[i] = stored[1 + i % 8];
    return 0;
  }

  decode_form(form_of_header(hdr), stored, line);
  return 0;
}

/* ============================================================================
 * Stored form at a layout class
 * ============================================================================
 */

int svr_stored_form(int layout_cls, const uint8_t line[SVR_LINE_BYTES],
                    uint8_t stored[SVR_LINE_BYTES]) {
  uint8_t payload[SVR_LINE_BYTES];
  int cls = svr_encode(line, payload);

  memset(stored, 0, SVR_LINE_BYTES);
  if (layout_cls < 0 || layout_cls > SVR_CLASS_RAW || cls > layout_cls) return -1;

  if (layout_cls == 0) return 0;

  if (layout_cls == 1) {
    memcpy(stored, line, 8);
    return 0;
  }

  if (layout_cls == SVR_CLASS_RAW) {
    memcpy(stored, line, SVR_LINE_BYTES);
    return 0;
  }

  if (cls == 0) {
    stored[0] = SVR_HDR_ZERO;
  } else if (cls == 1) {
    stored[0] = SVR_HDR_REPEAT;
    memcpy(stored + 1, line, 8);
  } else {
    memcpy(stored, payload, SVR_LINE_BYTES);
  }
  return 0;
}
