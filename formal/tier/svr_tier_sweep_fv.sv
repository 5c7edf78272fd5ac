// ============================================================================
// svr_tier_sweep_fv.sv : proof harness for the resting sweep
// ============================================================================

module svr_tier_sweep_fv
  import svr_pkg::*;
  import svr_tier_pkg::*;
#(
    parameter int unsigned RingMax    = 2,
    parameter int unsigned LookWait   = 3,
    parameter int unsigned AppendWait = 2,
    parameter int unsigned DemWait    = 2,
    parameter int unsigned MoveWait   = 3,
    parameter int unsigned RestLess   = 0,
    parameter int unsigned ErrLess    = 0,
    parameter bit          RestCheck  = 1'b1
) (
    input logic clk_i,

    // free inputs, constrained by the assumptions of svr_tier_sweep_prop
    input svr_region_t    [NumRegion-1:0]                csr_region_i,
    input logic           [NumRegion-1:0]                region_hold_i,
    input svr_part_pool_t [  NumPart-1:0]                csr_part_i,
    input logic           [  NumPart-1:0][FrameCntW-1:0] alloc_used_frames_i,
    input logic           [  NumPart-1:0][FrameCntW-1:0] alloc_held_frames_i,
    input logic           [  NumPart-1:0]                alloc_mdc_freed_i,
    input logic           [  NumPart-1:0]                alloc_tier_freed_i,
    input logic           [  NumPart-1:0]                alloc_mdc_frame_valid_i,
    input logic           [  NumPart-1:0]                mdc_tier_force_i,
    input logic           [  NumPart-1:0]                mdc_tier_park_i,
    input logic           [  NumPart-1:0]                rearm_i,
    input logic           [  NumPart-1:0]                bg_ready_i,
    input logic           [  NumPart-1:0]                ring_pop_ready_i,
    input logic           [  NumPart-1:0][ RingCntW-1:0] ring_count_i,
    input logic                                          ring_ent_valid_i,
    input svr_ring_ent_t                                 ring_ent_i,
    input logic                                          ring_append_ready_i,
    input logic                                          age_ready_i,
    input logic                                          mdc_eng_rsp_valid_i,
    input svr_ersp_t                                     mdc_eng_rsp_i,
    input logic                                          demote_ready_i,
    input logic                                          done_valid_i,
    input svr_mvdone_t                                   done_i,
    input logic                                          done_short_i,
    input logic                                          dem_freed_i,
    input logic                                          dem_cancel_i,
    input logic                                          watch_i
);

  // Reset is asserted in the first cycle only. The proof harness alone
  // relies on an initial value.
  logic rst_ni;
  /* verilator lint_off PROCASSINIT */  // the proof starts from this value
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // ==========================================================================
  // Sweep
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // outputs the properties do not read
  logic       [  NumPart-1:0] forced;
  logic       [  NumPart-1:0] lapfail;
  logic       [  NumPart-1:0] lap_start;
  logic       [  NumPart-1:0] lap_fail;
  logic       [  NumPart-1:0] sweep_idle;
  logic       [  NumPart-1:0] force_idle;
  logic                       pop_slot;
  logic                       pop_valid;
  logic       [  NumPart-1:0] pop_sel;
  logic       [    PartW-1:0] pop_part;
  logic                       append_valid;
  svr_pgref_t                 append;
  logic                       age_valid;
  svr_eop_t                   age_op;
  logic                       demote_valid;
  svr_pgref_t                 demote;
  logic       [ MemLineW-1:0] demote_line;
  logic       [NumRegion-1:0] busy_region;
  /* verilator lint_on UNUSEDSIGNAL */

  svr_tier_sweep u_sweep (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .csr_region_i           (csr_region_i),
      .region_hold_i          (region_hold_i),
      .csr_part_i             (csr_part_i),
      .alloc_used_frames_i    (alloc_used_frames_i),
      .alloc_held_frames_i    (alloc_held_frames_i),
      .alloc_mdc_freed_i      (alloc_mdc_freed_i),
      .alloc_tier_freed_i     (alloc_tier_freed_i),
      .alloc_mdc_frame_valid_i(alloc_mdc_frame_valid_i),
      .mdc_tier_force_i       (mdc_tier_force_i),
      .mdc_tier_park_i        (mdc_tier_park_i),
      .rearm_i                (rearm_i),
      .forced_o               (forced),
      .tier_mdc_lapfail_o     (lapfail),
      .lap_start_o            (lap_start),
      .lap_fail_o             (lap_fail),
      .sweep_idle_o           (sweep_idle),
      .force_idle_o           (force_idle),
      .bg_ready_i             (bg_ready_i),
      .ring_pop_ready_i       (ring_pop_ready_i),
      .ring_count_i           (ring_count_i),
      .ring_pop_slot_o        (pop_slot),
      .ring_pop_valid_o       (pop_valid),
      .ring_pop_sel_o         (pop_sel),
      .ring_pop_part_o        (pop_part),
      .ring_ent_valid_i       (ring_ent_valid_i),
      .ring_ent_i             (ring_ent_i),
      .ring_append_valid_o    (append_valid),
      .ring_append_ready_i    (ring_append_ready_i),
      .ring_append_o          (append),
      .age_valid_o            (age_valid),
      .age_ready_i            (age_ready_i),
      .age_op_o               (age_op),
      .mdc_eng_rsp_valid_i    (mdc_eng_rsp_valid_i),
      .mdc_eng_rsp_i          (mdc_eng_rsp_i),
      .demote_valid_o         (demote_valid),
      .demote_ready_i         (demote_ready_i),
      .demote_o               (demote),
      .demote_line_o          (demote_line),
      .done_valid_i           (done_valid_i),
      .done_i                 (done_i),
      .done_short_i           (done_short_i),
      .dem_freed_i            (dem_freed_i),
      .dem_cancel_i           (dem_cancel_i),
      .busy_region_o          (busy_region)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  svr_tier_sweep_prop #(
      .RingMax   (RingMax),
      .LookWait  (LookWait),
      .AppendWait(AppendWait),
      .DemWait   (DemWait),
      .MoveWait  (MoveWait),
      .RestLess  (RestLess),
      .ErrLess   (ErrLess),
      .RestCheck (RestCheck)
  ) u_prop (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_part_i         (csr_part_i),
      .region_hold_i      (region_hold_i),
      .alloc_used_frames_i(alloc_used_frames_i),
      .alloc_held_frames_i(alloc_held_frames_i),
      .mdc_tier_force_i   (mdc_tier_force_i),
      .rearm_i            (rearm_i),
      .bg_ready_i         (bg_ready_i),
      .ring_pop_ready_i   (ring_pop_ready_i),
      .ring_count_i       (ring_count_i),
      .ring_ent_valid_i   (ring_ent_valid_i),
      .ring_append_ready_i(ring_append_ready_i),
      .age_ready_i        (age_ready_i),
      .mdc_eng_rsp_valid_i(mdc_eng_rsp_valid_i),
      .mdc_eng_rsp_i      (mdc_eng_rsp_i),
      .demote_ready_i     (demote_ready_i),
      .done_valid_i       (done_valid_i),
      .done_i             (done_i),
      .done_short_i       (done_short_i),
      .dem_freed_i        (dem_freed_i),
      .dem_cancel_i       (dem_cancel_i),
      .sweep_idle_o       (sweep_idle),
      .ring_pop_sel_o     (pop_sel),
      .ring_pop_valid_o   (pop_valid),
      .ring_append_valid_o(append_valid),
      .ring_append_o      (append),
      .age_valid_o        (age_valid),
      .age_op_o           (age_op),
      .demote_valid_o     (demote_valid),
      .water_lap_q        (u_sweep.water_lap_q),
      .rest_q             (u_sweep.rest_q),
      .watch_i            (watch_i)
  );

endmodule
