// ============================================================================
// svr_ldec_wram.sv : RAM with a registered write and read forwarding
// ============================================================================

module svr_ldec_wram #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,

    input logic             wr_en_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i
);

  // ==========================================================================
  // Write register
  // ==========================================================================
  // The write reaches the macro one cycle after it arrives, from flops, so
  // the macro's write pins see no path from a port of the unit.
  logic             wr_valid_q;
  logic [AddrW-1:0] wr_addr_q;
  logic [Width-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      wr_addr_q <= wr_addr_i;
      wr_data_q <= wr_data_i;
    end
  end

  logic [Width-1:0] ram_rd_data;

  svr_ram_1r1w #(
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (wr_valid_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_q)
  );

  // ==========================================================================
  // Read forwarding
  // ==========================================================================
  // A read in the cycle of a write, or in the cycle that the write register
  // reaches the macro, would return the old word, so it takes the newer
  // data from the port or from the register, the port first.
  logic             fwd_port;
  logic             fwd_reg;
  logic             fwd_hit_q;
  logic [Width-1:0] fwd_data_q;

  assign fwd_port = wr_en_i && wr_addr_i == rd_addr_i;
  assign fwd_reg  = wr_valid_q && wr_addr_q == rd_addr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_hit_q <= 1'b0;
    end else if (rd_en_i) begin
      fwd_hit_q <= fwd_port || fwd_reg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i && (fwd_port || fwd_reg)) begin
      fwd_data_q <= fwd_port ? wr_data_i : wr_data_q;
    end
  end

  assign rd_data_o = fwd_hit_q ? fwd_data_q : ram_rd_data;

endmodule
