// ============================================================================
// svr_mdc_wb_chk.sv : assertions for the write-back buffer
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_wb_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [MdcWbNum-1:0]                valid_q,
    input logic [MdcWbNum-1:0]                sent_q,
    input logic [MdcWbNum-1:0]                done_q,
    input logic [MdcWbNum-1:0]                err_q,
    input logic [MdcWbNum-1:0][ MemLineW-1:0] line_q,
    input logic [MdcWbNum-1:0][MdcWbUseW-1:0] inst_cnt_q,
    input logic [MdcWbNum-1:0]                take_inc,
    input logic [MdcWbNum-1:0]                take_dec,
    input logic                               alloc_i,
    input logic                               free_any_o,
    input logic [  MdcWbW-1:0]                free_idx_o,
    input logic                               pick_wb,
    input logic [  MdcWbW-1:0]                send_idx,
    input logic                               wr_ret,
    input logic [  MdcWbW-1:0]                wr_ret_idx
);

  // Allocation order, kept here apart from the design's own ordering state
  localparam int unsigned StampW = 32;

  logic [MdcWbNum-1:0][StampW-1:0] stamp_q;
  logic [  StampW-1:0]             now_q;
  logic                            older_unsent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q   <= '0;
      stamp_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (alloc_i) begin
        stamp_q[free_idx_o] <= now_q;
      end
    end
  end

  always_comb begin
    older_unsent = 1'b0;
    for (int unsigned k = 0; k < MdcWbNum; k++) begin
      if (MdcWbW'(k) != send_idx && valid_q[k] && !sent_q[k] &&
          line_q[k] == line_q[send_idx] && stamp_q[k] < stamp_q[send_idx]) begin
        older_unsent = 1'b1;
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_any_o)
  else $fatal(1, "%m: a_alloc_free");

  // A copy of a line is never sent ahead of an older unsent copy
  a_send_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_wb |-> !older_unsent)
  else $fatal(1, "%m: a_send_order");

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_ret |-> valid_q[wr_ret_idx] && sent_q[wr_ret_idx] && !done_q[wr_ret_idx] &&
               !err_q[wr_ret_idx])
  else $fatal(1, "%m: a_response_expected");

  // Install count of each entry: no wrap in either direction
  for (genvar k = 0; k < MdcWbNum; k++) begin : g_entry
    a_inst_cnt_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_inc[k] && !take_dec[k] |-> inst_cnt_q[k] != '1)
    else $fatal(1, "%m: a_inst_cnt_max");

    a_inst_cnt_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_dec[k] && !take_inc[k] |-> inst_cnt_q[k] != '0)
    else $fatal(1, "%m: a_inst_cnt_zero");
  end

endmodule

bind svr_mdc_wb svr_mdc_wb_chk u_mdc_wb_chk (.*);
