/* ============================================================================
 * svr_dpi.c : DPI-C glue for the reference model
 * ============================================================================
 */

#include <string.h>

#include "svdpi.h"
#include "svr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * 512-bit vector conversion
 * ============================================================================
 */

/* Word w of a bit[511:0] holds bits 32w+31:32w, so byte i sits at bits
 * 8(i%4)+7:8(i%4) of word i/4 */
void svr_vec_to_bytes(const svBitVecVal *vec, uint8_t bytes[SVR_LINE_BYTES]) {
  for (int i = 0; i < SVR_LINE_BYTES; i++) {
    bytes[i] = (uint8_t)((vec[i / 4] >> (8 * (i % 4))) & 0xffu);
  }
}

void svr_bytes_to_vec(const uint8_t bytes[SVR_LINE_BYTES], svBitVecVal *vec) {
  for (int w = 0; w < SVR_LINE_BYTES / 4; w++) {
    vec[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
             ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
  }
}

/* ============================================================================
 * Line format
 * ============================================================================
 */

int svr_dpi_encode(const svBitVecVal *line, svBitVecVal *payload) {
  uint8_t in[SVR_LINE_BYTES], out[SVR_LINE_BYTES];
  svr_vec_to_bytes(line, in);
  int cls = svr_encode(in, out);
  svr_bytes_to_vec(out, payload);
  return cls;
}

int svr_dpi_header(const svBitVecVal *line) {
  uint8_t in[SVR_LINE_BYTES];
  svr_vec_to_bytes(line, in);
  return svr_header(in);
}

int svr_dpi_decode(int cls, const svBitVecVal *stored, svBitVecVal *line) {
  uint8_t in[SVR_LINE_BYTES], out[SVR_LINE_BYTES];
  svr_vec_to_bytes(stored, in);
  int err = svr_decode(cls, in, out);
  svr_bytes_to_vec(out, line);
  return err;
}

int svr_dpi_stored_form(int layout_cls, const svBitVecVal *line, svBitVecVal *stored) {
  uint8_t in[SVR_LINE_BYTES], out[SVR_LINE_BYTES];
  svr_vec_to_bytes(line, in);
  int status = svr_stored_form(layout_cls, in, out);
  svr_bytes_to_vec(out, stored);
  return status;
}

/* ============================================================================
 * Descriptor
 * ============================================================================
 */

int svr_dpi_desc_get(const svBitVecVal *desc, int field, int index) {
  uint8_t raw[SVR_LINE_BYTES];
  svr_vec_to_bytes(desc, raw);
  return (int)svr_desc_get(raw, field, index);
}

int svr_dpi_desc_set(svBitVecVal *desc, int field, int index, int value) {
  uint8_t raw[SVR_LINE_BYTES];
  svr_vec_to_bytes(desc, raw);
  int status = svr_desc_set(raw, field, index, (uint32_t)value);
  svr_bytes_to_vec(raw, desc);
  return status;
}

const char *svr_dpi_desc_str(const svBitVecVal *desc) {
  static char text[1024];
  uint8_t raw[SVR_LINE_BYTES];
  svr_vec_to_bytes(desc, raw);
  svr_desc_format(raw, text, sizeof(text));
  return text;
}

#ifdef __cplusplus
}
#endif
