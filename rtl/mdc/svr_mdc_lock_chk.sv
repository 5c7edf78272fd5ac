// ============================================================================
// svr_mdc_lock_chk.sv : assertions for the engine queues and lock slots
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_lock_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                run_i,
    input logic      [NumEng-1:0]              eng_mdc_ready_o,
    input logic      [NumEng-1:0]              take_i,
    input logic      [NumEng-1:0]              want_o,
    input logic      [NumEng-1:0]              pin_valid_q,
    input logic      [NumEng-1:0]              pin_pend_q,
    input logic      [NumEng-1:0][MdcIdxW-1:0] pin_idx_q,
    input logic      [NumEng-1:0]              lock_valid_q,
    input logic                                rsp_valid_o,
    input logic                                change_o,
    input logic                                m_valid_i,
    input logic                                m_eng_i,
    input mdc_req_t                            m_req_i,
    input svr_ersp_t                           rsp_o,
    input logic                                locked_o,
    input logic                                hold_o
);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !run_i |-> eng_mdc_ready_o == '0)
  else $fatal(1, "%m: a_no_ready_in_reset");

  // An operation is taken only from a queue that offers one
  a_take_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_i & ~want_o) == '0)
  else $fatal(1, "%m: a_take_want");

  // A lock is held only with its pin
  a_lock_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lock_valid_q & ~pin_valid_q) == '0)
  else $fatal(1, "%m: a_lock_pinned");

  // A way is marked pending only while it is pinned
  a_pend_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pin_pend_q & ~pin_valid_q) == '0)
  else $fatal(1, "%m: a_pend_pinned");

  // Two engines never hold one page
  a_lock_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_valid_q[0] && lock_valid_q[1] && pin_idx_q[0] == pin_idx_q[1]))
  else $fatal(1, "%m: a_lock_exclusive");

  // A look-up of the sweep answers EngFetchErr exactly when its descriptor
  // fetch failed, and then changes no descriptor
  a_age_fetch_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge |->
      (rsp_o.status == EngFetchErr) == m_req_i.fail && !(m_req_i.fail && change_o))
  else $fatal(1, "%m: a_age_fetch_err");

  // Responses and descriptor changes come only from an engine op in the slot
  a_rsp_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o || change_o) |-> m_valid_i && m_eng_i)
  else $fatal(1, "%m: a_rsp_in_slot");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic host_read;
  logic host_write;

  assign host_read = m_valid_i && !m_eng_i && m_req_i.kind == KindHost &&
                     m_req_i.cop.lop.op == LopRead;
  assign host_write = m_valid_i && !m_eng_i && m_req_i.kind == KindHost &&
                      m_req_i.cop.lop.op == LopWrite;

  // host traffic to a page under a move
  c_read_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_read && locked_o);

  c_write_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_write && locked_o && !hold_o);

  c_write_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_write && hold_o);

  // engine outcomes
  c_lock_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopLock && rsp_o.status == EngBusy);

  c_lock_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopLock && rsp_o.status == EngPoison);

  c_commit_dirty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopCommit && rsp_o.status == EngDirty);

  // sweep look-ups
  c_age_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge && rsp_o.status == EngStale);

  c_age_freed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge && rsp_o.status == EngFreed);

  c_age_demote :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge && rsp_o.status == EngDemote);

  c_age_fetch_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge && rsp_o.status == EngFetchErr);

  c_age_keep :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.op == LopAge && rsp_o.status == EngKeep);

endmodule

bind svr_mdc_lock svr_mdc_lock_chk u_mdc_lock_chk (.*);
