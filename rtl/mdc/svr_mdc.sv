// ============================================================================
// svr_mdc.sv : non-blocking descriptor cache
// ============================================================================

module svr_mdc
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // svr_lcmp
    input  logic     lcmp_mdc_valid_i,
    output logic     lcmp_mdc_ready_o,
    input  svr_cop_t lcmp_mdc_op_i,

    // svr_ldec
    output logic     mdc_ldec_valid_o,
    input  logic     mdc_ldec_ready_i,
    output svr_mop_t mdc_ldec_op_o,

    // svr_hif
    output logic      mdc_hif_nack_valid_o,
    output svr_nack_t mdc_hif_nack_o,
    output logic      mdc_hif_wake_o,

    // svr_msch
    output logic       mdc_msch_valid_o,
    input  logic       mdc_msch_ready_i,
    output svr_dreq_t  mdc_msch_req_o,
    output svr_wdata_t mdc_msch_wdata_o,
    input  logic       msch_rd_valid_i,
    input  svr_drd_t   msch_rd_i,
    input  logic       msch_wr_valid_i,
    input  svr_dwr_t   msch_wr_i,

    // svr_csr
    input  svr_part_cfg_t [ NumPart-1:0] csr_mdc_part_i,
    input  logic                         csr_mdc_walk_req_i,
    input  logic                         csr_mdc_walk_inval_i,
    input  logic          [MemLineW-1:0] csr_mdc_walk_lo_i,
    input  logic          [MemLineW-1:0] csr_mdc_walk_hi_i,
    output logic                         mdc_csr_walk_done_o,
    input  logic                         csr_mdc_clear_valid_i,
    output logic                         csr_mdc_clear_ready_o,
    input  logic          [MemLineW-1:0] csr_mdc_clear_line_i,
    input  svr_mode_e                    csr_mdc_clear_mode_i,
    output logic                         mdc_csr_clear_done_o,
    output logic                         mdc_csr_clear_fail_o,
    output logic                         mdc_csr_err_valid_o,
    output svr_err_t                     mdc_csr_err_o,

    // copy engines
    input  logic      [NumEng-1:0] eng_mdc_valid_i,
    output logic      [NumEng-1:0] eng_mdc_ready_o,
    input  svr_eop_t  [NumEng-1:0] eng_mdc_op_i,
    input  svr_desc_t [NumEng-1:0] eng_mdc_stage_i,
    output logic                   mdc_eng_rsp_valid_o,
    output svr_ersp_t              mdc_eng_rsp_o,

    // tiered pool
    /* verilator lint_off UNUSEDSIGNAL */  // pool bounds belong to svr_alloc
    input  svr_pool_cfg_t                        csr_mdc_pool_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NumPart-1:0]                alloc_mdc_frame_valid_i,
    input  logic          [NumPart-1:0][ChunkPtrW-1:0] alloc_mdc_frame_i,
    output logic                                       mdc_alloc_frame_take_o,
    output logic          [  PartW-1:0]                mdc_alloc_frame_part_o,
    output logic                                       mdc_alloc_free_valid_o,
    input  logic                                       mdc_alloc_free_ready_i,
    output svr_free_t                                  mdc_alloc_free_o,

    // svr_tier and svr_rpk
    output logic                      mdc_tier_append_valid_o,
    output svr_pgref_t                mdc_tier_append_o,
    input  logic       [NumPart-1:0] tier_mdc_append_ok_i,
    output logic                      mdc_tier_promote_valid_o,
    output svr_pgref_t                mdc_tier_promote_o,
    output logic       [NumPart-1:0] mdc_tier_force_o,
    input  logic       [NumPart-1:0] tier_mdc_lapfail_i,
    output logic                      mdc_rpk_req_valid_o,
    output svr_pgref_t                mdc_rpk_req_o,
    input  logic       [NumPart-1:0] rpk_mdc_capfail_i
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // issue
  logic                                         int_valid;
  mdc_req_t                                     int_req;
  logic                                         int_take;
  mdc_ires_t                                    int_res;
  logic                                         rp_valid;
  mdc_req_t                                     rp_req;
  logic                                         rp_take;
  logic                                         host_take;
  logic                                         issue;
  mdc_req_t                                     host_req;
  mdc_req_t                                     s0_req;
  logic                                         int_turn_q;
  logic                                         run_q;
  logic                                         tag_busy;
  logic                                         credit_ok;
  logic                                         room_ok;
  logic      [     MdcUpdW:0]                   avail;
  logic      [     MdcUpdW:0]                   alloc_inflight;
  logic      [MdcOutCntW-1:0]                   out_count;
  logic      [MdcOutCntW-1:0]                   inflight;

  // stages
  logic                                         s1_valid_q;
  mdc_req_t                                     s1_req_q;
  logic                                         s2_valid_q;
  mdc_req_t                                     s2_req_q;
  logic                                         s3_valid_q;
  mdc_req_t                                     s3_req_q;
  mdc_act_t                                     s3_act_q;
  logic                                         s4_valid_q;
  mdc_req_t                                     s4_req_q;
  mdc_act_t                                     s4_act_q;
  logic                                         m_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the modify slot needs only part of the op
  mdc_req_t                                     m_req_q;
  mdc_act_t                                     m_act_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         s3_held;
  logic                                         s4_held;
  /* verilator lint_off UNUSEDSIGNAL */  // a modify-slot write counts whether it holds or not
  logic                                         m_held;
  /* verilator lint_on UNUSEDSIGNAL */

  // hit stage
  /* verilator lint_off UNUSEDSIGNAL */  // address fields belong to svr_ldec
  svr_lop_t                                     lop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   MdcSetW-1:0]                   s1_set;
  logic      [   MdcSetW-1:0]                   set;
  logic      [   MdcTagW-1:0]                   tag;
  logic      [   MdcWays-1:0][     MdcTagW-1:0] way_tag;
  logic      [   MdcWays-1:0]                   way_valid;
  logic      [   MdcWays-1:0]                   way_pend;
  logic      [   MdcWays-1:0]                   way_dirty;
  logic      [   MdcWays-1:0]                   way_pin;
  logic                                         victim_ok;
  logic      [   MdcWayW-1:0]                   victim_way;
  logic      [   MdcWays-1:0]                   hit_vec;
  logic                                         hit;
  logic                                         hit_pend;
  logic      [   MdcWayW-1:0]                   hit_way;
  logic      [   MdcWays-1:0]                   walk_cand;
  logic                                         walk_any;
  logic      [   MdcWayW-1:0]                   walk_way;
  logic                                         walk_inval;
  logic      [  MemLineW-1:0]                   walk_lo;
  logic      [  MemLineW-1:0]                   walk_hi;
  logic      [   MdcWays-1:0]                   walk_mask;
  logic                                         managed_host;
  logic                                         is_write;
  logic                                         quota_ok;
  logic      [   NumMshr-1:0]                   msh_match;
  logic      [     MshrW-1:0]                   msh_sel;
  logic                                         queue_full;
  mdc_act_t                                     act;
  logic                                         nack;
  logic                                         s2_keep;

  // tag and state updates
  logic                                         t_alloc;
  logic                                         t_touch;
  logic                                         t_upd;
  logic      [   MdcWayW-1:0]                   t_way;
  logic                                         t_set_valid;
  logic                                         t_clr_valid;
  logic                                         t_set_pend;
  logic                                         t_clr_pend;
  logic                                         t_set_dirty;
  logic                                         t_clr_dirty;
  logic                                         t_set_pin;
  logic                                         t_clr_pin;

  // MSHRs
  logic      [   NumMshr-1:0]                   mshr_valid;
  logic      [   NumMshr-1:0][     MdcIdxW-1:0] mshr_idx;
  logic      [   NumMshr-1:0][MdcQueuePtrW-1:0] mshr_count;
  logic      [   NumPart-1:0][         MshrW:0] part_count;
  logic                                         mshr_free_any;
  logic      [     MshrW-1:0]                   mshr_free_idx;
  logic      [   NumMshr-1:0]                   mshr_wb;
  logic      [   NumMshr-1:0][      MdcWbW-1:0] mshr_wb_idx;
  logic                                         m_alloc;
  logic                                         m_alloc_wb;
  logic      [    MdcWbW-1:0]                   m_alloc_wb_idx;
  logic                                         m_append;
  logic      [     MshrW-1:0]                   m_append_mshr;
  logic                                         m_deq;
  logic                                         m_rel;
  logic                                         fill_valid;
  logic      [     MshrW-1:0]                   fill_mshr;
  logic      [  MemLineW-1:0]                   fill_line;
  logic      [     PartW-1:0]                   fill_part;
  logic                                         fill_ack;
  logic                                         inst_read_mshr;
  svr_desc_t                                    inst_desc_mshr;

  // write-back buffer
  logic                                         wb_free_any;
  logic      [    MdcWbW-1:0]                   wb_free_idx;
  logic                                         w_alloc;
  logic      [  MemLineW-1:0]                   w_alloc_line;
  logic                                         w_alloc_walk;
  logic                                         wb_look_hit;
  logic      [    MdcWbW-1:0]                   wb_look_idx;
  logic                                         w_take;
  logic      [    MdcWbW-1:0]                   w_take_idx;
  logic                                         inst_read_wb;
  svr_desc_t                                    inst_desc_wb;
  logic                                         wb_err_valid;
  logic      [    MdcWbW-1:0]                   wb_err_idx;
  logic      [  MemLineW-1:0]                   wb_err_line;
  logic                                         wb_err_ack;
  logic                                         wb_err_logged;
  logic      [    MdcWbW-1:0]                   wb_err_ack_idx;
  logic                                         wb_walk_busy;

  // modify slot and output
  svr_desc_t                                    m_desc;
  svr_desc_t                                    m_new_desc;
  svr_desc_t                                    m_inst_desc;
  logic                                         m_wr;
  svr_mop_t                                     m_mop;
  logic                                         out_push;
  /* verilator lint_off UNUSEDSIGNAL */  // issue credits keep the FIFO from filling
  logic                                         out_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // engines and lock slots
  logic      [    NumEng-1:0]                   eng_want;
  mdc_req_t  [    NumEng-1:0]                   eng_req;
  logic      [    NumEng-1:0]                   eng_frees;
  logic      [    NumEng-1:0]                   eng_take;
  logic                                         eng_res_valid;
  logic                                         eng_res_retry;
  logic                                         pin_set;
  logic      [    NumEng-1:0]                   pin_valid;
  logic      [    NumEng-1:0][     MdcIdxW-1:0] pin_idx;
  logic      [   MdcWays-1:0]                   lock_pin;
  logic                                         lk_locked;
  logic                                         lk_hold;
  logic                                         lk_rsp_valid;
  svr_ersp_t                                    lk_rsp;
  logic                                         lk_change;
  svr_desc_t                                    lk_desc;
  mdc_lay_t                                     lk_lay;
  logic                                         lk_out;
  logic                                         lk_free;
  svr_free_t                                    lk_free_data;
  logic                                         lk_append;
  svr_pgref_t                                   lk_append_pg;
  logic                                         lk_wake;
  logic                                         mshr_wake;
  logic                                         rsp_valid_q;
  svr_ersp_t                                    rsp_q;
  logic                                         lk_wake_q;

  // other sources and their turn
  logic                                         oth_valid;
  logic                                         oth_take;
  logic      [           1:0]                   oth_pick;
  logic      [           1:0]                   oth_ptr_q;
  mdc_req_t                                     oth_req;
  logic      [           2:0]                   oth_ok;
  logic                                         rp_ok;
  logic                                         int_frees;
  logic                                         base_ok;

  // frees to svr_alloc
  logic      [MdcFreeCntW-1:0]                  free_count;
  logic      [MdcFreeCntW-1:0]                  free_inflight;
  logic                                         free_room;
  logic                                         free_push;
  svr_free_t                                    free_in;
  logic                                         free_clear_in;
  logic                                         free_pop_clear;
  /* verilator lint_off UNUSEDSIGNAL */  // issue reserves the room
  logic                                         free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         clear_applied;

  // modify slot extras
  mdc_lay_t                                     m_lay;
  mdc_lay_t                                     m_new_lay;
  mdc_lay_t                                     m_inst_lay;
  mdc_lay_t                                     inst_lay_mshr;
  mdc_lay_t                                     inst_lay_wb;
  mdc_lay_t                                     plc_lay;
  logic                                         m_eng;
  logic                                         m_change;
  logic                                         m_nack;
  svr_nack_e                                    m_nack_cause;
  logic                                         plc_change;
  logic                                         plc_nack;
  svr_nack_e                                    plc_nack_cause;
  logic                                         plc_take;
  logic                                         plc_append;
  logic                                         plc_promote;
  logic                                         plc_repack;
  logic                                         plc_force;
  logic                                         plc_force_own;
  logic                                         plc_dirty;
  svr_mop_t                                     m_out_mop;
  svr_desc_t                                    m_clear_desc;
  mdc_lay_t                                     m_clear_lay;
  svr_free_t                                    m_clear_free;
  logic                                         m_clear_frees;
  logic                                         promote_valid_q;
  svr_pgref_t                                   promote_q;
  logic                                         rpk_valid_q;
  svr_pgref_t                                   rpk_q;
  logic      [   NumPart-1:0]                   force_q;
  logic      [   NumPart-1:0]                   frame_wait_q;
  logic                                         rpk_end;
  logic                                         rpk_no_frame;

  // hotness sampling
  logic      [   SampleW-1:0]                   sample_cnt_q;
  logic      [   SampleW-1:0]                   sample_mask;
  logic                                         sample_hit;
  logic                                         tiered_host;

  // error log and NACK
  logic                                         log_valid;
  svr_err_t                                     log_err;
  logic                                         err_valid_q;
  svr_err_t                                     err_q;
  logic                                         nack_valid_q;
  svr_nack_t                                    nack_q;

  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and op are looked at
  function automatic logic may_free(input mdc_req_t req);
    return (req.kind == KindClear && req.tiered) ||
           (req.kind == KindEng && req.cop.lop.op == LopAge);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Every source is held off while the output FIFO could not take all the
  // operations in flight, or while the update buffer could not take one more
  // new descriptor, so the stages behind issue never stall.
  always_comb begin
    host_req      = '0;
    host_req.kind = KindHost;
    host_req.cop  = lcmp_mdc_op_i;
  end

  assign inflight = MdcOutCntW'(s1_valid_q) + MdcOutCntW'(s2_valid_q) +
                    MdcOutCntW'(s3_valid_q) + MdcOutCntW'(s4_valid_q) + MdcOutCntW'(m_valid_q);
  assign credit_ok = out_count + inflight < MdcOutCntW'(MdcOutDepth);

  // Every operation in S1 or S2 may still take or hold an entry, a write
  // behind S2 takes one unless it holds its own, and one is kept for the
  // operation being issued.
  assign alloc_inflight = (MdcUpdW + 1)'(s1_valid_q) + (MdcUpdW + 1)'(s2_valid_q) +
                          (MdcUpdW + 1)'(s3_valid_q && s3_act_q.wr && !s3_held) +
                          (MdcUpdW + 1)'(s4_valid_q && s4_act_q.wr && !s4_held) +
                          (MdcUpdW + 1)'(m_valid_q && m_act_q.wr);
  assign room_ok = avail > alloc_inflight;

  // An operation that may free storage is issued only with room for its
  // free, counting those between issue and the modify slot.
  assign free_inflight = MdcFreeCntW'(s1_valid_q && may_free(s1_req_q)) +
                         MdcFreeCntW'(s2_valid_q && may_free(s2_req_q)) +
                         MdcFreeCntW'(s3_valid_q && may_free(s3_req_q)) +
                         MdcFreeCntW'(s4_valid_q && may_free(s4_req_q)) +
                         MdcFreeCntW'(m_valid_q && may_free(m_req_q));
  assign free_room = free_count + free_inflight < MdcFreeCntW'(MdcFreeDepth);

  assign base_ok   = run_q && !tag_busy && credit_ok && room_ok;
  assign rp_ok     = !may_free(rp_req) || free_room;
  assign int_frees = may_free(int_req);
  assign oth_ok[0] = eng_want[0] && (!eng_frees[0] || free_room);
  assign oth_ok[1] = eng_want[1] && (!eng_frees[1] || free_room);
  assign oth_ok[2] = int_valid && (!int_frees || free_room);
  assign oth_valid = |oth_ok;

  // engines and internal sources in turn, from the one after the last taken
  always_comb begin
    oth_pick = oth_ptr_q;
    for (int k = 2; k >= 0; k--) begin
      logic [2:0] c;
      c = 3'(oth_ptr_q) + 3'(unsigned'(k));
      c = c >= 3'd3 ? c - 3'd3 : c;
      if (oth_ok[c[1:0]]) begin
        oth_pick = c[1:0];
      end
    end
  end

  assign oth_req = oth_pick == 2'd2 ? int_req : eng_req[oth_pick[0]];

  assign rp_take  = base_ok && rp_valid && rp_ok;
  assign oth_take = base_ok && !rp_valid && oth_valid && (int_turn_q || !lcmp_mdc_valid_i);
  assign int_take = oth_take && oth_pick == 2'd2;
  assign eng_take[0] = oth_take && oth_pick == 2'd0;
  assign eng_take[1] = oth_take && oth_pick == 2'd1;
  assign lcmp_mdc_ready_o = base_ok && !rp_valid && !(oth_valid && int_turn_q);
  assign host_take = lcmp_mdc_valid_i && lcmp_mdc_ready_o;
  assign issue = rp_take || oth_take || host_take;
  assign s0_req = rp_take ? rp_req : oth_take ? oth_req : host_req;

  // Ready outputs stay low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_turn_q <= 1'b0;
    end else if (host_take) begin
      int_turn_q <= 1'b1;
    end else if (oth_take) begin
      int_turn_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oth_ptr_q <= '0;
    end else if (oth_take) begin
      oth_ptr_q <= oth_pick == 2'd2 ? 2'd0 : oth_pick + 1'b1;
    end
  end

  // ==========================================================================
  // Tags and state
  // ==========================================================================
  assign s1_set = s1_req_q.cop.lop.desc_line[MdcSetW-1:0];
  assign lop    = s2_req_q.cop.lop;
  assign set    = lop.desc_line[MdcSetW-1:0];
  assign tag    = lop.desc_line[MemLineW-1:MdcSetW];

  svr_mdc_tag u_tag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s0_read_i   (issue),
      .s0_set_i    (s0_req.cop.lop.desc_line[MdcSetW-1:0]),
      .tag_busy_o  (tag_busy),
      .s1_set_i    (s1_set),
      .s2_set_i    (set),
      .s2_tag_o    (way_tag),
      .s2_valid_o  (way_valid),
      .s2_pend_o   (way_pend),
      .s2_dirty_o  (way_dirty),
      .s2_pin_o    (way_pin),
      .s2_lock_pin_i(lock_pin),
      .victim_ok_o (victim_ok),
      .victim_way_o(victim_way),
      .alloc_i     (t_alloc),
      .alloc_tag_i (tag),
      .alloc_way_i (victim_way),
      .touch_i     (t_touch),
      .upd_i       (t_upd),
      .upd_way_i   (t_way),
      .set_valid_i (t_set_valid),
      .clr_valid_i (t_clr_valid),
      .set_pend_i  (t_set_pend),
      .clr_pend_i  (t_clr_pend),
      .set_dirty_i (t_set_dirty),
      .clr_dirty_i (t_clr_dirty),
      .set_pin_i   (t_set_pin),
      .clr_pin_i   (t_clr_pin)
  );

  // ==========================================================================
  // Hit stage compares
  // ==========================================================================
  always_comb begin
    for (int unsigned w = 0; w < MdcWays; w++) begin
      hit_vec[w] = way_tag[w] == tag && (way_valid[w] || way_pend[w]);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = int'(MdcWays) - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = MdcWayW'(unsigned'(w));
      end
    end
  end

  assign hit      = |hit_vec;
  assign hit_pend = |(hit_vec & way_pend);

  always_comb begin
    msh_sel = '0;
    for (int m = int'(NumMshr) - 1; m >= 0; m--) begin
      msh_match[m] = mshr_valid[m] && mshr_idx[m] == {set, hit_way};
      if (msh_match[m]) begin
        msh_sel = MshrW'(unsigned'(m));
      end
    end
  end

  assign queue_full = mshr_count[msh_sel] == MdcQueuePtrW'(MdcQueueNum);
  assign quota_ok = part_count[lop.part] < csr_mdc_part_i[lop.part].mshr_max;
  assign is_write = lop.op == LopWrite;
  assign managed_host = (lop.mode == ModeCip || lop.mode == ModeTiered) &&
                        (lop.op == LopRead || lop.op == LopWrite || lop.op == LopMerge);
  assign tiered_host = s2_req_q.kind == KindHost && lop.mode == ModeTiered && managed_host;

  // ways of this set pinned by a page lock
  always_comb begin
    lock_pin = '0;
    for (int unsigned g = 0; g < NumEng; g++) begin
      if (pin_valid[g] && pin_idx[g][MdcIdxW-1:MdcWayW] == set) begin
        lock_pin[pin_idx[g][MdcWayW-1:0]] = 1'b1;
      end
    end
  end

  // A locked way is written back by a walk but never invalidated
  always_comb begin
    walk_way = '0;
    for (int w = int'(MdcWays) - 1; w >= 0; w--) begin
      logic [MemLineW-1:0] way_line;
      way_line = {way_tag[w], set};
      walk_cand[w] = walk_mask[w] && way_valid[w] && !way_pend[w] && !way_pin[w] &&
                     way_line >= walk_lo && way_line <= walk_hi &&
                     (way_dirty[w] || (walk_inval && !lock_pin[w]));
      if (walk_cand[w]) begin
        walk_way = MdcWayW'(unsigned'(w));
      end
    end
  end

  assign walk_any = |walk_cand;

  // One tiered host access in 2^sample is counted for hotness
  always_comb begin
    sample_mask = '0;
    for (int unsigned b = 0; b < SampleW; b++) begin
      sample_mask[b] = b < 32'(csr_mdc_pool_i.sample);
    end
  end

  assign sample_hit = (sample_cnt_q & sample_mask) == '0;

  // ==========================================================================
  // Hit stage decision
  // ==========================================================================
  always_comb begin
    logic evict_wb;
    logic need_mshr;
    logic res_ok;
    logic stuck;
    logic eng_op;
    logic eng_wr;
    logic [MshrW-1:0] own;

    act = '0;
    act.modify = ModPlc;
    act.idx = {set, hit_way};
    nack = 1'b0;
    int_res = '0;
    eng_res_valid = 1'b0;
    eng_res_retry = 1'b0;
    pin_set = 1'b0;
    t_alloc = 1'b0;
    t_touch = 1'b0;
    t_upd = 1'b0;
    t_way = hit_way;
    t_set_valid = 1'b0;
    t_clr_valid = 1'b0;
    t_set_pend = 1'b0;
    t_clr_pend = 1'b0;
    t_set_dirty = 1'b0;
    t_clr_dirty = 1'b0;
    t_set_pin = 1'b0;
    t_clr_pin = 1'b0;
    m_alloc = 1'b0;
    m_alloc_wb = 1'b0;
    m_alloc_wb_idx = wb_look_idx;
    m_append = 1'b0;
    m_append_mshr = msh_sel;
    m_deq = 1'b0;
    m_rel = 1'b0;
    w_alloc = 1'b0;
    w_alloc_line = {way_tag[victim_way], set};
    w_alloc_walk = 1'b0;
    w_take = 1'b0;
    w_take_idx = wb_look_idx;
    log_valid = 1'b0;
    log_err = '0;
    log_err.addr = HostAddrW'(mem_line_addr(lop.desc_line));
    log_err.part = lop.part;
    log_err.region = lop.region;
    unique case (s2_req_q.kind)
      KindPoison: log_err.code = ErrHostWr;
      KindWbErr: log_err.code = ErrDescWb;
      KindClear: log_err.code = ErrCmd;
      KindInstall, KindHost, KindWalk, KindEng: log_err.code = ErrDescFill;
      default: log_err.code = ErrDescFill;
    endcase
    own = s2_req_q.mshr;
    eng_op = s2_req_q.kind == KindEng;
    // commits, sweep look-ups and poisoning aborts may change the descriptor
    eng_wr = eng_op && (lop.op == LopCommit || lop.op == LopAge ||
                        (lop.op == LopAbort && s2_req_q.poison));
    evict_wb = way_valid[victim_way] && way_dirty[victim_way];
    need_mshr = !(s2_req_q.kind == KindClear && !s2_req_q.tiered);
    res_ok         = victim_ok && (!evict_wb || wb_free_any) &&
                     (!need_mshr || (mshr_free_any &&
                                     (s2_req_q.kind != KindHost || quota_ok)));
    // every way pinned for a write-back error: only a page clear frees one
    stuck = &way_pin;

    if (!s2_valid_q) begin
      // bubble
    end else if (s2_req_q.kind == KindInstall) begin
      act.idx = mshr_idx[own];
      t_way   = mshr_idx[own][MdcWayW-1:0];
      if (mshr_count[own] == '0) begin
        m_rel       = 1'b1;
        t_upd       = 1'b1;
        t_clr_pend  = 1'b1;
        t_set_valid = !s2_req_q.fail;
      end
      if (s2_req_q.fail) begin
        log_valid = 1'b1;
      end else begin
        act.look        = 1'b1;
        act.wr          = 1'b1;
        act.modify      = ModInstall;
        act.inst_wb     = mshr_wb[own];
        act.inst_wb_idx = mshr_wb_idx[own];
        t_touch         = 1'b1;
      end
    end else if (s2_req_q.replay) begin
      act.idx = mshr_idx[own];
      t_way   = mshr_idx[own][MdcWayW-1:0];
      m_deq   = 1'b1;
      if (mshr_count[own] == MdcQueuePtrW'(1'b1)) begin
        m_rel       = 1'b1;
        t_upd       = 1'b1;
        t_clr_pend  = 1'b1;
        t_set_valid = !s2_req_q.fail;
      end
      act.out = s2_req_q.kind == KindHost || eng_op;
      if (!s2_req_q.fail) begin
        act.look   = 1'b1;
        act.need   = 1'b1;
        act.sample = tiered_host && sample_hit;
        if (is_write || act.sample || eng_wr) begin
          act.wr      = 1'b1;
          t_upd       = 1'b1;
          t_set_dirty = 1'b1;
        end
        pin_set = eng_op && lop.op == LopLock;
      end
    end else if (s2_req_q.kind == KindWalk) begin
      int_res.valid = 1'b1;
      if (walk_any) begin
        int_res.left = walk_cand & ~(MdcWays'(1) << walk_way);
        int_res.more = |int_res.left;
        t_way        = walk_way;
        act.idx      = {set, walk_way};
        if (way_dirty[walk_way] && !wb_free_any) begin
          int_res.retry = 1'b1;
          int_res.more  = 1'b1;
        end else begin
          t_upd       = 1'b1;
          t_clr_valid = walk_inval && !lock_pin[walk_way];
          if (way_dirty[walk_way]) begin
            w_alloc      = 1'b1;
            w_alloc_line = {way_tag[walk_way], set};
            w_alloc_walk = 1'b1;
            t_clr_dirty  = 1'b1;
            act.wb_push  = 1'b1;
            act.wb_idx   = wb_free_idx;
            act.look     = 1'b1;
            act.need     = 1'b1;
          end
        end
      end
    end else if ((s2_req_q.kind == KindHost && !managed_host) ||
                 (s2_req_q.kind == KindPoison && lop.mode != ModeCip)) begin
      // bypass, and write errors outside managed space
      act.out       = s2_req_q.kind == KindHost;
      int_res.valid = s2_req_q.kind == KindPoison;
      log_valid     = s2_req_q.kind == KindPoison;
    end else if (hit && !hit_pend) begin
      t_touch = 1'b1;
      unique case (s2_req_q.kind)
        KindHost: begin
          act.out    = 1'b1;
          act.look   = 1'b1;
          act.need   = 1'b1;
          act.sample = tiered_host && sample_hit;
          if (is_write || act.sample) begin
            act.wr      = 1'b1;
            t_upd       = 1'b1;
            t_set_dirty = 1'b1;
          end
        end
        KindEng: begin
          act.out       = lop.op == LopCopyRd || lop.op == LopCommit;
          act.look      = 1'b1;
          act.need      = 1'b1;
          act.wr        = eng_wr;
          t_upd         = eng_wr;
          t_set_dirty   = eng_wr;
          pin_set       = lop.op == LopLock;
          eng_res_valid = s2_req_q.block;
        end
        KindPoison: begin
          act.look      = 1'b1;
          act.need      = 1'b1;
          act.wr        = 1'b1;
          act.modify    = ModPoison;
          t_upd         = 1'b1;
          t_set_dirty   = 1'b1;
          int_res.valid = 1'b1;
          log_valid     = 1'b1;
        end
        KindClear: begin
          if (lock_pin[hit_way]) begin
            // a clear of a page under a move waits for its commit or abort
            int_res.valid = 1'b1;
            int_res.retry = 1'b1;
          end else begin
            act.look       = 1'b1;
            act.need       = s2_req_q.tiered;
            act.wr         = 1'b1;
            act.modify     = ModClear;
            act.clear_done = 1'b1;
            t_upd          = 1'b1;
            t_set_dirty    = 1'b1;
            t_clr_pin      = 1'b1;
            int_res.valid  = 1'b1;
          end
        end
        KindWbErr, KindWalk, KindInstall: begin
          t_upd         = 1'b1;
          t_set_pin     = 1'b1;
          t_set_dirty   = 1'b1;
          int_res.valid = 1'b1;
          log_valid     = 1'b1;
        end
        default: begin
        end
      endcase
    end else if (hit) begin
      // secondary miss
      unique case (s2_req_q.kind)
        KindHost: begin
          nack     = queue_full;
          m_append = !queue_full;
        end
        KindEng: begin
          eng_res_valid = 1'b1;
          eng_res_retry = queue_full;
          m_append      = !queue_full;
        end
        KindPoison, KindClear: begin
          int_res.valid = 1'b1;
          int_res.retry = 1'b1;
        end
        KindWbErr, KindWalk, KindInstall: begin
          t_upd         = 1'b1;
          t_set_pin     = 1'b1;
          t_set_dirty   = 1'b1;
          int_res.valid = 1'b1;
          log_valid     = 1'b1;
        end
        default: begin
        end
      endcase
    end else if (s2_req_q.kind == KindWbErr && !(wb_look_hit && wb_look_idx == s2_req_q.wb)) begin
      // a newer copy is in the buffer and will be written
      int_res.valid = 1'b1;
      log_valid     = 1'b1;
    end else if ((s2_req_q.kind == KindPoison || s2_req_q.kind == KindClear) &&
                 (stuck || (s2_req_q.last && need_mshr && res_ok))) begin
      // Give up rather than retry for ever: the set holds no way that can be
      // freed, or every fetch of the descriptor failed. A dropped poison is
      // still logged, and a clear ends with a command error.
      int_res.valid = 1'b1;
      int_res.quit  = 1'b1;
      log_valid     = 1'b1;
    end else if (!res_ok) begin
      nack          = s2_req_q.kind == KindHost;
      eng_res_valid = eng_op;
      eng_res_retry = eng_op;
      int_res.valid = s2_req_q.kind != KindHost && !eng_op;
      int_res.retry = 1'b1;
    end else begin
      // miss: take a way, evict its descriptor, fetch or install
      t_alloc = 1'b1;
      t_touch = 1'b1;
      t_upd   = 1'b1;
      t_way   = victim_way;
      act.idx = {set, victim_way};
      if (evict_wb) begin
        w_alloc     = 1'b1;
        act.wb_push = 1'b1;
        act.wb_idx  = wb_free_idx;
        act.look    = 1'b1;
        act.need    = 1'b1;
      end
      if (s2_req_q.kind == KindClear && !s2_req_q.tiered) begin
        act.look       = 1'b1;
        act.wr         = 1'b1;
        act.modify     = ModClear;
        act.clear_done = 1'b1;
        t_set_valid    = 1'b1;
        t_clr_pend     = 1'b1;
        t_set_dirty    = 1'b1;
        t_clr_pin      = 1'b1;
        int_res.valid  = 1'b1;
      end else begin
        t_clr_valid   = 1'b1;
        t_set_pend    = 1'b1;
        m_alloc       = 1'b1;
        m_append      = s2_req_q.kind == KindHost || eng_op;
        m_append_mshr = mshr_free_idx;
        eng_res_valid = eng_op;
        if (s2_req_q.kind == KindWbErr) begin
          m_alloc_wb     = 1'b1;
          m_alloc_wb_idx = s2_req_q.wb;
          w_take         = 1'b1;
          w_take_idx     = s2_req_q.wb;
          t_set_pin      = 1'b1;
          t_set_dirty    = 1'b1;
          int_res.valid  = 1'b1;
          log_valid      = 1'b1;
        end else begin
          m_alloc_wb  = wb_look_hit;
          w_take      = wb_look_hit;
          t_clr_dirty = 1'b1;
          t_clr_pin   = 1'b1;
          // A poison or a tiered clear only starts the fetch and is retried
          // until it hits, so a fetch that fails leaves it queued for the
          // next one.
          if (s2_req_q.kind == KindPoison || s2_req_q.kind == KindClear) begin
            int_res.valid = 1'b1;
            int_res.retry = 1'b1;
            int_res.fetch = 1'b1;
          end
        end
      end
    end

    // Log a write-back error on its first pass, whether taken or retried.
    if (s2_valid_q && s2_req_q.kind == KindWbErr) begin
      log_valid = !s2_req_q.again;
    end

    // An MSHR or way shortage is answered from the modify slot, in order
    // with the refusals made there.
    act.nack = nack;
  end

  assign s2_keep = act.out || act.look || act.need || act.wr || act.wb_push || act.nack;

  // ==========================================================================
  // MSHRs
  // ==========================================================================
  svr_mdc_mshr u_mshr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_o        (mshr_valid),
      .idx_o          (mshr_idx),
      .count_o        (mshr_count),
      .part_count_o   (part_count),
      .free_any_o     (mshr_free_any),
      .free_idx_o     (mshr_free_idx),
      .alloc_i        (m_alloc),
      .alloc_idx_i    ({set, victim_way}),
      .alloc_line_i   (lop.desc_line),
      .alloc_part_i   (lop.part),
      .alloc_region_i (lop.region),
      .alloc_charged_i(s2_req_q.kind == KindHost),
      .alloc_wb_i     (m_alloc_wb),
      .alloc_wb_idx_i (m_alloc_wb_idx),
      .append_i       (m_append),
      .append_mshr_i  (m_append_mshr),
      .append_req_i   (s2_req_q),
      .dequeue_i      (m_deq),
      .dequeue_mshr_i (s2_req_q.mshr),
      .release_i      (m_rel),
      .release_mshr_i (s2_req_q.mshr),
      .fill_valid_o   (fill_valid),
      .fill_mshr_o    (fill_mshr),
      .fill_line_o    (fill_line),
      .fill_part_o    (fill_part),
      .fill_ack_i     (fill_ack),
      .msch_rd_valid_i(msch_rd_valid_i),
      .msch_rd_i      (msch_rd_i),
      .replay_valid_o (rp_valid),
      .replay_req_o   (rp_req),
      .replay_take_i  (rp_take),
      .inst_read_i    (inst_read_mshr),
      .inst_mshr_i    (s4_req_q.mshr),
      .inst_desc_o    (inst_desc_mshr),
      .inst_lay_o     (inst_lay_mshr),
      .inst_wb_o      (mshr_wb),
      .inst_wb_idx_o  (mshr_wb_idx),
      .wake_o         (mshr_wake)
  );

  // ==========================================================================
  // Write-back buffer and downstream port
  // ==========================================================================
  svr_mdc_wb u_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .free_any_o      (wb_free_any),
      .free_idx_o      (wb_free_idx),
      .alloc_i         (w_alloc),
      .alloc_line_i    (w_alloc_line),
      .alloc_walk_i    (w_alloc_walk),
      .look_line_i     (lop.desc_line),
      .look_hit_o      (wb_look_hit),
      .look_idx_o      (wb_look_idx),
      .take_i          (w_take),
      .take_idx_i      (w_take_idx),
      .data_we_i       (m_valid_q && m_act_q.wb_push),
      .data_idx_i      (m_act_q.wb_idx),
      .data_i          (m_desc),
      .data_lay_i      (m_lay),
      .inst_read_i     (inst_read_wb),
      .inst_idx_i      (s4_act_q.inst_wb_idx),
      .inst_desc_o     (inst_desc_wb),
      .inst_lay_o      (inst_lay_wb),
      .err_valid_o     (wb_err_valid),
      .err_idx_o       (wb_err_idx),
      .err_line_o      (wb_err_line),
      .err_ack_i       (wb_err_ack),
      .err_ack_idx_i   (wb_err_ack_idx),
      .err_seen_i      (s2_valid_q && s2_req_q.kind == KindWbErr),
      .err_seen_idx_i  (s2_req_q.wb),
      .err_logged_o    (wb_err_logged),
      .walk_busy_o     (wb_walk_busy),
      .fill_valid_i    (fill_valid),
      .fill_mshr_i     (fill_mshr),
      .fill_line_i     (fill_line),
      .fill_part_i     (fill_part),
      .fill_ack_o      (fill_ack),
      .mdc_msch_valid_o(mdc_msch_valid_o),
      .mdc_msch_ready_i(mdc_msch_ready_i),
      .mdc_msch_req_o  (mdc_msch_req_o),
      .mdc_msch_wdata_o(mdc_msch_wdata_o),
      .msch_wr_valid_i (msch_wr_valid_i),
      .msch_wr_i       (msch_wr_i)
  );

  // ==========================================================================
  // Internal operations
  // ==========================================================================
  svr_mdc_int u_int (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .msch_wr_valid_i      (msch_wr_valid_i),
      .msch_wr_i            (msch_wr_i),
      .wb_err_valid_i       (wb_err_valid),
      .wb_err_idx_i         (wb_err_idx),
      .wb_err_line_i        (wb_err_line),
      .wb_err_logged_i      (wb_err_logged),
      .wb_err_ack_o         (wb_err_ack),
      .wb_err_ack_idx_o     (wb_err_ack_idx),
      .wb_walk_busy_i       (wb_walk_busy),
      .csr_mdc_walk_req_i   (csr_mdc_walk_req_i),
      .csr_mdc_walk_inval_i (csr_mdc_walk_inval_i),
      .csr_mdc_walk_lo_i    (csr_mdc_walk_lo_i),
      .csr_mdc_walk_hi_i    (csr_mdc_walk_hi_i),
      .mdc_csr_walk_done_o  (mdc_csr_walk_done_o),
      .csr_mdc_clear_valid_i(csr_mdc_clear_valid_i),
      .run_i                (run_q),
      .csr_mdc_clear_ready_o(csr_mdc_clear_ready_o),
      .csr_mdc_clear_line_i (csr_mdc_clear_line_i),
      .csr_mdc_clear_mode_i (csr_mdc_clear_mode_i),
      .mdc_csr_clear_done_o (mdc_csr_clear_done_o),
      .mdc_csr_clear_fail_o (mdc_csr_clear_fail_o),
      .int_valid_o          (int_valid),
      .int_req_o            (int_req),
      .int_take_i           (int_take),
      .int_res_i            (int_res),
      .clear_applied_i      (clear_applied),
      .walk_inval_o         (walk_inval),
      .walk_lo_o            (walk_lo),
      .walk_hi_o            (walk_hi),
      .walk_mask_o          (walk_mask)
  );

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s4_valid_q   <= 1'b0;
      m_valid_q    <= 1'b0;
      nack_valid_q <= 1'b0;
      err_valid_q  <= 1'b0;
      sample_cnt_q <= '0;
    end else begin
      s1_valid_q   <= issue;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q && s2_keep;
      s4_valid_q   <= s3_valid_q;
      m_valid_q    <= s4_valid_q;
      nack_valid_q <= m_nack;
      err_valid_q  <= log_valid;
      if (s2_valid_q && tiered_host && act.look) begin
        sample_cnt_q <= sample_cnt_q + 1'b1;
      end
    end
  end

  // S1 and S2 shift every cycle, because the tag view registered beside them
  // follows the S1 set whether or not S1 holds an operation.
  always_ff @(posedge clk_i) begin
    s1_req_q <= s0_req;
    s2_req_q <= s1_req_q;
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_keep) begin
      s3_req_q <= s2_req_q;
      s3_act_q <= act;
    end
    if (s3_valid_q) begin
      s4_req_q <= s3_req_q;
      s4_act_q <= s3_act_q;
    end
    if (s4_valid_q) begin
      m_req_q <= s4_req_q;
      m_act_q <= s4_act_q;
    end
    if (m_nack) begin
      nack_q.op    <= m_req_q.cop.lop.op;
      nack_q.trk   <= m_req_q.cop.lop.trk;
      nack_q.part  <= m_req_q.cop.lop.part;
      nack_q.cause <= m_nack_cause;
    end
    if (log_valid) begin
      err_q <= log_err;
    end
  end

  assign mdc_hif_nack_valid_o = nack_valid_q;
  assign mdc_hif_nack_o       = nack_q;
  assign mdc_csr_err_valid_o  = err_valid_q;
  assign mdc_csr_err_o        = err_q;

  // ==========================================================================
  // Descriptor data
  // ==========================================================================
  svr_mdc_data u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s2_look_i  (s2_valid_q && act.look),
      .s2_need_i  (s2_valid_q && act.need),
      .s2_idx_i   (act.idx),
      .m_desc_o   (m_desc),
      .m_lay_o    (m_lay),
      .m_wr_i     (m_wr),
      .m_wr_desc_i(m_new_desc),
      .m_wr_lay_i (m_new_lay),
      .s3_held_o  (s3_held),
      .s4_held_o  (s4_held),
      .m_held_o   (m_held),
      .avail_o    (avail)
  );

  assign inst_read_mshr = s4_valid_q && s4_act_q.wr && s4_act_q.modify == ModInstall &&
                          !s4_act_q.inst_wb;
  assign inst_read_wb   = s4_valid_q && s4_act_q.wr && s4_act_q.modify == ModInstall &&
                          s4_act_q.inst_wb;

  // ==========================================================================
  // Engine operations and lock slots
  // ==========================================================================
  assign m_eng = m_req_q.kind == KindEng;

  svr_mdc_lock u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_q),
      .eng_mdc_valid_i(eng_mdc_valid_i),
      .eng_mdc_ready_o(eng_mdc_ready_o),
      .eng_mdc_op_i   (eng_mdc_op_i),
      .eng_mdc_stage_i(eng_mdc_stage_i),
      .want_o         (eng_want),
      .req_o          (eng_req),
      .frees_o        (eng_frees),
      .take_i         (eng_take),
      .res_valid_i    (eng_res_valid && s2_req_q.block && !s2_req_q.replay),
      .res_retry_i    (eng_res_retry),
      .res_eng_i      (s2_req_q.eng),
      .pin_set_i      (pin_set),
      .pin_eng_i      (s2_req_q.eng),
      .pin_idx_i      (act.idx),
      .pin_line_i     (lop.desc_line),
      .pin_valid_o    (pin_valid),
      .pin_idx_o      (pin_idx),
      .m_valid_i      (m_valid_q),
      .m_eng_i        (m_eng),
      .m_req_i        (m_req_q),
      .m_idx_i        (m_act_q.idx),
      .m_desc_i       (m_desc),
      .m_lay_i        (m_lay),
      .m_dirty_i      (m_act_q.modify == ModPlc && plc_dirty),
      .m_poison_i     (m_act_q.modify == ModPoison),
      .append_ok_i    (tier_mdc_append_ok_i),
      .locked_o       (lk_locked),
      .hold_o         (lk_hold),
      .rsp_valid_o    (lk_rsp_valid),
      .rsp_o          (lk_rsp),
      .change_o       (lk_change),
      .desc_o         (lk_desc),
      .lay_o          (lk_lay),
      .out_o          (lk_out),
      .free_o         (lk_free),
      .free_data_o    (lk_free_data),
      .append_o       (lk_append),
      .append_pg_o    (lk_append_pg),
      .wake_o         (lk_wake)
  );

  // ==========================================================================
  // Modify slot
  // ==========================================================================
  svr_plc u_plc (
      .op_i         (m_req_q.cop),
      .desc_i       (m_desc),
      .lay_i        (m_lay),
      .fill_err_i   (m_req_q.fail),
      .sample_i     (m_act_q.sample),
      .locked_i     (lk_locked),
      .hold_i       (lk_hold),
      .frame_valid_i(alloc_mdc_frame_valid_i[m_req_q.cop.lop.part]),
      .frame_i      (alloc_mdc_frame_i[m_req_q.cop.lop.part]),
      .append_ok_i  (tier_mdc_append_ok_i[m_req_q.cop.lop.part]),
      .lapfail_i    (tier_mdc_lapfail_i[m_req_q.cop.lop.part]),
      .capfail_i    (rpk_mdc_capfail_i[m_desc.part]),
      .frame_wait_i (frame_wait_q[m_desc.part]),
      .own_lapfail_i(tier_mdc_lapfail_i[m_desc.part]),
      .promote_i    (csr_mdc_pool_i.promote),
      .mop_o        (m_mop),
      .lay_o        (plc_lay),
      .change_o     (plc_change),
      .nack_o       (plc_nack),
      .nack_cause_o (plc_nack_cause),
      .take_o       (plc_take),
      .append_o     (plc_append),
      .promote_o    (plc_promote),
      .repack_o     (plc_repack),
      .force_o      (plc_force),
      .force_own_o  (plc_force_own),
      .dirty_o      (plc_dirty)
  );

  assign m_inst_desc = m_act_q.inst_wb ? inst_desc_wb : inst_desc_mshr;
  assign m_inst_lay  = m_act_q.inst_wb ? inst_lay_wb : inst_lay_mshr;

  // A clear of a compressed tiered page frees its chunks; an uncompressed
  // one keeps its frame, owner, tier and ring bit, so its ring entry stays
  // valid.
  always_comb begin
    m_clear_desc       = '0;
    m_clear_lay        = '0;
    m_clear_free       = '0;
    m_clear_frees      = 1'b0;
    m_clear_free.chunk = 1'b1;
    m_clear_free.part  = m_desc.part;
    m_clear_free.ptr   = m_desc.chunk;
    if (m_req_q.tiered && m_desc.tier) begin
      m_clear_desc.chunk = m_desc.chunk;
      m_clear_desc.part  = m_desc.part;
      m_clear_desc.tier  = 1'b1;
      m_clear_desc.ring  = m_desc.ring;
      m_clear_lay.chunks = m_lay.chunks;
    end else if (m_req_q.tiered) begin
      for (int unsigned k = 0; k < ChunksPerPg; k++) begin
        m_clear_free.mask[k] = m_desc.chunk[k] != '0;
      end
      m_clear_frees = |m_clear_free.mask;
    end
  end

  always_comb begin
    m_new_desc = m_mop.desc;
    m_new_lay  = plc_lay;
    m_change   = 1'b1;
    unique case (m_act_q.modify)
      ModPoison: begin
        m_new_desc        = m_desc;
        m_new_desc.poison = 1'b1;
        m_new_lay         = m_lay;
      end
      ModClear: begin
        m_new_desc = m_clear_desc;
        m_new_lay  = m_clear_lay;
      end
      ModInstall: begin
        m_new_desc = m_inst_desc;
        m_new_lay  = m_inst_lay;
      end
      ModPlc: begin
        if (m_eng) begin
          m_new_desc = lk_desc;
          m_new_lay  = lk_lay;
          m_change   = lk_change;
        end else begin
          m_change = plc_change;
        end
      end
    endcase
  end

  assign m_wr = m_valid_q && m_act_q.wr && m_change;

  // Refusals of the hit stage and of the placement leave here in order
  assign m_nack       = m_valid_q && (m_act_q.nack || (m_act_q.out && !m_eng && plc_nack));
  assign m_nack_cause = m_act_q.nack ? NackMshr : plc_nack_cause;

  // A successful commit goes down the stream as the write marker
  always_comb begin
    m_out_mop = m_mop;
    if (m_eng && m_req_q.cop.lop.op == LopCommit) begin
      m_out_mop       = '0;
      m_out_mop.lop   = m_req_q.cop.lop;
      m_out_mop.lop.trk = TrkW'(m_req_q.eng);
      m_out_mop.place = PlaceNone;
      m_out_mop.desc  = lk_desc;
    end
  end

  assign out_push = m_valid_q && m_act_q.out && !m_nack &&
                    (!m_eng || m_req_q.cop.lop.op == LopCopyRd || lk_out);

  // ==========================================================================
  // Frees, appends and requests raised in the modify slot
  // ==========================================================================
  assign free_push     = m_valid_q && ((m_act_q.modify == ModClear && m_clear_frees) ||
                                       (m_eng && lk_free));
  assign free_in       = m_act_q.modify == ModClear ? m_clear_free : lk_free_data;
  assign free_clear_in = m_act_q.modify == ModClear;

  svr_fifo #(
      .Width($bits(svr_free_t) + 1),
      .Depth(MdcFreeDepth)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (free_push),
      .in_ready_o (free_in_ready),
      .in_data_i  ({free_clear_in, free_in}),
      .out_valid_o(mdc_alloc_free_valid_o),
      .out_ready_i(mdc_alloc_free_ready_i),
      .out_data_o ({free_pop_clear, mdc_alloc_free_o}),
      .count_o    (free_count)
  );

  // A clear that frees storage is done once svr_alloc has taken the free
  assign clear_applied = (m_valid_q && m_act_q.clear_done && !m_clear_frees) ||
                         (mdc_alloc_free_valid_o && mdc_alloc_free_ready_i && free_pop_clear);

  // Frame take and ring append are seen by their units in this cycle,
  // because both offers hold for the cycle they are shown in.
  assign mdc_alloc_frame_take_o  = m_valid_q && !m_eng && m_act_q.out && plc_take;
  assign mdc_alloc_frame_part_o  = m_req_q.cop.lop.part;
  assign mdc_tier_append_valid_o = m_valid_q && m_act_q.out &&
                                   (m_eng ? lk_append : plc_append);
  always_comb begin
    mdc_tier_append_o = lk_append_pg;
    if (!m_eng) begin
      mdc_tier_append_o.part   = m_req_q.cop.lop.part;
      mdc_tier_append_o.region = m_req_q.cop.lop.region;
      mdc_tier_append_o.page   = m_req_q.cop.lop.page;
    end
  end

  // Frame wait of a repack owner: its last repack became a promotion and
  // found no frame (an abort marked with force_age)
  assign rpk_end      = m_valid_q && m_eng && m_req_q.eng == EngW'(EngRpk) &&
                        (m_req_q.cop.lop.op == LopAbort || m_req_q.cop.lop.op == LopCommit);
  assign rpk_no_frame = m_req_q.cop.lop.op == LopAbort && m_req_q.force_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q     <= 1'b0;
      lk_wake_q       <= 1'b0;
      promote_valid_q <= 1'b0;
      rpk_valid_q     <= 1'b0;
      force_q         <= '0;
      frame_wait_q    <= '0;
    end else begin
      rsp_valid_q     <= lk_rsp_valid;
      lk_wake_q       <= lk_wake;
      promote_valid_q <= m_valid_q && !m_eng && m_act_q.out && plc_promote;
      rpk_valid_q     <= m_valid_q && !m_eng && m_act_q.out && plc_repack;
      force_q         <= '0;
      if (m_valid_q && !m_eng && m_act_q.out && plc_force) begin
        force_q[m_req_q.cop.lop.part] <= 1'b1;
      end
      if (m_valid_q && !m_eng && m_act_q.out && plc_force_own) begin
        force_q[m_desc.part] <= 1'b1;
      end
      if (rpk_end) begin
        frame_wait_q[m_req_q.cop.lop.part] <= rpk_no_frame;
        if (rpk_no_frame) begin
          force_q[m_req_q.cop.lop.part] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_rsp_valid) begin
      rsp_q <= lk_rsp;
    end
    promote_q.part   <= m_desc.part;
    promote_q.region <= m_req_q.cop.lop.region;
    promote_q.page   <= m_req_q.cop.lop.page;
    rpk_q.part       <= m_desc.part;
    rpk_q.region     <= m_req_q.cop.lop.region;
    rpk_q.page       <= m_req_q.cop.lop.page;
  end

  assign mdc_eng_rsp_valid_o      = rsp_valid_q;
  assign mdc_eng_rsp_o            = rsp_q;
  assign mdc_tier_promote_valid_o = promote_valid_q;
  assign mdc_tier_promote_o       = promote_q;
  assign mdc_rpk_req_valid_o      = rpk_valid_q;
  assign mdc_rpk_req_o            = rpk_q;
  assign mdc_tier_force_o         = force_q;
  assign mdc_hif_wake_o           = mshr_wake || lk_wake_q;

  // ==========================================================================
  // Output to svr_ldec
  // ==========================================================================
  svr_fifo #(
      .Width($bits(svr_mop_t)),
      .Depth(MdcOutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (m_out_mop),
      .out_valid_o(mdc_ldec_valid_o),
      .out_ready_i(mdc_ldec_ready_i),
      .out_data_o (mdc_ldec_op_o),
      .count_o    (out_count)
  );

endmodule
