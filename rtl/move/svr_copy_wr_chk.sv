// ============================================================================
// svr_copy_wr_chk.sv : assertions for svr_copy_wr
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_copy_wr_chk
  import svr_pkg::*;
  import svr_copy_pkg::*;
#(
    parameter int unsigned OutW  = $clog2(EngPostMax + 1),
    parameter int unsigned CntW  = BeatQueueCntW,
    parameter int unsigned Depth = BeatQueueDepth
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            eng_msch_valid_o,
    input logic            eng_msch_ready_i,
    input logic [OutW-1:0] out_q,
    input logic            ans,
    input logic [CntW-1:0] count_q,
    input logic            pop,
    input logic            move_i
);

  // ==========================================================================
  // Posted writes
  // ==========================================================================
  a_post_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q <= OutW'(EngPostMax))
  else $fatal(1, "%m: a_post_bound");

  // Every answer belongs to a write still unanswered
  a_answer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans |-> out_q != '0)
  else $fatal(1, "%m: a_answer_owed");

  // A new move starts only when the last one has every answer
  a_move_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_i |-> out_q == '0 && count_q == '0)
  else $fatal(1, "%m: a_move_quiet");

  // ==========================================================================
  // Queue
  // ==========================================================================
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CntW'(Depth))
  else $fatal(1, "%m: a_queue_bound");

  a_pop_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $fatal(1, "%m: a_pop_queued");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_post_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_q == OutW'(EngPostMax));

  c_post_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eng_msch_valid_o && !eng_msch_ready_i);

endmodule

bind svr_copy_wr svr_copy_wr_chk u_copy_wr_chk (.*);
