// ============================================================================
// svr_mdc_int_chk.sv : assertions for the internal operation sources
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_int_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic poison_push,
    input logic poison_room,
    input logic int_valid_o,
    input logic int_take_i,
    input logic busy_q,
    input logic csr_mdc_clear_valid_i,
    input logic csr_mdc_clear_ready_o,
    input logic clear_q
);

  // A full poison queue would drop a host write error
  a_poison_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) poison_push |-> poison_room)
  else $fatal(1, "%m: a_poison_room");

  // One internal operation at a time
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_take_i |-> int_valid_o && !busy_q)
  else $fatal(1, "%m: a_take_valid");

  a_clear_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_clear_valid_i && csr_mdc_clear_ready_o |-> !clear_q)
  else $fatal(1, "%m: a_clear_one");

endmodule

bind svr_mdc_int svr_mdc_int_chk u_mdc_int_chk (.*);
