// ============================================================================
// svr_msch_chk.sv : assertions for svr_msch
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_msch_chk
  import svr_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ldec_msch_valid_i,
    input logic                ldec_msch_ready_o,
    input logic                ldec_msch_write_i,
    input logic                mdc_msch_valid_i,
    input logic                mdc_msch_ready_o,
    input logic                mdc_msch_write_i,
    input logic                msch_rd_valid_o,
    input logic                msch_wr_valid_o,
    input logic                msch_hif_wcredit_valid_o,
    input logic                m_awvalid_o,
    input logic                m_awready_i,
    input logic [ MemWidW-1:0] m_awid_o,
    input logic [MemAddrW-1:0] m_awaddr_o,
    input logic [         7:0] m_awlen_o,
    input logic [         2:0] m_awsize_o,
    input logic [         1:0] m_awburst_o,
    input logic                m_wvalid_o,
    input logic                m_wready_i,
    input logic [MemDataW-1:0] m_wdata_o,
    input logic [MemStrbW-1:0] m_wstrb_o,
    input logic                m_wlast_o,
    input logic                m_bready_o,
    input logic                m_arvalid_o,
    input logic                m_arready_i,
    input logic [ MemRidW-1:0] m_arid_o,
    input logic [MemAddrW-1:0] m_araddr_o,
    input logic [         7:0] m_arlen_o,
    input logic [         2:0] m_arsize_o,
    input logic [         1:0] m_arburst_o,
    input logic                m_rready_o,
    input logic                w_fifo_push,
    input logic                w_fifo_ready
);

  // ==========================================================================
  // Client handshakes
  // ==========================================================================
  // A host write holds a credit, so it never waits for an entry.
  a_host_write_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && ldec_msch_write_i |-> ldec_msch_ready_o);

  a_no_x_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        ldec_msch_ready_o,
        mdc_msch_ready_o,
        msch_rd_valid_o,
        msch_wr_valid_o,
        msch_hif_wcredit_valid_o
      }
  ));

  a_idle_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !m_awvalid_o && !m_wvalid_o && !m_arvalid_o && !msch_rd_valid_o
                && !msch_wr_valid_o && !msch_hif_wcredit_valid_o && !ldec_msch_ready_o
                && !mdc_msch_ready_o);

  a_no_x_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ldec_msch_valid_i |-> !$isunknown(
      ldec_msch_write_i
  )) and(mdc_msch_valid_i |-> !$isunknown(
      mdc_msch_write_i
  )));

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      {m_arid_o, m_araddr_o, m_arsize_o}
  ));

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      {m_awid_o, m_awaddr_o, m_awsize_o}
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(
      {m_wdata_o, m_wstrb_o}
  ));

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o |-> m_arlen_o == 8'd0 && m_arburst_o == 2'b01 && m_arsize_o inside {3'd5, 3'd6}
      && m_araddr_o[LineOffW-1:0] == '0);

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o |-> m_awlen_o == 8'd0 && m_awburst_o == 2'b01 && m_awsize_o inside {3'd5, 3'd6}
      && m_awaddr_o[LineOffW-1:0] == '0);

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_wvalid_o |-> m_wlast_o);

  a_resp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> (m_rready_o && m_bready_o));

  a_w_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fifo_push |-> w_fifo_ready);

  // W data never runs ahead of its address
  int aw_count;
  int w_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= 0;
      w_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(m_awvalid_o && m_awready_i);
      w_count  <= w_count + int'(m_wvalid_o && m_wready_i);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && m_wready_i |-> w_count < aw_count);

endmodule

bind svr_msch svr_msch_chk u_svr_msch_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ldec_msch_valid_i       (ldec_msch_valid_i),
    .ldec_msch_ready_o       (ldec_msch_ready_o),
    .ldec_msch_write_i       (ldec_msch_req_i.write),
    .mdc_msch_valid_i        (mdc_msch_valid_i),
    .mdc_msch_ready_o        (mdc_msch_ready_o),
    .mdc_msch_write_i        (mdc_msch_req_i.write),
    .msch_rd_valid_o         (msch_rd_valid_o),
    .msch_wr_valid_o         (msch_wr_valid_o),
    .msch_hif_wcredit_valid_o(msch_hif_wcredit_valid_o),
    .m_awvalid_o             (m_awvalid_o),
    .m_awready_i             (m_awready_i),
    .m_awid_o                (m_awid_o),
    .m_awaddr_o              (m_awaddr_o),
    .m_awlen_o               (m_awlen_o),
    .m_awsize_o              (m_awsize_o),
    .m_awburst_o             (m_awburst_o),
    .m_wvalid_o              (m_wvalid_o),
    .m_wready_i              (m_wready_i),
    .m_wdata_o               (m_wdata_o),
    .m_wstrb_o               (m_wstrb_o),
    .m_wlast_o               (m_wlast_o),
    .m_bready_o              (m_bready_o),
    .m_arvalid_o             (m_arvalid_o),
    .m_arready_i             (m_arready_i),
    .m_arid_o                (m_arid_o),
    .m_araddr_o              (m_araddr_o),
    .m_arlen_o               (m_arlen_o),
    .m_arsize_o              (m_arsize_o),
    .m_arburst_o             (m_arburst_o),
    .m_rready_o              (m_rready_o),
    .w_fifo_push             (u_issue.wdata_valid_i),
    .w_fifo_ready            (u_issue.w_in_ready)
);
