// ============================================================================
// svr_tier_sweep.sv : clock sweep, forced laps and demotion requests
// ============================================================================

module svr_tier_sweep
  import svr_pkg::*;
  import svr_tier_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  svr_region_t    [NumRegion-1:0]                csr_region_i,
    input  logic           [NumRegion-1:0]                region_hold_i,
    input  svr_part_pool_t [  NumPart-1:0]                csr_part_i,
    input  logic           [  NumPart-1:0][FrameCntW-1:0] alloc_used_frames_i,
    input  logic           [  NumPart-1:0][FrameCntW-1:0] alloc_held_frames_i,
    input  logic           [  NumPart-1:0]                alloc_mdc_freed_i,
    input  logic           [  NumPart-1:0]                alloc_tier_freed_i,
    input  logic           [  NumPart-1:0]                alloc_mdc_frame_valid_i,
    input  logic           [  NumPart-1:0]                mdc_tier_force_i,
    input  logic           [  NumPart-1:0]                mdc_tier_park_i,
    input  logic           [  NumPart-1:0]                rearm_i,
    output logic           [  NumPart-1:0]                forced_o,
    output logic           [  NumPart-1:0]                tier_mdc_lapfail_o,
    output logic           [  NumPart-1:0]                lap_start_o,
    output logic           [  NumPart-1:0]                lap_fail_o,
    output logic           [  NumPart-1:0]                sweep_idle_o,
    output logic           [  NumPart-1:0]                force_idle_o,
    input  logic           [  NumPart-1:0]                bg_ready_i,
    // ring
    input  logic           [  NumPart-1:0]                ring_pop_ready_i,
    input  logic           [  NumPart-1:0][ RingCntW-1:0] ring_count_i,
    output logic                                          ring_pop_slot_o,
    output logic                                          ring_pop_valid_o,
    output logic           [  NumPart-1:0]                ring_pop_sel_o,
    output logic           [    PartW-1:0]                ring_pop_part_o,
    input  logic                                          ring_ent_valid_i,
    input  svr_ring_ent_t                                 ring_ent_i,
    output logic                                          ring_append_valid_o,
    input  logic                                          ring_append_ready_i,
    output svr_pgref_t                                    ring_append_o,
    // look-ups in svr_mdc
    output logic                                          age_valid_o,
    input  logic                                          age_ready_i,
    output svr_eop_t                                      age_op_o,
    input  logic                                          mdc_eng_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the look-up needs only the status
    input  svr_ersp_t                                     mdc_eng_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // demotions
    output logic                                          demote_valid_o,
    input  logic                                          demote_ready_i,
    output svr_pgref_t                                    demote_o,
    output logic           [ MemLineW-1:0]                demote_line_o,
    input  logic                                          done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the page is the sweep's own
    input  svr_mvdone_t                                   done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          done_short_i,
    input  logic                                          dem_freed_i,
    input  logic                                          dem_cancel_i,
    output logic           [NumRegion-1:0]                busy_region_o
);

  // ==========================================================================
  // Watermarks and force
  // ==========================================================================
  logic [NumPart-1:0] above_q;
  logic [NumPart-1:0] room_q;
  logic [NumPart-1:0] force_q;
  logic [NumPart-1:0] lap_active_q;
  logic [NumPart-1:0] lap_freed_q;
  logic [NumPart-1:0] lapfail_q;
  logic [NumPart-1:0] lap_skip_q;
  logic [NumPart-1:0] lap_late_q;
  logic [NumPart-1:0][RingCntW-1:0] lap_left_q;
  logic [NumPart-1:0] water_lap_q;
  logic [NumPart-1:0] water_moved_q;
  logic [NumPart-1:0] rest_q;
  logic [NumPart-1:0] lap_hold;
  logic [NumPart-1:0] lap_end;
  logic [NumPart-1:0] need;
  logic [NumPart-1:0] wanted;
  logic [NumPart-1:0] eligible;
  logic [NumPart-1:0] outstanding;
  logic [NumPart-1:0][2:0] held;

  // Above the high watermark, the sweep pops only while the frames it has
  // not yet seen freed stay above the low watermark, and only within a lap
  assign need   = (above_q & ~rest_q) | force_q;
  assign wanted = (above_q & room_q & water_lap_q) | force_q;

  // A lap pops no further than its count, so that it can end, and nothing
  // is popped in the cycle a forced lap takes its count
  for (genvar p = 0; p < NumPart; p++) begin : g_elig
    assign lap_hold[p] = lap_active_q[p] ? lap_left_q[p] == '0 :
                                           force_q[p] || (water_lap_q[p] && lap_left_q[p] == '0);
    assign eligible[p] = wanted[p] && ring_pop_ready_i[p] && bg_ready_i[p] && !lap_hold[p];
  end

  // ==========================================================================
  // Pop arbitration
  // ==========================================================================
  // The round-robin choice is registered, as an index and one-hot, and the
  // pop in the next cycle takes it only if that partition is still
  // eligible. The counts of each ring then change from flops and the
  // partition's own eligibility, with no multiplexer in between.
  sweep_st_e state_q;
  logic [PartW-1:0] pick_ptr_q;
  logic [PartW-1:0] pick_part_q;
  logic [NumPart-1:0] pick_sel_q;
  logic [NumPart-1:0] upper_mask;
  logic [NumPart-1:0] upper_req;
  logic [PartW-1:0] upper_part;
  logic [PartW-1:0] lower_part;
  logic [PartW-1:0] pick_part;
  logic pop_slot;
  logic [NumPart-1:0] pop_sel;
  logic pop_fire;

  always_comb begin
    for (int unsigned i = 0; i < NumPart; i++) begin
      upper_mask[i] = PartW'(i) >= pick_ptr_q;
    end
  end

  assign upper_req = eligible & upper_mask;

  always_comb begin
    upper_part = '0;
    lower_part = '0;
    for (int i = NumPart - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_part = PartW'(i);
      end
      if (eligible[i]) begin
        lower_part = PartW'(i);
      end
    end
  end

  assign pick_part = (upper_req != '0) ? upper_part : lower_part;
  assign pop_slot  = state_q == SweepIdle && pick_sel_q != '0;
  assign pop_sel   = pick_sel_q & eligible & {NumPart{state_q == SweepIdle}};
  assign pop_fire  = pop_sel != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_ptr_q  <= '0;
      pick_part_q <= '0;
      pick_sel_q  <= '0;
    end else begin
      pick_part_q <= pick_part;
      pick_sel_q  <= '0;
      if (eligible != '0) begin
        pick_sel_q[pick_part] <= 1'b1;
      end
      if (pop_fire) begin
        pick_ptr_q <= pick_part_q + 1'b1;
      end
    end
  end

  assign ring_pop_slot_o  = pop_slot;
  assign ring_pop_valid_o = pop_fire;
  assign ring_pop_sel_o   = pop_sel;
  assign ring_pop_part_o  = pick_part_q;

  // ==========================================================================
  // Look-up of one popped entry at a time
  // ==========================================================================
  // svr_mdc answers LopAge with no tag and may answer out of order after a
  // miss, so exactly one look-up is in flight.
  logic [PartW-1:0] part_q;
  logic force_age_q;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved entry bits, other region fields
  svr_ring_ent_t ent_q;
  svr_region_t region;
  /* verilator lint_on UNUSEDSIGNAL */
  svr_eop_t op_q;
  svr_eng_st_e status_q;
  logic region_tiered;
  logic rsp_fire;
  logic act_done;
  logic keep_valid_q;
  svr_pgref_t keep_q;
  dem_st_e dem_q;
  svr_pgref_t dem_pg_q;
  logic [MemLineW-1:0] dem_line_q;
  logic dem_commit;
  logic dem_back;
  logic dem_again;
  logic dem_held;
  logic dem_short;
  logic dem_yield;
  logic dem_withdraw;
  logic dem_skip;
  logic dem_hold_skip;
  logic ent_lost;
  logic ent_held;
  logic pass;
  logic dem_want;
  logic act_dem;
  svr_pgref_t ent_pg;

  assign region = csr_region_i[ent_q.region];
  assign region_tiered = region.en && region.mode == ModeTiered;
  assign rsp_fire      = mdc_eng_rsp_valid_i && mdc_eng_rsp_i.eng == EngW'(EngTier) &&
                         mdc_eng_rsp_i.op == LopAge;
  // A popped entry is lost when its ring line failed, and held while its
  // region waits for a commit
  assign ent_lost = !ent_q.valid;
  assign ent_held = ent_q.valid && region_hold_i[ent_q.region];
  assign ent_pg = '{part: part_q, region: ent_q.region, page: ent_q.page};
  assign pass = state_q == SweepLook && ent_held;
  // A page answered EngDemote when the partition no longer has room above
  // its low watermark goes back to the ring instead
  assign dem_want = status_q == EngDemote && (force_q[part_q] || room_q[part_q]);
  assign act_dem = state_q == SweepAct && dem_want;

  always_comb begin
    act_done = 1'b0;
    unique case (status_q)
      EngFreed, EngStale: act_done = 1'b1;
      EngDemote:          act_done = dem_want ? dem_q == DemIdle : !keep_valid_q && dem_q != DemBack;
      default:            act_done = !keep_valid_q && dem_q != DemBack;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SweepIdle;
      part_q      <= '0;
      force_age_q <= 1'b0;
      ent_q       <= '0;
      op_q        <= '0;
      status_q    <= EngOk;
    end else begin
      unique case (state_q)
        SweepIdle: begin
          if (pop_fire) begin
            state_q     <= SweepEntry;
            part_q      <= pick_part_q;
            force_age_q <= force_q[pick_part_q];
          end
        end
        SweepEntry: begin
          if (ring_ent_valid_i) begin
            state_q <= SweepLook;
            ent_q   <= ring_ent_i;
          end
        end
        SweepLook: begin
          // invalid entries and entries of a region no longer tiered are
          // dropped, and those of a held region go back to the ring untouched
          if (ent_lost) begin
            state_q <= SweepIdle;
          end else if (ent_held) begin
            state_q  <= SweepAct;
            status_q <= EngKeep;
          end else if (!region_tiered) begin
            state_q <= SweepIdle;
          end else begin
            state_q        <= SweepAge;
            op_q           <= '0;
            op_q.op        <= LopAge;
            op_q.eng       <= EngW'(EngTier);
            op_q.force_age <= force_age_q;
            op_q.part      <= part_q;
            op_q.region    <= ent_q.region;
            op_q.page      <= ent_q.page;
            op_q.desc_line <= {region.desc_base, {LineIdxW{1'b0}}} + MemLineW'(ent_q.page);
          end
        end
        SweepAge: begin
          if (age_ready_i) begin
            state_q <= SweepWait;
          end
        end
        SweepWait: begin
          if (rsp_fire) begin
            state_q  <= SweepAct;
            status_q <= mdc_eng_rsp_i.status;
          end
        end
        SweepAct: begin
          if (act_done) begin
            state_q <= SweepIdle;
          end
        end
        default: state_q <= SweepIdle;
      endcase
    end
  end

  assign age_valid_o = state_q == SweepAge;
  assign age_op_o    = op_q;

  // ==========================================================================
  // Append again: aged pages, then pages whose demotion did not commit
  // ==========================================================================
  logic keep_load;

  assign keep_load = state_q == SweepAct && act_done && status_q != EngFreed &&
                     status_q != EngStale && !dem_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q <= 1'b0;
      keep_q       <= '0;
    end else begin
      if (keep_load) begin
        keep_valid_q <= 1'b1;
        keep_q       <= ent_pg;
      end else if (keep_valid_q && ring_append_ready_i) begin
        keep_valid_q <= 1'b0;
      end
    end
  end

  // One of the two is offered at a time, and kept until the ring takes it
  assign ring_append_valid_o = keep_valid_q || dem_q == DemBack;
  assign ring_append_o = keep_valid_q ? keep_q : dem_pg_q;

  // ==========================================================================
  // Demotion: one at a time, held until the engine reports it done
  // ==========================================================================
  // An engine that found the bucket short after the lock hands the demotion
  // back to wait for tokens again, so it is not skipped
  assign dem_commit = done_valid_i && done_i.kind == MoveDemote && done_i.status == MvCommitted;
  assign dem_again = done_valid_i && done_i.kind == MoveDemote && done_short_i;
  assign dem_back = done_valid_i && done_i.kind == MoveDemote && done_i.status != MvCommitted &&
                    !done_short_i;

  // A demotion waits for its owner's background tokens. It goes back to the
  // ring when its region is held, or when a look-up has found another page
  // to demote while it still waits, so that one partition's empty bucket
  // never holds the sweep of the others.
  assign dem_held = region_hold_i[dem_pg_q.region];
  assign dem_short = !bg_ready_i[dem_pg_q.part];
  assign dem_yield = dem_short && act_dem;
  assign dem_withdraw = dem_held || dem_yield;
  assign dem_skip = (dem_q == DemPend && dem_withdraw) || (dem_q == DemMove && dem_cancel_i);
  assign dem_hold_skip = (dem_q == DemPend && dem_held) || (dem_q == DemMove && dem_cancel_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_q      <= DemIdle;
      dem_pg_q   <= '0;
      dem_line_q <= '0;
    end else begin
      unique case (dem_q)
        DemIdle: begin
          if (act_dem) begin
            dem_q      <= DemPend;
            dem_pg_q   <= ent_pg;
            dem_line_q <= op_q.desc_line;
          end
        end
        DemPend: begin
          if (dem_withdraw) begin
            dem_q <= DemBack;
          end else if (demote_ready_i) begin
            dem_q <= DemMove;
          end
        end
        DemMove: begin
          if (dem_commit) begin
            dem_q <= DemIdle;
          end else if (dem_again && !dem_cancel_i) begin
            dem_q <= DemPend;
          end else if (dem_back || dem_again || dem_cancel_i) begin
            dem_q <= DemBack;
          end
        end
        DemBack: begin
          if (!keep_valid_q && ring_append_ready_i) begin
            dem_q <= DemIdle;
          end
        end
        default: dem_q <= DemIdle;
      endcase
    end
  end

  assign demote_valid_o = dem_q == DemPend && !dem_held && !dem_short;
  assign demote_o       = dem_pg_q;
  assign demote_line_o  = dem_line_q;

  // ==========================================================================
  // Room above the low watermark
  // ==========================================================================
  // The held count of svr_alloc leaves out a frame from the second cycle
  // after its free was taken. Until then the sweep counts the frame itself:
  // the demotion in hand up to the cycle after it handed its old frame to
  // svr_alloc, and an all-zero page from its answer to the allocator's
  // pulse. svr_mdc pushes that free in the cycle it answers and its free
  // queue has no bypass, so the pulse never comes before the answer.
  localparam int unsigned PendW = 3;
  localparam int unsigned ZeroW = 2;

  logic freed_seen_q;
  logic tail_q;
  logic [PartW-1:0] tail_part_q;
  logic zero_fire;

  assign zero_fire = rsp_fire && mdc_eng_rsp_i.status == EngFreed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_seen_q <= 1'b0;
      tail_q       <= 1'b0;
      tail_part_q  <= '0;
    end else begin
      tail_q      <= dem_freed_i && dem_q == DemMove;
      tail_part_q <= dem_pg_q.part;
      if (dem_q != DemMove) begin
        freed_seen_q <= 1'b0;
      end else if (dem_freed_i) begin
        freed_seen_q <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_room
    logic [ZeroW-1:0] zero_q;
    logic zero_inc;
    logic zero_dec;
    logic dem_pend;
    logic tail_pend;
    logic [PendW-1:0] pend;
    logic [FrameCntW-1:0] floor;

    assign zero_inc  = zero_fire && part_q == PartW'(p);
    assign zero_dec  = alloc_mdc_freed_i[p] && zero_q != '0;
    // A demotion counts from the cycle the answer becomes one, so the pop in
    // the next cycle already sees it
    assign dem_pend  = ((dem_q == DemPend || (dem_q == DemMove && !freed_seen_q)) &&
                        dem_pg_q.part == PartW'(p)) ||
                       (act_dem && dem_q == DemIdle && part_q == PartW'(p));
    assign tail_pend = tail_q && tail_part_q == PartW'(p);
    assign pend      = PendW'(dem_pend) + PendW'(tail_pend) + PendW'(zero_q);
    assign floor     = FrameCntW'(csr_part_i[p].frame_low) + FrameCntW'(pend);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        zero_q    <= '0;
        room_q[p] <= 1'b0;
      end else begin
        if (zero_inc && !zero_dec && zero_q != '1) begin
          zero_q <= zero_q + 1'b1;
        end else if (zero_dec && !zero_inc) begin
          zero_q <= zero_q - 1'b1;
        end
        room_q[p] <= alloc_held_frames_i[p] > floor;
      end
    end
  end

  // ==========================================================================
  // Laps
  // ==========================================================================
  // Work of a partition still in flight: the look-up, an entry waiting to be
  // appended again, and the demotion. A lap waits for all of it, so that a
  // demotion begun in the lap ends before the lap does.
  for (genvar p = 0; p < NumPart; p++) begin : g_lap
    logic look_here;
    logic keep_here;
    logic dem_here;
    logic freed_now;
    logic freed;
    logic skip_now;
    logic skipped;
    logic unproven;
    logic retry;
    logic fail;
    logic short_end;
    logic raise;
    logic start;
    logic begin_lap;
    logic lap_start_q;
    logic lap_fail_q;
    logic kept_now;
    logic hold_now;
    logic moved_now;
    logic water_open;
    logic water_start;
    logic water_end;

    assign look_here = state_q != SweepIdle && part_q == PartW'(p);
    assign keep_here = keep_valid_q && keep_q.part == PartW'(p);
    assign dem_here = dem_q != DemIdle && dem_pg_q.part == PartW'(p);
    assign held[p] = 3'(look_here) + 3'(keep_here) + 3'(dem_here);
    assign outstanding[p] = look_here || keep_here || dem_here;

    // A frame counts as freed as soon as its free is certain: the page was
    // found all zero, or its demotion committed and the deferred free of its
    // frame is pending.
    assign freed_now = (state_q == SweepAct && status_q == EngFreed && part_q == PartW'(p)) ||
                       (dem_commit && dem_pg_q.part == PartW'(p));
    assign start = force_q[p] && !lap_active_q[p];
    assign begin_lap = start && !alloc_tier_freed_i[p];

    // A lap that passed over entries of a held region, or gave up a demotion
    // for a hold or for tokens, proves no shortage. For lapfail, so does a
    // lap during which a write parked, because the write may be refused only
    // by a lap that began after it. Such a lap ends with no lapfail and
    // another begins. The lap pulses leave that judgement to svr_hif, which
    // marks each parked write with the first lap that starts after it.
    assign skip_now = (pass && part_q == PartW'(p)) || (dem_skip && dem_pg_q.part == PartW'(p));
    assign skipped = lap_skip_q[p] || skip_now;
    assign freed = lap_freed_q[p] || freed_now;
    assign unproven = skipped || lap_late_q[p] || mdc_tier_park_i[p];
    assign retry = unproven && !freed;
    assign lap_end[p] = lap_active_q[p] && !outstanding[p] &&
                        (lap_left_q[p] == '0 || ring_count_i[p] == '0);
    assign fail = lap_end[p] && !freed && !unproven;
    assign short_end = lap_end[p] && !freed && !skipped && !alloc_tier_freed_i[p] &&
                       !alloc_mdc_frame_valid_i[p];

    // Under lapfail only a new parking forces the sweep again. A retry of a
    // write that was refused while the refusal was on its way would start a
    // lap that clears lapfail before the parked writes see it.
    assign raise = mdc_tier_force_i[p] && (mdc_tier_park_i[p] || !(lapfail_q[p] || fail));

    // An unforced lap that freed no frame, kept no page, passed no entry of
    // a held region and saw no change of p puts the sweep of p to rest. A
    // demotion given back to another demotion does not count, because two
    // partitions short of tokens could hand their demotions to each other
    // for ever. Nor does a look-up whose descriptor fetch failed
    // (EngFetchErr): it changed nothing, and a descriptor line that always
    // fails would keep the sweep awake for ever.
    assign kept_now    = rsp_fire && mdc_eng_rsp_i.status == EngKeep && part_q == PartW'(p);
    assign hold_now    = (pass && part_q == PartW'(p)) ||
                         (dem_hold_skip && dem_pg_q.part == PartW'(p));
    assign moved_now   = freed_now || kept_now || hold_now || rearm_i[p];
    assign water_open  = water_lap_q[p] && above_q[p] && !force_q[p] && !lap_active_q[p];
    assign water_start = above_q[p] && !force_q[p] && !lap_active_q[p] && !water_lap_q[p] &&
                         !rest_q[p];
    assign water_end   = water_open && !outstanding[p] &&
                         (lap_left_q[p] == '0 || ring_count_i[p] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        above_q[p]       <= 1'b0;
        force_q[p]       <= 1'b0;
        lap_active_q[p]  <= 1'b0;
        lap_freed_q[p]   <= 1'b0;
        lap_left_q[p]    <= '0;
        lap_skip_q[p]    <= 1'b0;
        lap_late_q[p]    <= 1'b0;
        lapfail_q[p]     <= 1'b0;
        water_lap_q[p]   <= 1'b0;
        water_moved_q[p] <= 1'b0;
        rest_q[p]        <= 1'b0;
      end else begin
        // At or below the low watermark the sweep has no frame to free, also
        // where software set the low watermark above the high one
        if (alloc_used_frames_i[p] <= FrameCntW'(csr_part_i[p].frame_low)) begin
          above_q[p] <= 1'b0;
        end else if (alloc_used_frames_i[p] > FrameCntW'(csr_part_i[p].frame_high)) begin
          above_q[p] <= 1'b1;
        end

        // A growth frame free for p ends the shortage: the parked writes
        // retry and take it
        if (alloc_tier_freed_i[p]) begin
          force_q[p]      <= 1'b0;
          lap_active_q[p] <= 1'b0;
        end else if (lap_end[p]) begin
          force_q[p]      <= raise || retry;
          lap_active_q[p] <= 1'b0;
        end else if (start) begin
          lap_active_q[p] <= 1'b1;
          lap_freed_q[p]  <= 1'b0;
          lap_skip_q[p]   <= 1'b0;
          lap_late_q[p]   <= 1'b0;
          lap_left_q[p]   <= ring_count_i[p] + RingCntW'(held[p]);
        end else if (raise) begin
          force_q[p] <= 1'b1;
        end

        if (lap_active_q[p] && !lap_end[p]) begin
          if (freed_now) begin
            lap_freed_q[p] <= 1'b1;
          end
          if (skip_now) begin
            lap_skip_q[p] <= 1'b1;
          end
          if (mdc_tier_park_i[p]) begin
            lap_late_q[p] <= 1'b1;
          end
        end

        // Unforced laps share the count of forced ones, which close them
        if (water_start) begin
          water_lap_q[p]   <= 1'b1;
          water_moved_q[p] <= rearm_i[p];
          lap_left_q[p]    <= ring_count_i[p] + RingCntW'(held[p]);
        end else if (!water_open || water_end) begin
          water_lap_q[p] <= 1'b0;
        end else if (moved_now) begin
          water_moved_q[p] <= 1'b1;
        end

        if (rearm_i[p]) begin
          rest_q[p] <= 1'b0;
        end else if (water_end && !water_moved_q[p] && !moved_now) begin
          rest_q[p] <= 1'b1;
        end

        if (pop_sel[p] && lap_left_q[p] != '0 &&
            ((lap_active_q[p] && !lap_end[p]) || (water_open && !water_end))) begin
          lap_left_q[p] <= lap_left_q[p] - 1'b1;
        end

        if (alloc_tier_freed_i[p] || alloc_mdc_frame_valid_i[p] || start) begin
          lapfail_q[p] <= 1'b0;
        end else if (fail) begin
          lapfail_q[p] <= 1'b1;
        end
      end
    end

    // Lap pulses, one cycle after the lap takes its count and after it ends
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lap_start_q <= 1'b0;
        lap_fail_q  <= 1'b0;
      end else begin
        lap_start_q <= begin_lap;
        lap_fail_q  <= short_end;
      end
    end

    assign lap_start_o[p]  = lap_start_q;
    assign lap_fail_o[p]   = lap_fail_q;
    assign sweep_idle_o[p] = !need[p] && !outstanding[p];
    assign force_idle_o[p] = !force_q[p] && !lap_active_q[p];
  end

  assign forced_o = force_q;

  // The offer also drops while the allocator refreshes a top entry, so the
  // level of free growth frames masks the refusal as well
  assign tier_mdc_lapfail_o = lapfail_q & ~alloc_mdc_frame_valid_i & ~alloc_tier_freed_i;

  // ==========================================================================
  // Regions in use
  // ==========================================================================
  // A look-up in svr_mdc and a demotion handed to the engine are work on the
  // region. An entry between pop and look-up, or on its way back to the ring,
  // touches no descriptor, and a held region never gets past that point, so
  // such entries do not keep a held region busy. While the entry is read its
  // region is not known yet, so every region that is not held counts as busy
  // for that cycle.
  logic [NumRegion-1:0] busy_look;
  logic [NumRegion-1:0] busy_ring;

  always_comb begin
    busy_look = '0;
    busy_ring = '0;
    if (state_q == SweepEntry) begin
      busy_ring = '1;
    end else if (state_q == SweepAge || state_q == SweepWait) begin
      busy_look[ent_q.region] = 1'b1;
    end else if (state_q != SweepIdle) begin
      busy_ring[ent_q.region] = 1'b1;
    end
    if (keep_valid_q) begin
      busy_ring[keep_q.region] = 1'b1;
    end
    if (dem_q == DemMove) begin
      busy_look[dem_pg_q.region] = 1'b1;
    end else if (dem_q != DemIdle) begin
      busy_ring[dem_pg_q.region] = 1'b1;
    end
  end

  assign busy_region_o = busy_look | (busy_ring & ~region_hold_i);

endmodule
