// ============================================================================
// svr_rst_sync_chk.sv : assertions for svr_rst_sync
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_rst_sync_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_no
);

  // Sampled at the falling edge: flops held in reset from power-up take their
  // reset value only at the first rising edge in simulation.
  a_assert_with_input :
  assert property (@(negedge clk_i) !rst_ni |-> !rst_no);

  a_release_after_two :
  assert property (@(posedge clk_i) $rose(rst_no) |-> rst_ni && $past(rst_ni));

endmodule

bind svr_rst_sync svr_rst_sync_chk u_svr_rst_sync_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_no)
);
