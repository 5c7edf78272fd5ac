// ============================================================================
// svr_hif_ffs.sv : two-level find-first-set
// ============================================================================

module svr_hif_ffs #(
    parameter int unsigned N = 128,
    parameter int unsigned GroupSize = 16,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic [   N-1:0] req_i,
    output logic            valid_o,
    output logic [IdxW-1:0] idx_o
);

  localparam int unsigned Groups = (N + GroupSize - 1) / GroupSize;
  localparam int unsigned PadN = Groups * GroupSize;
  localparam int unsigned GroupW = Groups > 1 ? $clog2(Groups) : 1;
  localparam int unsigned SubW = GroupSize > 1 ? $clog2(GroupSize) : 1;
  localparam logic [31:0] GroupStride = GroupSize;

  logic [PadN-1:0] req_pad;
  logic [Groups-1:0] group_any;
  logic [GroupW-1:0] group_idx;
  logic [GroupSize-1:0] group_req;
  logic [SubW-1:0] sub_idx;

  always_comb begin
    req_pad = '0;
    req_pad[N-1:0] = req_i;
  end

  // ==========================================================================
  // First level: groups
  // ==========================================================================
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_any[g] = |req_pad[g*GroupSize+:GroupSize];
    end
  end

  always_comb begin
    group_idx = '0;
    for (int unsigned g = Groups; g > 0; g--) begin
      if (group_any[g-1]) begin
        group_idx = GroupW'(g - 1);
      end
    end
  end

  // ==========================================================================
  // Second level: within the first group
  // ==========================================================================
  always_comb begin
    group_req = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (GroupW'(g) == group_idx) begin
        group_req = req_pad[g*GroupSize+:GroupSize];
      end
    end
  end

  always_comb begin
    sub_idx = '0;
    for (int unsigned s = GroupSize; s > 0; s--) begin
      if (group_req[s-1]) begin
        sub_idx = SubW'(s - 1);
      end
    end
  end

  assign valid_o = |group_any;
  assign idx_o   = IdxW'(32'(group_idx) * GroupStride + 32'(sub_idx));

endmodule
