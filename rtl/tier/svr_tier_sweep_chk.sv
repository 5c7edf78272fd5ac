// ============================================================================
// svr_tier_sweep_chk.sv : assertions for svr_tier_sweep
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_tier_sweep_chk
  import svr_pkg::*;
  import svr_tier_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic        [NumPart-1:0]               force_q,
    input logic        [NumPart-1:0]               lap_active_q,
    input logic        [NumPart-1:0]               water_lap_q,
    input logic        [NumPart-1:0]               rest_q,
    input logic        [NumPart-1:0][RingCntW-1:0] lap_left_q,
    input logic        [NumPart-1:0]               pop_sel,
    input logic        [NumPart-1:0]               outstanding,
    input logic        [NumPart-1:0]               rearm_i,
    input logic        [NumPart-1:0]               sweep_idle_o,
    input sweep_st_e                               state_q,
    input svr_eng_st_e                             status_q,
    input logic                                    act_done,
    input svr_pgref_t                              ent_pg,
    input logic                                    keep_valid_q,
    input svr_pgref_t                              keep_q,
    input logic                                    rsp_fire,
    input svr_ersp_t                               mdc_eng_rsp_i,
    input logic        [  PartW-1:0]               part_q
);

  // ==========================================================================
  // Unforced laps and rest
  // ==========================================================================
  // One kind of lap at a time, and no pop beyond the count of either
  a_lap_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (water_lap_q & lap_active_q) == '0)
  else $fatal(1, "%m: a_lap_kinds");

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    a_lap_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_sel[p] && (water_lap_q[p] || lap_active_q[p]) |-> lap_left_q[p] != '0)
    else $fatal(1, "%m: a_lap_count");

    // A resting sweep pops nothing and reads idle unless it is forced
    a_rest_no_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rest_q[p] && !force_q[p] |-> !pop_sel[p] && !water_lap_q[p])
    else $fatal(1, "%m: a_rest_no_pop");

    a_rest_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rest_q[p] && !force_q[p] && !outstanding[p] |-> sweep_idle_o[p])
    else $fatal(1, "%m: a_rest_idle");

    a_rest_wake :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rearm_i[p] |=> !rest_q[p])
    else $fatal(1, "%m: a_rest_wake");
  end

  // ==========================================================================
  // Failed descriptor fetches
  // ==========================================================================
  // A look-up answered EngFetchErr leaves its page to be appended again. The
  // entry register still holds the page in the cycle after the action.
  a_fetch_err_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SweepAct && status_q == EngFetchErr && act_done |=>
      keep_valid_q && keep_q == ent_pg)
  else $fatal(1, "%m: a_fetch_err_append");

  // Unforced laps of each partition that saw a failed fetch
  logic [NumPart-1:0] fetch_err_lap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_err_lap_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (!water_lap_q[p]) begin
          fetch_err_lap_q[p] <= 1'b0;
        end else if (rsp_fire && mdc_eng_rsp_i.status == EngFetchErr && part_q == PartW'(p)) begin
          fetch_err_lap_q[p] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_rest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rest_q != '0);

  c_rest_wake :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (rest_q & rearm_i) != '0);

  c_rest_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (rest_q & force_q) != '0);

  // A lap's flag holds for one cycle after the lap ends
  c_rest_after_fetch_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (rest_q & ~water_lap_q & fetch_err_lap_q) != '0);

endmodule

bind svr_tier_sweep svr_tier_sweep_chk u_tier_sweep_chk (.*);
