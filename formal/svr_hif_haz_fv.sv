// ============================================================================
// svr_hif_haz_fv.sv : proof harness for the hazard table
// ============================================================================

module svr_hif_haz_fv
  import svr_pkg::*;
#(
    parameter int unsigned RarBound      = 2,
    parameter int unsigned ProgressBound = 3,
    parameter int unsigned RetireBound   = 1
) (
    input logic clk_i,

    // free inputs, constrained by the assumptions of svr_hif_haz_prop
    input logic                 ord_rd_valid_i,
    input logic [   RdTrkW-1:0] ord_rd_idx_i,
    input logic [HostLineW-1:0] ord_rd_line_i,
    input logic                 ord_rd_err_i,
    input logic                 ord_wr_valid_i,
    input logic [   WrTrkW-1:0] ord_wr_idx_i,
    input logic [HostLineW-1:0] ord_wr_line_i,
    input logic                 ord_wr_err_i,
    input logic [ NumRdTrk-1:0] comp_rd_i,
    input logic [ NumWrTrk-1:0] comp_wr_i
);

  // Reset is asserted in the first cycle only. The proof harness alone
  // relies on an initial value.
  logic rst_ni;
  /* verilator lint_off PROCASSINIT */  // the proof starts from this value
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  logic [NumRdTrk-1:0] rd_clear;
  logic [NumWrTrk-1:0] wr_clear;
  logic rd_ret_valid;
  logic [RdTrkW-1:0] rd_ret_idx;
  logic wr_ret_valid;
  logic [WrTrkW-1:0] wr_ret_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // line copies feed the dispatcher only
  logic [NumRdTrk-1:0][HostLineW-1:0] rd_line;
  logic [NumWrTrk-1:0][HostLineW-1:0] wr_line;
  /* verilator lint_on UNUSEDSIGNAL */

  svr_hif_haz u_haz (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ord_rd_valid_i(ord_rd_valid_i),
      .ord_rd_idx_i  (ord_rd_idx_i),
      .ord_rd_line_i (ord_rd_line_i),
      .ord_rd_err_i  (ord_rd_err_i),
      .ord_wr_valid_i(ord_wr_valid_i),
      .ord_wr_idx_i  (ord_wr_idx_i),
      .ord_wr_line_i (ord_wr_line_i),
      .ord_wr_err_i  (ord_wr_err_i),
      .comp_rd_i     (comp_rd_i),
      .comp_wr_i     (comp_wr_i),
      .rd_clear_o    (rd_clear),
      .wr_clear_o    (wr_clear),
      .rd_ret_valid_o(rd_ret_valid),
      .rd_ret_idx_o  (rd_ret_idx),
      .wr_ret_valid_o(wr_ret_valid),
      .wr_ret_idx_o  (wr_ret_idx),
      .rd_line_o     (rd_line),
      .wr_line_o     (wr_line)
  );

  svr_hif_haz_prop #(
      .RarBound     (RarBound),
      .ProgressBound(ProgressBound),
      .RetireBound  (RetireBound)
  ) u_prop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ord_rd_valid_i(ord_rd_valid_i),
      .ord_rd_idx_i  (ord_rd_idx_i),
      .ord_rd_line_i (ord_rd_line_i),
      .ord_rd_err_i  (ord_rd_err_i),
      .ord_wr_valid_i(ord_wr_valid_i),
      .ord_wr_idx_i  (ord_wr_idx_i),
      .ord_wr_line_i (ord_wr_line_i),
      .ord_wr_err_i  (ord_wr_err_i),
      .comp_rd_i     (comp_rd_i),
      .comp_wr_i     (comp_wr_i),
      .rd_clear_o    (rd_clear),
      .wr_clear_o    (wr_clear),
      .rd_ret_valid_o(rd_ret_valid),
      .rd_ret_idx_o  (rd_ret_idx),
      .wr_ret_valid_o(wr_ret_valid),
      .wr_ret_idx_o  (wr_ret_idx)
  );

endmodule
