// ============================================================================
// svr_tier_arb2.sv : two-way valid/ready mux, alternating
// ============================================================================

module svr_tier_arb2 #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             a_valid_i,
    output logic             a_ready_o,
    input  logic [Width-1:0] a_data_i,
    input  logic             b_valid_i,
    output logic             b_ready_o,
    input  logic [Width-1:0] b_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic prefer_b_q;
  logic lock_q;
  logic lock_b_q;
  logic pick_b;

  // A request offered and not taken keeps the grant until it is taken
  always_comb begin
    if (lock_q) begin
      pick_b = lock_b_q;
    end else if (a_valid_i && b_valid_i) begin
      pick_b = prefer_b_q;
    end else begin
      pick_b = b_valid_i;
    end
  end

  assign out_valid_o = pick_b ? b_valid_i : a_valid_i;
  assign out_data_o  = pick_b ? b_data_i : a_data_i;
  assign a_ready_o   = !pick_b && out_ready_i;
  assign b_ready_o   = pick_b && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_b_q <= 1'b0;
      lock_q     <= 1'b0;
      lock_b_q   <= 1'b0;
    end else begin
      lock_q   <= out_valid_o && !out_ready_i;
      lock_b_q <= pick_b;
      if (out_valid_o && out_ready_i) begin
        prefer_b_q <= !pick_b;
      end
    end
  end

endmodule
