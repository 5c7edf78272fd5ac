// ============================================================================
// svr_ram_1p.sv : one-port RAM wrapper
// ============================================================================

module svr_ram_1p #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifndef SVR_ASAP7_MACROS

  // ==========================================================================
  // Behavioural array
  // ==========================================================================
  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`else

  // ==========================================================================
  // ASAP7 fakeram7 tiling
  // ==========================================================================
  typedef enum int unsigned {
    Macro256x256,
    Macro256x32,
    Macro128x64,
    Macro64x256,
    MacroNone
  } macro_e;

  function automatic macro_e pick_macro(int unsigned words, int unsigned width);
    if (words % 256 == 0 && width > 64) return Macro256x256;
    if (words % 256 == 0) return Macro256x32;
    if (words % 128 == 0) return Macro128x64;
    if (words % 64 == 0) return Macro64x256;
    return MacroNone;
  endfunction

  localparam macro_e Macro = pick_macro(Words, Width);

  if (Macro == MacroNone) begin : g_unmapped
    $fatal(1, "svr_ram_1p: no fakeram7 tiling for %0d x %0d", Words, Width);
  end else begin : g_tiled
    localparam int unsigned MacroWords =
      (Macro == Macro128x64) ? 128 : (Macro == Macro64x256) ? 64 : 256;
    localparam int unsigned MacroWidth =
      (Macro == Macro256x32) ? 32 : (Macro == Macro128x64) ? 64 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = Words / MacroWords;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] rdata_row;

    assign macro_addr = addr_i[MacroAddrW-1:0];
    assign wdata_pad  = PadW'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_row
      assign row = '0;
    end

    // The macro models hold rd_out until the next read, so only the row of
    // the last read is kept here.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = rdata_row[row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      logic ce;

      assign ce = req_i && row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_tile_col
        if (Macro == Macro256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Macro256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Macro128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Macro64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end

`endif

endmodule
