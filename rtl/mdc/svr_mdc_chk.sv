// ============================================================================
// svr_mdc_chk.sv : assertions for svr_mdc
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     run_q,
    input logic                                     lcmp_mdc_ready_o,
    input logic                                     csr_mdc_clear_ready_o,
    input logic                                     mdc_ldec_valid_o,
    input logic                                     mdc_ldec_ready_i,
    input svr_mop_t                                 mdc_ldec_op_o,
    input logic                                     mdc_msch_valid_o,
    input logic                                     mdc_msch_ready_i,
    input svr_dreq_t                                mdc_msch_req_o,
    input svr_wdata_t                               mdc_msch_wdata_o,
    input logic                                     out_push,
    input logic       [MdcOutCntW-1:0]              out_count,
    input logic                                     s2_valid_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind is checked
    input mdc_req_t                                 s2_req_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [   MdcWays-1:0]              way_pend,
    input logic       [    NumEng-1:0]              pin_valid,
    input logic       [    NumEng-1:0][MdcIdxW-1:0] pin_idx,
    input logic       [    NumEng-1:0]              pin_pend,
    input logic       [   MdcSetW-1:0]              set,
    input logic                                     free_push,
    input logic                                     free_in_ready,
    input logic                                     mdc_alloc_free_valid_o,
    input logic                                     mdc_alloc_free_ready_i,
    input svr_free_t                                mdc_alloc_free_o,
    input logic                                     mdc_alloc_frame_take_o,
    input logic       [     PartW-1:0]              mdc_alloc_frame_part_o,
    input logic       [   NumPart-1:0]              alloc_mdc_frame_valid_i,
    input logic       [   NumPart-1:0][ChunkPtrW-1:0] alloc_mdc_frame_i,
    input logic       [  NumWrTrk-1:0]              hif_mdc_frame_head_i,
    input logic       [  NumWrTrk-1:0]              hif_mdc_frame_member_i,
    input logic       [   NumPart-1:0]              hif_mdc_frame_wait_i,
    input logic       [  NumWrTrk-1:0]              hif_mdc_frame_fail_i,
    input logic       [   NumPart-1:0]              hif_mdc_promo_fail_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tracker and the page are checked
    input mdc_req_t                                 m_req_q,
    input svr_desc_t                                m_desc,
    input mdc_lay_t                                 m_lay,
    input svr_mop_t                                 m_out_mop,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     m_eng,
    input logic                                     mdc_rpk_req_valid_o,
    input logic       [   NumPart-1:0]              rpk_mdc_capfail_i,
    input svr_pgref_t [   NumPart-1:0]              rpk_mdc_capfail_pg_i,
    input logic       [   NumPart-1:0]              tier_mdc_lapfail_i,
    input logic                                     mdc_tier_append_valid_o,
    input svr_pgref_t                               mdc_tier_append_o,
    input logic       [   NumPart-1:0]              tier_mdc_append_ok_i,
    input logic                                     eng_res_valid,
    input logic                                     eng_res_retry,
    input logic                                     mdc_hif_nack_valid_o,
    input svr_nack_t                                mdc_hif_nack_o,
    input logic                                     mdc_tier_promote_valid_o,
    input logic       [   NumPart-1:0]              mdc_tier_force_o,
    input logic                                     mdc_csr_clear_fail_o,
    input logic                                     lk_rsp_valid,
    input svr_ersp_t                                lk_rsp,
    input logic                                     lk_free,
    input svr_free_t                                lk_free_data,
    input svr_free_t                                free_in,
    input logic                                     mdc_eng_rsp_valid_o,
    input svr_ersp_t                                mdc_eng_rsp_o
);

  logic pin_unsettled;

  always_comb begin
    pin_unsettled = 1'b0;
    for (int unsigned g = 0; g < NumEng; g++) begin
      if (pin_valid[g] && !pin_pend[g] && pin_idx[g][MdcIdxW-1:MdcWayW] == set &&
          way_pend[pin_idx[g][MdcWayW-1:0]]) begin
        pin_unsettled = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_ldec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_ldec_valid_o && !mdc_ldec_ready_i |=> mdc_ldec_valid_o && $stable(
      mdc_ldec_op_o
  ))
  else $fatal(1, "%m: a_ldec_hold");

  a_msch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_msch_valid_o && !mdc_msch_ready_i |=>
      mdc_msch_valid_o && $stable(
      mdc_msch_req_o
  ) && $stable(
      mdc_msch_wdata_o
  ))
  else $fatal(1, "%m: a_msch_hold");

  a_msch_full_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_msch_valid_o |-> !mdc_msch_req_o.narrow &&
      (mdc_msch_req_o.write ? mdc_msch_req_o.tag.src == SrcMdcWb && mdc_msch_wdata_o.strb == '1
                            : mdc_msch_req_o.tag.src == SrcMdcFill))
  else $fatal(1, "%m: a_msch_full_line");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !run_q |-> !lcmp_mdc_ready_o && !csr_mdc_clear_ready_o)
  else $fatal(1, "%m: a_no_ready_in_reset");

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> out_count < MdcOutCntW'(MdcOutDepth))
  else $fatal(1, "%m: a_out_room");

  // ==========================================================================
  // Hit stage invariants
  // ==========================================================================
  // A copy read that left its queue at issue always finds its pinned page
  a_copy_no_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_req_q.kind == KindEng && !s2_req_q.block && !s2_req_q.replay |->
      !(eng_res_valid && eng_res_retry))
  else $fatal(1, "%m: a_copy_no_retry");

  // A pinned way is pending only while its lock slot says so
  a_pin_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> !pin_unsettled)
  else $fatal(1, "%m: a_pin_settled");

  // ==========================================================================
  // Tiered-mode requests
  // ==========================================================================
  // Issue reserves room for every free in flight
  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push |-> free_in_ready)
  else $fatal(1, "%m: a_free_room");

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_alloc_free_valid_o && !mdc_alloc_free_ready_i |=>
      mdc_alloc_free_valid_o && $stable(mdc_alloc_free_o))
  else $fatal(1, "%m: a_free_hold");

  // A take leaves one cycle after its decision and reports an offer of that
  // cycle. It never reports the partition or the frame of the take before
  // it, whose offers svr_alloc still shows.
  logic [NumPart-1:0]                offer_valid_q;
  logic [NumPart-1:0][ChunkPtrW-1:0] offer_q;
  logic                              wait_q;
  logic                              head_q;
  logic                              took_q;
  logic [  PartW-1:0]                took_part_q;
  logic [ChunkPtrW-1:0]              took_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= '0;
      offer_q       <= '0;
      wait_q        <= 1'b0;
      head_q        <= 1'b0;
      took_q        <= 1'b0;
      took_part_q   <= '0;
      took_frame_q  <= '0;
    end else begin
      offer_valid_q <= alloc_mdc_frame_valid_i;
      offer_q       <= alloc_mdc_frame_i;
      wait_q        <= hif_mdc_frame_wait_i[m_req_q.cop.lop.part];
      head_q        <= hif_mdc_frame_head_i[m_req_q.cop.lop.trk[WrTrkW-1:0]];
      took_q        <= mdc_alloc_frame_take_o;
      took_part_q   <= mdc_alloc_frame_part_o;
      took_frame_q  <= offer_q[mdc_alloc_frame_part_o];
    end
  end

  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_alloc_frame_take_o |-> offer_valid_q[mdc_alloc_frame_part_o])
  else $fatal(1, "%m: a_take_offered");

  a_take_hidden :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_alloc_frame_take_o && took_q |-> mdc_alloc_frame_part_o != took_part_q &&
                                         offer_q[mdc_alloc_frame_part_o] != took_frame_q)
  else $fatal(1, "%m: a_take_hidden");

  // while writes of a partition are parked for a frame, only the oldest
  // takes one
  a_take_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_alloc_frame_take_o && wait_q |-> head_q)
  else $fatal(1, "%m: a_take_head");

  // An append was decided with the room shown in the cycle before it leaves,
  // and two appends in a row never go to the same ring
  logic [NumPart-1:0] append_ok_q;
  logic               append_valid_q;
  logic [  PartW-1:0] append_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_ok_q    <= '0;
      append_valid_q <= 1'b0;
      append_part_q  <= '0;
    end else begin
      append_ok_q    <= tier_mdc_append_ok_i;
      append_valid_q <= mdc_tier_append_valid_o;
      append_part_q  <= mdc_tier_append_o.part;
    end
  end

  a_append_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_tier_append_valid_o |-> append_ok_q[mdc_tier_append_o.part])
  else $fatal(1, "%m: a_append_room");

  a_append_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_tier_append_valid_o && append_valid_q |-> mdc_tier_append_o.part != append_part_q)
  else $fatal(1, "%m: a_append_apart");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic nack_taken;
  logic space_write;

  assign nack_taken = mdc_hif_nack_valid_o;
  assign space_write = mdc_ldec_valid_o && mdc_ldec_ready_i &&
                       mdc_ldec_op_o.lop.op == LopWrite && mdc_ldec_op_o.err == ErrSpace;

  // refusals, by cause
  c_nack_mshr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    nack_taken && mdc_hif_nack_o.cause == NackMshr);

  c_nack_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    nack_taken && mdc_hif_nack_o.cause == NackFrame);

  c_nack_move :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    nack_taken && mdc_hif_nack_o.cause == NackMove);

  c_nack_repack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    nack_taken && mdc_hif_nack_o.cause == NackRepack);

  c_nack_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    nack_taken && mdc_hif_nack_o.cause == NackRing);

  // SLVERR for space: a page without storage waited for a frame, a page
  // with chunks lost its repack for capacity or waited on its promotion
  c_space_frame_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    space_write && mdc_ldec_op_o.desc.chunk[0] == '0);

  c_space_stored :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    space_write && mdc_ldec_op_o.desc.chunk[0] != '0);

  // tiering requests and reports
  c_force_sweep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mdc_tier_force_o != '0);

  c_lap_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tier_mdc_lapfail_i != '0);

  c_capacity_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rpk_mdc_capfail_i != '0);

  c_promote_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mdc_tier_promote_valid_o);

  c_repack_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mdc_rpk_req_valid_o);

  c_clear_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mdc_csr_clear_fail_o);

  // a copy read held at its queue head while the pinned way still fills
  c_copy_pin_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_req_q.kind == KindEng && s2_req_q.cop.lop.op == LopCopyRd &&
      pin_pend[s2_req_q.eng]);

  // ==========================================================================
  // Capacity refusal of a repack page
  // ==========================================================================
  // Flags and pages as the modify slot holds them, a cycle after svr_rpk
  logic       [NumPart-1:0] capfail_q;
  svr_pgref_t [NumPart-1:0] capfail_pg_q;
  logic                     capfail_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capfail_q    <= '0;
      capfail_pg_q <= '0;
    end else begin
      capfail_q    <= rpk_mdc_capfail_i;
      capfail_pg_q <= rpk_mdc_capfail_pg_i;
    end
  end

  assign capfail_hit = capfail_q[m_desc.part] &&
      capfail_pg_q[m_desc.part].region == m_req_q.cop.lop.region &&
      capfail_pg_q[m_desc.part].page == m_req_q.cop.lop.page;

  // A write to a page with storage is refused for space only after its own
  // repack aborted for capacity or a lap marked on its owner's waiting
  // promotion freed nothing
  a_capfail_own_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push && !m_eng && m_req_q.cop.lop.op == LopWrite && !m_desc.tier &&
      m_lay.chunks != '0 && m_out_mop.err == ErrSpace |->
      capfail_hit || hif_mdc_promo_fail_i[m_desc.part])
  else $fatal(1, "%m: a_capfail_own_page");

  // A first write is refused for space only once it is parked for a frame
  // and its marked lap freed nothing
  a_space_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push && !m_eng && m_req_q.cop.lop.op == LopWrite && !m_desc.tier &&
      m_lay.chunks == '0 && m_out_mop.err == ErrSpace |->
      hif_mdc_frame_member_i[m_req_q.cop.lop.trk[WrTrkW-1:0]] &&
      hif_mdc_frame_fail_i[m_req_q.cop.lop.trk[WrTrkW-1:0]])
  else $fatal(1, "%m: a_space_parked");

  // No repack is asked again for the page whose repack aborted for capacity
  a_capfail_no_repack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdc_rpk_req_valid_o |-> !$past(
      capfail_hit
  ))
  else $fatal(1, "%m: a_capfail_no_repack");

  // ==========================================================================
  // Frees of all-zero pages
  // ==========================================================================
  // The sweep counts the frame of an all-zero page itself from the answer
  // EngFreed until svr_alloc reports the free. The free must therefore be
  // queued by the time the answer leaves, and svr_alloc must not take it
  // before that cycle. A shadow of the free queue marks such a free until
  // its answer has left.
  localparam int unsigned ShadowW = $clog2(MdcFreeDepth);

  logic                    zero_answer;
  logic                    zero_push;
  logic                    free_pop;
  logic [MdcFreeDepth-1:0] unanswered_q;
  logic [     ShadowW-1:0] shadow_head_q;
  logic [     ShadowW-1:0] shadow_tail_q;
  logic                    last_zero_q;
  logic [     ShadowW-1:0] last_pos_q;

  assign zero_answer = mdc_eng_rsp_valid_o && mdc_eng_rsp_o.status == EngFreed;
  assign zero_push   = free_push && lk_free;
  assign free_pop    = mdc_alloc_free_valid_o && mdc_alloc_free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q  <= '0;
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      last_zero_q   <= 1'b0;
      last_pos_q    <= '0;
    end else begin
      if (zero_answer && last_zero_q) begin
        unanswered_q[last_pos_q] <= 1'b0;
      end
      if (free_push) begin
        unanswered_q[shadow_tail_q] <= zero_push;
        shadow_tail_q               <= shadow_tail_q + 1'b1;
      end
      if (free_pop) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      last_zero_q <= zero_push;
      last_pos_q  <= shadow_tail_q;
    end
  end

  // The answer EngFreed is formed in the cycle its free is queued
  a_zero_free_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_rsp_valid && lk_rsp.status == EngFreed |->
      zero_push && free_in_ready && free_in == lk_free_data)
  else $fatal(1, "%m: a_zero_free_pushed");

  // and leaves in the next cycle
  a_zero_free_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_zero_q |-> zero_answer)
  else $fatal(1, "%m: a_zero_free_answered");

  // svr_alloc takes the free in the cycle of its answer at the earliest
  a_zero_free_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_pop && unanswered_q[shadow_head_q] |-> zero_answer && last_zero_q &&
                                                last_pos_q == shadow_head_q)
  else $fatal(1, "%m: a_zero_free_order");

  c_zero_free_now :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    free_pop && unanswered_q[shadow_head_q] && zero_answer);

  c_zero_free_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    zero_push && mdc_alloc_free_valid_o && !mdc_alloc_free_ready_i);

endmodule

bind svr_mdc svr_mdc_chk u_mdc_chk (.*);
