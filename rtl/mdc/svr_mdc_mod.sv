// ============================================================================
// svr_mdc_mod.sv : descriptor cache modify slot and its requests
// ============================================================================

module svr_mdc_mod
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation in the modify slot
    input logic      m_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the modify slot needs only part of the op
    input mdc_req_t  m_req_i,
    input mdc_act_t  m_act_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      m_eng_i,
    input svr_desc_t m_desc_i,
    input mdc_lay_t  m_lay_i,

    // install data
    input svr_desc_t inst_desc_mshr_i,
    input mdc_lay_t  inst_lay_mshr_i,
    input svr_desc_t inst_desc_wb_i,
    input mdc_lay_t  inst_lay_wb_i,

    // lock slots
    input  logic                     lk_locked_i,
    input  logic                     lk_hold_i,
    input  logic                     lk_change_i,
    input  svr_desc_t                lk_desc_i,
    input  mdc_lay_t                 lk_lay_i,
    input  logic                     lk_out_i,
    input  logic                     lk_free_i,
    input  svr_free_t                lk_free_data_i,
    input  logic                     lk_append_i,
    input  svr_pgref_t               lk_append_pg_i,
    output logic                     plc_dirty_o,
    output logic       [NumPart-1:0] append_room_o,

    // pool and tiering state
    input logic       [NumPart-1:0]                alloc_mdc_frame_valid_i,
    input logic       [NumPart-1:0][ChunkPtrW-1:0] alloc_mdc_frame_i,
    input logic       [NumPart-1:0]                tier_mdc_append_ok_i,
    input logic       [NumPart-1:0]                rpk_mdc_capfail_i,
    input svr_pgref_t [NumPart-1:0]                rpk_mdc_capfail_pg_i,
    input logic                                    frame_claim_i,
    input logic                                    frame_parked_i,
    input logic                                    frame_fail_i,
    input logic       [NumPart-1:0]                promo_fail_i,
    input logic       [NumPart-1:0]                host_frame_wait_i,
    input logic       [   HotW-1:0]                promote_i,

    // descriptor update, output and NACK
    output logic      m_wr_o,
    output svr_desc_t m_new_desc_o,
    output mdc_lay_t  m_new_lay_o,
    output logic      out_push_o,
    output svr_mop_t  out_mop_o,
    output logic      m_nack_o,
    output svr_nack_e m_nack_cause_o,

    // frees to svr_alloc
    output logic      free_push_o,
    output svr_free_t free_o,
    output logic      free_clear_o,
    output logic      clear_frees_o,

    // frame take, ring append, promotion, repack and force
    output logic                      mdc_alloc_frame_take_o,
    output logic        [  PartW-1:0] mdc_alloc_frame_part_o,
    output logic                      mdc_tier_append_valid_o,
    output svr_pgref_t                mdc_tier_append_o,
    output logic                      mdc_tier_promote_valid_o,
    output svr_pgref_t                mdc_tier_promote_o,
    output logic        [NumPart-1:0] mdc_tier_force_o,
    output logic        [NumPart-1:0] mdc_tier_park_o,
    output logic        [NumPart-1:0] mdc_hif_promo_wait_o,
    output logic                      mdc_rpk_req_valid_o,
    output svr_rpkreq_t               mdc_rpk_req_o
);

  svr_desc_t                   m_new_desc;
  mdc_lay_t                    m_new_lay;
  svr_desc_t                   m_inst_desc;
  mdc_lay_t                    m_inst_lay;
  logic                        m_wr;
  svr_mop_t                    m_mop;
  logic                        m_change;
  logic                        m_nack;
  svr_nack_e                   m_nack_cause;
  svr_mop_t                    m_out_mop;
  logic                        out_push;
  mdc_lay_t                    plc_lay;
  logic                        plc_change;
  logic                        plc_nack;
  svr_nack_e                   plc_nack_cause;
  logic                        plc_take;
  logic                        plc_append;
  logic                        plc_promote;
  logic                        plc_repack;
  logic                        plc_force;
  logic                        plc_park;
  logic                        plc_force_own;
  logic                        plc_dirty;
  svr_desc_t                   m_clear_desc;
  mdc_lay_t                    m_clear_lay;
  svr_free_t                   m_clear_free;
  logic                        m_clear_frees;
  logic                        free_push;
  svr_free_t                   free_in;
  logic                        free_clear_in;
  logic                        promote_valid_q;
  svr_pgref_t                  promote_q;
  logic                        rpk_valid_q;
  svr_rpkreq_t                 rpk_q;
  logic        [  NumPart-1:0] force_q;
  logic        [  NumPart-1:0] park_q;
  logic        [  NumPart-1:0] frame_wait_q;
  logic                        rpk_end;
  logic                        rpk_no_frame;
  logic        [  NumPart-1:0] capfail_page;
  logic        [  NumPart-1:0] capfail_q;
  svr_pgref_t  [  NumPart-1:0] capfail_pg_q;
  logic                        offer_valid;
  logic                        take_q;
  logic        [    PartW-1:0] take_part_q;
  logic        [ChunkPtrW-1:0] take_frame_q;
  logic        [  NumPart-1:0] append_room;
  logic                        append_next;
  svr_pgref_t                  append_next_pg;
  logic                        append_valid_q;
  svr_pgref_t                  append_q;

  // ==========================================================================
  // Page of the last capacity abort
  // ==========================================================================
  // The flags of svr_rpk are taken a cycle late, so that the page compare
  // and the placement behind it start from a flop and not from the link.
  // Every partition's page is compared with the operation, whose fields are
  // registered, so only the select by owner waits for the descriptor read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capfail_q <= '0;
    end else begin
      capfail_q <= rpk_mdc_capfail_i;
    end
  end

  // The page is used only under its flag
  always_ff @(posedge clk_i) begin
    capfail_pg_q <= rpk_mdc_capfail_pg_i;
  end

  for (genvar part = 0; part < NumPart; part++) begin : g_capfail
    assign capfail_page[part] = capfail_q[part] &&
        capfail_pg_q[part].region == m_req_i.cop.lop.region &&
        capfail_pg_q[part].page == m_req_i.cop.lop.page;
  end

  // ==========================================================================
  // Frame offer of the writer
  // ==========================================================================
  // A take leaves registered and svr_alloc pops the frame one cycle later,
  // when it still shows the offer. In that cycle the offer of the same
  // partition and every offer of the same frame are ignored here.
  assign offer_valid = alloc_mdc_frame_valid_i[m_req_i.cop.lop.part] &&
                       !(take_q && (take_part_q == m_req_i.cop.lop.part ||
                                    take_frame_q == alloc_mdc_frame_i[m_req_i.cop.lop.part]));

  // ==========================================================================
  // Ring room
  // ==========================================================================
  // The append leaves one cycle after the decision, and svr_tier counts it
  // only from then on. A partition whose append is still in the output
  // register is therefore treated as full for one cycle.
  for (genvar part = 0; part < NumPart; part++) begin : g_room
    assign append_room[part] = tier_mdc_append_ok_i[part] &&
                               !(append_valid_q && append_q.part == PartW'(part));
  end

  // ==========================================================================
  // Placement and new descriptor
  // ==========================================================================
  svr_plc u_plc (
      .op_i         (m_req_i.cop),
      .desc_i       (m_desc_i),
      .lay_i        (m_lay_i),
      .fill_err_i   (m_req_i.fail),
      .sample_i     (m_act_i.sample),
      .locked_i     (lk_locked_i),
      .hold_i       (lk_hold_i),
      .frame_valid_i(offer_valid),
      .frame_i      (alloc_mdc_frame_i[m_req_i.cop.lop.part]),
      .append_ok_i  (append_room[m_req_i.cop.lop.part]),
      .lapfail_i    (frame_fail_i),
      .capfail_i    (capfail_page[m_desc_i.part]),
      .frame_claim_i(frame_claim_i),
      .parked_i     (frame_parked_i),
      .frame_wait_i (frame_wait_q[m_desc_i.part]),
      .own_lapfail_i(promo_fail_i[m_desc_i.part]),
      .promote_i    (promote_i),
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
      .park_o       (plc_park),
      .force_own_o  (plc_force_own),
      .dirty_o      (plc_dirty)
  );

  assign m_inst_desc = m_act_i.inst_wb ? inst_desc_wb_i : inst_desc_mshr_i;
  assign m_inst_lay  = m_act_i.inst_wb ? inst_lay_wb_i : inst_lay_mshr_i;

  // A clear of a compressed tiered page frees its chunks; an uncompressed
  // one keeps its frame, owner, tier and ring bit, so its ring entry stays
  // valid.
  always_comb begin
    m_clear_desc       = '0;
    m_clear_lay        = '0;
    m_clear_free       = '0;
    m_clear_frees      = 1'b0;
    m_clear_free.chunk = 1'b1;
    m_clear_free.part  = m_desc_i.part;
    m_clear_free.ptr   = m_desc_i.chunk;
    if (m_req_i.tiered && m_desc_i.tier) begin
      m_clear_desc.chunk = m_desc_i.chunk;
      m_clear_desc.part  = m_desc_i.part;
      m_clear_desc.tier  = 1'b1;
      m_clear_desc.ring  = m_desc_i.ring;
      m_clear_lay.chunks = m_lay_i.chunks;
    end else if (m_req_i.tiered) begin
      for (int unsigned k = 0; k < ChunksPerPg; k++) begin
        m_clear_free.mask[k] = m_desc_i.chunk[k] != '0;
      end
      m_clear_frees = |m_clear_free.mask;
    end
  end

  always_comb begin
    m_new_desc = m_mop.desc;
    m_new_lay  = plc_lay;
    m_change   = 1'b1;
    unique case (m_act_i.modify)
      ModPoison: begin
        m_new_desc        = m_desc_i;
        m_new_desc.poison = 1'b1;
        m_new_lay         = m_lay_i;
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
        if (m_eng_i) begin
          m_new_desc = lk_desc_i;
          m_new_lay  = lk_lay_i;
          m_change   = lk_change_i;
        end else begin
          m_change = plc_change;
        end
      end
    endcase
  end

  assign m_wr         = m_valid_i && m_act_i.wr && m_change;

  // Refusals of the hit stage and of the placement leave here in order
  assign m_nack       = m_valid_i && (m_act_i.nack || (m_act_i.out && !m_eng_i && plc_nack));
  assign m_nack_cause = m_act_i.nack ? NackMshr : plc_nack_cause;

  // A successful commit goes down the stream as the write marker
  always_comb begin
    m_out_mop = m_mop;
    if (m_eng_i && m_req_i.cop.lop.op == LopCommit) begin
      m_out_mop         = '0;
      m_out_mop.lop     = m_req_i.cop.lop;
      m_out_mop.lop.trk = TrkW'(m_req_i.eng);
      m_out_mop.place   = PlaceNone;
      m_out_mop.desc    = lk_desc_i;
    end
  end

  assign out_push = m_valid_i && m_act_i.out && !m_nack &&
                    (!m_eng_i || m_req_i.cop.lop.op == LopCopyRd || lk_out_i);

  // ==========================================================================
  // Frees, appends and requests raised in the modify slot
  // ==========================================================================
  assign free_push     = m_valid_i && ((m_act_i.modify == ModClear && m_clear_frees) ||
                                       (m_eng_i && lk_free_i));
  assign free_in = m_act_i.modify == ModClear ? m_clear_free : lk_free_data_i;
  assign free_clear_in = m_act_i.modify == ModClear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q       <= 1'b0;
      take_part_q  <= '0;
      take_frame_q <= '0;
    end else begin
      take_q       <= m_valid_i && !m_eng_i && m_act_i.out && plc_take;
      take_part_q  <= m_req_i.cop.lop.part;
      take_frame_q <= alloc_mdc_frame_i[m_req_i.cop.lop.part];
    end
  end

  assign mdc_alloc_frame_take_o = take_q;
  assign mdc_alloc_frame_part_o = take_part_q;

  // Ring append register
  assign append_next = m_valid_i && m_act_i.out && (m_eng_i ? lk_append_i : plc_append);

  always_comb begin
    append_next_pg = lk_append_pg_i;
    if (!m_eng_i) begin
      append_next_pg.part   = m_req_i.cop.lop.part;
      append_next_pg.region = m_req_i.cop.lop.region;
      append_next_pg.page   = m_req_i.cop.lop.page;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q <= 1'b0;
      append_q       <= '0;
    end else begin
      append_valid_q <= append_next;
      if (append_next) begin
        append_q <= append_next_pg;
      end
    end
  end

  assign mdc_tier_append_valid_o = append_valid_q;
  assign mdc_tier_append_o = append_q;
  assign append_room_o = append_room;

  // Frame wait of a repack owner: its last repack became a promotion and
  // found no frame (an abort marked with force_age). svr_hif keeps the
  // promotion in the age order of its free list while this is set.
  assign rpk_end      = m_valid_i && m_eng_i && m_req_i.eng >= EngW'(EngRpk) &&
                        (m_req_i.cop.lop.op == LopAbort || m_req_i.cop.lop.op == LopCommit);
  assign rpk_no_frame = m_req_i.cop.lop.op == LopAbort && m_req_i.force_age;

  // No promotion while first writes of the owner are parked for a frame.
  // The frames that the forced sweep frees must reach those writes first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promote_valid_q <= 1'b0;
      rpk_valid_q     <= 1'b0;
      force_q         <= '0;
      park_q          <= '0;
      frame_wait_q    <= '0;
    end else begin
      promote_valid_q <= m_valid_i && !m_eng_i && m_act_i.out && plc_promote &&
                         !host_frame_wait_i[m_desc_i.part];
      rpk_valid_q <= m_valid_i && !m_eng_i && m_act_i.out && plc_repack;
      force_q <= '0;
      park_q <= '0;
      if (m_valid_i && !m_eng_i && m_act_i.out && plc_force) begin
        force_q[m_req_i.cop.lop.part] <= 1'b1;
      end
      if (m_valid_i && !m_eng_i && m_act_i.out && plc_park) begin
        park_q[m_req_i.cop.lop.part] <= 1'b1;
      end
      if (m_valid_i && !m_eng_i && m_act_i.out && plc_force_own) begin
        force_q[m_desc_i.part] <= 1'b1;
      end
      if (rpk_end) begin
        frame_wait_q[m_req_i.cop.lop.part] <= rpk_no_frame;
        if (rpk_no_frame) begin
          force_q[m_req_i.cop.lop.part] <= 1'b1;
          park_q[m_req_i.cop.lop.part]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    promote_q.part   <= m_desc_i.part;
    promote_q.region <= m_req_i.cop.lop.region;
    promote_q.page   <= m_req_i.cop.lop.page;
    rpk_q.pg.part    <= m_desc_i.part;
    rpk_q.pg.region  <= m_req_i.cop.lop.region;
    rpk_q.pg.page    <= m_req_i.cop.lop.page;
    rpk_q.line       <= m_req_i.cop.lop.line;
  end

  assign mdc_tier_promote_valid_o = promote_valid_q;
  assign mdc_tier_promote_o       = promote_q;
  assign mdc_rpk_req_valid_o      = rpk_valid_q;
  assign mdc_rpk_req_o            = rpk_q;
  assign mdc_tier_force_o         = force_q;
  assign mdc_tier_park_o          = park_q;
  assign mdc_hif_promo_wait_o     = frame_wait_q;

  assign plc_dirty_o              = plc_dirty;
  assign m_wr_o                   = m_wr;
  assign m_new_desc_o             = m_new_desc;
  assign m_new_lay_o              = m_new_lay;
  assign out_push_o               = out_push;
  assign out_mop_o                = m_out_mop;
  assign m_nack_o                 = m_nack;
  assign m_nack_cause_o           = m_nack_cause;
  assign free_push_o              = free_push;
  assign free_o                   = free_in;
  assign free_clear_o             = free_clear_in;
  assign clear_frees_o            = m_clear_frees;

endmodule
