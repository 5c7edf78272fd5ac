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
    input logic       [WrTrkW-1:0] lcmp_ldec_store_trk_o
);

  localparam logic [ClassW-1:0] ClassHeadedMin = 2;
  localparam logic [ClassW-1:0] ClassHeadedMax = 7;

  logic out_fire;
  logic out_write;

  assign out_fire  = lcmp_mdc_valid_o && lcmp_mdc_ready_i;
  assign out_write = lcmp_mdc_op_o.lop.op == LopWrite;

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
  ));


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
    lcmp_ldec_store_valid_o |-> out_fire && out_write);

  a_write_has_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && out_write |-> lcmp_ldec_store_valid_o);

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
    .lcmp_ldec_store_trk_o  (lcmp_ldec_store_trk_o)
);
