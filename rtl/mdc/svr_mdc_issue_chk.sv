// ============================================================================
// svr_mdc_issue_chk.sv : host-first issue checks
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_issue_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 lcmp_mdc_valid_i,
    input logic                 lcmp_mdc_ready_o,
    input logic                 rp_take_o,
    input logic [   NumEng-1:0] eng_want_i,
    input logic [   NumEng-1:0] eng_frees_i,
    input logic [   NumEng-1:0] eng_take_o,
    input logic                 int_valid_i,
    input logic                 int_take_o,
    input logic [EngEveryW-1:0] eng_every_i,
    input logic                 issue_o
);

  // Slots that pass a waiting host operation, replays aside
  localparam int unsigned HostWaitMax = 2;
  localparam int unsigned CountW = EngEveryW + 1;

  logic                          host_take;
  logic                          eng_take;
  logic [CountW-1:0]             host_wait_q;
  logic [CountW-1:0]             since_eng_q;
  logic [NumEng-1:0][CountW-1:0] passed_q;

  assign host_take = lcmp_mdc_valid_i && lcmp_mdc_ready_o;
  assign eng_take  = |eng_take_o;

  // ==========================================================================
  // Independent counts
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wait_q <= '0;
    end else if (!lcmp_mdc_valid_i || host_take) begin
      host_wait_q <= '0;
    end else if (issue_o && !rp_take_o && host_wait_q != '1) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_eng_q <= '1;
    end else if (eng_take) begin
      since_eng_q <= '0;
    end else if (issue_o && since_eng_q != '1) begin
      since_eng_q <= since_eng_q + 1'b1;
    end
  end

  // other engines taken while an engine keeps wanting
  for (genvar e = 0; e < NumEng; e++) begin : g_passed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[e] <= '0;
      end else if (!eng_want_i[e] || eng_frees_i[e] || eng_take_o[e]) begin
        passed_q[e] <= '0;
      end else if (eng_take && passed_q[e] != '1) begin
        passed_q[e] <= passed_q[e] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slot rules
  // ==========================================================================
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rp_take_o, eng_take_o, int_take_o, host_take}
  ))
  else $fatal(1, "%m: a_one_source");

  a_take_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (eng_take_o & ~eng_want_i) == '0 && (!int_take_o || int_valid_i))
  else $fatal(1, "%m: a_take_wanted");

  // A waiting host operation leaves within HostWaitMax slots not taken by
  // replays, which are older host operations themselves
  a_host_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_wait_q <= CountW'(HostWaitMax))
  else $fatal(1, "%m: a_host_first");

  // While a host operation waits, an engine takes at most one slot in
  // every eng_every_i
  a_eng_every :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_take && lcmp_mdc_valid_i && eng_every_i > EngEveryW'(1) |->
      since_eng_q >= CountW'(eng_every_i) - 1'b1)
  else $fatal(1, "%m: a_eng_every");

  // Engines take their slots in turn
  for (genvar e = 0; e < NumEng; e++) begin : g_turn
    a_eng_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q[e] <= CountW'(NumEng - 1))
    else $fatal(1, "%m: a_eng_turn");
  end

  // An engine that keeps wanting a slot, with room for its free, is taken
  // within NumEng * ENG_EVERY + 1 slots other than replays, or within
  // 2 * NumEng + 2 slots at ENG_EVERY 0 and 1, counted from the last change
  // of ENG_EVERY
  localparam int unsigned EngWaitW = CountW + 2;

  logic [EngEveryW-1:0]               every_q;
  logic                               every_same;
  logic [ EngWaitW-1:0]               eng_wait_max;
  logic [   NumEng-1:0][EngWaitW-1:0] eng_wait_q;
  logic                               slot;

  assign slot = issue_o && !rp_take_o;
  assign every_same = every_q == eng_every_i;
  assign eng_wait_max = eng_every_i > EngEveryW'(1) ?
      EngWaitW'(NumEng) * EngWaitW'(eng_every_i) + 1'b1 : EngWaitW'(2 * NumEng + 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      every_q <= '0;
    end else begin
      every_q <= eng_every_i;
    end
  end

  for (genvar e = 0; e < NumEng; e++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_wait_q[e] <= '0;
      end else if (!eng_want_i[e] || eng_frees_i[e] || eng_take_o[e] || !every_same) begin
        eng_wait_q[e] <= '0;
      end else if (slot && eng_wait_q[e] != '1) begin
        eng_wait_q[e] <= eng_wait_q[e] + 1'b1;
      end
    end

    a_eng_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      every_same |-> eng_wait_q[e] < eng_wait_max)
    else $fatal(1, "%m: a_eng_wait");
  end

  c_eng_passes_host :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    eng_take && lcmp_mdc_valid_i && eng_every_i > EngEveryW'(1));

  c_host_wait_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_wait_q == CountW'(HostWaitMax));

endmodule

// The checker takes ENG_EVERY as the issue logic holds it, a cycle after svr_csr
bind svr_mdc_issue svr_mdc_issue_chk u_mdc_issue_chk (
    .*,
    .eng_every_i(eng_every_q)
);
