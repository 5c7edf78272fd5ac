// ============================================================================
// svr_tier_sweep_prop.sv : rest properties of the unforced sweep
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_tier_sweep_prop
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
    input logic rst_ni,

    // sweep inputs
    input svr_part_pool_t [  NumPart-1:0]                csr_part_i,
    input logic           [NumRegion-1:0]                region_hold_i,
    input logic           [  NumPart-1:0][FrameCntW-1:0] alloc_used_frames_i,
    input logic           [  NumPart-1:0][FrameCntW-1:0] alloc_held_frames_i,
    input logic           [  NumPart-1:0]                mdc_tier_force_i,
    input logic           [  NumPart-1:0]                rearm_i,
    input logic           [  NumPart-1:0]                bg_ready_i,
    input logic           [  NumPart-1:0]                ring_pop_ready_i,
    input logic           [  NumPart-1:0][ RingCntW-1:0] ring_count_i,
    input logic                                          ring_ent_valid_i,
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

    // sweep outputs
    input logic       [NumPart-1:0] sweep_idle_o,
    input logic       [NumPart-1:0] ring_pop_sel_o,
    input logic                     ring_pop_valid_o,
    input logic                     ring_append_valid_o,
    input svr_pgref_t               ring_append_o,
    input logic                     age_valid_o,
    input svr_eop_t                 age_op_o,
    input logic                     demote_valid_o,

    // lap state of the sweep
    input logic [NumPart-1:0] water_lap_q,
    input logic [NumPart-1:0] rest_q,

    // choice of the failed look-up to follow
    input logic watch_i
);

  // A look-up takes LookWait + 4 cycles from its pop until its answer is
  // applied, and a demotion DemLife cycles from that answer until it is back
  // in the ring. Each further entry of the lap waits for the longer of the
  // two, because one look-up and one demotion are in flight at a time.
  localparam int unsigned WaitW = 4;
  localparam int unsigned LookLife = LookWait + 4;
  localparam int unsigned DemLife = DemWait + MoveWait + AppendWait + 1;
  localparam int unsigned EntryLife = LookLife > DemLife ? LookLife : DemLife;
  localparam int unsigned RestMax = LookLife + DemLife + 1 +
                                    (NumPart * RingMax - 1) * EntryLife - RestLess;
  localparam int unsigned ErrMax = 2 * AppendWait - ErrLess;
  localparam int unsigned RestW = $clog2(RestMax + 2);
  localparam int unsigned ErrW = $clog2(ErrMax + 2);

  // ==========================================================================
  // Ring and configuration
  // ==========================================================================
  // Each ring starts with up to RingMax entries, loses one per pop and gains
  // one per append of the sweep. The watermarks and the frame counts keep
  // the values they had during reset, so the partition sees no change.
  logic [NumPart-1:0][RingCntW-1:0] count_q;
  logic [NumPart-1:0][FrameCntW-1:0] used_q;
  logic [NumPart-1:0][FrameCntW-1:0] high_q;
  logic [NumPart-1:0][FrameCntW-1:0] low_q;
  logic [NumPart-1:0] append_here;
  logic append_fire;
  logic pop_q;

  assign append_fire = ring_append_valid_o && ring_append_ready_i;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      append_here[p] = append_fire && ring_append_o.part == PartW'(p);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      if (!rst_ni) begin
        count_q[p] <= ring_count_i[p];
        used_q[p]  <= alloc_used_frames_i[p];
        high_q[p]  <= FrameCntW'(csr_part_i[p].frame_high);
        low_q[p]   <= FrameCntW'(csr_part_i[p].frame_low);
      end else begin
        count_q[p] <= count_q[p] - RingCntW'(ring_pop_sel_o[p]) + RingCntW'(append_here[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= ring_pop_valid_o;
    end
  end

  // ==========================================================================
  // Look-ups, demotions and appends in flight
  // ==========================================================================
  // Each wait counter holds the cycles that its handshake has already taken.
  logic tier_answer;
  logic move_done;
  logic look_open_q;
  logic move_open_q;
  logic [WaitW-1:0] look_wait_q;
  logic [WaitW-1:0] dem_wait_q;
  logic [WaitW-1:0] move_wait_q;
  logic [WaitW-1:0] append_wait_q;
  svr_pgref_t look_pg_q;

  assign tier_answer = mdc_eng_rsp_valid_i && mdc_eng_rsp_i.eng == EngW'(EngTier) &&
                       mdc_eng_rsp_i.op == LopAge;
  assign move_done = done_valid_i && done_i.kind == MoveDemote;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_open_q   <= 1'b0;
      move_open_q   <= 1'b0;
      look_wait_q   <= '0;
      dem_wait_q    <= '0;
      move_wait_q   <= '0;
      append_wait_q <= '0;
      look_pg_q     <= '0;
    end else begin
      if (age_valid_o && age_ready_i) begin
        look_open_q <= 1'b1;
        look_pg_q   <= '{part: age_op_o.part, region: age_op_o.region, page: age_op_o.page};
      end else if (tier_answer) begin
        look_open_q <= 1'b0;
      end

      if (demote_valid_o && demote_ready_i) begin
        move_open_q <= 1'b1;
      end else if (move_done) begin
        move_open_q <= 1'b0;
      end

      if ((age_valid_o || look_open_q) && !tier_answer) begin
        look_wait_q <= look_wait_q + 1'b1;
      end else begin
        look_wait_q <= '0;
      end

      if (demote_valid_o && !demote_ready_i) begin
        dem_wait_q <= dem_wait_q + 1'b1;
      end else begin
        dem_wait_q <= '0;
      end

      if (move_open_q && !move_done) begin
        move_wait_q <= move_wait_q + 1'b1;
      end else begin
        move_wait_q <= '0;
      end

      if (ring_append_valid_o && !ring_append_ready_i) begin
        append_wait_q <= append_wait_q + 1'b1;
      end else begin
        append_wait_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // No wake, no forcing, no held region and full buckets. A look-up is
  // accepted and answered within LookWait cycles of its offer, with EngFetchErr,
  // EngStale or EngDemote, and a demotion never commits. The ring hands out
  // an entry in the cycle after its pop. The watermarks are free, so the low
  // one can be set above the high one.
  logic env_start;
  logic env_quiet;
  logic env_config;
  logic env_ring;
  logic env_look;
  logic env_move;

  always_comb begin
    env_quiet = rearm_i == '0 && mdc_tier_force_i == '0 && region_hold_i == '0 &&
                bg_ready_i == '1 && !done_short_i && !dem_freed_i && !dem_cancel_i;

    env_start = 1'b1;
    env_config = 1'b1;
    env_ring = ring_ent_valid_i == pop_q;
    for (int unsigned p = 0; p < NumPart; p++) begin
      env_start = env_start && ring_count_i[p] <= RingCntW'(RingMax);
      env_config = env_config && alloc_used_frames_i[p] == used_q[p] &&
                   alloc_held_frames_i[p] == used_q[p] &&
                   FrameCntW'(csr_part_i[p].frame_high) == high_q[p] &&
                   FrameCntW'(csr_part_i[p].frame_low) == low_q[p];
      env_ring = env_ring && ring_count_i[p] == count_q[p] &&
                 ring_pop_ready_i[p] == (count_q[p] != '0);
    end
    env_ring = env_ring && !(ring_append_valid_o && !ring_append_ready_i &&
                             append_wait_q >= WaitW'(AppendWait - 1));

    env_look = !(tier_answer && !look_open_q) &&
               !(tier_answer && !(mdc_eng_rsp_i.status inside {EngFetchErr, EngStale, EngDemote})) &&
               !(age_valid_o && !age_ready_i && look_wait_q >= WaitW'(LookWait - 2)) &&
               !(look_open_q && !tier_answer && look_wait_q >= WaitW'(LookWait - 1));

    env_move = !(move_done && !move_open_q) &&
               !(move_done && done_i.status == MvCommitted) &&
               !(demote_valid_o && !demote_ready_i && dem_wait_q >= WaitW'(DemWait - 1)) &&
               !(move_open_q && !move_done && move_wait_q >= WaitW'(MoveWait - 1));
  end

`ifdef SVR_FORMAL
  u_ring_start :
  assume property (@(posedge clk_i) rst_ni || env_start);

  u_quiet :
  assume property (@(posedge clk_i) !rst_ni || env_quiet);

  u_config :
  assume property (@(posedge clk_i) !rst_ni || env_config);

  u_ring :
  assume property (@(posedge clk_i) !rst_ni || env_ring);

  u_look :
  assume property (@(posedge clk_i) !rst_ni || env_look);

  u_move :
  assume property (@(posedge clk_i) !rst_ni || env_move);
`endif

  // ==========================================================================
  // Lap and rest
  // ==========================================================================
  // rest_wait_q counts from the first cycle of a lap until the sweep of p
  // rests and reads idle.
  logic [NumPart-1:0][RestW-1:0] rest_wait_q;
  logic [NumPart-1:0] settled;
  logic [NumPart-1:0] look_here;
  logic [NumPart-1:0] at_low;
  logic [NumPart-1:0] between;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      settled[p]   = rest_q[p] && sweep_idle_o[p];
      look_here[p] = ring_pop_sel_o[p] || (age_valid_o && age_op_o.part == PartW'(p));
      at_low[p]    = used_q[p] <= low_q[p];
      between[p]   = at_low[p] && used_q[p] > high_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (settled[p]) begin
          rest_wait_q[p] <= '0;
        end else if ((water_lap_q[p] || rest_wait_q[p] != '0) && rest_wait_q[p] != '1) begin
          rest_wait_q[p] <= rest_wait_q[p] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Failed look-up appended again
  // ==========================================================================
  // One answer EngFetchErr, chosen by watch_i, is followed until the sweep
  // appends its entry again.
  logic err_watch_q;
  svr_pgref_t err_pg_q;
  logic [ErrW-1:0] err_wait_q;
  logic err_start;
  logic err_back;

  assign err_start = tier_answer && mdc_eng_rsp_i.status == EngFetchErr && !err_watch_q && watch_i;
  assign err_back  = err_watch_q && append_fire && ring_append_o == err_pg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_watch_q <= 1'b0;
      err_pg_q    <= '0;
      err_wait_q  <= '0;
    end else begin
      if (err_start) begin
        err_watch_q <= 1'b1;
        err_pg_q    <= look_pg_q;
        err_wait_q  <= '0;
      end else if (err_back) begin
        err_watch_q <= 1'b0;
      end else if (err_watch_q && err_wait_q != '1) begin
        err_wait_q <= err_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Previous rest and cover scenes
  // ==========================================================================
  // The cover task reaches a rest after a lap with a failed look-up and a
  // demotion that the engine gave back
  logic [NumPart-1:0] rest_held_q;
  logic [NumPart-1:0] err_seen_q;
  logic [NumPart-1:0] back_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_held_q <= '0;
      err_seen_q  <= '0;
      back_seen_q <= '0;
    end else begin
      rest_held_q <= rest_q;
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (tier_answer && mdc_eng_rsp_i.status == EngFetchErr && look_pg_q.part == PartW'(p)) begin
          err_seen_q[p] <= 1'b1;
        end
        if (move_done && done_i.pg.part == PartW'(p)) begin
          back_seen_q[p] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Proof form
  // ==========================================================================
`ifdef SVR_FORMAL
  for (genvar p = 0; p < NumPart; p++) begin : g_prop
    // A resting sweep stays at rest, reads idle and neither pops nor looks
    // up a page
    a_rest_stay :
    assert property (@(posedge clk_i) !rst_ni || !rest_held_q[p] || rest_q[p]);

    a_rest_idle :
    assert property (@(posedge clk_i) !rst_ni || !rest_q[p] || sweep_idle_o[p]);

    a_rest_no_look :
    assert property (@(posedge clk_i) !rst_ni || !rest_q[p] || !look_here[p]);

    // At or below its low watermark a partition reads idle and is neither
    // popped nor looked up, also with the low watermark above the high one
    a_low_idle :
    assert property (@(posedge clk_i) !rst_ni || !at_low[p] || (sweep_idle_o[p] && !look_here[p]));

    if (RestCheck) begin : g_bound
      // At rest and idle at the latest RestMax cycles after a lap starts
      a_rest_bound :
      assert property (@(posedge clk_i) !rst_ni || rest_wait_q[p] <= RestW'(RestMax));
    end

    c_rest_err_back :
    cover property (@(posedge clk_i) rst_ni && settled[p] && err_seen_q[p] && back_seen_q[p]);

    // Low watermark above the high one: frames between the two with entries
    // in the ring, and frames above both swept to rest
    c_low_between :
    cover property (@(posedge clk_i) rst_ni && between[p] && count_q[p] != '0 && sweep_idle_o[p]);

    c_low_above_rest :
    cover property (@(posedge clk_i) rst_ni && settled[p] && low_q[p] > high_q[p] &&
                    back_seen_q[p]);
  end

  // The entry of a failed look-up is back in the ring at the latest ErrMax
  // cycles after the cycle that follows the answer
  a_err_append :
  assert property (@(posedge clk_i) !rst_ni || !err_watch_q || err_wait_q <= ErrW'(ErrMax));

  c_err_append :
  cover property (@(posedge clk_i) rst_ni && err_back);

  c_rest_all :
  cover property (@(posedge clk_i) rst_ni && settled == '1 && err_seen_q == '1 &&
                  back_seen_q == '1);
`else
  // ==========================================================================
  // Simulation form
  // ==========================================================================
  for (genvar p = 0; p < NumPart; p++) begin : g_prop_sva
    a_rest_stay_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rest_held_q[p] |-> rest_q[p]);

    a_rest_idle_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rest_q[p] |-> sweep_idle_o[p]);

    a_rest_no_look_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rest_q[p] |-> !look_here[p]);

    a_low_idle_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_low[p] |-> sweep_idle_o[p] && !look_here[p]);

    a_rest_bound_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rest_wait_q[p] != '0 |-> rest_wait_q[p] <= RestW'(RestMax));
  end

  a_err_append_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_watch_q |-> err_wait_q <= ErrW'(ErrMax));

  u_ring_start_sva :
  assume property (@(posedge clk_i) !rst_ni |-> env_start);

  u_quiet_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_quiet);

  u_config_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_config);

  u_ring_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_ring);

  u_look_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_look);

  u_move_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_move);
`endif

endmodule
