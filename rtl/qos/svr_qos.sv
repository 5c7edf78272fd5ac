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

    // background lines
    input  logic        [NumBgSrc-1:0]             bg_charge_valid_i,
    input  svr_bgchg_t  [NumBgSrc-1:0]             bg_charge_i,
    output logic signed [ NumPart-1:0][BgLvlW-1:0] qos_bg_level_o,
    output logic        [ NumPart-1:0]             qos_bg_full_o,

    // lines charged per partition, for CNT_p_BG_LINES
    output logic signed [NumPart-1:0][BgSumW-1:0] qos_csr_bg_sum_o
);

  localparam int unsigned TokW = 18;

  // ==========================================================================
  // Charges
  // ==========================================================================
  logic host_line;
  logic [NumPart-1:0] host_ok;
  logic [NumPart-1:0] share_q;
  logic [NumPart-1:0] host_charge;
  logic signed [NumPart-1:0][BgSumW-1:0] bg_sum;
  logic signed [NumPart-1:0][BgSumW-1:0] bg_sum_q;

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
    end
  end

  // Background charges of one cycle are summed per partition and registered
  // before they reach the bucket, which keeps the other units' charge paths
  // off the level arithmetic.
  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      bg_sum[p] = '0;
      for (int unsigned s = 0; s < NumBgSrc; s++) begin
        if (bg_charge_valid_i[s] && bg_charge_i[s].part == PartW'(p)) begin
          bg_sum[p] = bg_sum[p] + BgSumW'($signed(bg_charge_i[s].lines));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_sum_q <= '0;
    end else begin
      bg_sum_q <= bg_sum;
    end
  end

  // ==========================================================================
  // Buckets
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // levels are for the bound checker
  logic [NumPart-1:0][TokW-1:0] host_tokens;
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

    svr_qos_bg u_bg (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .rate_i  (csr_qos_tok_i[p].bg_rate),
        .depth_i (csr_qos_tok_i[p].bg_depth),
        .charge_i(bg_sum_q[p]),
        .level_o (qos_bg_level_o[p]),
        .full_o  (qos_bg_full_o[p])
    );
  end

  // ==========================================================================
  // Grant class per partition
  // ==========================================================================
  // A partition without tokens is still allowed at excess priority unless
  // it is a hard reservation. The mode is registered here, one cycle behind
  // its register in svr_csr, so that no path runs from svr_csr through this
  // unit to svr_hif in one cycle. The host buckets leave reset allowed,
  // because the reset configuration is off.
  logic [NumPart-1:0] hard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        hard_q[p] <= csr_qos_part_i[p].hard;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      qos_hif_allow_o[p] = host_ok[p] || !hard_q[p];
      qos_hif_prio_o[p]  = host_ok[p] ? PrioShare : PrioExcess;
    end
  end

  assign qos_csr_bg_sum_o = bg_sum_q;

endmodule
