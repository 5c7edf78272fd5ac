// ============================================================================
// svr_lcmp.sv : three-stage line compressor
// ============================================================================

module svr_lcmp
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       hif_lcmp_valid_i,
    output logic       hif_lcmp_ready_o,
    input  svr_lop_t   hif_lcmp_op_i,
    input  svr_wdata_t hif_lcmp_wdata_i,

    output logic     lcmp_mdc_valid_o,
    input  logic     lcmp_mdc_ready_i,
    output svr_cop_t lcmp_mdc_op_o,

    output logic                    lcmp_ldec_store_valid_o,
    output logic       [WrTrkW-1:0] lcmp_ldec_store_trk_o,
    output svr_store_t              lcmp_ldec_store_o
);

  // ==========================================================================
  // Stall chain and skid register
  // ==========================================================================
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic skid_valid_q;
  logic s1_valid_d;
  logic s2_valid_d;
  logic s3_valid_d;
  logic skid_valid_d;
  logic s1_en;
  logic s2_en;
  logic s3_en;
  logic skid_load;
  logic in_ready_q;
  logic in_fire;
  logic out_valid;
  logic out_fire;
  logic out_fresh_q;

  assign in_fire = hif_lcmp_valid_i && in_ready_q;
  assign out_valid = skid_valid_q || s3_valid_q;
  assign out_fire = out_valid && lcmp_mdc_ready_i;

  // Stage 3 moves on while the skid register is empty or drains
  assign s3_en = !s3_valid_q || !skid_valid_q || lcmp_mdc_ready_i;
  assign s2_en = !s2_valid_q || s3_en;
  assign s1_en = !s1_valid_q || s2_en;

  // A stage 3 line that is not taken directly waits in the skid register
  assign skid_load = s3_valid_q && s3_en && (skid_valid_q || !lcmp_mdc_ready_i);

  assign s1_valid_d = s1_en ? in_fire : s1_valid_q;
  assign s2_valid_d = s2_en ? s1_valid_q : s2_valid_q;
  assign s3_valid_d = s3_en ? s2_valid_q : s3_valid_q;
  assign skid_valid_d = skid_load || (skid_valid_q && !lcmp_mdc_ready_i);

  // Ready is registered from the occupancy of the next cycle, so the cache's
  // ready never reaches the host port in the same cycle. Any free slot lets
  // stage 1 load, because the chain closes every bubble ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_fresh_q  <= 1'b1;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !(s1_valid_d && s2_valid_d && s3_valid_d && skid_valid_d);
      out_fresh_q  <= !out_valid || out_fire;
      s1_valid_q   <= s1_valid_d;
      s2_valid_q   <= s2_valid_d;
      s3_valid_q   <= s3_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  assign hif_lcmp_ready_o = in_ready_q;

  // ==========================================================================
  // Stage 1: input, subtracts, zero and repeat detect
  // ==========================================================================
  svr_lop_t                s1_lop_q;
  svr_wdata_t              s1_wdata_q;
  logic       [ 7:0][63:0] s1_delta8;
  logic       [15:0][31:0] s1_delta4;
  logic       [31:0][15:0] s1_delta2;
  logic                    s1_encode;
  logic                    s1_write;
  logic                    s1_zero;
  logic                    s1_repeat;

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      s1_lop_q   <= hif_lcmp_op_i;
      s1_wdata_q <= hif_lcmp_wdata_i;
    end
  end

  svr_lcmp_delta #(
      .BaseBytes(8)
  ) u_delta8 (
      .line_i (s1_wdata_q.data),
      .delta_o(s1_delta8)
  );

  svr_lcmp_delta #(
      .BaseBytes(4)
  ) u_delta4 (
      .line_i (s1_wdata_q.data),
      .delta_o(s1_delta4)
  );

  svr_lcmp_delta #(
      .BaseBytes(2)
  ) u_delta2 (
      .line_i (s1_wdata_q.data),
      .delta_o(s1_delta2)
  );

  assign s1_write  = s1_lop_q.op == LopWrite;
  assign s1_encode = s1_write && (s1_lop_q.mode != ModeBypass);
  assign s1_zero   = s1_wdata_q.data == '0;
  assign s1_repeat = s1_wdata_q.data == {(LineBytes / 8) {s1_wdata_q.data[63:0]}};

  // ==========================================================================
  // Stage 2: range checks and class select
  // ==========================================================================
  svr_lop_t                s2_lop_q;
  svr_wdata_t              s2_wdata_q;
  logic       [ 7:0][63:0] s2_delta8_q;
  logic       [15:0][31:0] s2_delta4_q;
  logic       [31:0][15:0] s2_delta2_q;
  logic                    s2_write_q;
  logic                    s2_encode_q;
  logic                    s2_zero_q;
  logic                    s2_repeat_q;
  logic                    s2_fit_b8d1;
  logic                    s2_fit_b8d2;
  logic                    s2_fit_b8d4;
  logic                    s2_fit_b4d1;
  logic                    s2_fit_b4d2;
  logic                    s2_fit_b2d1;
  svr_cmp_t                s2_cmp;

  always_ff @(posedge clk_i) begin
    if (s2_en && s1_valid_q) begin
      s2_lop_q    <= s1_lop_q;
      s2_wdata_q  <= s1_wdata_q;
      s2_delta8_q <= s1_delta8;
      s2_delta4_q <= s1_delta4;
      s2_delta2_q <= s1_delta2;
      s2_write_q  <= s1_write;
      s2_encode_q <= s1_encode;
      s2_zero_q   <= s1_zero;
      s2_repeat_q <= s1_repeat;
    end
  end

  svr_lcmp_fit #(
      .BaseBytes (8),
      .DeltaBytes(1)
  ) u_fit_b8d1 (
      .delta_i(s2_delta8_q),
      .fit_o  (s2_fit_b8d1)
  );

  svr_lcmp_fit #(
      .BaseBytes (8),
      .DeltaBytes(2)
  ) u_fit_b8d2 (
      .delta_i(s2_delta8_q),
      .fit_o  (s2_fit_b8d2)
  );

  svr_lcmp_fit #(
      .BaseBytes (8),
      .DeltaBytes(4)
  ) u_fit_b8d4 (
      .delta_i(s2_delta8_q),
      .fit_o  (s2_fit_b8d4)
  );

  svr_lcmp_fit #(
      .BaseBytes (4),
      .DeltaBytes(1)
  ) u_fit_b4d1 (
      .delta_i(s2_delta4_q),
      .fit_o  (s2_fit_b4d1)
  );

  svr_lcmp_fit #(
      .BaseBytes (4),
      .DeltaBytes(2)
  ) u_fit_b4d2 (
      .delta_i(s2_delta4_q),
      .fit_o  (s2_fit_b4d2)
  );

  svr_lcmp_fit #(
      .BaseBytes (2),
      .DeltaBytes(1)
  ) u_fit_b2d1 (
      .delta_i(s2_delta2_q),
      .fit_o  (s2_fit_b2d1)
  );

  // Smallest class first, equal classes in header order
  always_comb begin
    s2_cmp = '0;
    if (!s2_write_q) begin
      s2_cmp = '0;
    end else if (!s2_encode_q) begin
      s2_cmp.cls = ClassW'(ClassRaw);
    end else if (s2_zero_q) begin
      s2_cmp.cls = ClassW'(0);
    end else if (s2_repeat_q) begin
      s2_cmp.cls = ClassW'(1);
    end else if (s2_fit_b8d1) begin
      s2_cmp.cls = ClassW'(2);
      s2_cmp.hdr = HdrB8D1;
    end else if (s2_fit_b8d2) begin
      s2_cmp.cls = ClassW'(3);
      s2_cmp.hdr = HdrB8D2;
    end else if (s2_fit_b4d1) begin
      s2_cmp.cls = ClassW'(3);
      s2_cmp.hdr = HdrB4D1;
    end else if (s2_fit_b8d4) begin
      s2_cmp.cls = ClassW'(5);
      s2_cmp.hdr = HdrB8D4;
    end else if (s2_fit_b4d2) begin
      s2_cmp.cls = ClassW'(5);
      s2_cmp.hdr = HdrB4D2;
    end else if (s2_fit_b2d1) begin
      s2_cmp.cls = ClassW'(5);
      s2_cmp.hdr = HdrB2D1;
    end else begin
      s2_cmp.cls = ClassW'(ClassRaw);
    end
  end

  // ==========================================================================
  // Stage 3: pack
  // ==========================================================================
  svr_lop_t                         s3_lop_q;
  svr_wdata_t                       s3_wdata_q;
  logic       [          7:0][63:0] s3_delta8_q;
  logic       [         15:0][31:0] s3_delta4_q;
  logic       [         31:0][15:0] s3_delta2_q;
  svr_cmp_t                         s3_cmp_q;
  logic       [HostDataW-1:0]       s3_payload;

  always_ff @(posedge clk_i) begin
    if (s3_en && s2_valid_q) begin
      s3_lop_q    <= s2_lop_q;
      s3_wdata_q  <= s2_wdata_q;
      s3_delta8_q <= s2_delta8_q;
      s3_delta4_q <= s2_delta4_q;
      s3_delta2_q <= s2_delta2_q;
      s3_cmp_q    <= s2_cmp;
    end
  end

  svr_lcmp_pack u_pack (
      .cls_i    (s3_cmp_q.cls),
      .hdr_i    (s3_cmp_q.hdr),
      .line_i   (s3_wdata_q.data),
      .delta8_i (s3_delta8_q),
      .delta4_i (s3_delta4_q),
      .delta2_i (s3_delta2_q),
      .payload_o(s3_payload)
  );

  // ==========================================================================
  // Skid register and output
  // ==========================================================================
  svr_cop_t   s3_op;
  svr_store_t s3_store;
  svr_cop_t   skid_op_q;
  svr_store_t skid_store_q;
  svr_cop_t   out_op;
  svr_store_t out_store;

  assign s3_op.lop        = s3_lop_q;
  assign s3_op.cmp        = s3_cmp_q;
  assign s3_store.payload = s3_payload;
  assign s3_store.strb    = s3_wdata_q.strb;
  assign s3_store.raw     = s3_wdata_q.data;

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_op_q    <= s3_op;
      skid_store_q <= s3_store;
    end
  end

  assign out_op                  = skid_valid_q ? skid_op_q : s3_op;
  assign out_store               = skid_valid_q ? skid_store_q : s3_store;

  assign lcmp_mdc_valid_o        = out_valid;
  assign lcmp_mdc_op_o           = out_op;

  // The store buffer entry is written once, in the first cycle the write is
  // offered to the cache, so that its valid does not wait for the cache's ready.
  assign lcmp_ldec_store_valid_o = out_valid && out_fresh_q && (out_op.lop.op == LopWrite);
  assign lcmp_ldec_store_trk_o   = out_op.lop.trk[WrTrkW-1:0];
  assign lcmp_ldec_store_o       = out_store;

endmodule
