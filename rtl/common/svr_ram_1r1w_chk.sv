// ============================================================================
// svr_ram_1r1w_chk.sv : assertions for svr_ram_1r1w
// ============================================================================

module svr_ram_1r1w_chk #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic             clk_i,
    input logic             rd_en_i,
    input logic [AddrW-1:0] rd_addr_i,
    input logic [Width-1:0] rd_data_o,
    input logic             wr_en_i,
    input logic [AddrW-1:0] wr_addr_i
);

  a_rd_addr_range :
  assert property (@(posedge clk_i) rd_en_i |-> int'(rd_addr_i) < Words);

  a_wr_addr_range :
  assert property (@(posedge clk_i) wr_en_i |-> int'(wr_addr_i) < Words);

  a_rd_data_hold :
  assert property (@(posedge clk_i) !rd_en_i |=> $stable(rd_data_o));

endmodule

bind svr_ram_1r1w svr_ram_1r1w_chk #(
    .Words(Words),
    .Width(Width)
) u_svr_ram_1r1w_chk (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i)
);
