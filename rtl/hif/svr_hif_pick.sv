// ============================================================================
// svr_hif_pick.sv : round-robin pick over a wide request vector
// ============================================================================

module svr_hif_pick #(
    parameter int unsigned N = 128,
    parameter int unsigned GroupSize = 16,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            ack_i,
    output logic            valid_o,
    output logic [IdxW-1:0] idx_o
);

  logic [IdxW-1:0] ptr_q;
  logic [N-1:0] upper_req;
  logic upper_valid;
  logic [IdxW-1:0] upper_idx;
  logic lower_valid;
  logic [IdxW-1:0] lower_idx;

  // Requests at or above the pointer win, then the rest from index 0
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_req[i] = req_i[i] && (IdxW'(i) >= ptr_q);
    end
  end

  svr_hif_ffs #(
      .N        (N),
      .GroupSize(GroupSize)
  ) u_upper (
      .req_i  (upper_req),
      .valid_o(upper_valid),
      .idx_o  (upper_idx)
  );

  svr_hif_ffs #(
      .N        (N),
      .GroupSize(GroupSize)
  ) u_lower (
      .req_i  (req_i),
      .valid_o(lower_valid),
      .idx_o  (lower_idx)
  );

  assign valid_o = lower_valid;
  assign idx_o   = upper_valid ? upper_idx : lower_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (ack_i && valid_o) begin
      ptr_q <= idx_o + 1'b1;
    end
  end

endmodule
