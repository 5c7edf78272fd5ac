// ============================================================================
// svr_fifo_chk.sv : assertions for svr_fifo
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_fifo_chk #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [ Width-1:0] out_data_o,
    input logic [CountW-1:0] count_o
);

  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_o) <= Depth);

  a_ready_from_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (count_o != Full));

  a_valid_from_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0));

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )));

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

endmodule

bind svr_fifo svr_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_svr_fifo_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);
