// ============================================================================
// svr_mdc_issue_fv.sv : host-first issue proof harness
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the proof samples the reset
module svr_mdc_issue_fv
  import svr_pkg::*;
  import svr_mdc_pkg::*;
#(
    parameter int unsigned HostWait    = 2,
    parameter int unsigned EngWaitLess = 0,
    parameter int unsigned EveryMin    = 0
) (
    input logic clk_i,

    // sources
    input logic                     lcmp_valid_i,
    input svr_cop_t                 lcmp_op_i,
    input logic                     rp_valid_i,
    input mdc_req_t                 rp_req_i,
    input logic     [   NumEng-1:0] eng_want_i,
    input mdc_req_t [   NumEng-1:0] eng_req_i,
    input logic     [   NumEng-1:0] eng_frees_i,
    input logic                     int_valid_i,
    input mdc_req_t                 int_req_i,
    input logic     [EngEveryW-1:0] eng_every_i,

    // operations in flight and room behind issue, free
    input logic                       s1_valid_i,
    input mdc_req_t                   s1_req_i,
    input logic                       s2_valid_i,
    input mdc_req_t                   s2_req_i,
    input logic                       s3_valid_i,
    input mdc_req_t                   s3_req_i,
    input mdc_act_t                   s3_act_i,
    input logic                       s4_valid_i,
    input mdc_req_t                   s4_req_i,
    input mdc_act_t                   s4_act_i,
    input logic                       m_valid_i,
    input mdc_req_t                   m_req_i,
    input mdc_act_t                   m_act_i,
    input logic                       s3_held_i,
    input logic                       s4_held_i,
    input logic                       tag_busy_i,
    input logic     [      MdcUpdW:0] avail_i,
    input logic     [ MdcOutCntW-1:0] out_count_i,
    input logic     [MdcFreeCntW-1:0] free_count_i
);

  localparam int unsigned CountW = EngEveryW + 1;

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

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  logic                  lcmp_ready;
  logic                  rp_take;
  logic     [NumEng-1:0] eng_take;
  logic                  int_take;
  logic                  run;
  logic                  room_ok;
  logic                  issue;
  mdc_req_t              s0_req;

  svr_mdc_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lcmp_mdc_valid_i(lcmp_valid_i),
      .lcmp_mdc_ready_o(lcmp_ready),
      .lcmp_mdc_op_i   (lcmp_op_i),
      .rp_valid_i      (rp_valid_i),
      .rp_req_i        (rp_req_i),
      .rp_take_o       (rp_take),
      .eng_want_i      (eng_want_i),
      .eng_req_i       (eng_req_i),
      .eng_frees_i     (eng_frees_i),
      .eng_take_o      (eng_take),
      .int_valid_i     (int_valid_i),
      .int_req_i       (int_req_i),
      .int_take_o      (int_take),
      .eng_every_i     (eng_every_i),
      .s1_valid_i      (s1_valid_i),
      .s1_req_i        (s1_req_i),
      .s2_valid_i      (s2_valid_i),
      .s2_req_i        (s2_req_i),
      .s3_valid_i      (s3_valid_i),
      .s3_req_i        (s3_req_i),
      .s3_act_i        (s3_act_i),
      .s4_valid_i      (s4_valid_i),
      .s4_req_i        (s4_req_i),
      .s4_act_i        (s4_act_i),
      .m_valid_i       (m_valid_i),
      .m_req_i         (m_req_i),
      .m_act_i         (m_act_i),
      .s3_held_i       (s3_held_i),
      .s4_held_i       (s4_held_i),
      .tag_busy_i      (tag_busy_i),
      .avail_i         (avail_i),
      .out_count_i     (out_count_i),
      .free_count_i    (free_count_i),
      .run_o           (run),
      .room_ok_o       (room_ok),
      .issue_o         (issue),
      .s0_req_o        (s0_req)
  );

  // A host operation stays offered until it is taken
  logic host_held_q;
  logic host_take;

  assign host_take = lcmp_valid_i && lcmp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_held_q <= 1'b0;
    end else begin
      host_held_q <= lcmp_valid_i && !lcmp_ready;
    end
  end

  m_host_held :
  assume property (@(posedge clk_i) !rst_ni || !host_held_q || lcmp_valid_i);

  // only the tightened engine bound narrows ENG_EVERY
  m_every_min :
  assume property (@(posedge clk_i) eng_every_i >= EngEveryW'(EveryMin));

  // ==========================================================================
  // Slot counts
  // ==========================================================================
  logic              eng_any;
  logic [CountW-1:0] host_wait_q;
  logic [CountW-1:0] since_eng_q;

  assign eng_any = |eng_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wait_q <= '0;
    end else if (!lcmp_valid_i || host_take) begin
      host_wait_q <= '0;
    end else if (issue && !rp_take && host_wait_q != '1) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_eng_q <= '1;
    end else if (eng_any) begin
      since_eng_q <= '0;
    end else if (issue && since_eng_q != '1) begin
      since_eng_q <= since_eng_q + 1'b1;
    end
  end

  // ==========================================================================
  // Host first
  // ==========================================================================
  a_host_first :
  assert property (@(posedge clk_i) !rst_ni || host_wait_q <= CountW'(HostWait));

  // ENG_EVERY as the issue stage holds it, one cycle after its input
  logic [EngEveryW-1:0] every_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      every_held_q <= '0;
    end else begin
      every_held_q <= eng_every_i;
    end
  end

  a_eng_every :
  assert property (@(posedge clk_i) !rst_ni || !(eng_any && lcmp_valid_i &&
                                                 every_held_q > EngEveryW'(1)) ||
                   since_eng_q >= CountW'(every_held_q) - 1'b1);

  logic [NumEng+2:0] takes;

  assign takes = {rp_take, eng_take, int_take, host_take};

  a_one_source :
  assert property (@(posedge clk_i) !rst_ni || (takes & (takes - 1'b1)) == '0);

  // An engine that keeps wanting is passed by at most NumEng - 1 others
  logic [NumEng-1:0][CountW-1:0] passed_q;

  for (genvar e = 0; e < NumEng; e++) begin : g_turn
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[e] <= '0;
      end else if (!eng_want_i[e] || eng_frees_i[e] || eng_take[e]) begin
        passed_q[e] <= '0;
      end else if (eng_any && passed_q[e] != '1) begin
        passed_q[e] <= passed_q[e] + 1'b1;
      end
    end

    a_eng_turn :
    assert property (@(posedge clk_i) !rst_ni || passed_q[e] <= CountW'(NumEng - 1));
  end

  // ==========================================================================
  // Engine queue head
  // ==========================================================================
  // An engine that keeps wanting a slot, with room for its free, issues
  // within NumEng * ENG_EVERY + 1 slots other than replays, its own included,
  // or within 2 * NumEng + 2 slots at ENG_EVERY 0 and 1. The count starts
  // again when ENG_EVERY changes.
  localparam int unsigned EngWaitW = CountW + 2;

  logic [EngEveryW-1:0]               every_q;
  logic                               every_same;
  logic [ EngWaitW-1:0]               eng_wait_max;
  logic [   NumEng-1:0][EngWaitW-1:0] eng_wait_q;

  always_ff @(posedge clk_i) begin
    every_q <= every_held_q;
  end

  assign every_same = every_q == every_held_q;
  assign eng_wait_max = every_held_q > EngEveryW'(1) ?
      EngWaitW'(NumEng) * EngWaitW'(every_held_q) + 1'b1 - EngWaitW'(EngWaitLess) :
      EngWaitW'(2 * NumEng + 2 - EngWaitLess);

  for (genvar e = 0; e < NumEng; e++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_wait_q[e] <= '0;
      end else if (!eng_want_i[e] || eng_frees_i[e] || eng_take[e] || !every_same) begin
        eng_wait_q[e] <= '0;
      end else if (issue && !rp_take && eng_wait_q[e] != '1) begin
        eng_wait_q[e] <= eng_wait_q[e] + 1'b1;
      end
    end

    // slots that passed the engine, so its own slot is the next at the latest
    a_eng_wait :
    assert property (@(posedge clk_i) !rst_ni || !every_same || eng_wait_q[e] < eng_wait_max);
  end

  c_host_wait_max :
  cover property (@(posedge clk_i) rst_ni && host_wait_q == CountW'(HostWait));

  c_eng_every_max :
  cover property (@(posedge clk_i) rst_ni && eng_any && lcmp_valid_i &&
                  eng_every_i == EngEveryW'(15));

endmodule
