// ============================================================================
// svr_qos_chk.sv : regulator bucket, grant class and grant-bound checks
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_qos_chk
  import svr_pkg::*;
#(
    parameter int unsigned TokW = 18
) (
    input logic clk_i,
    input logic rst_ni,

    input svr_part_cfg_t [ NumPart-1:0]             csr_qos_part_i,
    input svr_part_tok_t [ NumPart-1:0]             csr_qos_tok_i,
    input logic                                     hif_disp_valid_i,
    input logic          [   PartW-1:0]             hif_disp_part_i,
    input logic          [ NumPart-1:0]             hif_qos_want_i,
    input logic          [ NumPart-1:0]             qos_hif_allow_o,
    input svr_prio_e     [ NumPart-1:0]             qos_hif_prio_o,
    input logic          [NumBgSrc-1:0]             bg_charge_valid_i,
    input svr_bgchg_t    [NumBgSrc-1:0]             bg_charge_i,
    input logic          [ NumPart-1:0][BgLvlW-1:0] qos_bg_level_o,
    input logic          [ NumPart-1:0]             qos_bg_full_o,

    input logic [NumPart-1:0][TokW-1:0] host_tokens
);

  localparam int signed HostFloor = -1;

  // previous-cycle configuration, for the cap and off rules
  svr_part_tok_t [NumPart-1:0] tok_cfg_q;
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    tok_cfg_q <= csr_qos_tok_i;
  end

  function automatic logic bucket_off(logic [15:0] rate, logic [15:0] depth);
    return rate == '0 && depth == '0;
  endfunction

  // ==========================================================================
  // Buckets
  // ==========================================================================
  // The host bucket is charged one grant late and owes at most one token.
  // The background level stays within its depth, and the full flag is the
  // compare of the registered level with the depth.
  for (genvar p = 0; p < NumPart; p++) begin : g_bucket
    a_host_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        host_tokens[p]
    ) >= $signed(
        TokW'(HostFloor)
    ));


    a_host_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> $signed(
        host_tokens[p]
    ) <= $signed(
        TokW'(tok_cfg_q[p].host_depth)
    ));

    a_bg_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> $signed(
        qos_bg_level_o[p]
    ) <= $signed(
        BgLvlW'(tok_cfg_q[p].bg_depth)
    ));

    a_bg_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> qos_bg_full_o[p] == (bucket_off(
        tok_cfg_q[p].bg_rate, tok_cfg_q[p].bg_depth
    ) || $signed(
        qos_bg_level_o[p]
    ) >= $signed(
        BgLvlW'(tok_cfg_q[p].bg_depth)
    )));

    a_host_off_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q && bucket_off(
        tok_cfg_q[p].host_rate, tok_cfg_q[p].host_depth
    ) |-> host_tokens[p] == '0 && qos_hif_allow_o[p] && qos_hif_prio_o[p] == PrioShare);

    a_bg_off_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q && bucket_off(
        tok_cfg_q[p].bg_rate, tok_cfg_q[p].bg_depth
    ) |-> qos_bg_level_o[p] == '0 && qos_bg_full_o[p]);

    // grant class: only a hard partition without tokens is held
    a_held_is_hard :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !qos_hif_allow_o[p] |-> $past(
        csr_qos_part_i[p].hard
    ) && qos_hif_prio_o[p] == PrioExcess);

    a_prio_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        qos_hif_prio_o[p] == PrioShare || qos_hif_prio_o[p] == PrioExcess);
  end

  // Nothing may start on a full bucket in reset
  a_reset_quiet :
  assert property (@(negedge clk_i) rst_ni || (qos_bg_full_o == '0 && qos_bg_level_o == '0));

`ifdef SVR_QOS_GRANT_CHECK
  // ==========================================================================
  // Minimum grant
  // ==========================================================================
  // Valid where every dispatcher grant is reported on hif_disp and a slot is
  // offered every cycle (unit testbench and proof wrapper). A
  // work-conserving partition that wants a slot and holds tokens waits at
  // most NumPart - 1 cycles before its grant is reported.
  localparam int unsigned GrantWait = NumPart;
  localparam int unsigned WaitW = $clog2(GrantWait + 2);

  logic [NumPart-1:0] eligible;
  logic [NumPart-1:0] granted;
  logic [NumPart-1:0][WaitW-1:0] wait_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      eligible[p] = hif_qos_want_i[p] && qos_hif_prio_o[p] == PrioShare && !csr_qos_part_i[p].hard;
      granted[p]  = hif_disp_valid_i && hif_disp_part_i == PartW'(p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (!eligible[p] || granted[p]) begin
          wait_q[p] <= '0;
        end else if (wait_q[p] != '1) begin
          wait_q[p] <= wait_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_grant
    a_min_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eligible[p] && !granted[p] |-> wait_q[p] < WaitW'(GrantWait));
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic host_below_zero;

  assign host_below_zero = $signed(host_tokens[hif_disp_part_i]) < 0;

  c_excess_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    hif_disp_valid_i && qos_hif_prio_o[hif_disp_part_i] == PrioExcess);

  c_held_without_tokens :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (hif_qos_want_i & ~qos_hif_allow_o) != '0);

  c_host_bucket_below_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hif_disp_valid_i && host_below_zero);

  logic [NumPart-1:0] bg_debt;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      bg_debt[p] = $signed(qos_bg_level_o[p]) < 0;
    end
  end

  c_bg_debt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bg_debt != '0);

  c_bg_refund :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bg_charge_valid_i[0] && $signed(
      bg_charge_i[0].lines
  ) < 0);

  c_bg_all_sources :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bg_charge_valid_i == '1);

endmodule

bind svr_qos svr_qos_chk u_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .csr_qos_part_i   (csr_qos_part_i),
    .csr_qos_tok_i    (csr_qos_tok_i),
    .hif_disp_valid_i (hif_disp_valid_i),
    .hif_disp_part_i  (hif_disp_part_i),
    .hif_qos_want_i   (hif_qos_want_i),
    .qos_hif_allow_o  (qos_hif_allow_o),
    .qos_hif_prio_o   (qos_hif_prio_o),
    .bg_charge_valid_i(bg_charge_valid_i),
    .bg_charge_i      (bg_charge_i),
    .qos_bg_level_o   (qos_bg_level_o),
    .qos_bg_full_o    (qos_bg_full_o),
    .host_tokens      (host_tokens)
);
