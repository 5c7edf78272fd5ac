// ============================================================================
// svr_mdc_data_chk.sv : assertions for the descriptor update buffer
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_data_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [MdcUpdNum-1:0]              buf_valid_q,
    input logic [MdcUpdNum-1:0][MdcIdxW-1:0] buf_idx_q,
    input logic [MdcUpdNum-1:0]              free_mask,
    input logic                              m_wr_i,
    input logic                              m_buf_hit,
    input logic                              drain,
    input logic [ MdcBankW-1:0]              drain_bank,
    input logic                              s3_read,
    input logic [ MdcBankW-1:0]              s3_bank
);

  logic idx_dup;

  always_comb begin
    idx_dup = 1'b0;
    for (int unsigned a = 0; a < MdcUpdNum; a++) begin
      for (int unsigned b = a + 1; b < MdcUpdNum; b++) begin
        if (buf_valid_q[a] && buf_valid_q[b] && buf_idx_q[a] == buf_idx_q[b]) begin
          idx_dup = 1'b1;
        end
      end
    end
  end

  // One entry per descriptor, so forwarding never picks a stale copy
  a_idx_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idx_dup)
  else $fatal(1, "%m: a_idx_unique");

  // Issue keeps room for every new descriptor in flight
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_wr_i && !m_buf_hit |-> |free_mask)
  else $fatal(1, "%m: a_alloc_room");

  // A drain never takes the port of a bank being read
  a_drain_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain && s3_read |-> drain_bank != s3_bank)
  else $fatal(1, "%m: a_drain_port");

endmodule

bind svr_mdc_data svr_mdc_data_chk u_mdc_data_chk (.*);
