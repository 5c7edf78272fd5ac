// ============================================================================
// svr_ldec_unpack.sv : stored form to base and delta vectors
// ============================================================================

module svr_ldec_unpack
  import svr_pkg::*;
  import svr_ldec_pkg::*;
(
    input  logic           [   ClassW-1:0] cls_i,
    input  logic           [HostDataW-1:0] stored_i,
    output logic           [HostDataW-1:0] base_o,
    output logic           [HostDataW-1:0] delta_o,
    output svr_ldec_elem_e                 elem_o,
    output logic                           error_o
);

  // ==========================================================================
  // Form lengths in bytes
  // ==========================================================================
  localparam int unsigned BytesB8D1 = 16;
  localparam int unsigned BytesB8D2 = 23;
  localparam int unsigned BytesB8D4 = 37;
  localparam int unsigned BytesB4D1 = 20;
  localparam int unsigned BytesB4D2 = 35;
  localparam int unsigned BytesB2D1 = 34;
  localparam int unsigned BytesRepeat = 9;
  localparam logic [ClassW-1:0] ClassRepeat = 1;

  logic [ 7:0] hdr;
  logic [63:0] value8;
  logic [63:0] base8;
  logic [31:0] base4;
  logic [15:0] base2;
  logic [ 9:0] class_bytes;

  assign hdr         = stored_i[7:0];
  assign value8      = stored_i[63:0];
  assign base8       = stored_i[71:8];
  assign base4       = stored_i[39:8];
  assign base2       = stored_i[23:8];
  assign class_bytes = 10'(cls_i) << 3;

  // ==========================================================================
  // Sign-extended deltas of every form
  // ==========================================================================
  logic [HostDataW-1:0] delta_b8d1;
  logic [HostDataW-1:0] delta_b8d2;
  logic [HostDataW-1:0] delta_b8d4;
  logic [HostDataW-1:0] delta_b4d1;
  logic [HostDataW-1:0] delta_b4d2;
  logic [HostDataW-1:0] delta_b2d1;

  always_comb begin
    delta_b8d1 = '0;
    delta_b8d2 = '0;
    delta_b8d4 = '0;
    for (int elem = 1; elem < 8; elem++) begin
      delta_b8d1[64*elem+:64] = {{56{stored_i[72+8*elem-1]}}, stored_i[72+8*(elem-1)+:8]};
      delta_b8d2[64*elem+:64] = {{48{stored_i[72+16*elem-1]}}, stored_i[72+16*(elem-1)+:16]};
      delta_b8d4[64*elem+:64] = {{32{stored_i[72+32*elem-1]}}, stored_i[72+32*(elem-1)+:32]};
    end
  end

  always_comb begin
    delta_b4d1 = '0;
    delta_b4d2 = '0;
    for (int elem = 1; elem < 16; elem++) begin
      delta_b4d1[32*elem+:32] = {{24{stored_i[40+8*elem-1]}}, stored_i[40+8*(elem-1)+:8]};
      delta_b4d2[32*elem+:32] = {{16{stored_i[40+16*elem-1]}}, stored_i[40+16*(elem-1)+:16]};
    end
  end

  always_comb begin
    delta_b2d1 = '0;
    for (int elem = 1; elem < 32; elem++) begin
      delta_b2d1[16*elem+:16] = {{8{stored_i[24+8*elem-1]}}, stored_i[24+8*(elem-1)+:8]};
    end
  end

  // ==========================================================================
  // Form select
  // ==========================================================================
  always_comb begin
    base_o  = '0;
    delta_o = '0;
    elem_o  = Elem8;
    error_o = 1'b0;

    if (cls_i == ClassRepeat) begin
      base_o = {(HostDataW / 64) {value8}};
    end else if (cls_i == ClassW'(ClassRaw)) begin
      base_o = stored_i;
    end else if (cls_i > ClassW'(ClassRaw)) begin
      error_o = 1'b1;
    end else if (cls_i != '0) begin
      case (hdr)
        HdrB8D1: begin
          base_o  = {(HostDataW / 64) {base8}};
          delta_o = delta_b8d1;
          error_o = class_bytes < 10'(BytesB8D1);
        end
        HdrB8D2: begin
          base_o  = {(HostDataW / 64) {base8}};
          delta_o = delta_b8d2;
          error_o = class_bytes < 10'(BytesB8D2);
        end
        HdrB8D4: begin
          base_o  = {(HostDataW / 64) {base8}};
          delta_o = delta_b8d4;
          error_o = class_bytes < 10'(BytesB8D4);
        end
        HdrB4D1: begin
          base_o  = {(HostDataW / 32) {base4}};
          delta_o = delta_b4d1;
          elem_o  = Elem4;
          error_o = class_bytes < 10'(BytesB4D1);
        end
        HdrB4D2: begin
          base_o  = {(HostDataW / 32) {base4}};
          delta_o = delta_b4d2;
          elem_o  = Elem4;
          error_o = class_bytes < 10'(BytesB4D2);
        end
        HdrB2D1: begin
          base_o  = {(HostDataW / 16) {base2}};
          delta_o = delta_b2d1;
          elem_o  = Elem2;
          error_o = class_bytes < 10'(BytesB2D1);
        end
        HdrZero: begin
        end
        HdrRepeat: begin
          base_o  = {(HostDataW / 64) {base8}};
          error_o = class_bytes < 10'(BytesRepeat);
        end
        default: begin
          error_o = 1'b1;
        end
      endcase
    end

    // A decode error returns a zero line
    if (error_o) begin
      base_o  = '0;
      delta_o = '0;
    end
  end

endmodule
