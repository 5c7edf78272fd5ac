// ============================================================================
// svr_msch_sel.sv : two-stage priority select over queue entries
// ============================================================================

module svr_msch_sel
  import svr_msch_pkg::*;
#(
    parameter  int unsigned N    = 128,
    localparam int unsigned IdxW = $clog2(N)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [NumLevel-1:0][N-1:0] level_i,
    input  logic                       taken_i,
    input  logic [    IdxW-1:0]        taken_idx_i,
    output logic                       pick_valid_o,
    output logic [    IdxW-1:0]        pick_idx_o,
    output logic [  LevelW-1:0]        pick_level_o
);

  localparam int unsigned NumGroup = N / GroupSize;
  localparam int unsigned LocalW = $clog2(GroupSize);

  typedef struct packed {
    logic              first_valid;
    logic [LocalW-1:0] first_idx;
    logic              second_valid;
    logic [LocalW-1:0] second_idx;
  } group_cand_t;

  group_cand_t [NumLevel-1:0][NumGroup-1:0] cand_d;
  group_cand_t [NumLevel-1:0][NumGroup-1:0] cand_q;
  logic                                     last_valid_q;
  logic        [    IdxW-1:0]               last_idx_q;

  // ==========================================================================
  // Stage 1: two lowest entries per level and group
  // ==========================================================================
  always_comb begin
    for (int level = 0; level < NumLevel; level++) begin
      for (int group = 0; group < NumGroup; group++) begin
        cand_d[level][group] = '0;
        for (int i = GroupSize - 1; i >= 0; i--) begin
          if (level_i[level][group*GroupSize+i]) begin
            cand_d[level][group].second_valid = cand_d[level][group].first_valid;
            cand_d[level][group].second_idx   = cand_d[level][group].first_idx;
            cand_d[level][group].first_valid  = 1'b1;
            cand_d[level][group].first_idx    = LocalW'(i);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q       <= '0;
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
    end else begin
      cand_q       <= cand_d;
      last_valid_q <= taken_i;
      last_idx_q   <= taken_idx_i;
    end
  end

  // ==========================================================================
  // Stage 2: first level, then first group
  // ==========================================================================
  // Stage 1 ran before the previous launch was marked, so that entry is
  // skipped here in favour of the second candidate of its group.
  always_comb begin
    logic              found;
    logic              valid;
    logic [LocalW-1:0] local_idx;
    logic [  IdxW-1:0] first_full;

    found        = 1'b0;
    pick_valid_o = 1'b0;
    pick_idx_o   = '0;
    pick_level_o = '0;
    for (int level = 0; level < NumLevel; level++) begin
      for (int group = 0; group < NumGroup; group++) begin
        first_full = IdxW'(group * GroupSize) + IdxW'(cand_q[level][group].first_idx);
        if (cand_q[level][group].first_valid && !(last_valid_q && first_full == last_idx_q)) begin
          valid     = 1'b1;
          local_idx = cand_q[level][group].first_idx;
        end else begin
          valid     = cand_q[level][group].first_valid && cand_q[level][group].second_valid;
          local_idx = cand_q[level][group].second_idx;
        end
        if (valid && !found) begin
          found        = 1'b1;
          pick_valid_o = 1'b1;
          pick_idx_o   = IdxW'(group * GroupSize) + IdxW'(local_idx);
          pick_level_o = LevelW'(level);
        end
      end
    end
  end

endmodule
