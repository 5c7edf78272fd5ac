// ============================================================================
// tb_sweep_rest_sva.sv : random episodes against the sweep rest properties
// ============================================================================

module tb_sweep_rest_sva
  import svr_pkg::*;
  import svr_tier_pkg::*;
#(
    parameter int unsigned RingMax    = 2,
    parameter int unsigned LookWait   = 3,
    parameter int unsigned AppendWait = 2,
    parameter int unsigned DemWait    = 2,
    parameter int unsigned MoveWait   = 3
);

  localparam int unsigned LookLife = LookWait + 4;
  localparam int unsigned DemLife = DemWait + MoveWait + AppendWait + 1;
  localparam int unsigned EntryLife = LookLife > DemLife ? LookLife : DemLife;
  localparam int unsigned RestMax = LookLife + DemLife + 1 + (NumPart * RingMax - 1) * EntryLife;
  localparam int unsigned EpisodeCycles = RestMax + 40;
  localparam int unsigned FrameMax = 7;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int unsigned episodes = 1000;
  longint cycle = 0;
  longint watchdog = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: sweep_rest_sva: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Sweep and properties
  // ==========================================================================
  svr_region_t    [NumRegion-1:0]                csr_region;
  svr_part_pool_t [  NumPart-1:0]                csr_part;
  logic           [  NumPart-1:0][FrameCntW-1:0] used_frames;
  logic           [  NumPart-1:0]                mdc_freed;
  logic           [  NumPart-1:0]                tier_freed;
  logic           [  NumPart-1:0]                frame_valid;
  logic           [  NumPart-1:0]                park;
  logic           [  NumPart-1:0]                pop_ready;
  logic           [  NumPart-1:0][ RingCntW-1:0] ring_count;
  logic                                          ent_valid;
  svr_ring_ent_t                                 ent;
  logic                                          append_ready;
  logic                                          age_ready;
  logic                                          rsp_valid;
  svr_ersp_t                                     rsp;
  logic                                          demote_ready;
  logic                                          done_valid;
  svr_mvdone_t                                   done;
  logic                                          watch;

  /* verilator lint_off UNUSEDSIGNAL */  // outputs the testbench does not read
  logic           [  NumPart-1:0]                forced;
  logic           [  NumPart-1:0]                lapfail;
  logic           [  NumPart-1:0]                lap_start;
  logic           [  NumPart-1:0]                lap_fail;
  logic           [  NumPart-1:0]                sweep_idle;
  logic           [  NumPart-1:0]                force_idle;
  logic                                          pop_slot;
  logic                                          pop_valid;
  logic           [  NumPart-1:0]                pop_sel;
  logic           [    PartW-1:0]                pop_part;
  logic                                          append_valid;
  svr_pgref_t                                    append;
  logic                                          age_valid;
  svr_eop_t                                      age_op;
  logic                                          demote_valid;
  svr_pgref_t                                    demote;
  logic           [ MemLineW-1:0]                demote_line;
  logic           [NumRegion-1:0]                busy_region;
  /* verilator lint_on UNUSEDSIGNAL */

  svr_tier_sweep u_sweep (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .csr_region_i           (csr_region),
      .region_hold_i          ('0),
      .csr_part_i             (csr_part),
      .alloc_used_frames_i    (used_frames),
      .alloc_held_frames_i    (used_frames),
      .alloc_mdc_freed_i      (mdc_freed),
      .alloc_tier_freed_i     (tier_freed),
      .alloc_mdc_frame_valid_i(frame_valid),
      .mdc_tier_force_i       ('0),
      .mdc_tier_park_i        (park),
      .rearm_i                ('0),
      .forced_o               (forced),
      .tier_mdc_lapfail_o     (lapfail),
      .lap_start_o            (lap_start),
      .lap_fail_o             (lap_fail),
      .sweep_idle_o           (sweep_idle),
      .force_idle_o           (force_idle),
      .bg_ready_i             ('1),
      .ring_pop_ready_i       (pop_ready),
      .ring_count_i           (ring_count),
      .ring_pop_slot_o        (pop_slot),
      .ring_pop_valid_o       (pop_valid),
      .ring_pop_sel_o         (pop_sel),
      .ring_pop_part_o        (pop_part),
      .ring_ent_valid_i       (ent_valid),
      .ring_ent_i             (ent),
      .ring_append_valid_o    (append_valid),
      .ring_append_ready_i    (append_ready),
      .ring_append_o          (append),
      .age_valid_o            (age_valid),
      .age_ready_i            (age_ready),
      .age_op_o               (age_op),
      .mdc_eng_rsp_valid_i    (rsp_valid),
      .mdc_eng_rsp_i          (rsp),
      .demote_valid_o         (demote_valid),
      .demote_ready_i         (demote_ready),
      .demote_o               (demote),
      .demote_line_o          (demote_line),
      .done_valid_i           (done_valid),
      .done_i                 (done),
      .done_short_i           (1'b0),
      .dem_freed_i            (1'b0),
      .dem_cancel_i           (1'b0),
      .busy_region_o          (busy_region)
  );

  svr_tier_sweep_prop #(
      .RingMax   (RingMax),
      .LookWait  (LookWait),
      .AppendWait(AppendWait),
      .DemWait   (DemWait),
      .MoveWait  (MoveWait)
  ) u_prop (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .csr_part_i         (csr_part),
      .region_hold_i      ('0),
      .alloc_used_frames_i(used_frames),
      .alloc_held_frames_i(used_frames),
      .mdc_tier_force_i   ('0),
      .rearm_i            ('0),
      .bg_ready_i         ('1),
      .ring_pop_ready_i   (pop_ready),
      .ring_count_i       (ring_count),
      .ring_ent_valid_i   (ent_valid),
      .ring_append_ready_i(append_ready),
      .age_ready_i        (age_ready),
      .mdc_eng_rsp_valid_i(rsp_valid),
      .mdc_eng_rsp_i      (rsp),
      .demote_ready_i     (demote_ready),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .done_short_i       (1'b0),
      .dem_freed_i        (1'b0),
      .dem_cancel_i       (1'b0),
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
      .watch_i            (watch)
  );

  // ==========================================================================
  // Environment state
  // ==========================================================================
  // Own copy of the ring counts and handshakes, kept from the sweep's
  // outputs, so that a driver fault shows up as a failed assumption.
  int unsigned count[NumPart];
  bit pop_seen = 1'b0;
  bit look_open = 1'b0;
  bit move_open = 1'b0;
  int unsigned look_wait = 0;
  int unsigned dem_wait = 0;
  int unsigned move_wait = 0;
  int unsigned append_wait = 0;
  svr_pgref_t move_pg;
  bit tier_answer;

  // Episode statistics
  int unsigned rest_wait_max = 0;
  int unsigned err_wait_max = 0;
  int unsigned fetch_errs = 0;
  int unsigned gave_back = 0;
  int unsigned rests = 0;
  int unsigned rests_after_err = 0;
  int unsigned rests_low_above = 0;
  int unsigned idle_between = 0;
  bit [NumPart-1:0] err_part;
  bit [NumPart-1:0] above;
  bit [NumPart-1:0] low_above;
  bit [NumPart-1:0] between;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPart; p++) begin
        count[p] = count[p] - int'(pop_sel[p]) +
                   int'(append_valid && append_ready && append.part == PartW'(p));
        if (int'(u_prop.rest_wait_q[p]) > rest_wait_max) begin
          rest_wait_max = int'(u_prop.rest_wait_q[p]);
        end
      end
      if (u_prop.err_watch_q && int'(u_prop.err_wait_q) > err_wait_max) begin
        err_wait_max = int'(u_prop.err_wait_q);
      end
      pop_seen = pop_valid;

      if (age_valid && age_ready) begin
        look_open = 1'b1;
      end else if (tier_answer) begin
        look_open = 1'b0;
      end
      look_wait = (age_valid || look_open) && !tier_answer ? look_wait + 1 : 0;

      if (tier_answer && rsp.status == EngFetchErr) begin
        fetch_errs++;
        err_part[age_op.part] = 1'b1;
      end

      if (demote_valid && demote_ready) begin
        move_open = 1'b1;
        move_pg   = demote;
      end else if (done_valid && done.kind == MoveDemote) begin
        move_open = 1'b0;
        gave_back++;
      end
      dem_wait = demote_valid && !demote_ready ? dem_wait + 1 : 0;
      move_wait = move_open && !(done_valid && done.kind == MoveDemote) ? move_wait + 1 : 0;
      append_wait = append_valid && !append_ready ? append_wait + 1 : 0;
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Inputs change at the falling edge. Each handshake is answered at random
  // and at the latest at its deadline.
  always @(negedge clk) begin
    int pick;
    for (int p = 0; p < NumPart; p++) begin
      ring_count[p] = RingCntW'(count[p]);
      pop_ready[p] = count[p] != 0;
      mdc_freed[p] = rnd(0, 9) == 0;
      tier_freed[p] = rnd(0, 19) == 0;
      frame_valid[p] = rnd(0, 9) == 0;
      park[p] = rnd(0, 9) == 0;
    end
    ent_valid = pop_seen;
    ent.valid = rnd(0, 19) != 0;
    ent.rsvd = '0;
    ent.region = RegionW'(rnd(0, NumRegion - 1));
    ent.page = PageIdxW'($urandom);
    watch = rnd(0, 1) == 1;

    age_ready = age_valid && (look_wait + 2 >= LookWait || rnd(0, 1) == 1);

    rsp = '0;
    rsp_valid = 1'b0;
    tier_answer = 1'b0;
    if (look_open && (look_wait + 1 >= LookWait || rnd(0, 1) == 1)) begin
      rsp_valid = 1'b1;
      tier_answer = 1'b1;
      rsp.eng = EngW'(EngTier);
      rsp.op = LopAge;
      pick = rnd(0, 2);
      rsp.status = pick == 0 ? EngFetchErr : pick == 1 ? EngStale : EngDemote;
    end else if (rnd(0, 9) == 0) begin
      // an answer to another engine, which the sweep must ignore
      rsp_valid = 1'b1;
      rsp.eng = EngW'(1);
      rsp.op = LopAge;
      rsp.status = EngKeep;
    end

    demote_ready = demote_valid && (dem_wait + 1 >= DemWait || rnd(0, 1) == 1);

    done = '0;
    done_valid = 1'b0;
    if (move_open && (move_wait + 1 >= MoveWait || rnd(0, 1) == 1)) begin
      done_valid = 1'b1;
      done.kind = MoveDemote;
      done.pg = move_pg;
      pick = rnd(0, 3);
      done.status = pick == 0 ? MvBusy : pick == 1 ? MvSkipped : pick == 2 ? MvNoSpace : MvAborted;
    end else if (rnd(0, 19) == 0) begin
      done_valid  = 1'b1;
      done.kind   = MovePromote;
      done.status = MvCommitted;
    end

    append_ready = append_valid ? append_wait + 1 >= AppendWait || rnd(0, 1) == 1 : rnd(0, 1) == 1;
  end

  // ==========================================================================
  // Episodes
  // ==========================================================================
  // Each episode resets the sweep with new watermarks, frame counts, rings
  // and regions, and ends when every partition above both watermarks must
  // have come to rest. Any pair of watermarks is drawn, so the low one is
  // above the high one in about half the partitions.
  task automatic start_episode();
    @(negedge clk);
    rst_n = 1'b0;
    err_part = '0;
    pop_seen = 1'b0;
    look_open = 1'b0;
    move_open = 1'b0;
    look_wait = 0;
    dem_wait = 0;
    move_wait = 0;
    append_wait = 0;
    for (int r = 0; r < NumRegion; r++) begin
      csr_region[r] = '0;
      csr_region[r].en = rnd(0, 9) != 0;
      csr_region[r].mode = rnd(0, 9) != 0 ? ModeTiered : ModeBypass;
      csr_region[r].desc_base = MemFrameW'($urandom);
    end
    for (int p = 0; p < NumPart; p++) begin
      int unsigned high = rnd(0, FrameMax - 1);
      int unsigned low = rnd(0, FrameMax);
      int unsigned used = rnd(0, 4) == 0 ? rnd(0, high) : rnd(high + 1, FrameMax);
      csr_part[p] = '0;
      csr_part[p].frame_high = MemFrameW'(high);
      csr_part[p].frame_low = MemFrameW'(low);
      csr_part[p].frame_quota = MemFrameW'(rnd(8, 64));
      used_frames[p] = FrameCntW'(used);
      above[p] = used > high && used > low;
      low_above[p] = low > high;
      between[p] = used > high && used <= low;
      count[p] = rnd(0, RingMax);
      ring_count[p] = RingCntW'(count[p]);
    end
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic end_episode();
    for (int p = 0; p < NumPart; p++) begin
      if (!sweep_idle[p] || (above[p] && !u_sweep.rest_q[p])) begin
        $display(
            "TEST FAILED: sweep_rest_sva: partition %0d not at rest %0d cycles after reset (frame_high %0d, frame_low %0d, %0d frames in use, %0d ring entries)",
            p, EpisodeCycles, csr_part[p].frame_high, csr_part[p].frame_low, used_frames[p],
            count[p]);
        $fatal(1);
      end
      if (above[p]) begin
        rests++;
        if (err_part[p]) begin
          rests_after_err++;
        end
        if (low_above[p]) begin
          rests_low_above++;
        end
      end
      if (between[p] && count[p] != 0) begin
        idle_between++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("EPISODES=%d", episodes));
    watchdog = longint'(episodes) * (EpisodeCycles + 10) + 100;
    for (int p = 0; p < NumPart; p++) begin
      count[p] = 0;
    end
    ring_count = '0;
    used_frames = '0;
    csr_part = '0;
    for (int unsigned e = 0; e < episodes; e++) begin
      start_episode();
      repeat (EpisodeCycles) @(posedge clk);
      end_episode();
    end
    // the bounds, the failed-fetch path and both cases of a low watermark
    // above the high one are exercised, not only met
    if (rests_after_err == 0 || gave_back == 0 || err_wait_max == 0) begin
      $display(
          "TEST FAILED: sweep_rest_sva: %0d rests after a failed fetch, %0d demotions given back, longest append wait %0d",
          rests_after_err, gave_back, err_wait_max);
      $fatal(1);
    end
    if (rests_low_above == 0 || idle_between == 0) begin
      $display(
          "TEST FAILED: sweep_rest_sva: low watermark above the high one: %0d rests, %0d idle partitions between the two",
          rests_low_above, idle_between);
      $fatal(1);
    end
    $display(
        "MEASURE sweep_rest_sva: %0d episodes at %0d partitions, %0d rests (%0d after a failed fetch), %0d failed fetches, %0d demotions given back",
        episodes, NumPart, rests, rests_after_err, fetch_errs, gave_back);
    $display(
        "MEASURE sweep_rest_sva: low watermark above the high one: %0d rests above both, %0d idle partitions between the two with a ring entry",
        rests_low_above, idle_between);
    $display(
        "MEASURE sweep_rest_sva: longest lap to rest %0d cycles (bound %0d), longest wait of a failed entry %0d cycles (bound %0d)",
        rest_wait_max, RestMax, err_wait_max, 2 * AppendWait);
    $display("TEST PASSED: sweep_rest_sva");
    $finish;
  end

endmodule
