// ============================================================================
// svr_rpk_chk.sv : assertions for svr_rpk
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_rpk_chk
  import svr_pkg::*;
#(
    parameter int unsigned PageKeyW = RegionW + PageIdxW
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       mdc_rpk_req_valid_i,
    input svr_rpkreq_t                                mdc_rpk_req_i,
    input logic        [  NumPart-1:0]                qos_rpk_bg_ok_i,
    input logic        [  NumPart-1:0]                pend_q,
    input logic        [NumRegion-1:0]                csr_rpk_region_hold_i,
    input svr_pgref_t  [  NumPart-1:0]                pend_pg_q,
    input logic        [  NumPart-1:0][PageLines-1:0] pend_lines_q,
    input logic                                       req_take,
    input logic                                       req_freed,
    input logic                                       req_sooner,
    input logic        [  NumPart-1:0][ PageKeyW-1:0] last_key_q,
    input svr_pgref_t                                 gnt_pg,
    input logic                                       req_join,
    input svr_mvcmd_t                                 cmd,
    input logic                                       issue,
    input logic        [    PartW-1:0]                grant_idx,
    input logic                                       active_q,
    input logic                                       done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the page is checked
    input svr_mvdone_t                                done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       capacity,
    input logic                                       commit_ok,
    input logic        [    PartW-1:0]                commit_part,
    input logic        [  NumPart-1:0]                capfail_q,
    input svr_pgref_t  [  NumPart-1:0]                capfail_pg_q
);

  // ==========================================================================
  // Pending slots
  // ==========================================================================
  // A request fills a free slot of its own partition, the slot issued in
  // the same cycle, or displaces a page that comes later after the last
  // issued one
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_take |-> mdc_rpk_req_valid_i &&
      (!pend_q[mdc_rpk_req_i.pg.part] || req_freed || req_sooner))
  else $fatal(1, "%m: a_take_free");

  // A request for the page being issued is dropped
  a_issued_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_rpk_req_valid_i && issue && gnt_pg == mdc_rpk_req_i.pg |-> !req_take && !req_join)
  else $fatal(1, "%m: a_issued_dropped");

  a_sooner_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_sooner |-> pend_q[mdc_rpk_req_i.pg.part] &&
      pend_pg_q[mdc_rpk_req_i.pg.part] != mdc_rpk_req_i.pg && !req_join)
  else $fatal(1, "%m: a_sooner_other");

  // The page order restarts after the page of every issue
  a_last_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |=> last_key_q[$past(
      grant_idx
  )] == $past(
      {gnt_pg.region, gnt_pg.page}
  ))
  else $fatal(1, "%m: a_last_key");

  a_take_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |=> pend_q[$past(
      mdc_rpk_req_i.pg.part
  )] && pend_pg_q[$past(
      mdc_rpk_req_i.pg.part
  )] == $past(
      mdc_rpk_req_i.pg
  ) && pend_lines_q[$past(
      mdc_rpk_req_i.pg.part
  )] == PageLines'(1) << $past(
      mdc_rpk_req_i.line
  ))
  else $fatal(1, "%m: a_take_kept");

  // A request for the pending page keeps its line with the page
  a_join_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_join |=> pend_q[$past(
      mdc_rpk_req_i.pg.part
  )] && pend_lines_q[$past(
      mdc_rpk_req_i.pg.part
  )][$past(
      mdc_rpk_req_i.line
  )])
  else $fatal(1, "%m: a_join_kept");

  // A slot holds a page of its own partition
  for (genvar part = 0; part < NumPart; part++) begin : g_part
    a_slot_part :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_q[part] |-> pend_pg_q[part].part == PartW'(part))
    else $fatal(1, "%m: a_slot_part");
  end

  // ==========================================================================
  // Service
  // ==========================================================================
  // Every repack sizes at least the line of the write that asked for it
  a_issue_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> cmd.wait_lines != '0)
  else $fatal(1, "%m: a_issue_lines");

  a_issue_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> pend_q[grant_idx] && qos_rpk_bg_ok_i[grant_idx] && !active_q)
  else $fatal(1, "%m: a_issue_tokens");

  // No repack starts on a page of a region under a commit
  a_issue_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> !csr_rpk_region_hold_i[pend_pg_q[grant_idx].region])
  else $fatal(1, "%m: a_issue_not_held");

  a_one_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> active_q)
  else $fatal(1, "%m: a_one_move");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // requests dropped and joined
  c_request_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_rpk_req_valid_i && !req_take && !req_join);

  c_request_joined :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_join);

  c_waits_for_tokens :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !active_q && (pend_q & ~qos_rpk_bg_ok_i) != '0);

  c_two_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(pend_q));

  logic [NumPart-1:0] pend_on_commit;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      pend_on_commit[p] = pend_q[p] && csr_rpk_region_hold_i[pend_pg_q[p].region];
    end
  end

  c_held_by_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pend_on_commit != '0);

  // ==========================================================================
  // Capacity failure page
  // ==========================================================================
  // A capacity abort names its own page, replacing the partition's last one
  a_capfail_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid && capacity |=> capfail_q[$past(
      done.pg.part
  )] && capfail_pg_q[$past(
      done.pg.part
  )] == $past(
      done.pg
  ))
  else $fatal(1, "%m: a_capfail_set");

  a_capfail_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_ok && !(done_valid && capacity && done.pg.part == commit_part) |=>
      !capfail_q[$past(
      commit_part
  )])
  else $fatal(1, "%m: a_capfail_clear");

  // The page stays named until a commit or another abort of its partition
  for (genvar part = 0; part < NumPart; part++) begin : g_capfail
    a_capfail_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capfail_q[part] && !(commit_ok && commit_part == PartW'(part)) &&
        !(done_valid && capacity && done.pg.part == PartW'(part)) |=>
        capfail_q[part] && $stable(
        capfail_pg_q[part]
    ))
    else $fatal(1, "%m: a_capfail_kept");

    a_capfail_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !capfail_q[part] && !(done_valid && capacity && done.pg.part == PartW'(part)) |=>
        !capfail_q[part])
    else $fatal(1, "%m: a_capfail_rise");

    a_capfail_part :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capfail_q[part] |-> capfail_pg_q[part].part == PartW'(part))
    else $fatal(1, "%m: a_capfail_part");
  end

endmodule

bind svr_rpk svr_rpk_chk u_rpk_chk (.*);
