// ============================================================================
// svr_rr_arb.sv : round-robin arbiter with registered pointer
// ============================================================================

module svr_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            ack_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  localparam logic [IdxW-1:0] LastIdx = IdxW'(N - 1);

  logic [IdxW-1:0] ptr_q;
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic [IdxW-1:0] upper_idx;
  logic [IdxW-1:0] lower_idx;

  // ==========================================================================
  // Priority from the pointer upwards, then wrap
  // ==========================================================================
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_mask[i] = IdxW'(i) >= ptr_q;
    end
  end

  assign upper_req = req_i & upper_mask;

  always_comb begin
    upper_idx = '0;
    lower_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_idx = IdxW'(i);
      end
      if (req_i[i]) begin
        lower_idx = IdxW'(i);
      end
    end
  end

  assign gnt_valid_o = |req_i;
  assign gnt_idx_o   = (|upper_req) ? upper_idx : lower_idx;

  always_comb begin
    gnt_o = '0;
    gnt_o[gnt_idx_o] = gnt_valid_o;
  end

  // ==========================================================================
  // Pointer
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (ack_i && gnt_valid_o) begin
      ptr_q <= (gnt_idx_o == LastIdx) ? '0 : gnt_idx_o + 1'b1;
    end
  end

endmodule
