// ============================================================================
// svr_copy_chk.sv : assertions for svr_copy
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_copy_chk
  import svr_pkg::*;
  import svr_copy_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               cmd_valid_i,
    input logic               cmd_ready_o,
    input logic               done_valid_o,
    input logic               eng_mdc_valid_o,
    input logic               eng_mdc_ready_i,
    input svr_eop_t           eng_mdc_op_o,
    input svr_desc_t          eng_mdc_stage_o,
    input logic               eng_alloc_req_valid_o,
    input logic               eng_alloc_req_ready_i,
    input svr_areq_t          eng_alloc_req_o,
    input logic               eng_alloc_free_valid_o,
    input logic               eng_alloc_free_ready_i,
    input svr_free_t          eng_alloc_free_o,
    input logic               eng_msch_valid_o,
    input logic               eng_msch_ready_i,
    input svr_dreq_t          eng_msch_req_o,
    input svr_wdata_t         eng_msch_wdata_o,
    input logic               eng_hif_fence_req_o,
    input logic               eng_qos_start_valid_o,
    input svr_copy_st_e       state_q,
    input logic               locked_q,
    input logic         [2:0] lcmp_cnt_q,
    input logic               rd_idle,
    input logic               wr_quiet,
    input logic               pack_idle,
    input logic               mark_q,
    input logic               fence_q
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
      rd_idle && wr_quiet && pack_idle && lcmp_cnt_q == '0)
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

  // Destination storage goes back only once the copy has drained
  a_return_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_alloc_free_valid_o && state_q == CpReturn |-> rd_idle && lcmp_cnt_q == '0)
  else $fatal(1, "%m: a_return_drained");

  a_copy_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_mdc_valid_o && eng_mdc_op_o.op inside {LopCopyRd, LopCommit, LopAbort} |-> locked_q)
  else $fatal(1, "%m: a_copy_locked");

  a_lcmp_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lcmp_cnt_q <= 3'd3)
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

  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_qos_start_valid_o |=> !eng_qos_start_valid_o)
  else $fatal(1, "%m: a_start_pulse");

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

  // cmd_valid_i is part of the interface but has no property of its own
  logic unused_ok;
  assign unused_ok = cmd_valid_i;

endmodule

bind svr_copy svr_copy_chk u_copy_chk (.*);
