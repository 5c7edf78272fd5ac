// ============================================================================
// svr_lcmp_chk.sv : assertions for svr_lcmp
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_lcmp_chk
  import svr_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    hif_lcmp_valid_i,
    input logic                    hif_lcmp_ready_o,
    input svr_lop_t                hif_lcmp_op_i,
    input svr_wdata_t              hif_lcmp_wdata_i,
    input logic                    lcmp_mdc_valid_o,
    input logic                    lcmp_mdc_ready_i,
    input svr_cop_t                lcmp_mdc_op_o,
    input logic                    lcmp_ldec_store_valid_o,
    input logic       [WrTrkW-1:0] lcmp_ldec_store_trk_o,
    input svr_store_t              lcmp_ldec_store_o,
    input logic                    s1_valid_q,
    input logic                    s2_valid_q,
    input logic                    s3_valid_q,
    input logic                    skid_valid_q,
    input logic                    s1_en,
    input logic                    skid_load,
    input svr_cop_t                skid_op_q,
    input svr_store_t              skid_store_q
);

  localparam logic [ClassW-1:0] ClassHeadedMin = 2;
  localparam logic [ClassW-1:0] ClassHeadedMax = 7;

  localparam int unsigned Slots = 4;

  logic       out_fire;
  logic       out_write;
  logic       store_done_q;
  logic [2:0] occupancy;

  assign out_fire  = lcmp_mdc_valid_o && lcmp_mdc_ready_i;
  assign out_write = lcmp_mdc_op_o.lop.op == LopWrite;
  assign occupancy = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(skid_valid_q);

  // Store buffer write already made for the operation on offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_done_q <= 1'b0;
    end else if (out_fire) begin
      store_done_q <= 1'b0;
    end else if (lcmp_ldec_store_valid_o) begin
      store_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lcmp_valid_i && !hif_lcmp_ready_o |=>
      hif_lcmp_valid_i && $stable(
      hif_lcmp_op_i
  ) && $stable(
      hif_lcmp_wdata_i
  ));

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o && !lcmp_mdc_ready_i |=> lcmp_mdc_valid_o && $stable(
      lcmp_mdc_op_o
  ) && $stable(
      lcmp_ldec_store_o
  ));

  // ==========================================================================
  // Occupancy and skid register
  // ==========================================================================
  a_accept_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lcmp_valid_i && hif_lcmp_ready_o |-> s1_en);

  a_ready_from_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hif_lcmp_ready_o |-> occupancy < 3'(Slots));

  a_skid_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_load |-> !skid_valid_q || lcmp_mdc_ready_i);

  a_skid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q && !lcmp_mdc_ready_i |=> skid_valid_q && $stable(
      skid_op_q
  ) && $stable(
      skid_store_q
  ));

  a_skid_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> lcmp_mdc_op_o == skid_op_q);


  // Sampled at the falling edge: flops held in reset from power-up take their
  // reset value only at the first rising edge in simulation.
  a_reset_quiet :
  assert property (@(negedge clk_i)
    !rst_ni |-> !hif_lcmp_ready_o && !lcmp_mdc_valid_o && !lcmp_ldec_store_valid_o);

  // ==========================================================================
  // Store buffer write
  // ==========================================================================
  a_store_with_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_ldec_store_valid_o |-> lcmp_mdc_valid_o && out_write);

  a_store_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_ldec_store_valid_o |-> !store_done_q);

  a_write_has_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && out_write |-> lcmp_ldec_store_valid_o || store_done_q);

  a_store_first_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o && out_write && !lcmp_mdc_ready_i |=>
      !lcmp_ldec_store_valid_o);

  a_store_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_ldec_store_valid_o |-> lcmp_ldec_store_trk_o == lcmp_mdc_op_o.lop.trk[WrTrkW-1:0]);

  // ==========================================================================
  // Compressor result
  // ==========================================================================
  a_class_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o |-> lcmp_mdc_op_o.cmp.cls <= ClassW'(ClassRaw));

  a_header_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o |-> (lcmp_mdc_op_o.cmp.hdr != '0) ==
      (lcmp_mdc_op_o.cmp.cls >= ClassHeadedMin && lcmp_mdc_op_o.cmp.cls <= ClassHeadedMax));

  a_read_no_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o && !out_write |-> lcmp_mdc_op_o.cmp == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_zero_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o && lcmp_mdc_ready_i && lcmp_mdc_op_o.lop.op == LopWrite &&
    lcmp_mdc_op_o.cmp.cls == '0);

  c_raw_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lcmp_mdc_valid_o && lcmp_mdc_ready_i && lcmp_mdc_op_o.lop.op == LopWrite &&
    lcmp_mdc_op_o.cmp.cls == ClassW'(8));

  c_held_by_cache :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lcmp_mdc_valid_o && !lcmp_mdc_ready_i);

  c_skid_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q && s3_valid_q && s2_valid_q && s1_valid_q);

  c_skid_drain_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q && lcmp_mdc_ready_i && skid_load);

endmodule

bind svr_lcmp svr_lcmp_chk u_svr_lcmp_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .hif_lcmp_valid_i       (hif_lcmp_valid_i),
    .hif_lcmp_ready_o       (hif_lcmp_ready_o),
    .hif_lcmp_op_i          (hif_lcmp_op_i),
    .hif_lcmp_wdata_i       (hif_lcmp_wdata_i),
    .lcmp_mdc_valid_o       (lcmp_mdc_valid_o),
    .lcmp_mdc_ready_i       (lcmp_mdc_ready_i),
    .lcmp_mdc_op_o          (lcmp_mdc_op_o),
    .lcmp_ldec_store_valid_o(lcmp_ldec_store_valid_o),
    .lcmp_ldec_store_trk_o  (lcmp_ldec_store_trk_o),
    .lcmp_ldec_store_o      (lcmp_ldec_store_o),
    .s1_valid_q             (s1_valid_q),
    .s2_valid_q             (s2_valid_q),
    .s3_valid_q             (s3_valid_q),
    .skid_valid_q           (skid_valid_q),
    .s1_en                  (s1_en),
    .skid_load              (skid_load),
    .skid_op_q              (skid_op_q),
    .skid_store_q           (skid_store_q)
);
