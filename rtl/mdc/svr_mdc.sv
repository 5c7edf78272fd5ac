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
    output logic                         mdc_csr_clear_done_o,
    output logic                         mdc_csr_err_valid_o,
    output svr_err_t                     mdc_csr_err_o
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
  logic                                         m_held;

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

  // error log and NACK
  logic                                         log_valid;
  svr_err_t                                     log_err;
  logic                                         err_valid_q;
  svr_err_t                                     err_q;
  logic                                         nack_valid_q;
  svr_nack_t                                    nack_q;

  // Two clean entries may be held by reads that skipped their bank read,
  // and one more is kept for the operation being issued.
  localparam logic [MdcUpdW:0] UpdReserve = 3;

  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and op are looked at
  function automatic logic may_write(input mdc_req_t req);
    logic writes;
    unique case (req.kind)
      KindHost:    writes = req.cop.lop.mode == ModeCip && req.cop.lop.op == LopWrite && !req.fail;
      KindPoison:  writes = req.cop.lop.mode == ModeCip && !req.fail;
      KindClear:   writes = 1'b1;
      KindInstall: writes = !req.fail;
      KindWbErr:   writes = 1'b0;
      KindWalk:    writes = 1'b0;
    endcase
    return writes;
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

  assign alloc_inflight = (MdcUpdW + 1)'(s1_valid_q && may_write(
      s1_req_q
  )) + (MdcUpdW + 1)'(s2_valid_q && may_write(
      s2_req_q
  )) + (MdcUpdW + 1)'(s3_valid_q && s3_act_q.wr && !s3_held) + (MdcUpdW + 1)
      '(s4_valid_q && s4_act_q.wr && !s4_held) + (MdcUpdW + 1)'(m_valid_q && m_act_q.wr && !m_held);
  assign room_ok = avail >= alloc_inflight + UpdReserve;

  assign rp_take = run_q && !tag_busy && credit_ok && room_ok && rp_valid;
  assign int_take  = run_q && !tag_busy && credit_ok && room_ok && !rp_valid && int_valid &&
                     (int_turn_q || !lcmp_mdc_valid_i);
  assign lcmp_mdc_ready_o = run_q && !tag_busy && credit_ok && room_ok && !rp_valid &&
                            !(int_valid && int_turn_q);
  assign host_take = lcmp_mdc_valid_i && lcmp_mdc_ready_o;
  assign issue = rp_take || int_take || host_take;
  assign s0_req = rp_take ? rp_req : int_take ? int_req : host_req;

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
    end else if (int_take) begin
      int_turn_q <= 1'b0;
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
  assign managed_host = lop.mode == ModeCip &&
                        (lop.op == LopRead || lop.op == LopWrite || lop.op == LopMerge);

  always_comb begin
    walk_way = '0;
    for (int w = int'(MdcWays) - 1; w >= 0; w--) begin
      logic [MemLineW-1:0] way_line;
      way_line = {way_tag[w], set};
      walk_cand[w] = walk_mask[w] && way_valid[w] && !way_pend[w] && !way_pin[w] &&
                     way_line >= walk_lo && way_line <= walk_hi &&
                     (way_dirty[w] || walk_inval);
      if (walk_cand[w]) begin
        walk_way = MdcWayW'(unsigned'(w));
      end
    end
  end

  assign walk_any = |walk_cand;

  // ==========================================================================
  // Hit stage decision
  // ==========================================================================
  always_comb begin
    logic evict_wb;
    logic need_mshr;
    logic res_ok;
    logic [MshrW-1:0] own;

    act = '0;
    act.modify = ModPlc;
    act.idx = {set, hit_way};
    nack = 1'b0;
    int_res = '0;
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
      KindInstall, KindHost, KindClear, KindWalk: log_err.code = ErrDescFill;
    endcase
    own = s2_req_q.mshr;
    evict_wb = way_valid[victim_way] && way_dirty[victim_way];
    need_mshr = s2_req_q.kind != KindClear;
    res_ok         = victim_ok && (!evict_wb || wb_free_any) &&
                     (!need_mshr || (mshr_free_any &&
                                     (s2_req_q.kind != KindHost || quota_ok)));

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
      act.out = s2_req_q.kind == KindHost;
      if (!s2_req_q.fail) begin
        act.look = 1'b1;
        act.need = 1'b1;
        if (is_write) begin
          act.wr      = 1'b1;
          t_upd       = 1'b1;
          t_set_dirty = 1'b1;
        end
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
          t_clr_valid = walk_inval;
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
      // bypass and ops without a descriptor in this release
      act.out       = s2_req_q.kind == KindHost;
      int_res.valid = s2_req_q.kind == KindPoison;
      log_valid     = s2_req_q.kind == KindPoison;
    end else if (hit && !hit_pend) begin
      t_touch = 1'b1;
      unique case (s2_req_q.kind)
        KindHost: begin
          act.out  = 1'b1;
          act.look = 1'b1;
          act.need = 1'b1;
          if (is_write) begin
            act.wr      = 1'b1;
            t_upd       = 1'b1;
            t_set_dirty = 1'b1;
          end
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
          act.look       = 1'b1;
          act.wr         = 1'b1;
          act.modify     = ModClear;
          act.clear_done = 1'b1;
          t_upd          = 1'b1;
          t_set_dirty    = 1'b1;
          t_clr_pin      = 1'b1;
          int_res.valid  = 1'b1;
        end
        KindWbErr, KindWalk, KindInstall: begin
          t_upd         = 1'b1;
          t_set_pin     = 1'b1;
          t_set_dirty   = 1'b1;
          int_res.valid = 1'b1;
          log_valid     = 1'b1;
        end
      endcase
    end else if (hit) begin
      // secondary miss
      unique case (s2_req_q.kind)
        KindHost: begin
          nack     = queue_full;
          m_append = !queue_full;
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
      endcase
    end else if (s2_req_q.kind == KindWbErr && !(wb_look_hit && wb_look_idx == s2_req_q.wb)) begin
      // a newer copy is in the buffer and will be written
      int_res.valid = 1'b1;
      log_valid     = 1'b1;
    end else if (!res_ok) begin
      nack          = s2_req_q.kind == KindHost;
      int_res.valid = s2_req_q.kind != KindHost;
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
      if (s2_req_q.kind == KindClear) begin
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
        m_append      = s2_req_q.kind == KindHost;
        m_append_mshr = mshr_free_idx;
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
          // A poison only starts the fetch and is retried until it hits, so
          // a fetch that fails leaves it queued for the next one.
          if (s2_req_q.kind == KindPoison) begin
            int_res.valid = 1'b1;
            int_res.retry = 1'b1;
          end
        end
      end
    end

    // Log a write-back error on its first pass, whether taken or retried.
    if (s2_valid_q && s2_req_q.kind == KindWbErr) begin
      log_valid = !s2_req_q.again;
    end
  end

  assign s2_keep = act.out || act.look || act.need || act.wr || act.wb_push;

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
      .inst_wb_o      (mshr_wb),
      .inst_wb_idx_o  (mshr_wb_idx),
      .wake_o         (mdc_hif_wake_o)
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
      .inst_read_i     (inst_read_wb),
      .inst_idx_i      (s4_act_q.inst_wb_idx),
      .inst_desc_o     (inst_desc_wb),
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
      .mdc_csr_clear_done_o (mdc_csr_clear_done_o),
      .int_valid_o          (int_valid),
      .int_req_o            (int_req),
      .int_take_i           (int_take),
      .int_res_i            (int_res),
      .clear_applied_i      (m_valid_q && m_act_q.clear_done),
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
    end else begin
      s1_valid_q   <= issue;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q && s2_keep;
      s4_valid_q   <= s3_valid_q;
      m_valid_q    <= s4_valid_q;
      nack_valid_q <= s2_valid_q && nack;
      err_valid_q  <= log_valid;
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
    if (s2_valid_q && nack) begin
      nack_q.op   <= lop.op;
      nack_q.trk  <= lop.trk;
      nack_q.part <= lop.part;
      nack_q.cause <= NackMshr;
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
      .m_wr_i     (m_wr),
      .m_wr_desc_i(m_new_desc),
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
  // Modify slot
  // ==========================================================================
  svr_plc u_plc (
      .op_i      (m_req_q.cop),
      .desc_i    (m_desc),
      .fill_err_i(m_req_q.fail),
      .mop_o     (m_mop)
  );

  assign m_inst_desc = m_act_q.inst_wb ? inst_desc_wb : inst_desc_mshr;

  always_comb begin
    m_new_desc = m_mop.desc;
    unique case (m_act_q.modify)
      ModPoison: begin
        m_new_desc        = m_desc;
        m_new_desc.poison = 1'b1;
      end
      ModClear:   m_new_desc = '0;
      ModInstall: m_new_desc = m_inst_desc;
      ModPlc:     m_new_desc = m_mop.desc;
    endcase
  end

  assign m_wr     = m_valid_q && m_act_q.wr;
  assign out_push = m_valid_q && m_act_q.out;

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
      .in_data_i  (m_mop),
      .out_valid_o(mdc_ldec_valid_o),
      .out_ready_i(mdc_ldec_ready_i),
      .out_data_o (mdc_ldec_op_o),
      .count_o    (out_count)
  );

endmodule
