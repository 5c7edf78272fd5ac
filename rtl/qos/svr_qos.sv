// ============================================================================
// svr_qos.sv : partition regulator, host and background token buckets
// ============================================================================

module svr_qos
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration
    /* verilator lint_off UNUSEDSIGNAL */  // only hard is read here
    input svr_part_cfg_t [NumPart-1:0] csr_qos_part_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input svr_part_tok_t [NumPart-1:0] csr_qos_tok_i,

    // host dispatch
    input  logic                    hif_disp_valid_i,
    input  svr_lop_e                hif_disp_op_i,
    input  logic      [  PartW-1:0] hif_disp_part_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker's grant bound
    input  logic      [NumPart-1:0] hif_qos_want_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [NumPart-1:0] qos_hif_allow_o,
    output svr_prio_e [NumPart-1:0] qos_hif_prio_o,

    // background moves
    input  logic [ NumEng-1:0]            eng_qos_start_valid_i,
    input  logic [ NumEng-1:0][PartW-1:0] eng_qos_start_part_i,
    output logic [NumPart-1:0]            qos_eng_bg_ok_o
);

  localparam int unsigned MoveCost = 160;
  localparam int unsigned BgChargeW = $clog2(NumEng * MoveCost + 1);
  localparam int unsigned TokW = 18;

  // ==========================================================================
  // Charges
  // ==========================================================================
  logic host_line;
  logic [NumPart-1:0] host_ok;
  logic [NumPart-1:0] share_q;
  logic [NumPart-1:0] host_charge;
  logic [NumPart-1:0][BgChargeW-1:0] bg_charge;

  assign host_line = hif_disp_valid_i && (hif_disp_op_i == LopRead || hif_disp_op_i == LopWrite);

  // A grant is reported one cycle after it was made, and takes a token only
  // when it was made at in-share priority. Excess grants are free, so
  // borrowing never eats into a partition's guaranteed minimum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '1;
    end else begin
      share_q <= host_ok;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      host_charge[p] = host_line && share_q[p] && hif_disp_part_i == PartW'(p);
      bg_charge[p]   = '0;
      for (int unsigned e = 0; e < NumEng; e++) begin
        if (eng_qos_start_valid_i[e] && eng_qos_start_part_i[e] == PartW'(p)) begin
          bg_charge[p] = bg_charge[p] + BgChargeW'(MoveCost);
        end
      end
    end
  end

  // ==========================================================================
  // Buckets
  // ==========================================================================
  logic [NumPart-1:0] bg_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // levels are for the bound checker
  logic [NumPart-1:0][TokW-1:0] host_tokens;
  logic [NumPart-1:0][TokW-1:0] bg_tokens;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    svr_qos_bucket #(
        .Threshold(1),
        .ChargeW  (1),
        .OkReset  (1'b1),
        .MaxDebt  (1)
    ) u_host (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .rate_i  (csr_qos_tok_i[p].host_rate),
        .depth_i (csr_qos_tok_i[p].host_depth),
        .charge_i(host_charge[p]),
        .ok_o    (host_ok[p]),
        .tokens_o(host_tokens[p])
    );

    svr_qos_bucket #(
        .Threshold(MoveCost),
        .ChargeW  (BgChargeW),
        .OkReset  (1'b0),
        .MaxDebt  ((NumEng - 1) * MoveCost)
    ) u_bg (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .rate_i  (csr_qos_tok_i[p].bg_rate),
        .depth_i (csr_qos_tok_i[p].bg_depth),
        .charge_i(bg_charge[p]),
        .ok_o    (bg_ok[p]),
        .tokens_o(bg_tokens[p])
    );
  end

  // ==========================================================================
  // Grant class per partition
  // ==========================================================================
  // A partition without tokens is still allowed at excess priority unless
  // it is a hard reservation. The mode is read straight from its register,
  // so a mode change reaches the next grant. The host buckets leave reset
  // allowed, because the reset configuration is off.
  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      qos_hif_allow_o[p] = host_ok[p] || !csr_qos_part_i[p].hard;
      qos_hif_prio_o[p]  = host_ok[p] ? PrioShare : PrioExcess;
    end
  end

  assign qos_eng_bg_ok_o = bg_ok;

endmodule
