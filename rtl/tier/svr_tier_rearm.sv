// ============================================================================
// svr_tier_rearm.sv : changes that wake a resting sweep
// ============================================================================

module svr_tier_rearm
  import svr_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  svr_part_pool_t [NumPart-1:0]                csr_part_i,
    input  logic           [NumPart-1:0][FrameCntW-1:0] alloc_used_frames_i,
    input  logic                                        mdc_append_valid_i,
    input  logic           [  PartW-1:0]                mdc_append_part_i,
    output logic           [NumPart-1:0]                rearm_o
);

  localparam int unsigned LimitW = 4 * MemFrameW + 2 * ChunkPtrW;

  logic [NumPart-1:0][   LimitW-1:0] limit;
  logic [NumPart-1:0][   LimitW-1:0] limit_q;
  logic [NumPart-1:0][FrameCntW-1:0] used_q;
  logic [NumPart-1:0]                rearm_q;

  // ==========================================================================
  // Quotas, reservations and watermarks
  // ==========================================================================
  for (genvar p = 0; p < NumPart; p++) begin : g_limit
    assign limit[p] = {
      csr_part_i[p].frame_quota,
      csr_part_i[p].frame_rsv,
      csr_part_i[p].chunk_quota,
      csr_part_i[p].chunk_rsv,
      csr_part_i[p].frame_high,
      csr_part_i[p].frame_low
    };
  end

  // ==========================================================================
  // Change pulses
  // ==========================================================================
  // An append of svr_mdc counts apart from the frame count, because the
  // page's entry reaches the ring some cycles after its frame was taken and
  // a lap that began in between would not see it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      used_q  <= '0;
      rearm_q <= '0;
    end else begin
      limit_q <= limit;
      used_q  <= alloc_used_frames_i;
      for (int unsigned p = 0; p < NumPart; p++) begin
        rearm_q[p] <= limit[p] != limit_q[p] || alloc_used_frames_i[p] != used_q[p] ||
                      (mdc_append_valid_i && mdc_append_part_i == PartW'(p));
      end
    end
  end

  assign rearm_o = rearm_q;

endmodule
