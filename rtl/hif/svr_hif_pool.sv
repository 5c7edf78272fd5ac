// ============================================================================
// svr_hif_pool.sv : tracker free list and partition accounting
// ============================================================================

module svr_hif_pool
  import svr_pkg::*;
#(
    parameter int unsigned NumTrk = 128,
    parameter int unsigned FreePorts = 1,
    localparam int unsigned IdxW = $clog2(NumTrk),
    localparam int unsigned CntW = IdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // partition limits
    input logic [NumPart-1:0][CntW-1:0] part_min_i,
    input logic [NumPart-1:0][CntW-1:0] part_max_i,

    // allocation for the head request
    input  logic [PartW-1:0] req_part_i,
    output logic             grant_ok_o,
    output logic [ IdxW-1:0] grant_idx_o,
    input  logic             alloc_i,

    // releases
    input logic [FreePorts-1:0]           free_valid_i,
    input logic [FreePorts-1:0][IdxW-1:0] free_idx_i
);

  logic [NumTrk-1:0] free_q;
  logic [NumTrk-1:0] free_d;
  logic [NumTrk-1:0] free_masked;
  logic [PartW-1:0] owner_q[NumTrk];
  logic cand_valid_q;
  logic [IdxW-1:0] cand_idx_q;
  logic cand_valid_d;
  logic [IdxW-1:0] cand_idx_d;
  logic [CntW-1:0] free_cnt_q;
  logic [NumPart-1:0][CntW-1:0] used_q;
  logic [NumPart-1:0][CntW-1:0] used_d;
  logic [NumPart-1:0][CntW-1:0] deficit;
  logic [NumPart-1:0][CntW-1:0] others_q;
  logic [CntW+PartW-1:0] deficit_sum;
  logic grant;
  logic [CntW-1:0] release_cnt;
  logic [CntW-1:0] head_used;
  logic under_min;
  logic above_reserve;
  logic signed [CntW+PartW:0] others_now;

  // ==========================================================================
  // Free bitmap and prefetched candidate
  // ==========================================================================
  // The candidate is found one cycle ahead so the find-first stays off the
  // admission path. The candidate granted this cycle is masked out.
  always_comb begin
    free_masked = free_q;
    if (grant) begin
      free_masked[cand_idx_q] = 1'b0;
    end
  end

  svr_hif_ffs #(
      .N        (NumTrk),
      .GroupSize(16)
  ) u_ffs (
      .req_i  (free_masked),
      .valid_o(cand_valid_d),
      .idx_o  (cand_idx_d)
  );

  always_comb begin
    free_d = free_masked;
    for (int unsigned f = 0; f < FreePorts; f++) begin
      if (free_valid_i[f]) begin
        free_d[free_idx_i[f]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      cand_valid_q <= 1'b0;
      cand_idx_q   <= '0;
    end else begin
      free_q       <= free_d;
      cand_valid_q <= cand_valid_d;
      cand_idx_q   <= cand_idx_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      owner_q[cand_idx_q] <= req_part_i;
    end
  end

  // ==========================================================================
  // Partition counts
  // ==========================================================================
  always_comb begin
    used_d = used_q;
    if (grant) begin
      used_d[req_part_i] = used_d[req_part_i] + 1'b1;
    end
    for (int unsigned f = 0; f < FreePorts; f++) begin
      if (free_valid_i[f]) begin
        used_d[owner_q[free_idx_i[f]]] = used_d[owner_q[free_idx_i[f]]] - 1'b1;
      end
    end
  end

  always_comb begin
    release_cnt = '0;
    for (int unsigned f = 0; f < FreePorts; f++) begin
      release_cnt = release_cnt + CntW'(free_valid_i[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      free_cnt_q <= CntW'(NumTrk);
    end else begin
      used_q     <= used_d;
      free_cnt_q <= free_cnt_q - CntW'(grant) + release_cnt;
    end
  end

  // ==========================================================================
  // Reserved minimums of the other partitions
  // ==========================================================================
  // The sum of deficits is registered, so it describes last cycle's counts.
  // The change that last cycle's grant and releases made to each deficit is
  // registered beside it, which makes the check exact. Each change is
  // chosen by the net count step from values prepared before the grant is
  // known.
  localparam int unsigned StepW = 3;
  localparam int unsigned SumW = CntW + PartW + 1;

  logic [NumPart-1:0][FreePorts:0] part_frees;
  logic [NumPart-1:0][StepW-1:0] delta_d;
  logic [NumPart-1:0][StepW-1:0] delta_q;
  logic [SumW-1:0] delta_sum_d;
  logic [SumW-1:0] delta_sum_q;

  always_comb begin
    deficit_sum = '0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      deficit[p]  = (used_q[p] < part_min_i[p]) ? part_min_i[p] - used_q[p] : '0;
      deficit_sum = deficit_sum + (CntW + PartW)'(deficit[p]);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      part_frees[p] = '0;
      for (int unsigned f = 0; f < FreePorts; f++) begin
        part_frees[p] = part_frees[p] + (FreePorts + 1)'(free_valid_i[f]
                                                          && owner_q[free_idx_i[f]] == PartW'(p));
      end
    end
  end

  // Net step c = grant - releases. A step of +1 lowers a deficit while the
  // count is below the minimum, and a step of -j raises it once for each
  // i <= j with the count below the minimum plus i.
  logic [NumPart-1:0][FreePorts:0] below;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      logic take;
      logic [FreePorts:0] drop;
      for (int unsigned i = 0; i <= FreePorts; i++) begin
        below[p][i] = (CntW + 1)'(used_q[p]) < (CntW + 1)'(part_min_i[p]) + (CntW + 1)'(i);
      end
      take = grant && req_part_i == PartW'(p);
      drop = part_frees[p] - (FreePorts + 1)'(take);
      delta_d[p] = '0;
      if (take && part_frees[p] == '0) begin
        delta_d[p] = below[p][0] ? '1 : '0;
      end else begin
        for (int unsigned i = 1; i <= FreePorts; i++) begin
          if (drop >= (FreePorts + 1)'(i) && below[p][i]) begin
            delta_d[p] = delta_d[p] + 1'b1;
          end
        end
      end
    end
  end

  // The same total, summed per event rather than over the partitions, so
  // that no adder tree follows the release select. The k-th release of a
  // partition in a cycle counts at step k, less one when the partition is
  // also granted, and a grant alone counts at step 0.
  localparam int unsigned RankW = $clog2(FreePorts + 1);

  always_comb begin
    logic [PartW-1:0] owner;
    logic [RankW-1:0] rank;
    delta_sum_d = '0;
    if (grant && part_frees[req_part_i] == '0 && below[req_part_i][0]) begin
      delta_sum_d = '1;
    end
    for (int unsigned f = 0; f < FreePorts; f++) begin
      owner = owner_q[free_idx_i[f]];
      rank  = RankW'(1);
      for (int unsigned g = 0; g < f; g++) begin
        if (free_valid_i[g] && owner_q[free_idx_i[g]] == owner) begin
          rank = rank + 1'b1;
        end
      end
      if (grant && req_part_i == owner) begin
        rank = rank - 1'b1;
      end
      if (free_valid_i[f] && rank != '0 && below[owner][rank]) begin
        delta_sum_d = delta_sum_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q    <= '0;
      delta_q     <= '0;
      delta_sum_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        others_q[p] <= CntW'(deficit_sum - (CntW + PartW)'(deficit[p]));
      end
      delta_q     <= delta_d;
      delta_sum_q <= delta_sum_d;
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================
  assign head_used = used_q[req_part_i];
  assign under_min = head_used < part_min_i[req_part_i];
  assign others_now = $signed(
      SumW'(others_q[req_part_i])
  ) + $signed(
      delta_sum_q
  ) - $signed(
      SumW'($signed(delta_q[req_part_i]))
  );
  assign above_reserve = $signed(SumW'(free_cnt_q)) > others_now;

  assign grant_ok_o  = cand_valid_q && (head_used < part_max_i[req_part_i])
                    && (under_min || above_reserve);
  assign grant_idx_o = cand_idx_q;
  assign grant = alloc_i && grant_ok_o;

endmodule
