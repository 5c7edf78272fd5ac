// ============================================================================
// svr_mdc_hit.sv : descriptor cache hit-stage compares and decision
// ============================================================================

module svr_mdc_hit
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation in S2
    input logic                   s2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // address fields belong to svr_ldec
    input mdc_req_t               s2_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [MdcSetW-1:0] set_i,
    input logic     [MdcTagW-1:0] tag_i,

    // configuration
    /* verilator lint_off UNUSEDSIGNAL */  // only the MSHR maximum is looked at
    input svr_part_cfg_t [NumPart-1:0] csr_mdc_part_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [   HotW-1:0] sample_i,

    // tag view of the set
    input logic [MdcWays-1:0][MdcTagW-1:0] way_tag_i,
    input logic [MdcWays-1:0]              way_valid_i,
    input logic [MdcWays-1:0]              way_pend_i,
    input logic [MdcWays-1:0]              way_dirty_i,
    input logic [MdcWays-1:0]              way_pin_i,
    input logic                            victim_ok_i,
    input logic [MdcWayW-1:0]              victim_way_i,

    // MSHRs
    input logic [NumMshr-1:0]                   mshr_valid_i,
    input logic [NumMshr-1:0][     MdcIdxW-1:0] mshr_idx_i,
    input logic [NumMshr-1:0][MdcQueuePtrW-1:0] mshr_count_i,
    input logic [NumPart-1:0][         MshrW:0] part_count_i,
    input logic                                 mshr_free_any_i,
    input logic                                 mshr_free_two_i,
    input logic [  MshrW-1:0]                   mshr_free_idx_i,
    input logic [NumMshr-1:0]                   mshr_wb_i,
    input logic [NumMshr-1:0][      MdcWbW-1:0] mshr_wb_idx_i,

    // MSHR reservation
    input  logic                resv_valid_i,
    input  logic [MdcWaitW-1:0] resv_idx_i,
    input  logic                resv_known_i,
    input  logic [   PartW-1:0] resv_part_i,
    output logic                resv_host_o,
    output logic [MdcWaitW-1:0] resv_wait_idx_o,
    output logic [   PartW-1:0] resv_part_o,
    output logic                resv_refused_o,
    output logic                resv_quota_ok_o,
    output logic                resv_open_o,

    // write-back buffer
    input logic              wb_free_any_i,
    input logic [MdcWbW-1:0] wb_free_idx_i,
    input logic              wb_look_hit_i,
    input logic [MdcWbW-1:0] wb_look_idx_i,

    // page lock pins and walk range
    input logic [  NumEng-1:0]              pin_valid_i,
    input logic [  NumEng-1:0][MdcIdxW-1:0] pin_idx_i,
    input logic                             walk_inval_i,
    input logic [MemLineW-1:0]              walk_lo_i,
    input logic [MemLineW-1:0]              walk_hi_i,
    input logic [ MdcWays-1:0]              walk_mask_i,

    // compare results
    output logic [MdcWays-1:0] hit_vec_o,
    output logic               hit_o,
    output logic               hit_pend_o,
    output logic [MdcWayW-1:0] hit_way_o,
    output logic [MdcWays-1:0] lock_pin_o,

    // work for the stages behind S2
    output mdc_act_t act_o,
    output logic     nack_o,
    output logic     keep_o,

    // results to the sources
    output mdc_ires_t int_res_o,
    output logic      eng_res_valid_o,
    output logic      eng_res_retry_o,
    output logic      pin_set_o,

    // tag and state updates
    output mdc_tag_upd_t tag_upd_o,

    // MSHR updates
    output logic              m_alloc_o,
    output logic              m_alloc_wb_o,
    output logic [MdcWbW-1:0] m_alloc_wb_idx_o,
    output logic              m_append_o,
    output logic [ MshrW-1:0] m_append_mshr_o,
    output logic              m_deq_o,
    output logic              m_rel_o,

    // write-back buffer updates
    output logic                w_alloc_o,
    output logic [MemLineW-1:0] w_alloc_line_o,
    output logic                w_alloc_walk_o,
    output logic                w_take_o,
    output logic [  MdcWbW-1:0] w_take_idx_o,

    // error log
    output logic     log_valid_o,
    output svr_err_t log_err_o
);

  /* verilator lint_off UNUSEDSIGNAL */  // address fields belong to svr_ldec
  svr_lop_t                          lop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ MdcWays-1:0]          hit_vec;
  logic                              hit;
  logic                              hit_pend;
  logic      [ MdcWayW-1:0]          hit_way;
  logic      [ NumMshr-1:0]          msh_match;
  logic      [   MshrW-1:0]          msh_sel;
  logic                              queue_full;
  logic                              quota_ok;
  logic      [MdcWaitW-1:0]          wait_idx;
  logic      [ NumPart-1:0][MshrW:0] mshr_max_q;
  logic                              resv_own;
  logic                              resv_global;
  logic                              resv_local;
  logic                              quota_two;
  logic                              quota_take;
  logic                              mshr_ok;
  logic                              mshr_refused;
  logic                              is_write;
  logic                              managed_host;
  logic                              tiered_host;
  logic      [ MdcWays-1:0]          lock_pin;
  logic      [ MdcWays-1:0]          walk_cand;
  logic                              walk_any;
  logic      [ MdcWayW-1:0]          walk_way;
  logic      [ SampleW-1:0]          sample_cnt_q;
  logic      [ SampleW-1:0]          sample_mask;
  logic                              sample_hit;
  mdc_act_t                          act;
  logic                              nack;
  logic                              s2_keep;
  mdc_ires_t                         int_res;
  logic                              eng_res_valid;
  logic                              eng_res_retry;
  logic                              pin_set;
  logic                              t_alloc;
  logic                              t_touch;
  logic                              t_upd;
  logic      [ MdcWayW-1:0]          t_way;
  logic                              t_set_valid;
  logic                              t_clr_valid;
  logic                              t_set_pend;
  logic                              t_clr_pend;
  logic                              t_set_dirty;
  logic                              t_clr_dirty;
  logic                              t_set_pin;
  logic                              t_clr_pin;
  logic                              m_alloc;
  logic                              m_alloc_wb;
  logic      [  MdcWbW-1:0]          m_alloc_wb_idx;
  logic                              m_append;
  logic      [   MshrW-1:0]          m_append_mshr;
  logic                              m_deq;
  logic                              m_rel;
  logic                              w_alloc;
  logic      [MemLineW-1:0]          w_alloc_line;
  logic                              w_alloc_walk;
  logic                              w_take;
  logic      [  MdcWbW-1:0]          w_take_idx;
  logic                              log_valid;
  svr_err_t                          log_err;

  assign lop = s2_req_i.cop.lop;

  // ==========================================================================
  // Hit stage compares
  // ==========================================================================
  always_comb begin
    for (int unsigned w = 0; w < MdcWays; w++) begin
      hit_vec[w] = way_tag_i[w] == tag_i && (way_valid_i[w] || way_pend_i[w]);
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
  assign hit_pend = |(hit_vec & way_pend_i);

  // The MSHR compare takes the set against every MSHR beside the tag
  // compare and picks the way from the one-hot hit vector, so the encoded
  // hit way stays off this path.
  always_comb begin
    msh_sel = '0;
    for (int m = int'(NumMshr) - 1; m >= 0; m--) begin
      msh_match[m] = mshr_valid_i[m] && mshr_idx_i[m][MdcIdxW-1:MdcWayW] == set_i &&
                     hit_vec[mshr_idx_i[m][MdcWayW-1:0]];
      if (msh_match[m]) begin
        msh_sel = MshrW'(unsigned'(m));
      end
    end
  end

  assign queue_full = mshr_count_i[msh_sel] == MdcQueuePtrW'(MdcQueueNum);
  assign quota_ok = part_count_i[lop.part] < mshr_max_q[lop.part];
  assign is_write = lop.op == LopWrite;

  // MSHR reservation. While a refused tracker holds the reservation, the
  // last free MSHR is kept for it if its partition is below its quota, and
  // the last quota slot of its partition is kept for it in any case. Before
  // its partition is known every partition is treated as its own.
  assign wait_idx = lop.op == LopRead ? MdcWaitW'(lop.trk[RdTrkW-1:0]) :
                                        MdcWaitW'(NumRdTrk) + MdcWaitW'(lop.trk[WrTrkW-1:0]);
  assign resv_own = s2_req_i.kind == KindHost && resv_valid_i && resv_idx_i == wait_idx;
  assign resv_global = resv_valid_i && !resv_own &&
                       (!resv_known_i ||
                        part_count_i[resv_part_i] < mshr_max_q[resv_part_i]);
  assign resv_local = resv_valid_i && !resv_own && (!resv_known_i || resv_part_i == lop.part);
  assign quota_two = part_count_i[lop.part] + 1'b1 < mshr_max_q[lop.part];
  assign quota_take = quota_ok && (!resv_local || quota_two);
  assign mshr_ok = mshr_free_any_i && (!resv_global || mshr_free_two_i);
  assign managed_host = (lop.mode == ModeCip || lop.mode == ModeTiered) &&
                        (lop.op == LopRead || lop.op == LopWrite || lop.op == LopMerge);
  assign tiered_host = s2_req_i.kind == KindHost && lop.mode == ModeTiered && managed_host;

  // ways of this set_i pinned by a page lock
  always_comb begin
    lock_pin = '0;
    for (int unsigned g = 0; g < NumEng; g++) begin
      if (pin_valid_i[g] && pin_idx_i[g][MdcIdxW-1:MdcWayW] == set_i) begin
        lock_pin[pin_idx_i[g][MdcWayW-1:0]] = 1'b1;
      end
    end
  end

  // A locked way is written back by a walk but never invalidated
  always_comb begin
    walk_way = '0;
    for (int w = int'(MdcWays) - 1; w >= 0; w--) begin
      logic [MemLineW-1:0] way_line;
      way_line = {way_tag_i[w], set_i};
      walk_cand[w] = walk_mask_i[w] && way_valid_i[w] && !way_pend_i[w] && !way_pin_i[w] &&
                     way_line >= walk_lo_i && way_line <= walk_hi_i &&
                     (way_dirty_i[w] || (walk_inval_i && !lock_pin[w]));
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
      sample_mask[b] = b < 32'(sample_i);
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
    act.idx = {set_i, hit_way};
    nack = 1'b0;
    mshr_refused = 1'b0;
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
    m_alloc_wb_idx = wb_look_idx_i;
    m_append = 1'b0;
    m_append_mshr = msh_sel;
    m_deq = 1'b0;
    m_rel = 1'b0;
    w_alloc = 1'b0;
    w_alloc_line = {way_tag_i[victim_way_i], set_i};
    w_alloc_walk = 1'b0;
    w_take = 1'b0;
    w_take_idx = wb_look_idx_i;
    log_valid = 1'b0;
    log_err = '0;
    log_err.addr = HostAddrW'(mem_line_addr(lop.desc_line));
    log_err.part = lop.part;
    log_err.region = lop.region;
    unique case (s2_req_i.kind)
      KindPoison: begin
        log_err.code = ErrHostWr;
        log_err.addr = HostAddrW'({lop.page, lop.line, {LineOffW{1'b0}}});
      end
      KindWbErr: log_err.code = ErrDescWb;
      default:   log_err.code = ErrDescFill;
    endcase
    own = s2_req_i.mshr;
    eng_op = s2_req_i.kind == KindEng;
    // commits, sweep look-ups and poisoning aborts may change the descriptor
    eng_wr = eng_op && (lop.op == LopCommit || lop.op == LopAge ||
                        (lop.op == LopAbort && s2_req_i.poison));
    evict_wb = way_valid_i[victim_way_i] && way_dirty_i[victim_way_i];
    need_mshr = !(s2_req_i.kind == KindClear && !s2_req_i.tiered);
    res_ok         = victim_ok_i && (!evict_wb || wb_free_any_i) &&
                     (!need_mshr || (mshr_ok && (s2_req_i.kind != KindHost || quota_take)));
    // every way pinned for a write-back error: only a page clear frees one
    stuck = &way_pin_i;

    if (!s2_valid_i) begin
      // bubble
    end else if (s2_req_i.kind == KindInstall) begin
      act.idx = mshr_idx_i[own];
      t_way   = mshr_idx_i[own][MdcWayW-1:0];
      if (mshr_count_i[own] == '0) begin
        m_rel       = 1'b1;
        t_upd       = 1'b1;
        t_clr_pend  = 1'b1;
        t_set_valid = !s2_req_i.fail;
      end
      if (s2_req_i.fail) begin
        log_valid = 1'b1;
      end else begin
        act.look        = 1'b1;
        act.wr          = 1'b1;
        act.modify      = ModInstall;
        act.inst_wb     = mshr_wb_i[own];
        act.inst_wb_idx = mshr_wb_idx_i[own];
        t_touch         = 1'b1;
      end
    end else if (s2_req_i.replay) begin
      act.idx = mshr_idx_i[own];
      t_way   = mshr_idx_i[own][MdcWayW-1:0];
      m_deq   = 1'b1;
      if (mshr_count_i[own] == MdcQueuePtrW'(1'b1)) begin
        m_rel       = 1'b1;
        t_upd       = 1'b1;
        t_clr_pend  = 1'b1;
        t_set_valid = !s2_req_i.fail;
      end
      act.out = s2_req_i.kind == KindHost || eng_op;
      if (!s2_req_i.fail) begin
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
    end else if (s2_req_i.kind == KindWalk) begin
      int_res.valid = 1'b1;
      if (walk_any) begin
        int_res.left = walk_cand & ~(MdcWays'(1) << walk_way);
        int_res.more = |int_res.left;
        t_way        = walk_way;
        act.idx      = {set_i, walk_way};
        if (way_dirty_i[walk_way] && !wb_free_any_i) begin
          int_res.retry = 1'b1;
          int_res.more  = 1'b1;
        end else begin
          t_upd       = 1'b1;
          t_clr_valid = walk_inval_i && !lock_pin[walk_way];
          if (way_dirty_i[walk_way]) begin
            w_alloc      = 1'b1;
            w_alloc_line = {way_tag_i[walk_way], set_i};
            w_alloc_walk = 1'b1;
            t_clr_dirty  = 1'b1;
            act.wb_push  = 1'b1;
            act.wb_idx   = wb_free_idx_i;
            act.look     = 1'b1;
            act.need     = 1'b1;
          end
        end
      end
    end else if ((s2_req_i.kind == KindHost && !managed_host) ||
                 (s2_req_i.kind == KindPoison && lop.mode != ModeCip)) begin
      // bypass, and write errors outside managed space
      act.out       = s2_req_i.kind == KindHost;
      int_res.valid = s2_req_i.kind == KindPoison;
      log_valid     = s2_req_i.kind == KindPoison;
    end else if (hit && (s2_req_i.kind == KindWbErr || s2_req_i.kind == KindWalk ||
                         s2_req_i.kind == KindInstall)) begin
      // failed write-back whose line is cached: pin it dirty
      t_touch       = !hit_pend;
      t_upd         = 1'b1;
      t_set_pin     = 1'b1;
      t_set_dirty   = 1'b1;
      int_res.valid = 1'b1;
      log_valid     = 1'b1;
    end else if (hit && !hit_pend) begin
      t_touch = 1'b1;
      unique case (s2_req_i.kind)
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
          eng_res_valid = s2_req_i.block;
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
            act.need       = s2_req_i.tiered;
            act.wr         = 1'b1;
            act.modify     = ModClear;
            act.clear_done = 1'b1;
            t_upd          = 1'b1;
            t_set_dirty    = 1'b1;
            t_clr_pin      = 1'b1;
            int_res.valid  = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end else if (hit) begin
      // secondary miss
      unique case (s2_req_i.kind)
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
        default: begin
        end
      endcase
    end else if (s2_req_i.kind == KindWbErr && !(wb_look_hit_i && wb_look_idx_i == s2_req_i.wb)) begin
      // a newer copy is in the buffer and will be written
      int_res.valid = 1'b1;
      log_valid     = 1'b1;
    end else if ((s2_req_i.kind == KindPoison || s2_req_i.kind == KindClear) &&
                 (stuck || (s2_req_i.last && need_mshr && res_ok))) begin
      // Give up rather than retry for ever: the set_i holds no way that can be
      // freed, or every fetch of the descriptor failed. A dropped poison is
      // still logged. A clear is not logged here, because svr_csr ends it
      // with a command error at the go register.
      int_res.valid = 1'b1;
      int_res.quit  = 1'b1;
      log_valid     = s2_req_i.kind == KindPoison;
    end else if (!res_ok) begin
      nack          = s2_req_i.kind == KindHost;
      mshr_refused  = victim_ok_i && (!evict_wb || wb_free_any_i);
      eng_res_valid = eng_op;
      eng_res_retry = eng_op;
      int_res.valid = s2_req_i.kind != KindHost && !eng_op;
      int_res.retry = 1'b1;
    end else begin
      // miss: take a way, evict its descriptor, fetch or install
      t_alloc = 1'b1;
      t_touch = 1'b1;
      t_upd   = 1'b1;
      t_way   = victim_way_i;
      act.idx = {set_i, victim_way_i};
      if (evict_wb) begin
        w_alloc     = 1'b1;
        act.wb_push = 1'b1;
        act.wb_idx  = wb_free_idx_i;
        act.look    = 1'b1;
        act.need    = 1'b1;
      end
      if (s2_req_i.kind == KindClear && !s2_req_i.tiered) begin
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
        m_append      = s2_req_i.kind == KindHost || eng_op;
        m_append_mshr = mshr_free_idx_i;
        eng_res_valid = eng_op;
        if (s2_req_i.kind == KindWbErr) begin
          m_alloc_wb     = 1'b1;
          m_alloc_wb_idx = s2_req_i.wb;
          w_take         = 1'b1;
          w_take_idx     = s2_req_i.wb;
          t_set_pin      = 1'b1;
          t_set_dirty    = 1'b1;
          int_res.valid  = 1'b1;
          log_valid      = 1'b1;
        end else begin
          m_alloc_wb  = wb_look_hit_i;
          w_take      = wb_look_hit_i;
          t_clr_dirty = 1'b1;
          t_clr_pin   = 1'b1;
          // A poison or a tiered clear only starts the fetch and is retried
          // until it hits, so a fetch that fails leaves it queued for the
          // next one.
          if (s2_req_i.kind == KindPoison || s2_req_i.kind == KindClear) begin
            int_res.valid = 1'b1;
            int_res.retry = 1'b1;
            int_res.fetch = 1'b1;
          end
        end
      end
    end

    // Log a write-back error on its first pass, whether taken or retried.
    if (s2_valid_i && s2_req_i.kind == KindWbErr) begin
      log_valid = !s2_req_i.again;
    end

    // An MSHR or way shortage is answered from the modify slot, in order
    // with the refusals made there.
    act.nack = nack;
  end

  assign s2_keep = act.out || act.look || act.need || act.wr || act.wb_push || act.nack;

  // ==========================================================================
  // MSHR limits
  // ==========================================================================
  // The limits are taken from svr_csr a cycle late, so that the link from
  // its register port ends at a flop and not in the tag state update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_max_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumPart; part++) begin
        mshr_max_q[part] <= csr_mdc_part_i[part].mshr_max;
      end
    end
  end

  // ==========================================================================
  // Hotness sampling counter
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_cnt_q <= '0;
    end else if (s2_valid_i && tiered_host && act.look) begin
      sample_cnt_q <= sample_cnt_q + 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign hit_vec_o        = hit_vec;
  assign hit_o            = hit;
  assign hit_pend_o       = hit_pend;
  assign hit_way_o        = hit_way;
  assign lock_pin_o       = lock_pin;
  assign act_o            = act;
  assign nack_o           = nack;
  assign resv_host_o      = s2_valid_i && s2_req_i.kind == KindHost && !s2_req_i.replay;
  assign resv_wait_idx_o  = wait_idx;
  assign resv_part_o      = lop.part;
  assign resv_refused_o   = nack && mshr_refused;
  assign resv_quota_ok_o  = quota_ok;
  assign resv_open_o      = resv_known_i && mshr_free_any_i &&
                            part_count_i[resv_part_i] < mshr_max_q[resv_part_i];
  assign keep_o           = s2_keep;
  assign int_res_o        = int_res;
  assign eng_res_valid_o  = eng_res_valid;
  assign eng_res_retry_o  = eng_res_retry;
  assign pin_set_o        = pin_set;

  always_comb begin
    tag_upd_o           = '0;
    tag_upd_o.alloc     = t_alloc;
    tag_upd_o.touch     = t_touch;
    tag_upd_o.upd       = t_upd;
    tag_upd_o.way       = t_way;
    tag_upd_o.set_valid = t_set_valid;
    tag_upd_o.clr_valid = t_clr_valid;
    tag_upd_o.set_pend  = t_set_pend;
    tag_upd_o.clr_pend  = t_clr_pend;
    tag_upd_o.set_dirty = t_set_dirty;
    tag_upd_o.clr_dirty = t_clr_dirty;
    tag_upd_o.set_pin   = t_set_pin;
    tag_upd_o.clr_pin   = t_clr_pin;
  end

  assign m_alloc_o        = m_alloc;
  assign m_alloc_wb_o     = m_alloc_wb;
  assign m_alloc_wb_idx_o = m_alloc_wb_idx;
  assign m_append_o       = m_append;
  assign m_append_mshr_o  = m_append_mshr;
  assign m_deq_o          = m_deq;
  assign m_rel_o          = m_rel;

  assign w_alloc_o        = w_alloc;
  assign w_alloc_line_o   = w_alloc_line;
  assign w_alloc_walk_o   = w_alloc_walk;
  assign w_take_o         = w_take;
  assign w_take_idx_o     = w_take_idx;

  assign log_valid_o      = log_valid;
  assign log_err_o        = log_err;

endmodule
