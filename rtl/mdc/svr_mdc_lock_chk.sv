// ============================================================================
// svr_mdc_lock_chk.sv : assertions for the engine queues and lock slots
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_lock_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             run_i,
    input logic [NumEng-1:0]                eng_mdc_ready_o,
    input logic [NumEng-1:0]                take_i,
    input logic [NumEng-1:0]                want_o,
    input logic [NumEng-1:0]                pin_valid_q,
    input logic [NumEng-1:0][MdcIdxW-1:0]   pin_idx_q,
    input logic [NumEng-1:0]                lock_valid_q,
    input logic                             rsp_valid_o,
    input logic                             change_o,
    input logic                             m_valid_i,
    input logic                             m_eng_i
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

  // Two engines never hold one page
  a_lock_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_valid_q[0] && lock_valid_q[1] && pin_idx_q[0] == pin_idx_q[1]))
  else $fatal(1, "%m: a_lock_exclusive");

  // Responses and descriptor changes come only from an engine op in the slot
  a_rsp_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o || change_o) |-> m_valid_i && m_eng_i)
  else $fatal(1, "%m: a_rsp_in_slot");

endmodule

bind svr_mdc_lock svr_mdc_lock_chk u_mdc_lock_chk (.*);
