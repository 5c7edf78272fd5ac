// ============================================================================
// svr_tier.sv : sweep rings, promotion queue and tier copy engine
// ============================================================================

module svr_tier
  import svr_pkg::*;
  import svr_tier_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  svr_region_t    [NumRegion-1:0]                csr_tier_region_i,
    input  logic           [NumRegion-1:0]                csr_tier_region_hold_i,
    /* verilator lint_off UNUSEDSIGNAL */  // contract port, moves are sized from descriptors
    input  svr_pool_cfg_t                                 csr_tier_pool_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  svr_part_pool_t [  NumPart-1:0]                csr_tier_part_i,
    input  logic           [  NumPart-1:0][FrameCntW-1:0] alloc_used_frames_i,
    input  logic           [  NumPart-1:0][FrameCntW-1:0] alloc_tier_held_frames_i,
    input  logic           [  NumPart-1:0]                alloc_tier_mdc_freed_i,
    input  logic           [  NumPart-1:0]                alloc_tier_freed_i,
    input  logic           [  NumPart-1:0]                alloc_mdc_frame_valid_i,
    input  logic                                          mdc_tier_append_valid_i,
    input  svr_pgref_t                                    mdc_tier_append_i,
    output logic           [  NumPart-1:0]                tier_mdc_append_ok_o,
    input  logic                                          mdc_tier_promote_valid_i,
    input  svr_pgref_t                                    mdc_tier_promote_i,
    input  logic           [  NumPart-1:0]                mdc_tier_force_i,
    input  logic           [  NumPart-1:0]                mdc_tier_park_i,
    input  logic           [  NumPart-1:0]                hif_tier_frame_wait_i,
    output logic           [  NumPart-1:0]                tier_mdc_lapfail_o,
    output logic           [  NumPart-1:0]                tier_hif_lap_start_o,
    output logic           [  NumPart-1:0]                tier_hif_lap_fail_o,
    output logic                                          tier_mdc_valid_o,
    input  logic                                          tier_mdc_ready_i,
    output svr_eop_t                                      tier_mdc_op_o,
    output svr_desc_t                                     tier_mdc_stage_o,
    input  logic                                          mdc_eng_rsp_valid_i,
    input  svr_ersp_t                                     mdc_eng_rsp_i,
    input  logic                                          ldec_eng_rd_valid_i,
    input  svr_crd_t                                      ldec_eng_rd_i,
    input  logic                                          ldec_eng_mark_valid_i,
    input  logic           [     EngW-1:0]                ldec_eng_mark_i,
    output logic                                          tier_alloc_req_valid_o,
    input  logic                                          tier_alloc_req_ready_i,
    output svr_areq_t                                     tier_alloc_req_o,
    input  logic                                          alloc_tier_rsp_valid_i,
    input  svr_arsp_t                                     alloc_tier_rsp_i,
    output logic                                          tier_alloc_free_valid_o,
    input  logic                                          tier_alloc_free_ready_i,
    output svr_free_t                                     tier_alloc_free_o,
    output logic                                          tier_hif_fence_req_o,
    input  logic                                          hif_tier_fence_done_i,
    input  logic           [  NumPart-1:0][   BgLvlW-1:0] qos_tier_bg_level_i,
    input  logic           [  NumPart-1:0]                qos_tier_bg_full_i,
    output logic                                          tier_bg_charge_valid_o,
    output svr_bgchg_t                                    tier_bg_charge_o,
    output logic                                          tier_qos_ring_charge_valid_o,
    output svr_bgchg_t                                    tier_qos_ring_charge_o,
    output logic                                          tier_msch_valid_o,
    input  logic                                          tier_msch_ready_i,
    output svr_dreq_t                                     tier_msch_req_o,
    output svr_wdata_t                                    tier_msch_wdata_o,
    input  logic                                          msch_rd_valid_i,
    input  svr_drd_t                                      msch_rd_i,
    input  logic                                          msch_wr_valid_i,
    input  svr_dwr_t                                      msch_wr_i,
    output logic                                          tier_csr_err_valid_o,
    output svr_err_t                                      tier_csr_err_o,
    output logic           [NumRegion-1:0]                tier_csr_busy_o,
    output logic           [  NumPart-1:0]                tier_csr_sweep_idle_o,
    output logic           [  NumPart-1:0]                tier_csr_force_idle_o,
    output logic                                          tier_csr_eng_idle_o
);

  localparam int unsigned LaneW = $bits(svr_dreq_t) + $bits(svr_wdata_t);

  // ==========================================================================
  // Background tokens
  // ==========================================================================
  // A partition is ready for background work when its bucket holds the
  // largest move or is full. The level is compared and registered here, so
  // that the sweep's pop choice starts from flops.
  localparam logic signed [BgLvlW-1:0] MoveLevel = BgLvlW'(MoveLinesMax);

  logic [NumPart-1:0] bg_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_ready_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        bg_ready_q[p] <= qos_tier_bg_full_i[p] || $signed(qos_tier_bg_level_i[p]) >= MoveLevel;
      end
    end
  end

  // ==========================================================================
  // Sweep rings
  // ==========================================================================
  logic sweep_append_valid;
  logic sweep_append_ready;
  svr_pgref_t sweep_append;
  logic [NumPart-1:0] pop_ready;
  logic [NumPart-1:0][RingCntW-1:0] ring_count;
  logic pop_slot;
  logic pop_valid;
  logic [NumPart-1:0] pop_sel;
  logic [PartW-1:0] pop_part;
  logic ent_valid;
  svr_ring_ent_t ent;
  logic ring_valid;
  logic ring_ready;
  svr_dreq_t ring_req;
  svr_wdata_t ring_wdata;
  logic ring_err_valid;
  logic ring_err_ready;
  svr_err_t ring_err;

  svr_tier_ring u_ring (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .csr_part_i          (csr_tier_part_i),
      .mdc_append_valid_i  (mdc_tier_append_valid_i),
      .mdc_append_i        (mdc_tier_append_i),
      .sweep_append_valid_i(sweep_append_valid),
      .sweep_append_ready_o(sweep_append_ready),
      .sweep_append_i      (sweep_append),
      .append_ok_o         (tier_mdc_append_ok_o),
      .pop_ready_o         (pop_ready),
      .count_o             (ring_count),
      .pop_slot_i          (pop_slot),
      .pop_valid_i         (pop_valid),
      .pop_sel_i           (pop_sel),
      .pop_part_i          (pop_part),
      .ent_valid_o         (ent_valid),
      .ent_o               (ent),
      .ring_valid_o        (ring_valid),
      .ring_ready_i        (ring_ready),
      .ring_req_o          (ring_req),
      .ring_wdata_o        (ring_wdata),
      .msch_rd_valid_i     (msch_rd_valid_i),
      .msch_rd_i           (msch_rd_i),
      .msch_wr_valid_i     (msch_wr_valid_i),
      .msch_wr_i           (msch_wr_i),
      .err_valid_o         (ring_err_valid),
      .err_ready_i         (ring_err_ready),
      .err_o               (ring_err),
      .charge_valid_o      (tier_qos_ring_charge_valid_o),
      .charge_o            (tier_qos_ring_charge_o)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================
  logic age_valid;
  logic age_ready;
  svr_eop_t age_op;
  logic demote_valid;
  logic demote_ready;
  svr_pgref_t demote;
  logic [MemLineW-1:0] demote_line;
  logic done_valid;
  svr_mvdone_t done;
  logic eng_short;
  logic dem_freed;
  logic [NumRegion-1:0] sweep_busy;
  logic dem_cancel;
  logic [NumPart-1:0] sweep_forced;
  logic [NumPart-1:0] sweep_idle;
  logic [NumPart-1:0] force_idle;
  logic [NumPart-1:0] rearm;

  svr_tier_rearm u_rearm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_part_i         (csr_tier_part_i),
      .alloc_used_frames_i(alloc_used_frames_i),
      .mdc_append_valid_i (mdc_tier_append_valid_i),
      .mdc_append_part_i  (mdc_tier_append_i.part),
      .rearm_o            (rearm)
  );

  svr_tier_sweep u_sweep (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .csr_region_i           (csr_tier_region_i),
      .region_hold_i          (csr_tier_region_hold_i),
      .csr_part_i             (csr_tier_part_i),
      .alloc_used_frames_i    (alloc_used_frames_i),
      .alloc_held_frames_i    (alloc_tier_held_frames_i),
      .alloc_mdc_freed_i      (alloc_tier_mdc_freed_i),
      .alloc_tier_freed_i     (alloc_tier_freed_i),
      .alloc_mdc_frame_valid_i(alloc_mdc_frame_valid_i),
      .mdc_tier_force_i       (mdc_tier_force_i),
      .mdc_tier_park_i        (mdc_tier_park_i),
      .rearm_i                (rearm),
      .forced_o               (sweep_forced),
      .tier_mdc_lapfail_o     (tier_mdc_lapfail_o),
      .lap_start_o            (tier_hif_lap_start_o),
      .lap_fail_o             (tier_hif_lap_fail_o),
      .sweep_idle_o           (sweep_idle),
      .force_idle_o           (force_idle),
      .bg_ready_i             (bg_ready_q),
      .ring_pop_ready_i       (pop_ready),
      .ring_count_i           (ring_count),
      .ring_pop_slot_o        (pop_slot),
      .ring_pop_valid_o       (pop_valid),
      .ring_pop_sel_o         (pop_sel),
      .ring_pop_part_o        (pop_part),
      .ring_ent_valid_i       (ent_valid),
      .ring_ent_i             (ent),
      .ring_append_valid_o    (sweep_append_valid),
      .ring_append_ready_i    (sweep_append_ready),
      .ring_append_o          (sweep_append),
      .age_valid_o            (age_valid),
      .age_ready_i            (age_ready),
      .age_op_o               (age_op),
      .mdc_eng_rsp_valid_i    (mdc_eng_rsp_valid_i),
      .mdc_eng_rsp_i          (mdc_eng_rsp_i),
      .demote_valid_o         (demote_valid),
      .demote_ready_i         (demote_ready),
      .demote_o               (demote),
      .demote_line_o          (demote_line),
      .done_valid_i           (done_valid),
      .done_i                 (done),
      .done_short_i           (eng_short),
      .dem_freed_i            (dem_freed),
      .dem_cancel_i           (dem_cancel),
      .busy_region_o          (sweep_busy)
  );

  // ==========================================================================
  // Promotion queue
  // ==========================================================================
  logic cmd_valid_q;
  svr_mvcmd_t cmd_q;
  logic run_valid_q;
  logic run_dem_q;
  svr_pgref_t run_pg_q;
  logic promo_valid;
  logic promo_ready;
  svr_pgref_t promo;
  logic [NumPart-1:0] part_forced;
  logic promo_in_valid;
  logic promo_empty;

  // A force, or a waiter on the partition's free list, means that a parked
  // write needs the next frame of that list, and a promotion must not take
  // it ahead of the write. Such promotions are dropped here, because svr_mdc
  // stops raising them only once svr_hif has parked the write, and svr_alloc
  // would refuse the engine's frame after the page was locked.
  assign part_forced    = mdc_tier_force_i | sweep_forced | hif_tier_frame_wait_i;
  assign promo_in_valid = mdc_tier_promote_valid_i && !part_forced[mdc_tier_promote_i.part];

  svr_tier_promo #(
      .NumMove(2)
  ) u_promo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (promo_in_valid),
      .in_i        (mdc_tier_promote_i),
      .move_valid_i({run_valid_q, cmd_valid_q}),
      .move_i      ({run_pg_q, cmd_q.pg}),
      .discard_i   (csr_tier_region_hold_i),
      .out_valid_o (promo_valid),
      .out_ready_i (promo_ready),
      .out_o       (promo),
      .empty_o     (promo_empty)
  );

  // ==========================================================================
  // Engine commands: demotions and promotions take turns
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // enable, mode and descriptor base only
  svr_region_t promo_region;
  /* verilator lint_on UNUSEDSIGNAL */
  logic promo_tiered;
  logic promo_held;
  logic promo_drop;
  logic dem_ok;
  logic pro_ok;
  logic pick_dem;
  logic cmd_load;
  logic prefer_pro_q;
  logic cmd_ready;
  logic cmd_forced;
  logic cmd_withdraw;
  logic cmd_issue;
  logic cmd_go;
  logic cmd_cancel;
  svr_pgref_t next_pg;
  logic hold_valid_q;
  svr_pgref_t hold_pg_q;

  assign promo_region = csr_tier_region_i[promo.region];
  assign promo_tiered = promo_region.en && promo_region.mode == ModeTiered;
  assign promo_held   = csr_tier_region_hold_i[promo.region];
  assign promo_drop   = promo_valid && (!promo_tiered || promo_held);
  assign dem_ok       = demote_valid;
  assign pro_ok       = !promo_drop && promo_valid && bg_ready_q[promo.part];
  assign pick_dem     = dem_ok && (!prefer_pro_q || !pro_ok);
  assign cmd_load     = !cmd_valid_q && (dem_ok || pro_ok);
  assign demote_ready = cmd_load && pick_dem;
  assign promo_ready  = (cmd_load && !pick_dem) || promo_drop;
  assign next_pg      = pick_dem ? demote : promo;

  // A command of a region put on hold before the engine took it is withdrawn,
  // and so is a promotion of a forced partition. A demotion goes back to the
  // sweep, a promotion is dropped like one that found no frame.
  assign cmd_forced   = cmd_q.kind == MovePromote && part_forced[cmd_q.pg.part];
  assign cmd_withdraw = csr_tier_region_hold_i[cmd_q.pg.region] || cmd_forced;
  assign cmd_issue    = cmd_valid_q && !cmd_withdraw;
  assign cmd_go       = cmd_issue && cmd_ready;
  assign cmd_cancel   = cmd_valid_q && cmd_withdraw;
  assign dem_cancel   = cmd_cancel && cmd_q.kind == MoveDemote;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '0;
      prefer_pro_q <= 1'b0;
      run_valid_q  <= 1'b0;
      run_dem_q    <= 1'b0;
      run_pg_q     <= '0;
    end else begin
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
        cmd_q.kind <= pick_dem ? MoveDemote : MovePromote;
        cmd_q.hold <= hold_valid_q && hold_pg_q == next_pg;
        cmd_q.pg <= next_pg;
        cmd_q.desc_line <= pick_dem ? demote_line :
                           {promo_region.desc_base, {LineIdxW{1'b0}}} + MemLineW'(promo.page);
        prefer_pro_q <= pick_dem;
      end else if (cmd_go || cmd_cancel) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_go) begin
        run_valid_q <= 1'b1;
        run_dem_q   <= cmd_q.kind == MoveDemote;
        run_pg_q    <= cmd_q.pg;
      end else if (done_valid) begin
        run_valid_q <= 1'b0;
      end
    end
  end

  // The next move of a page whose move aborted holds host writes from its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_pg_q    <= '0;
    end else if (done_valid) begin
      if (done.status == MvAborted || done.status == MvNoSpace) begin
        hold_valid_q <= 1'b1;
        hold_pg_q    <= done.pg;
      end else if (done.pg == hold_pg_q &&
                   (done.status == MvCommitted || done.status == MvPromoted)) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Copy engine
  // ==========================================================================
  logic eng_valid;
  logic eng_ready;
  svr_eop_t eng_op;
  /* verilator lint_off UNUSEDSIGNAL */  // the command register tracks the engine's work
  logic eng_idle;
  logic [BgChgW-1:0] eng_charge;
  /* verilator lint_on UNUSEDSIGNAL */
  logic eng_msch_valid;
  logic eng_msch_ready;
  svr_dreq_t eng_msch_req;
  svr_wdata_t eng_msch_wdata;
  logic eng_err_valid;
  svr_err_t eng_err;
  logic [NumRegion-1:0] eng_busy;

  svr_copy #(
      .Eng(EngTier)
  ) u_copy (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (cmd_issue),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd_q),
      .done_valid_o          (done_valid),
      .done_o                (done),
      .done_short_o          (eng_short),
      .done_charge_o         (eng_charge),
      .eng_idle_o            (eng_idle),
      .eng_mdc_valid_o       (eng_valid),
      .eng_mdc_ready_i       (eng_ready),
      .eng_mdc_op_o          (eng_op),
      .eng_mdc_stage_o       (tier_mdc_stage_o),
      .mdc_eng_rsp_valid_i   (mdc_eng_rsp_valid_i),
      .mdc_eng_rsp_i         (mdc_eng_rsp_i),
      .ldec_eng_rd_valid_i   (ldec_eng_rd_valid_i),
      .ldec_eng_rd_i         (ldec_eng_rd_i),
      .ldec_eng_mark_valid_i (ldec_eng_mark_valid_i),
      .ldec_eng_mark_i       (ldec_eng_mark_i),
      .eng_alloc_req_valid_o (tier_alloc_req_valid_o),
      .eng_alloc_req_ready_i (tier_alloc_req_ready_i),
      .eng_alloc_req_o       (tier_alloc_req_o),
      .alloc_eng_rsp_valid_i (alloc_tier_rsp_valid_i),
      .alloc_eng_rsp_i       (alloc_tier_rsp_i),
      .eng_alloc_free_valid_o(tier_alloc_free_valid_o),
      .eng_alloc_free_ready_i(tier_alloc_free_ready_i),
      .eng_alloc_free_o      (tier_alloc_free_o),
      .eng_hif_fence_req_o   (tier_hif_fence_req_o),
      .hif_eng_fence_done_i  (hif_tier_fence_done_i),
      .qos_eng_bg_level_i    (qos_tier_bg_level_i),
      .qos_eng_bg_full_i     (qos_tier_bg_full_i),
      .eng_bg_charge_valid_o (tier_bg_charge_valid_o),
      .eng_bg_charge_o       (tier_bg_charge_o),
      .eng_msch_valid_o      (eng_msch_valid),
      .eng_msch_ready_i      (eng_msch_ready),
      .eng_msch_req_o        (eng_msch_req),
      .eng_msch_wdata_o      (eng_msch_wdata),
      .msch_wr_valid_i       (msch_wr_valid_i),
      .msch_wr_i             (msch_wr_i),
      .eng_err_valid_o       (eng_err_valid),
      .eng_err_o             (eng_err),
      .eng_busy_region_o     (eng_busy),
      .csr_eng_region_i      (csr_tier_region_i)
  );

  // A frame freed while a demotion runs is its old frame
  assign dem_freed = tier_alloc_free_valid_o && tier_alloc_free_ready_i &&
                     !tier_alloc_free_o.chunk && run_valid_q && run_dem_q;

  // ==========================================================================
  // Descriptor-cache port: engine ops and sweep look-ups
  // ==========================================================================
  svr_tier_arb2 #(
      .Width($bits(svr_eop_t))
  ) u_op_mux (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (eng_valid),
      .a_ready_o  (eng_ready),
      .a_data_i   (eng_op),
      .b_valid_i  (age_valid),
      .b_ready_o  (age_ready),
      .b_data_i   (age_op),
      .out_valid_o(tier_mdc_valid_o),
      .out_ready_i(tier_mdc_ready_i),
      .out_data_o (tier_mdc_op_o)
  );

  // ==========================================================================
  // Client lane 3: destination writes and ring traffic
  // ==========================================================================
  svr_tier_arb2 #(
      .Width(LaneW)
  ) u_lane_mux (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (eng_msch_valid),
      .a_ready_o  (eng_msch_ready),
      .a_data_i   ({eng_msch_req, eng_msch_wdata}),
      .b_valid_i  (ring_valid),
      .b_ready_o  (ring_ready),
      .b_data_i   ({ring_req, ring_wdata}),
      .out_valid_o(tier_msch_valid_o),
      .out_ready_i(tier_msch_ready_i),
      .out_data_o ({tier_msch_req_o, tier_msch_wdata_o})
  );

  // ==========================================================================
  // Errors and busy regions
  // ==========================================================================
  // Engine reports are valid only, so a ring report waits for a free cycle
  assign ring_err_ready       = !eng_err_valid;
  assign tier_csr_err_valid_o = eng_err_valid || ring_err_valid;
  assign tier_csr_err_o       = eng_err_valid ? eng_err : ring_err;

  // The busy regions are registered, because the region hold and the forces
  // that withdraw a command reach them from the inputs. A region commit
  // looks at them from the second cycle of its hold, which the register
  // delays them by.
  logic [NumRegion-1:0] busy;
  logic [NumRegion-1:0] busy_q;

  always_comb begin
    busy = sweep_busy | eng_busy;
    if (cmd_issue) begin
      busy[cmd_q.pg.region] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy;
    end
  end

  assign tier_csr_busy_o = busy_q;

  // ==========================================================================
  // Idle status
  // ==========================================================================
  // The engine reports a move done only after it has handed the old storage
  // to svr_alloc, so no deferred free is pending while no move runs.
  logic copy_idle;
  logic [NumPart-1:0] sweep_idle_q;
  logic [NumPart-1:0] force_idle_q;
  logic eng_idle_q;

  assign copy_idle = !run_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_idle_q <= '1;
      force_idle_q <= '1;
      eng_idle_q   <= 1'b1;
    end else begin
      sweep_idle_q <= sweep_idle;
      force_idle_q <= force_idle;
      eng_idle_q   <= copy_idle && !cmd_valid_q && promo_empty;
    end
  end

  assign tier_csr_sweep_idle_o = sweep_idle_q;
  assign tier_csr_force_idle_o = force_idle_q;
  assign tier_csr_eng_idle_o   = eng_idle_q;

endmodule
