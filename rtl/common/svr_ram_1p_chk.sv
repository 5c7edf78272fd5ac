// ============================================================================
// svr_ram_1p_chk.sv : assertions for svr_ram_1p
// ============================================================================

module svr_ram_1p_chk #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic             clk_i,
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [Width-1:0] rdata_o
);

  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Words);

  a_rdata_hold :
  assert property (@(posedge clk_i) !(req_i && !we_i) |=> $stable(rdata_o));

endmodule

bind svr_ram_1p svr_ram_1p_chk #(
    .Words(Words),
    .Width(Width)
) u_svr_ram_1p_chk (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .rdata_o(rdata_o)
);
