// ============================================================================
// svr_rr_arb_chk.sv : assertions for svr_rr_arb
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            ack_i,
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o,
    input logic            gnt_valid_o
);

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (|req_i));

  a_gnt_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_o |-> gnt_o[gnt_idx_o] && int'(gnt_idx_o) < N);

  // A requester that holds its request is passed over by at most N - 1
  // accepted grants before its own.
  localparam int unsigned PassW = $clog2(N + 1);

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [PassW-1:0] passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!req_i[i] || (gnt_o[i] && ack_i)) begin
        passed_q <= '0;
      end else if (ack_i && gnt_valid_o) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(passed_q) < N);
  end

endmodule

bind svr_rr_arb svr_rr_arb_chk #(
    .N(N)
) u_svr_rr_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .ack_i      (ack_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
);
