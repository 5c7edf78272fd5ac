// ============================================================================
// svr_msch_credit.sv : host write credit return
// ============================================================================

module svr_msch_credit
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             merge_i,
    input  logic [PartW-1:0] merge_part_i,
    input  logic             free_i,
    input  logic [PartW-1:0] free_part_i,
    output logic             credit_valid_o,
    output logic [PartW-1:0] credit_part_o
);

  localparam int unsigned CntW = WrIdxW + 1;

  // A merge and a freed entry can return credits in one cycle, so credits
  // are counted per partition and sent one per cycle.
  logic [NumPart-1:0][CntW-1:0] pend_q;
  logic [NumPart-1:0][CntW-1:0] pend_d;
  logic [NumPart-1:0]           req;
  logic [NumPart-1:0]           gnt;
  logic [  PartW-1:0]           gnt_idx;
  logic                         gnt_valid;

  always_comb begin
    for (int p = 0; p < NumPart; p++) begin
      req[p] = pend_q[p] != '0;
    end
  end

  svr_rr_arb #(
      .N(NumPart)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .ack_i      (1'b1),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // The grant and the freed entry are known early and the merge late, so
  // both counts are formed first and the merge selects between them.
  always_comb begin
    for (int p = 0; p < NumPart; p++) begin
      logic [CntW-1:0] base;
      base      = pend_q[p] - CntW'(gnt[p]) + CntW'(free_i && free_part_i == PartW'(p));
      pend_d[p] = merge_i && merge_part_i == PartW'(p) ? base + 1'b1 : base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_o <= 1'b0;
      credit_part_o  <= '0;
    end else begin
      credit_valid_o <= gnt_valid;
      credit_part_o  <= gnt_idx;
    end
  end

endmodule
