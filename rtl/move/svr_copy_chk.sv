// ============================================================================
// svr_copy_chk.sv : assertions for svr_copy
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_copy_chk
  import svr_pkg::*;
  import svr_copy_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        cmd_valid_i,
    input logic                        cmd_ready_o,
    input logic                        done_valid_o,
    input logic                        eng_mdc_valid_o,
    input logic                        eng_mdc_ready_i,
    input svr_eop_t                    eng_mdc_op_o,
    input svr_desc_t                   eng_mdc_stage_o,
    input logic                        eng_alloc_req_valid_o,
    input logic                        eng_alloc_req_ready_i,
    input svr_areq_t                   eng_alloc_req_o,
    input logic                        eng_alloc_free_valid_o,
    input logic                        eng_alloc_free_ready_i,
    input svr_free_t                   eng_alloc_free_o,
    input logic                        eng_msch_valid_o,
    input logic                        eng_msch_ready_i,
    input svr_dreq_t                   eng_msch_req_o,
    input svr_wdata_t                  eng_msch_wdata_o,
    input logic                        eng_hif_fence_req_o,
    input logic                        eng_bg_charge_valid_o,
    input logic                        eng_idle_o,
    input svr_copy_st_e                state_q,
    input logic                        locked_q,
    input logic         [LcmpCntW-1:0] lcmp_cnt,
    input logic                        rd_idle,
    input logic                        wr_quiet,
    input logic                        wr_err,
    input logic                        span_valid,
    input logic                        copy_err_q,
    input logic                        pack_idle,
    input logic                        mark_q,
    input logic                        fence_q,
    input logic                        mdc_eng_rsp_valid_i,
    input svr_ersp_t                   mdc_eng_rsp_i,
    input svr_mvcmd_t                  cmd_i,
    input svr_mvdone_t                 done_o,
    input logic                        eng_err_valid_o
);

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  a_mdc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && !eng_mdc_ready_i |=> eng_mdc_valid_o && $stable(
      eng_mdc_op_o
  ))
  else $fatal(1, "%m: a_mdc_hold");

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_alloc_req_valid_o && !eng_alloc_req_ready_i |=>
      eng_alloc_req_valid_o && $stable(
      eng_alloc_req_o
  ))
  else $fatal(1, "%m: a_alloc_hold");

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_alloc_free_valid_o && !eng_alloc_free_ready_i |=>
      eng_alloc_free_valid_o && $stable(
      eng_alloc_free_o
  ))
  else $fatal(1, "%m: a_free_hold");

  a_msch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_msch_valid_o && !eng_msch_ready_i |=>
      eng_msch_valid_o && $stable(
      eng_msch_req_o
  ) && $stable(
      eng_msch_wdata_o
  ))
  else $fatal(1, "%m: a_msch_hold");

  // ==========================================================================
  // Commit and free ordering
  // ==========================================================================
  // Nothing of the move is in flight when the commit goes out
  a_commit_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op == LopCommit |->
      rd_idle && wr_quiet && pack_idle && lcmp_cnt == '0)
  else $fatal(1, "%m: a_commit_quiet");

  a_stage_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == CpCommitWait |=> $stable(
      eng_mdc_stage_o
  ) || state_q != CpCommitWait)
  else $fatal(1, "%m: a_stage_stable");

  // Old storage goes back only after the fence and the write marker
  a_free_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_alloc_free_valid_o && state_q == CpFreeOld |-> fence_q && mark_q)
  else $fatal(1, "%m: a_free_fenced");

  // Destination storage goes back only once the copy has drained and every
  // posted write is answered
  a_return_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_alloc_free_valid_o && state_q == CpReturn |-> rd_idle && lcmp_cnt == '0 && wr_quiet)
  else $fatal(1, "%m: a_return_drained");

  // A destination write or copy read answered with an error fails the move
  // and poisons the page in its old layout
  a_commit_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op == LopCommit |-> !wr_err && !copy_err_q)
  else $fatal(1, "%m: a_commit_clean");

  a_abort_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op == LopAbort && (wr_err || copy_err_q) |->
      eng_mdc_op_o.poison)
  else $fatal(1, "%m: a_abort_poison");

  a_abort_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op == LopAbort |-> rd_idle && wr_quiet)
  else $fatal(1, "%m: a_abort_quiet");

  // Copy reads are counted in scheduler entries from the locked layout
  a_copy_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op == LopCopyRd |-> span_valid)
  else $fatal(1, "%m: a_copy_span");

  a_copy_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op inside {LopCopyRd, LopCommit, LopAbort} |-> locked_q)
  else $fatal(1, "%m: a_copy_locked");

  a_lcmp_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lcmp_cnt <= LcmpCntW'(4))
  else $fatal(1, "%m: a_lcmp_bound");

  // ==========================================================================
  // Command interface
  // ==========================================================================
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |=> !done_valid_o)
  else $fatal(1, "%m: a_done_pulse");

  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !done_valid_o)
  else $fatal(1, "%m: a_ready_idle");

  a_charge_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_bg_charge_valid_o |=> !eng_bg_charge_valid_o)
  else $fatal(1, "%m: a_charge_pulse");

  a_idle_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_idle_o |-> !locked_q)
  else $fatal(1, "%m: a_idle_unlocked");

  a_fence_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_hif_fence_req_o |=> !eng_hif_fence_req_o)
  else $fatal(1, "%m: a_fence_pulse");

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_quiet :
  assert property (@(negedge clk_i)
    !rst_ni |-> !cmd_ready_o && !eng_mdc_valid_o && !eng_alloc_req_valid_o &&
      !eng_alloc_free_valid_o && !eng_msch_valid_o && !done_valid_o)
  else $fatal(1, "%m: a_reset_quiet");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Responses go to both engines, so the engine's own id is taken from its ops
  logic [EngW-1:0] own_eng_q;
  logic            own_rsp;
  logic            commit_dirty;
  logic            commit_ok;
  logic [     1:0] dirty_fails_q;

  assign own_rsp = mdc_eng_rsp_valid_i && mdc_eng_rsp_i.eng == own_eng_q;
  assign commit_dirty = own_rsp && mdc_eng_rsp_i.op == LopCommit &&
                        mdc_eng_rsp_i.status == EngDirty;
  assign commit_ok = own_rsp && mdc_eng_rsp_i.op == LopCommit && mdc_eng_rsp_i.status == EngOk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_eng_q     <= '0;
      dirty_fails_q <= '0;
    end else begin
      if (eng_mdc_valid_o) begin
        own_eng_q <= eng_mdc_op_o.eng;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        dirty_fails_q <= '0;
      end else if (commit_dirty && dirty_fails_q != 2'd3) begin
        dirty_fails_q <= dirty_fails_q + 2'd1;
      end
    end
  end

  // commit outcomes
  c_commit_dirty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_dirty);

  c_commit_dirty_second :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_dirty && dirty_fails_q == 2'd1);

  c_commit_after_recopy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_ok && dirty_fails_q != 2'd0);

  c_commit_after_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_ok && dirty_fails_q == 2'd2);

  c_commit_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    own_rsp && mdc_eng_rsp_i.op == LopCommit && mdc_eng_rsp_i.status == EngPoison);

  // commands and move outcomes
  c_cmd_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && cmd_ready_o && cmd_i.hold);

  c_demote_committed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.kind == MoveDemote && done_o.status == MvCommitted);

  c_promote_committed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.kind == MovePromote && done_o.status == MvCommitted);

  c_repack_committed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.kind == MoveRepack && done_o.status == MvCommitted);

  c_repack_promoted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.status == MvPromoted);

  c_move_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_o.status == MvBusy);

  c_demote_skipped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.kind == MoveDemote && done_o.status == MvSkipped);

  c_move_no_space :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.status == MvNoSpace);

  c_move_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_o.status == MvAborted);

  c_copy_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eng_err_valid_o);

endmodule

bind svr_copy svr_copy_chk u_copy_chk (.*);
