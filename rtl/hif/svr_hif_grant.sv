// ============================================================================
// svr_hif_grant.sv : dispatch grant, in-share partitions first
// ============================================================================

module svr_hif_grant
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // eligible read and write heads per partition, and their class
    input logic      [NumPart-1:0] rd_req_i,
    input logic      [NumPart-1:0] wr_req_i,
    input svr_prio_e [NumPart-1:0] prio_i,

    // grant, taken when ack_i is high
    input  logic             ack_i,
    output logic             valid_o,
    output logic [PartW-1:0] part_o,
    output logic             wr_o
);

  logic [NumPart-1:0] part_req;
  logic [NumPart-1:0] share_req;
  logic [NumPart-1:0] arb_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the index is used instead
  logic [NumPart-1:0] part_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPart-1:0] prefer_wr_q;
  logic [NumPart-1:0] pick_wr;

  // ==========================================================================
  // Partition: in-share requests round robin, else excess ones
  // ==========================================================================
  // One pointer serves both classes. While any in-share partition asks, no
  // excess grant moves it, so each in-share partition is reached within
  // NumPart grants.
  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      part_req[p]  = rd_req_i[p] || wr_req_i[p];
      share_req[p] = part_req[p] && prio_i[p] == PrioShare;
    end
  end

  assign arb_req = (share_req != '0) ? share_req : part_req;

  svr_rr_arb #(
      .N(NumPart)
  ) u_part_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .ack_i      (ack_i),
      .gnt_o      (part_gnt),
      .gnt_idx_o  (part_o),
      .gnt_valid_o(valid_o)
  );

  // ==========================================================================
  // Class: reads and writes alternate within each partition
  // ==========================================================================
  // One preference per partition. A shared bit can be flipped by other
  // partitions between two grants of one, which then always gets one class.
  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      pick_wr[p] = wr_req_i[p] && (prefer_wr_q[p] || !rd_req_i[p]);
    end
  end

  assign wr_o = pick_wr[part_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wr_q <= '0;
    end else if (ack_i && valid_o) begin
      prefer_wr_q[part_o] <= !wr_o;
    end
  end

endmodule
