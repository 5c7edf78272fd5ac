// ============================================================================
// svr_msch_alloc.sv : free-entry allocator for one client range
// ============================================================================

module svr_msch_alloc #(
    parameter  int unsigned Size = 16,
    localparam int unsigned IdxW = Size > 1 ? $clog2(Size) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            take_i,
    input  logic [Size-1:0] release_i,
    output logic            avail_o,
    output logic            avail_next_o,
    output logic [IdxW-1:0] idx_o
);

  logic [Size-1:0] free_q;
  logic            cand_valid_q;
  logic [IdxW-1:0] cand_q;
  logic [Size-1:0] cand_mask;
  logic            first_valid;
  logic [IdxW-1:0] first_idx;
  logic            second_valid;
  logic [IdxW-1:0] second_idx;
  logic            take;

  assign take         = take_i && cand_valid_q;
  assign avail_o      = cand_valid_q;
  assign avail_next_o = take ? second_valid : cand_valid_q || first_valid;
  assign idx_o        = cand_q;

  // ==========================================================================
  // Next candidate
  // ==========================================================================
  // The candidate is held in a flop, and the next one is searched without
  // it, so take_i never reaches the search.
  always_comb begin
    cand_mask = '0;
    cand_mask[cand_q] = cand_valid_q;
  end

  always_comb begin
    first_valid  = 1'b0;
    first_idx    = '0;
    second_valid = 1'b0;
    second_idx   = '0;
    for (int i = Size - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        first_valid = 1'b1;
        first_idx   = IdxW'(i);
      end
      if (free_q[i] && !cand_mask[i]) begin
        second_valid = 1'b1;
        second_idx   = IdxW'(i);
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      cand_valid_q <= 1'b1;
      cand_q       <= '0;
    end else begin
      free_q       <= (free_q & ~(take ? cand_mask : '0)) | release_i;
      cand_valid_q <= avail_next_o;
      if (take) begin
        cand_q <= second_idx;
      end else if (!cand_valid_q) begin
        cand_q <= first_idx;
      end
    end
  end

endmodule
