// ============================================================================
// svr_msch.sv : downstream scheduler
// ============================================================================

module svr_msch
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // clients, in acceptance order
    input  logic       ldec_msch_valid_i,
    output logic       ldec_msch_ready_o,
    input  svr_dreq_t  ldec_msch_req_i,
    input  svr_wdata_t ldec_msch_wdata_i,
    input  logic       mdc_msch_valid_i,
    output logic       mdc_msch_ready_o,
    input  svr_dreq_t  mdc_msch_req_i,
    input  svr_wdata_t mdc_msch_wdata_i,
    input  logic       alloc_msch_valid_i,
    output logic       alloc_msch_ready_o,
    input  svr_dreq_t  alloc_msch_req_i,
    input  svr_wdata_t alloc_msch_wdata_i,
    input  logic       tier_msch_valid_i,
    output logic       tier_msch_ready_o,
    input  svr_dreq_t  tier_msch_req_i,
    input  svr_wdata_t tier_msch_wdata_i,
    input  logic       rpk_msch_valid_i,
    output logic       rpk_msch_ready_o,
    input  svr_dreq_t  rpk_msch_req_i,
    input  svr_wdata_t rpk_msch_wdata_i,

    // responses and credits
    output logic                 msch_rd_valid_o,
    output svr_drd_t             msch_rd_o,
    output logic                 msch_wr_valid_o,
    output svr_dwr_t             msch_wr_o,
    output logic                 msch_hif_wcredit_valid_o,
    output logic     [PartW-1:0] msch_hif_wcredit_part_o,

    // configuration and counters
    input  svr_msch_cfg_t             csr_msch_cfg_i,
    output logic                      msch_csr_beat_valid_o,
    output logic                      msch_csr_beat_write_o,
    output logic                      msch_csr_beat_narrow_o,
    output logic          [PartW-1:0] msch_csr_beat_part_o,
    output svr_prio_e                 msch_csr_beat_prio_o,

    // memory AXI4 master
    output logic                m_awvalid_o,
    input  logic                m_awready_i,
    output logic [ MemWidW-1:0] m_awid_o,
    output logic [MemAddrW-1:0] m_awaddr_o,
    output logic [         7:0] m_awlen_o,
    output logic [         2:0] m_awsize_o,
    output logic [         1:0] m_awburst_o,
    output logic                m_wvalid_o,
    input  logic                m_wready_i,
    output logic [MemDataW-1:0] m_wdata_o,
    output logic [MemStrbW-1:0] m_wstrb_o,
    output logic                m_wlast_o,
    input  logic                m_bvalid_i,
    output logic                m_bready_o,
    input  logic [ MemWidW-1:0] m_bid_i,
    input  logic [         1:0] m_bresp_i,
    output logic                m_arvalid_o,
    input  logic                m_arready_i,
    output logic [ MemRidW-1:0] m_arid_o,
    output logic [MemAddrW-1:0] m_araddr_o,
    output logic [         7:0] m_arlen_o,
    output logic [         2:0] m_arsize_o,
    output logic [         1:0] m_arburst_o,
    input  logic                m_rvalid_i,
    output logic                m_rready_o,
    input  logic [ MemRidW-1:0] m_rid_i,
    input  logic [MemDataW-1:0] m_rdata_i,
    input  logic [         1:0] m_rresp_i,
    /* verilator lint_off UNUSEDSIGNAL */  // every beat is the last
    input  logic                m_rlast_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The AXI IDs carry the queue entries, and the engine write IDs follow them
  if (MemRidW < RdIdxW || MemWidW < WrIdxW) begin : g_id_check
    $error("svr_msch: an AXI ID is narrower than its queue index");
  end
  if (MemWidEngBase < WrqDepth || MemWidEngBase + NumEng > (1 << MemWidW)) begin : g_eng_id_check
    $error("svr_msch: the engine write IDs do not fit above the entries");
  end
  if (RdqHostLane + RdqMdcNum + RdqAllocNum + RdqTierNum + RdqRpkNum != RdqDepth) begin : g_rd_check
    $error("svr_msch: the read ranges do not fill the read queue");
  end

  // ==========================================================================
  // Client ports in client order
  // ==========================================================================
  logic       [NumClient-1:0] client_valid;
  logic       [NumClient-1:0] client_ready;
  svr_dreq_t  [NumClient-1:0] client_req;
  svr_wdata_t [NumClient-1:0] client_wdata;

  assign client_valid = {
    rpk_msch_valid_i, tier_msch_valid_i, alloc_msch_valid_i, mdc_msch_valid_i, ldec_msch_valid_i
  };
  assign client_req = {
    rpk_msch_req_i, tier_msch_req_i, alloc_msch_req_i, mdc_msch_req_i, ldec_msch_req_i
  };
  assign client_wdata = {
    rpk_msch_wdata_i, tier_msch_wdata_i, alloc_msch_wdata_i, mdc_msch_wdata_i, ldec_msch_wdata_i
  };
  assign ldec_msch_ready_o = client_ready[ClientHost];
  assign mdc_msch_ready_o = client_ready[ClientMdc];
  assign alloc_msch_ready_o = client_ready[ClientAlloc];
  assign tier_msch_ready_o = client_ready[ClientTier];
  assign rpk_msch_ready_o = client_ready[ClientRpk];

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // allocation and compare
  logic             [NumRdAlloc-1:0]               rd_avail;
  logic             [NumRdAlloc-1:0]               rd_avail_next;
  logic             [NumRdAlloc-1:0][  RdIdxW-1:0] rd_alloc_idx;
  logic             [NumRdAlloc-1:0]               rd_take;
  logic             [ NumClient-1:0]               wr_avail;
  logic             [ NumClient-1:0]               wr_avail_next;
  logic             [ NumClient-1:0][  WrIdxW-1:0] wr_alloc_idx;
  logic             [ NumClient-1:0]               wr_take;
  logic             [   NumPort-1:0][MemLineW-1:0] cmp_line;
  logic             [   NumPort-1:0][RdqDepth-1:0] rd_match;
  logic             [   NumPort-1:0][WrqDepth-1:0] wr_match;

  // queue state
  logic             [  RdqDepth-1:0]               rd_valid;
  logic             [  RdqDepth-1:0]               rd_blk;
  logic             [  WrqDepth-1:0]               wr_valid;
  logic             [  WrqDepth-1:0]               wr_issued;
  logic             [  WrqDepth-1:0]               wr_host;
  logic             [  WrqDepth-1:0]               wr_urgent;
  logic             [  WrqDepth-1:0]               wr_old;
  logic             [  WrqDepth-1:0]               wr_fwd_zero;
  logic             [  WrqDepth-1:0]               wr_cov_lo;
  logic             [  WrqDepth-1:0]               wr_cov_hi;

  // commits
  svr_msch_rd_cmt_t [   NumPort-1:0]               rd_cmt;
  logic             [   NumPort-1:0]               claim_valid;
  logic             [   NumPort-1:0][RdqDepth-1:0] claim_vec;
  logic             [   NumPort-1:0][  WrIdxW-1:0] claim_widx;
  svr_msch_wr_cmt_t [   NumPort-1:0]               wr_cmt;
  svr_msch_wline_t                                 wr_cmt_wline;
  svr_msch_wline_t  [ NumClient-1:0]               e0_wline;
  logic                                            mresp_valid;
  svr_msch_meta_t                                  mresp_meta;
  logic                                            mresp_room;
  logic             [ NumClient-1:0]               merge_rsv;
  logic             [ NumClient-1:0]               rsv_yield;
  logic             [   NumPort-1:0]               urgent_set;
  logic             [   NumPort-1:0]               fwd_inc;
  logic             [  WrqDepth-1:0]               wr_fwd_hold;
  logic             [   NumPort-1:0][  WrIdxW-1:0] rd_widx;
  logic                                            merge_credit;
  logic             [     PartW-1:0]               merge_credit_part;

  // selection and launch
  logic             [  NumLevel-1:0][RdqDepth-1:0] rd_level;
  logic             [  NumLevel-1:0][WrqDepth-1:0] wr_level;
  logic                                            rd_pick_valid;
  logic             [    RdIdxW-1:0]               rd_pick_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // reads have no urgent level
  logic             [    LevelW-1:0]               rd_pick_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            rd_cand_valid;
  logic             [    RdIdxW-1:0]               rd_cand_idx;
  logic                                            rd_cand_old;
  logic                                            rd_cand_pair;
  logic                                            rd_cand_hold;
  svr_msch_rent_t                                  rd_cand_ent;
  logic             [  MemLineW-1:0]               rd_launch_line;
  logic                                            wr_pick_valid;
  logic             [    WrIdxW-1:0]               wr_pick_idx;
  logic             [    LevelW-1:0]               wr_pick_level;
  /* verilator lint_off UNUSEDSIGNAL */  // the launch takes the write only when it may
  logic                                            wr_cand_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [    WrIdxW-1:0]               wr_cand_idx;
  logic                                            wr_cand_ok;
  logic                                            wr_cand_urgent;
  logic                                            wr_cand_old;
  logic                                            wr_cand_hold;
  svr_msch_ent_t                                   wr_cand_ent;
  logic             [  MemLineW-1:0]               wr_launch_line;
  logic                                            rd_launch;
  logic                                            wr_launch;
  logic                                            rd_waiting;
  logic             [      WrIdxW:0]               wr_pending;
  logic                                            wdata_valid;
  svr_msch_wline_t                                 wdata;

  // open rows
  logic                                            row_upd_valid;
  logic             [     BankW-1:0]               row_upd_bank;
  logic             [   RowKeyW-1:0]               row_upd_row;
  logic                                            row_upd_capped;
  logic             [   NumBank-1:0]               row_open;
  logic             [   NumBank-1:0][ RowKeyW-1:0] row;
  logic             [   NumBank-1:0]               row_capped;
  logic             [    NumCap-1:0]               cap_valid;
  logic                                            rd_cand_open;
  logic                                            wr_cand_open;

  // returns
  logic                                            fwd_valid;
  logic             [    RdIdxW-1:0]               fwd_idx;
  logic             [    WrIdxW-1:0]               fwd_widx;
  logic                                            fwd_req;
  logic                                            fwd_gnt;
  logic                                            fwd_take;
  logic                                            fwd_data_valid;
  logic             [  MemDataW-1:0]               fwd_data;
  logic                                            rd_block;
  logic                                            meta_rd_en;
  logic             [    RdIdxW-1:0]               meta_rd_idx;
  svr_msch_meta_t                                  meta_rd_data;
  logic                                            rd_done;
  logic             [    RdIdxW-1:0]               rd_done_idx;
  logic                                            done_blk;
  logic             [    WrIdxW-1:0]               done_blk_widx;
  logic                                            rd_cnt_dec;
  logic             [    WrIdxW-1:0]               rd_cnt_dec_idx;
  logic                                            fwd_dec;
  logic             [    WrIdxW-1:0]               fwd_dec_idx;
  logic                                            wr_free;
  logic             [    WrIdxW-1:0]               wr_free_idx;
  svr_msch_meta_t                                  free_meta;
  logic                                            free_host;
  logic             [     PartW-1:0]               free_part;
  logic                                            free_credit;
  logic                                            free_look;
  logic             [    WrIdxW-1:0]               free_look_idx;
  logic                                            post_look;
  logic             [    WrIdxW-1:0]               post_look_idx;
  logic             [    WrIdxW-1:0]               mresp_look_idx;

  // posted destination writes
  logic             [  WrqDepth-1:0]               wr_post;
  logic                                            wr_cand_post;
  logic             [  WrqDepth-1:0][    EngW-1:0] wr_eng;
  logic             [      EngW-1:0]               wr_cand_eng;
  logic                                            post_free;
  logic             [    WrIdxW-1:0]               post_free_idx;
  svr_msch_meta_t                                  post_free_meta;
  logic             [  MemLineW-1:0]               post_free_line;
  logic             [   NumPort-1:0][  NumEng-1:0] post_match;
  logic                                            post_pop;
  logic             [      EngW-1:0]               post_pop_eng;
  svr_msch_meta_t   [    NumEng-1:0]               post_head_meta;
  logic             [    NumEng-1:0][PostPtrW-1:0] post_head;
  logic             [    NumEng-1:0][PostPtrW-1:0] post_mark;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic             [    NumEng-1:0][PostPtrW-1:0] post_count;
  logic             [    NumEng-1:0][PostPtrW-1:0] post_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [    NumEng-1:0]               post_room;
  logic             [    NumEng-1:0]               post_room_next;
  logic             [    NumEng-1:0]               post_accept;

  assign fwd_take = fwd_req && fwd_gnt;

  // ==========================================================================
  // Enqueue
  // ==========================================================================
  svr_msch_enq u_enq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bank_lsb_i        (csr_msch_cfg_i.bank_lsb),
      .row_lsb_i         (csr_msch_cfg_i.row_lsb),
      .row_bits_i        (csr_msch_cfg_i.row_bits),
      .valid_i           (client_valid),
      .ready_o           (client_ready),
      .req_i             (client_req),
      .wdata_i           (client_wdata),
      .rd_avail_i        (rd_avail),
      .rd_avail_next_i   (rd_avail_next),
      .rd_alloc_idx_i    (rd_alloc_idx),
      .rd_take_o         (rd_take),
      .wr_avail_i        (wr_avail),
      .wr_avail_next_i   (wr_avail_next),
      .wr_alloc_idx_i    (wr_alloc_idx),
      .wr_take_o         (wr_take),
      .post_room_i       (post_room),
      .post_room_next_i  (post_room_next),
      .post_accept_o     (post_accept),
      .cmp_line_o        (cmp_line),
      .rd_match_i        (rd_match),
      .wr_match_i        (wr_match),
      .rsv_yield_i       (rsv_yield),
      .mresp_room_i      (mresp_room),
      .e0_wline_o        (e0_wline),
      .post_match_i      (post_match),
      .rd_valid_i        (rd_valid),
      .rd_blk_i          (rd_blk),
      .rd_done_i         (rd_done),
      .rd_done_idx_i     (rd_done_idx),
      .wr_valid_i        (wr_valid),
      .wr_issued_i       (wr_issued),
      .wr_host_i         (wr_host),
      .wr_urgent_i       (wr_urgent),
      .wr_old_i          (wr_old),
      .wr_fwd_zero_i     (wr_fwd_zero),
      .wr_cov_lo_i       (wr_cov_lo),
      .wr_cov_hi_i       (wr_cov_hi),
      .wr_free_i         (wr_free),
      .wr_free_idx_i     (wr_free_idx),
      .wr_post_i         (wr_post),
      .wr_eng_i          (wr_eng),
      .wr_post_free_i    (post_free),
      .wr_post_free_idx_i(post_free_idx),
      .post_mark_i       (post_mark),
      .row_open_i        (row_open),
      .row_i             (row),
      .row_capped_i      (row_capped),
      .rd_cmt_o          (rd_cmt),
      .claim_valid_o     (claim_valid),
      .claim_vec_o       (claim_vec),
      .claim_widx_o      (claim_widx),
      .wr_cmt_o          (wr_cmt),
      .wr_cmt_wline_o    (wr_cmt_wline),
      .merge_rsv_o       (merge_rsv),
      .urgent_set_o      (urgent_set),
      .fwd_inc_o         (fwd_inc),
      .fwd_hold_o        (wr_fwd_hold),
      .rd_widx_o         (rd_widx),
      .mresp_look_idx_o  (mresp_look_idx),
      .credit_o          (merge_credit),
      .credit_part_o     (merge_credit_part)
  );

  // ==========================================================================
  // Queues
  // ==========================================================================
  svr_msch_rdq u_rdq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .age_max_i         (csr_msch_cfg_i.age_max),
      .alloc_take_i      (rd_take),
      .alloc_avail_o     (rd_avail),
      .alloc_avail_next_o(rd_avail_next),
      .alloc_idx_o       (rd_alloc_idx),
      .cmp_line_i        (cmp_line),
      .cmp_match_o       (rd_match),
      .cmt_i             (rd_cmt),
      .claim_valid_i     (claim_valid),
      .claim_vec_i       (claim_vec),
      .claim_widx_i      (claim_widx),
      .valid_o           (rd_valid),
      .blk_o             (rd_blk),
      .wr_free_valid_i   (wr_free),
      .wr_free_idx_i     (wr_free_idx),
      .wr_post_free_i    (post_free),
      .wr_post_free_idx_i(post_free_idx),
      .row_upd_valid_i   (row_upd_valid),
      .row_upd_bank_i    (row_upd_bank),
      .row_upd_row_i     (row_upd_row),
      .row_upd_capped_i  (row_upd_capped),
      .level_o           (rd_level),
      .pick_valid_i      (rd_pick_valid),
      .pick_idx_i        (rd_pick_idx),
      .cap_valid_i       (cap_valid),
      .cand_valid_o      (rd_cand_valid),
      .cand_idx_o        (rd_cand_idx),
      .cand_old_o        (rd_cand_old),
      .cand_pair_o       (rd_cand_pair),
      .cand_hold_o       (rd_cand_hold),
      .cand_open_o       (rd_cand_open),
      .cand_ent_o        (rd_cand_ent),
      .launch_line_o     (rd_launch_line),
      .launch_i          (rd_launch),
      .waiting_o         (rd_waiting),
      .fwd_valid_o       (fwd_valid),
      .fwd_idx_o         (fwd_idx),
      .fwd_widx_o        (fwd_widx),
      .fwd_take_i        (fwd_take),
      .meta_rd_en_i      (meta_rd_en),
      .meta_rd_idx_i     (meta_rd_idx),
      .meta_rd_data_o    (meta_rd_data),
      .done_valid_i      (rd_done),
      .done_idx_i        (rd_done_idx),
      .done_blk_o        (done_blk),
      .done_blk_widx_o   (done_blk_widx)
  );

  svr_msch_wrq u_wrq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .age_max_i         (csr_msch_cfg_i.age_max),
      .alloc_take_i      (wr_take),
      .alloc_avail_o     (wr_avail),
      .alloc_avail_next_o(wr_avail_next),
      .alloc_idx_o       (wr_alloc_idx),
      .cmp_line_i        (cmp_line),
      .cmp_match_o       (wr_match),
      .valid_o           (wr_valid),
      .issued_o          (wr_issued),
      .host_o            (wr_host),
      .urgent_o          (wr_urgent),
      .old_o             (wr_old),
      .fwd_zero_o        (wr_fwd_zero),
      .cov_lo_o          (wr_cov_lo),
      .cov_hi_o          (wr_cov_hi),
      .post_o            (wr_post),
      .eng_o             (wr_eng),
      .cmt_i             (wr_cmt),
      .e0_wline_i        (e0_wline),
      .cmt_wline_i       (wr_cmt_wline),
      .merge_rsv_i       (merge_rsv),
      .rsv_yield_o       (rsv_yield),
      .urgent_set_i      (urgent_set),
      .fwd_inc_i         (fwd_inc),
      .fwd_hold_i        (wr_fwd_hold),
      .rd_widx_i         (rd_widx),
      .mresp_valid_o     (mresp_valid),
      .mresp_meta_o      (mresp_meta),
      .mresp_look_idx_i  (mresp_look_idx),
      .rd_cnt_dec_i      (rd_cnt_dec),
      .rd_cnt_dec_idx_i  (rd_cnt_dec_idx),
      .fwd_dec_i         (fwd_dec),
      .fwd_dec_idx_i     (fwd_dec_idx),
      .row_upd_valid_i   (row_upd_valid),
      .row_upd_bank_i    (row_upd_bank),
      .row_upd_row_i     (row_upd_row),
      .row_upd_capped_i  (row_upd_capped),
      .level_o           (wr_level),
      .pick_valid_i      (wr_pick_valid),
      .pick_idx_i        (wr_pick_idx),
      .pick_urgent_i     (wr_pick_level == LevelW'(LvlUrgent)),
      .cap_valid_i       (cap_valid),
      .cand_valid_o      (wr_cand_valid),
      .cand_idx_o        (wr_cand_idx),
      .cand_ok_o         (wr_cand_ok),
      .cand_urgent_o     (wr_cand_urgent),
      .cand_old_o        (wr_cand_old),
      .cand_hold_o       (wr_cand_hold),
      .cand_open_o       (wr_cand_open),
      .cand_post_o       (wr_cand_post),
      .cand_eng_o        (wr_cand_eng),
      .cand_ent_o        (wr_cand_ent),
      .launch_line_o     (wr_launch_line),
      .launch_i          (wr_launch),
      .wdata_valid_o     (wdata_valid),
      .wdata_o           (wdata),
      .pending_o         (wr_pending),
      .fwd_req_i         (fwd_req),
      .fwd_req_idx_i     (fwd_widx),
      .fwd_gnt_o         (fwd_gnt),
      .fwd_data_valid_o  (fwd_data_valid),
      .fwd_data_o        (fwd_data),
      .free_look_i       (free_look),
      .free_look_idx_i   (free_look_idx),
      .free_i            (wr_free),
      .free_idx_i        (wr_free_idx),
      .free_meta_o       (free_meta),
      .free_host_o       (free_host),
      .free_part_o       (free_part),
      .post_look_i       (post_look),
      .post_look_idx_i   (post_look_idx),
      .post_free_i       (post_free),
      .post_free_idx_i   (post_free_idx),
      .post_meta_o       (post_free_meta),
      .post_line_o       (post_free_line),
      .post_head_i       (post_head),
      .post_mark_i       (post_mark)
  );

  // ==========================================================================
  // Answers of destination writes
  // ==========================================================================
  svr_msch_post u_post (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (post_free),
      .push_eng_i (wr_eng[post_free_idx]),
      .push_meta_i(post_free_meta),
      .push_line_i(post_free_line),
      .pop_i      (post_pop),
      .pop_eng_i  (post_pop_eng),
      .head_meta_o(post_head_meta),
      .cmp_line_i (cmp_line),
      .cmp_match_o(post_match),
      .head_o     (post_head),
      .mark_o     (post_mark),
      .count_o    (post_count),
      .accept_i   (post_accept),
      .room_o     (post_room),
      .room_next_o(post_room_next),
      .open_o     (post_open)
  );

  // ==========================================================================
  // Selection
  // ==========================================================================
  svr_msch_sel #(
      .N(RdqDepth)
  ) u_rd_sel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .level_i     (rd_level),
      .taken_i     (rd_launch),
      .taken_idx_i (rd_cand_idx),
      .pick_valid_o(rd_pick_valid),
      .pick_idx_o  (rd_pick_idx),
      .pick_level_o(rd_pick_level)
  );

  svr_msch_sel #(
      .N(WrqDepth)
  ) u_wr_sel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .level_i     (wr_level),
      .taken_i     (wr_launch),
      .taken_idx_i (wr_cand_idx),
      .pick_valid_o(wr_pick_valid),
      .pick_idx_o  (wr_pick_idx),
      .pick_level_o(wr_pick_level)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  svr_msch_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wq_high_i       (csr_msch_cfg_i.wq_high),
      .wq_low_i        (csr_msch_cfg_i.wq_low),
      .run_max_i       (csr_msch_cfg_i.run_max),
      .rd_cand_valid_i (rd_cand_valid),
      .rd_cand_idx_i   (rd_cand_idx),
      .rd_cand_old_i   (rd_cand_old),
      .rd_cand_pair_i  (rd_cand_pair),
      .rd_cand_ent_i   (rd_cand_ent),
      .rd_launch_line_i(rd_launch_line),
      .rd_cand_hold_i  (rd_cand_hold),
      .rd_cand_open_i  (rd_cand_open),
      .rd_waiting_i    (rd_waiting),
      .rd_block_i      (rd_block),
      .rd_launch_o     (rd_launch),
      .wr_cand_ok_i    (wr_cand_ok),
      .wr_cand_idx_i   (wr_cand_idx),
      .wr_cand_urgent_i(wr_cand_urgent),
      .wr_cand_old_i   (wr_cand_old),
      .wr_cand_hold_i  (wr_cand_hold),
      .wr_cand_open_i  (wr_cand_open),
      .wr_cand_post_i  (wr_cand_post),
      .wr_cand_eng_i   (wr_cand_eng),
      .wr_cand_ent_i   (wr_cand_ent),
      .wr_launch_line_i(wr_launch_line),
      .wr_pending_i    (wr_pending),
      .wr_launch_o     (wr_launch),
      .wdata_valid_i   (wdata_valid),
      .wdata_i         (wdata),
      .post_look_o     (post_look),
      .post_look_idx_o (post_look_idx),
      .post_free_o     (post_free),
      .post_free_idx_o (post_free_idx),
      .row_upd_valid_o (row_upd_valid),
      .row_upd_bank_o  (row_upd_bank),
      .row_upd_row_o   (row_upd_row),
      .row_upd_capped_o(row_upd_capped),
      .row_open_o      (row_open),
      .row_o           (row),
      .row_capped_o    (row_capped),
      .cap_valid_o     (cap_valid),
      .beat_valid_o    (msch_csr_beat_valid_o),
      .beat_write_o    (msch_csr_beat_write_o),
      .beat_narrow_o   (msch_csr_beat_narrow_o),
      .beat_part_o     (msch_csr_beat_part_o),
      .beat_prio_o     (msch_csr_beat_prio_o),
      .m_awvalid_o     (m_awvalid_o),
      .m_awready_i     (m_awready_i),
      .m_awid_o        (m_awid_o),
      .m_awaddr_o      (m_awaddr_o),
      .m_awlen_o       (m_awlen_o),
      .m_awsize_o      (m_awsize_o),
      .m_awburst_o     (m_awburst_o),
      .m_wvalid_o      (m_wvalid_o),
      .m_wready_i      (m_wready_i),
      .m_wdata_o       (m_wdata_o),
      .m_wstrb_o       (m_wstrb_o),
      .m_wlast_o       (m_wlast_o),
      .m_arvalid_o     (m_arvalid_o),
      .m_arready_i     (m_arready_i),
      .m_arid_o        (m_arid_o),
      .m_araddr_o      (m_araddr_o),
      .m_arlen_o       (m_arlen_o),
      .m_arsize_o      (m_arsize_o),
      .m_arburst_o     (m_arburst_o)
  );

  // ==========================================================================
  // Returns and credits
  // ==========================================================================
  svr_msch_ret u_ret (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_bvalid_i      (m_bvalid_i),
      .m_bready_o      (m_bready_o),
      .m_bid_i         (m_bid_i),
      .m_bresp_i       (m_bresp_i),
      .m_rvalid_i      (m_rvalid_i),
      .m_rready_o      (m_rready_o),
      .m_rid_i         (m_rid_i),
      .m_rdata_i       (m_rdata_i),
      .m_rresp_i       (m_rresp_i),
      .fwd_valid_i     (fwd_valid),
      .fwd_idx_i       (fwd_idx),
      .fwd_widx_i      (fwd_widx),
      .fwd_req_o       (fwd_req),
      .fwd_gnt_i       (fwd_gnt),
      .fwd_data_valid_i(fwd_data_valid),
      .fwd_data_i      (fwd_data),
      .rd_block_o      (rd_block),
      .meta_rd_en_o    (meta_rd_en),
      .meta_rd_idx_o   (meta_rd_idx),
      .meta_rd_data_i  (meta_rd_data),
      .done_valid_o    (rd_done),
      .done_idx_o      (rd_done_idx),
      .done_blk_i      (done_blk),
      .done_blk_widx_i (done_blk_widx),
      .rd_cnt_dec_o    (rd_cnt_dec),
      .rd_cnt_dec_idx_o(rd_cnt_dec_idx),
      .fwd_dec_o       (fwd_dec),
      .fwd_dec_idx_o   (fwd_dec_idx),
      .free_look_o     (free_look),
      .free_look_idx_o (free_look_idx),
      .free_o          (wr_free),
      .free_idx_o      (wr_free_idx),
      .free_meta_i     (free_meta),
      .post_pop_o      (post_pop),
      .post_pop_eng_o  (post_pop_eng),
      .post_meta_i     (post_head_meta),
      .mresp_valid_i   (mresp_valid),
      .mresp_meta_i    (mresp_meta),
      .mresp_room_o    (mresp_room),
      .rd_valid_o      (msch_rd_valid_o),
      .rd_o            (msch_rd_o),
      .wr_valid_o      (msch_wr_valid_o),
      .wr_o            (msch_wr_o)
  );

  assign free_credit = wr_free && free_host;

  svr_msch_credit u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .merge_i       (merge_credit),
      .merge_part_i  (merge_credit_part),
      .free_i        (free_credit),
      .free_part_i   (free_part),
      .credit_valid_o(msch_hif_wcredit_valid_o),
      .credit_part_o (msch_hif_wcredit_part_o)
  );

endmodule
