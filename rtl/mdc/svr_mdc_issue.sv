// ============================================================================
// svr_mdc_issue.sv : descriptor cache issue stage
// ============================================================================

module svr_mdc_issue
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // svr_lcmp
    input  logic     lcmp_mdc_valid_i,
    output logic     lcmp_mdc_ready_o,
    input  svr_cop_t lcmp_mdc_op_i,

    // replay engine, engine queues and internal operations
    input  logic                  rp_valid_i,
    input  mdc_req_t              rp_req_i,
    output logic                  rp_take_o,
    input  logic     [NumEng-1:0] eng_want_i,
    input  mdc_req_t [NumEng-1:0] eng_req_i,
    input  logic     [NumEng-1:0] eng_frees_i,
    output logic     [NumEng-1:0] eng_take_o,
    input  logic                  int_valid_i,
    input  mdc_req_t              int_req_i,
    output logic                  int_take_o,

    // one engine slot in every eng_every_i while a host operation waits
    input logic [EngEveryW-1:0] eng_every_i,

    // operations in flight
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind, op and write flag are looked at
    input logic     s1_valid_i,
    input mdc_req_t s1_req_i,
    input logic     s2_valid_i,
    input mdc_req_t s2_req_i,
    input logic     s3_valid_i,
    input mdc_req_t s3_req_i,
    input mdc_act_t s3_act_i,
    input logic     s4_valid_i,
    input mdc_req_t s4_req_i,
    input mdc_act_t s4_act_i,
    input logic     m_valid_i,
    input mdc_req_t m_req_i,
    input mdc_act_t m_act_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     s3_held_i,
    input logic     s4_held_i,

    // room behind issue
    input logic                   tag_busy_i,
    input logic [      MdcUpdW:0] avail_i,
    input logic [ MdcOutCntW-1:0] out_count_i,
    input logic [MdcFreeCntW-1:0] free_count_i,

    // issued operation
    output logic     run_o,
    output logic     room_ok_o,
    output logic     issue_o,
    output mdc_req_t s0_req_o
);

  localparam int unsigned NumOther = NumEng + 1;  // the engines, then internal operations
  localparam int unsigned OtherW = $clog2(NumOther);
  localparam logic [OtherW-1:0] OtherInt = OtherW'(NumEng);

  logic                       run_q;
  logic                       int_turn_q;
  logic                       host_take;
  mdc_req_t                   host_req;
  logic                       rp_take;
  logic                       credit_ok;
  logic                       room_ok;
  logic     [      MdcUpdW:0] alloc_inflight;
  logic     [ MdcOutCntW-1:0] inflight;
  logic     [MdcFreeCntW-1:0] free_inflight;
  logic                       free_room;
  logic                       base_ok;
  logic                       rp_ok;
  logic                       int_frees;
  logic     [     NumEng-1:0] eng_ok;
  logic                       every_on;
  logic                       eng_slot;
  logic     [  EngEveryW-1:0] since_eng_q;
  logic     [  EngEveryW-1:0] eng_every_q;
  logic     [   NumOther-1:0] oth_ok;
  logic     [   NumOther-1:0] oth_first;
  logic                       oth_valid;
  logic                       oth_first_any;
  logic                       oth_take;
  logic                       eng_any_ok;
  logic                       eng_take;
  logic     [     OtherW-1:0] oth_pick;
  logic     [     OtherW-1:0] oth_ptr_q;
  mdc_req_t                   oth_req;

  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and op are looked at
  function automatic logic may_free(input mdc_req_t req);
    return (req.kind == KindClear && req.tiered) ||
           (req.kind == KindEng && req.cop.lop.op == LopAge);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Room behind issue
  // ==========================================================================
  // Every source is held off while the output FIFO could not take all the
  // operations in flight, or while the update buffer could not take one more
  // new descriptor, so the stages behind issue never stall.
  always_comb begin
    host_req      = '0;
    host_req.kind = KindHost;
    host_req.cop  = lcmp_mdc_op_i;
  end

  assign inflight = MdcOutCntW'(s1_valid_i) + MdcOutCntW'(s2_valid_i) +
                    MdcOutCntW'(s3_valid_i) + MdcOutCntW'(s4_valid_i) + MdcOutCntW'(m_valid_i);
  assign credit_ok = out_count_i + inflight < MdcOutCntW'(MdcOutDepth);

  // Every operation in S1 or S2 may still take or hold an entry, a write
  // behind S2 takes one unless it holds its own, and one is kept for the
  // operation being issued.
  assign alloc_inflight = (MdcUpdW + 1)'(s1_valid_i) + (MdcUpdW + 1)'(s2_valid_i) +
                          (MdcUpdW + 1)'(s3_valid_i && s3_act_i.wr && !s3_held_i) +
                          (MdcUpdW + 1)'(s4_valid_i && s4_act_i.wr && !s4_held_i) +
                          (MdcUpdW + 1)'(m_valid_i && m_act_i.wr);
  assign room_ok = avail_i > alloc_inflight;

  // An operation that may free storage is issued only with room for its
  // free, counting those between issue and the modify slot.
  assign free_inflight = MdcFreeCntW'(s1_valid_i && may_free(s1_req_i)) +
                         MdcFreeCntW'(s2_valid_i && may_free(s2_req_i)) +
                         MdcFreeCntW'(s3_valid_i && may_free(s3_req_i)) +
                         MdcFreeCntW'(s4_valid_i && may_free(s4_req_i)) +
                         MdcFreeCntW'(m_valid_i && may_free(m_req_i));
  assign free_room = free_count_i + free_inflight < MdcFreeCntW'(MdcFreeDepth);

  // ==========================================================================
  // Source selection
  // ==========================================================================
  // Replays always go first. Internal operations take the slot after every
  // host slot, so fills and write-backs that host operations wait on keep
  // their turn. A copy-engine operation (the sweep's look-ups included)
  // passes a waiting host operation only once eng_every_i - 1 slots other
  // than replays have gone by since the last engine slot. At 0 and 1 the
  // engines share the internal operations' turn instead.
  assign base_ok = run_q && !tag_busy_i && credit_ok && room_ok;
  assign rp_ok = !may_free(rp_req_i) || free_room;
  assign int_frees = may_free(int_req_i);
  assign every_on = eng_every_q > EngEveryW'(1);
  assign eng_slot = every_on ? since_eng_q >= eng_every_q - 1'b1 : int_turn_q;

  for (genvar e = 0; e < NumEng; e++) begin : g_eng_ok
    assign eng_ok[e] = eng_want_i[e] && (!eng_frees_i[e] || free_room);
  end

  // Sources that may take the slot from a waiting host operation, and
  // those that may take a slot nobody else wants. The host ready is formed
  // from the first set alone, so it never depends on the host valid.
  assign oth_first = {
    int_valid_i && (!int_frees || free_room) && int_turn_q, eng_ok & {NumEng{eng_slot}}
  };
  assign oth_ok = lcmp_mdc_valid_i ? oth_first : {int_valid_i && (!int_frees || free_room), eng_ok};
  assign oth_first_any = |oth_first;
  assign oth_valid = |oth_ok;
  assign eng_any_ok = |oth_ok[NumEng-1:0];

  // engines and internal sources in turn, from the one after the last taken
  always_comb begin
    oth_pick = oth_ptr_q;
    for (int k = NumOther - 1; k >= 0; k--) begin
      logic [OtherW:0] c;
      c = (OtherW + 1)'(oth_ptr_q) + (OtherW + 1)'(unsigned'(k));
      c = c >= (OtherW + 1)'(NumOther) ? c - (OtherW + 1)'(NumOther) : c;
      if (oth_ok[c[OtherW-1:0]]) begin
        oth_pick = c[OtherW-1:0];
      end
    end
  end

  assign oth_req = oth_pick == OtherInt ? int_req_i : eng_req_i[oth_pick[EngW-1:0]];

  assign rp_take    = base_ok && rp_valid_i && rp_ok;
  assign oth_take   = base_ok && !rp_valid_i && oth_valid;
  assign int_take_o = oth_take && oth_pick == OtherInt;
  assign eng_take   = oth_take && oth_pick != OtherInt;

  for (genvar e = 0; e < NumEng; e++) begin : g_eng_take
    assign eng_take_o[e] = eng_take && oth_pick == OtherW'(e);
  end

  assign lcmp_mdc_ready_o = base_ok && !rp_valid_i && !oth_first_any;
  assign host_take = lcmp_mdc_valid_i && lcmp_mdc_ready_o;
  assign issue_o = rp_take || oth_take || host_take;
  assign s0_req_o = rp_take ? rp_req_i : oth_take ? oth_req : host_req;

  assign rp_take_o = rp_take;
  assign run_o = run_q;
  assign room_ok_o = room_ok;

  // ==========================================================================
  // Turn registers
  // ==========================================================================
  // Ready outputs stay low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // An engine slot also ends the turn. Were the turn kept, an internal
  // operation could follow an engine slot and a second engine slot follow
  // that, and the host would wait three slots.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_turn_q <= 1'b0;
    end else if (host_take) begin
      int_turn_q <= 1'b1;
    end else if (oth_take) begin
      int_turn_q <= 1'b0;
    end
  end

  // ENG_EVERY is registered here so that the host ready never follows the
  // register port of svr_csr in the same cycle. Ready is low in the first
  // cycle after reset, when the reset value would still be in use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_every_q <= '0;
    end else begin
      eng_every_q <= eng_every_i;
    end
  end

  // Slots since the last engine slot, saturating. Replay slots are not
  // counted, so a replay between two engine slots never shortens the wait
  // of the host operation behind them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_eng_q <= '1;
    end else if (eng_take) begin
      since_eng_q <= '0;
    end else if ((oth_take || host_take) && since_eng_q != '1) begin
      since_eng_q <= since_eng_q + 1'b1;
    end
  end

  // An internal operation taken while no engine could go leaves the turn
  // where it was. Were it moved back to engine 0, engine 0 would win every
  // engine slot that follows an internal slot, and the other engines would
  // wait for as long as engine 0 has work.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oth_ptr_q <= '0;
    end else if (eng_take) begin
      oth_ptr_q <= oth_pick + 1'b1;
    end else if (int_take_o && eng_any_ok) begin
      oth_ptr_q <= '0;
    end
  end

endmodule
