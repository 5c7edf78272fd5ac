// ============================================================================
// svr_lcmp_pack.sv : natural encoding of the chosen form
// ============================================================================

module svr_lcmp_pack
  import svr_pkg::*;
(
    input  logic [   ClassW-1:0]       cls_i,
    input  logic [          7:0]       hdr_i,
    input  logic [HostDataW-1:0]       line_i,
    input  logic [          7:0][63:0] delta8_i,
    input  logic [         15:0][31:0] delta4_i,
    input  logic [         31:0][15:0] delta2_i,
    output logic [HostDataW-1:0]       payload_o
);

  localparam int unsigned NumForms = 6;
  localparam logic [ClassW-1:0] ClassRepeat = 1;

  // ==========================================================================
  // Headed forms
  // ==========================================================================
  logic [NumForms-1:0][HostDataW-1:0] form_payload;
  logic [NumForms-1:0]                form_sel;

  // 8-byte base: header, base in bytes 1..8, deltas from byte 9
  always_comb begin
    form_payload[0] = '0;
    form_payload[1] = '0;
    form_payload[2] = '0;
    form_payload[0][7:0] = HdrB8D1;
    form_payload[1][7:0] = HdrB8D2;
    form_payload[2][7:0] = HdrB8D4;
    form_payload[0][71:8] = line_i[63:0];
    form_payload[1][71:8] = line_i[63:0];
    form_payload[2][71:8] = line_i[63:0];
    for (int elem = 1; elem < 8; elem++) begin
      form_payload[0][72+8*(elem-1)+:8]   = delta8_i[elem][7:0];
      form_payload[1][72+16*(elem-1)+:16] = delta8_i[elem][15:0];
      form_payload[2][72+32*(elem-1)+:32] = delta8_i[elem][31:0];
    end
  end

  // 4-byte base: header, base in bytes 1..4, deltas from byte 5
  always_comb begin
    form_payload[3] = '0;
    form_payload[4] = '0;
    form_payload[3][7:0] = HdrB4D1;
    form_payload[4][7:0] = HdrB4D2;
    form_payload[3][39:8] = line_i[31:0];
    form_payload[4][39:8] = line_i[31:0];
    for (int elem = 1; elem < 16; elem++) begin
      form_payload[3][40+8*(elem-1)+:8]   = delta4_i[elem][7:0];
      form_payload[4][40+16*(elem-1)+:16] = delta4_i[elem][15:0];
    end
  end

  // 2-byte base: header, base in bytes 1..2, deltas from byte 3
  always_comb begin
    form_payload[5] = '0;
    form_payload[5][7:0] = HdrB2D1;
    form_payload[5][23:8] = line_i[15:0];
    for (int elem = 1; elem < 32; elem++) begin
      form_payload[5][24+8*(elem-1)+:8] = delta2_i[elem][7:0];
    end
  end

  // ==========================================================================
  // Output select
  // ==========================================================================
  logic headed;

  assign headed = (cls_i > ClassRepeat) && (cls_i < ClassW'(ClassRaw));

  assign form_sel[0] = headed && (hdr_i == HdrB8D1);
  assign form_sel[1] = headed && (hdr_i == HdrB8D2);
  assign form_sel[2] = headed && (hdr_i == HdrB8D4);
  assign form_sel[3] = headed && (hdr_i == HdrB4D1);
  assign form_sel[4] = headed && (hdr_i == HdrB4D2);
  assign form_sel[5] = headed && (hdr_i == HdrB2D1);

  always_comb begin
    payload_o = '0;
    if (cls_i == ClassRepeat) begin
      payload_o[63:0] = line_i[63:0];
    end
    if (cls_i == ClassW'(ClassRaw)) begin
      payload_o = line_i;
    end
    for (int unsigned form = 0; form < NumForms; form++) begin
      payload_o |= form_payload[form] & {HostDataW{form_sel[form]}};
    end
  end

endmodule
