// ============================================================================
// svr_ldec_locate.sv : placement to beat requests, in order
// ============================================================================

module svr_ldec_locate
  import svr_pkg::*;
  import svr_ldec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     mdc_ldec_valid_i,
    output logic     mdc_ldec_ready_o,
    input  svr_mop_t mdc_ldec_op_i,

    output logic                    store_rd_en_o,
    output logic       [WrTrkW-1:0] store_rd_trk_o,
    input  svr_store_t              store_rd_i,

    output logic       ldec_msch_valid_o,
    input  logic       ldec_msch_ready_i,
    output svr_dreq_t  ldec_msch_req_o,
    output svr_wdata_t ldec_msch_wdata_o,

    output logic     ldec_hif_wr_valid_o,
    output svr_hwr_t ldec_hif_wr_o,

    output logic           done_valid_o,
    input  logic           done_ready_i,
    output svr_ldec_done_t done_o,

    output logic                         info_wr_en_o,
    output logic           [AsmIdxW-1:0] info_wr_idx_o,
    output svr_ldec_info_t               info_wr_o,

    output logic            ldec_eng_mark_valid_o,
    output logic [EngW-1:0] ldec_eng_mark_o
);

  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSumW = ClassW + 3;
  localparam int unsigned SumW = GroupSumW + 3;
  localparam int unsigned ChunkIdxW = 3;
  localparam int unsigned BeatIdxW = 3;
  localparam int unsigned WordIdxW = 3;
  localparam int unsigned WordOffW = 3;
  localparam int unsigned ChunkOffW = BeatIdxW + LineOffW;
  localparam logic [BeatIdxW-1:0] LastBeat = '1;
  localparam logic [ClassW-1:0] ClassNarrowMax = 4;
  localparam logic [ClassW-1:0] ClassBeat = 8;

  // ==========================================================================
  // Stall chain
  // ==========================================================================
  // Stage 2 moves on whenever the skid register behind issue is empty, so
  // the stall chain, ready to svr_mdc and the store buffer read port see
  // only flops and never the scheduler's ready.
  logic l1_valid_q;
  logic l2_valid_q;
  logic l3_valid_q;
  logic skid_valid_q;
  logic l1_en;
  logic l2_en;
  logic l3_en;
  logic l3_free;
  logic l3_retire;

  assign l3_en   = !skid_valid_q;
  assign l2_en   = !l2_valid_q || l3_en;
  assign l1_en   = !l1_valid_q || l2_en;
  assign l3_free = !l3_valid_q || l3_retire;

  // Ready stays low in reset and for the first cycle after it
  logic live_q;

  assign mdc_ldec_ready_o = live_q && l1_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (l1_en) begin
        l1_valid_q <= mdc_ldec_valid_i && live_q;
      end
      if (l2_en) begin
        l2_valid_q <= l1_valid_q;
      end
      if (l3_free) begin
        l3_valid_q <= l2_valid_q || skid_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= !l3_free && (l2_valid_q || skid_valid_q);
    end
  end

  // ==========================================================================
  // Stage 1: group sums, layout class, chunk count
  // ==========================================================================
  svr_mop_t                              l1_mop_q;
  logic     [ Groups-1:0][GroupSumW-1:0] l1_group_sum;
  logic     [ ClassW-1:0]                l1_layout_cls;
  logic     [ChunkIdxW:0]                l1_chunks;

  always_ff @(posedge clk_i) begin
    if (mdc_ldec_valid_i && mdc_ldec_ready_o) begin
      l1_mop_q <= mdc_ldec_op_i;
    end
  end

  svr_ldec_psum #(
      .Groups(Groups)
  ) u_psum (
      .cls_i (l1_mop_q.desc.cls),
      .line_i(l1_mop_q.lop.line),
      .sum_o (l1_group_sum)
  );

  assign l1_layout_cls = l1_mop_q.desc.cls[l1_mop_q.lop.line];

  always_comb begin
    l1_chunks = '0;
    for (int unsigned chunk = 0; chunk < ChunksPerPg; chunk++) begin
      l1_chunks += (ChunkIdxW + 1)'(l1_mop_q.desc.chunk[chunk] != '0);
    end
  end

  // ==========================================================================
  // Stage 2: byte offset, addresses, write beats
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // partial is settled before locate
  svr_lop_t                                    l2_lop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  svr_place_e                                  l2_place_q;
  logic       [     ClassW-1:0]                l2_cls_q;
  logic       [            1:0]                l2_slot_q;
  svr_resp_e                                   l2_resp_q;
  svr_err_e                                    l2_err_q;
  logic       [ChunksPerPg-1:0][ChunkPtrW-1:0] l2_chunk_q;
  logic       [     Groups-1:0][GroupSumW-1:0] l2_group_sum_q;
  logic       [     ClassW-1:0]                l2_layout_cls_q;
  logic       [    ChunkIdxW:0]                l2_chunks_q;

  always_ff @(posedge clk_i) begin
    if (l2_en && l1_valid_q) begin
      l2_lop_q        <= l1_mop_q.lop;
      l2_place_q      <= l1_mop_q.place;
      l2_cls_q        <= l1_mop_q.cls;
      l2_slot_q       <= l1_mop_q.slot;
      l2_resp_q       <= l1_mop_q.resp;
      l2_err_q        <= l1_mop_q.err;
      l2_chunk_q      <= l1_mop_q.desc.chunk;
      l2_group_sum_q  <= l1_group_sum;
      l2_layout_cls_q <= l1_layout_cls;
      l2_chunks_q     <= l1_chunks;
    end
  end

  // Store buffer read one cycle ahead of the write that needs it
  logic l1_write;
  logic l2_write;

  assign l1_write = l1_mop_q.lop.op == LopWrite;
  assign l2_write = l2_lop_q.op == LopWrite;

  assign store_rd_en_o = l2_en ? (l1_valid_q && l1_write) : l2_write;
  assign store_rd_trk_o = l2_en ? l1_mop_q.lop.trk[WrTrkW-1:0] : l2_lop_q.trk[WrTrkW-1:0];

  // Operation kind
  logic              l2_read;
  logic              l2_copy;
  logic              l2_commit;
  logic              l2_answer;
  logic              l2_error;
  logic              l2_placed;
  logic [ClassW-1:0] l2_stored_cls;
  logic              l2_rsvd_cls;
  logic              l2_access;

  assign l2_copy = l2_lop_q.op == LopCopyRd;
  assign l2_commit = l2_lop_q.op == LopCommit;
  assign l2_read = l2_lop_q.op == LopRead || l2_lop_q.op == LopMerge || l2_copy;
  // Page-move answers from svr_mdc and refused placements get no completion
  // here, only their error report
  assign l2_answer = (l2_read || l2_write) && l2_placed;
  assign l2_error = l2_resp_q != RespOkay;
  assign l2_placed = l2_place_q inside {PlaceNone, PlaceBypass, PlaceHome, PlaceFrame,
                                        PlacePacked, PlaceSlot};

  always_comb begin
    if (l2_place_q == PlaceHome) begin
      l2_stored_cls = l2_cls_q;
    end else if (l2_place_q == PlacePacked) begin
      l2_stored_cls = l2_layout_cls_q;
    end else begin
      l2_stored_cls = ClassW'(ClassRaw);
    end
  end

  assign l2_rsvd_cls = l2_stored_cls > ClassW'(ClassRaw);
  assign l2_access   = !l2_error && !l2_rsvd_cls && l2_place_q != PlaceNone && l2_stored_cls != '0;

  // Packed offset: chunk, beat within the chunk, word within the beat
  logic [     SumW-1:0] l2_sum;
  logic [ChunkIdxW-1:0] l2_chunk_idx;
  logic [ BeatIdxW-1:0] l2_beat_idx;
  logic [ WordIdxW-1:0] l2_word_idx;
  logic [ChunkIdxW-1:0] l2_next_chunk_idx;
  logic [ChunkIdxW-1:0] l2_last_chunk_idx;
  logic                 l2_two_beat;
  logic                 l2_narrow;

  always_comb begin
    l2_sum = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      l2_sum += SumW'(l2_group_sum_q[group]);
    end
  end

  assign {l2_chunk_idx, l2_beat_idx, l2_word_idx} = l2_sum[ChunkIdxW+BeatIdxW+WordIdxW-1:0];
  assign l2_next_chunk_idx = l2_chunk_idx + 1'b1;
  assign l2_last_chunk_idx = ChunkIdxW'(l2_chunks_q - 1'b1);

  assign l2_two_beat = l2_place_q == PlacePacked &&
                       ({1'b0, l2_word_idx} + l2_layout_cls_q) > ClassBeat;
  assign l2_narrow = l2_place_q == PlaceHome && l2_cls_q <= ClassNarrowMax;

  // Write credits left over. svr_hif holds two credits for a tiered write,
  // because a packed line may span two beats, and one for any other write.
  logic [1:0] l2_credit_held;
  logic [1:0] l2_credit_used;
  logic [1:0] l2_credit_left;

  assign l2_credit_held = l2_lop_q.mode == ModeTiered ? 2'd2 : 2'd1;
  assign l2_credit_used = !(l2_access && l2_answer) ? 2'd0 : l2_two_beat ? 2'd2 : 2'd1;
  assign l2_credit_left = l2_credit_held - l2_credit_used;

  // Beat addresses
  logic [MemAddrW-1:0] l2_addr0;
  logic [MemAddrW-1:0] l2_addr1;

  always_comb begin
    l2_addr1 = '0;
    if (l2_place_q == PlaceFrame) begin
      l2_addr0 = {l2_chunk_q[0], {ChunkOffW{1'b0}}} + MemAddrW'({l2_lop_q.line, {LineOffW{1'b0}}});
    end else if (l2_place_q == PlacePacked) begin
      l2_addr0 = {l2_chunk_q[l2_chunk_idx], l2_beat_idx, {LineOffW{1'b0}}};
      if (l2_beat_idx == LastBeat) begin
        l2_addr1 = {l2_chunk_q[l2_next_chunk_idx], {ChunkOffW{1'b0}}};
      end else begin
        l2_addr1 = {l2_chunk_q[l2_chunk_idx], l2_beat_idx + 1'b1, {LineOffW{1'b0}}};
      end
    end else if (l2_place_q == PlaceSlot) begin
      // Slot k sits 64(k+1) bytes below the end of the last chunk
      l2_addr0 = {l2_chunk_q[l2_last_chunk_idx], LastBeat - BeatIdxW'(l2_slot_q), {LineOffW{1'b0}}};
    end else begin
      l2_addr0 = mem_line_addr(l2_lop_q.mem_line);
    end
  end

  // Write beats
  svr_wdata_t l2_beat0;
  svr_wdata_t l2_beat1;

  svr_ldec_form u_form (
      .place_i     (l2_place_q),
      .layout_cls_i(l2_layout_cls_q),
      .new_cls_i   (l2_cls_q),
      .word_i      (l2_word_idx),
      .narrow_i    (l2_narrow),
      .store_i     (store_rd_i),
      .beat0_o     (l2_beat0),
      .beat1_o     (l2_beat1)
  );

  // Request and contexts
  svr_dreq_t  l2_req;
  svr_rdctx_t l2_rdctx;
  svr_wrctx_t l2_wrctx;

  always_comb begin
    l2_rdctx          = '0;
    l2_rdctx.cls      = l2_stored_cls;
    l2_rdctx.two_beat = l2_two_beat;
    if (l2_place_q == PlacePacked) begin
      l2_rdctx.offset = {l2_word_idx, {WordOffW{1'b0}}};
    end

    l2_wrctx           = '0;
    l2_wrctx.managed   = l2_lop_q.mode == ModeCip || l2_lop_q.mode == ModeTiered;
    l2_wrctx.desc_line = l2_lop_q.desc_line;
    l2_wrctx.part      = l2_lop_q.part;
    l2_wrctx.region    = l2_lop_q.region;
    l2_wrctx.page      = l2_lop_q.page;
    l2_wrctx.line      = l2_lop_q.line;

    l2_req             = '0;
    l2_req.write       = l2_write;
    l2_req.narrow      = l2_narrow;
    l2_req.addr        = l2_addr0;
    l2_req.tag.idx     = l2_lop_q.trk;
    if (l2_write) begin
      l2_req.tag.src = SrcHostWr;
    end else if (l2_lop_q.op == LopMerge) begin
      l2_req.tag.src = SrcMerge;
    end else if (l2_copy) begin
      l2_req.tag.src = SrcCopyRd;
    end else begin
      l2_req.tag.src = SrcHostRd;
    end
    l2_req.ctx  = l2_write ? CtxW'(l2_wrctx) : CtxW'(l2_rdctx);
    l2_req.prio = l2_lop_q.prio;
    l2_req.part = l2_lop_q.part;
  end

  // Local completion. Copy reads return their status to the engine, which
  // logs copy errors itself, so they log nothing here.
  svr_ldec_done_t l2_done;
  svr_ldec_info_t l2_info;

  assign l2_info.part   = l2_lop_q.part;
  assign l2_info.region = l2_lop_q.region;
  assign l2_info.page   = l2_lop_q.page;
  assign l2_info.line   = l2_lop_q.line;

  always_comb begin
    l2_done            = '0;
    l2_done.rd         = l2_answer && l2_read;
    l2_done.copy       = l2_copy;
    l2_done.merge      = l2_lop_q.op == LopMerge;
    l2_done.trk        = l2_lop_q.trk;
    l2_done.resp       = RespOkay;
    l2_done.err.part   = l2_lop_q.part;
    l2_done.err.region = l2_lop_q.region;
    l2_done.err.addr   = line_addr(l2_lop_q.page, l2_lop_q.line);
    if (l2_error) begin
      l2_done.resp     = l2_resp_q;
      l2_done.log      = !l2_copy;
      l2_done.err.code = l2_err_q;
      // a failed descriptor fetch is logged at the descriptor
      if (l2_err_q == ErrDescFill) begin
        l2_done.err.addr = HostAddrW'(mem_line_addr(l2_lop_q.desc_line));
      end
    end else if (l2_rsvd_cls) begin
      l2_done.resp     = RespSlverr;
      l2_done.log      = !l2_copy;
      l2_done.err.code = ErrDecode;
    end
  end

  // ==========================================================================
  // Stage 3: issue
  // ==========================================================================
  typedef struct packed {
    logic                data_access;
    logic                read;
    logic                write;
    logic                commit;
    logic                two_beat;
    logic [1:0]          credit;
    svr_dreq_t           req;
    logic [MemAddrW-1:0] addr1;
    svr_wdata_t          beat0;
    svr_wdata_t          beat1;
    svr_ldec_done_t      done;
    svr_ldec_info_t      info;
  } issue_t;

  issue_t l2_issue;
  issue_t skid_q;
  issue_t l3_q;
  logic   l3_second_q;

  always_comb begin
    l2_issue.data_access = l2_access && l2_answer;
    l2_issue.read        = l2_read;
    l2_issue.write       = l2_write && l2_answer;
    l2_issue.commit      = l2_commit;
    l2_issue.two_beat    = l2_access && l2_two_beat;
    l2_issue.credit      = l2_credit_left;
    l2_issue.req         = l2_req;
    l2_issue.addr1       = l2_addr1;
    l2_issue.beat0       = l2_beat0;
    l2_issue.beat1       = l2_beat1;
    l2_issue.done        = l2_done;
    l2_issue.info        = l2_info;
  end

  // Written on every move out of stage 2, and valid only when issue was
  // held in that cycle
  always_ff @(posedge clk_i) begin
    if (l2_valid_q && l3_en) begin
      skid_q <= l2_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l3_free && skid_valid_q) begin
      l3_q <= skid_q;
    end else if (l3_free && l2_valid_q) begin
      l3_q <= l2_issue;
    end
  end

  logic l3_accept;
  logic l3_last;
  logic l3_push;
  logic l3_local_retire;

  assign l3_accept       = ldec_msch_valid_o && ldec_msch_ready_i;
  assign l3_last         = !l3_q.two_beat || l3_second_q;
  assign l3_push         = l3_q.done.rd || l3_q.done.log;

  // A local completion leaves once the completion queue can take it
  assign l3_local_retire = l3_valid_q && !l3_q.data_access && (!l3_push || done_ready_i);
  assign l3_retire       = l3_local_retire || (l3_accept && l3_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_second_q <= 1'b0;
    end else if (l3_accept) begin
      l3_second_q <= !l3_last;
    end
  end

  // Beat requests
  svr_rdctx_t l3_rdctx_second;

  always_comb begin
    l3_rdctx_second        = svr_rdctx_t'(l3_q.req.ctx);
    l3_rdctx_second.second = 1'b1;
  end

  assign ldec_msch_valid_o = l3_valid_q && l3_q.data_access;

  always_comb begin
    ldec_msch_req_o   = l3_q.req;
    ldec_msch_wdata_o = l3_q.write ? l3_q.beat0 : '0;
    if (l3_second_q) begin
      ldec_msch_req_o.addr = l3_q.addr1;
      ldec_msch_wdata_o    = l3_q.write ? l3_q.beat1 : '0;
      if (l3_q.read) begin
        ldec_msch_req_o.ctx = CtxW'(l3_rdctx_second);
      end
    end
  end

  // Write completion at acceptance of its last beat, or locally, with the
  // credits its beats did not take. It leaves a cycle later from a register,
  // which keeps the scheduler's ready off the host port's tracker logic.
  logic     wr_done;
  logic     wr_valid_q;
  svr_hwr_t wr_q;

  assign wr_done = l3_q.write && ((l3_accept && l3_last) || l3_local_retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_done) begin
      wr_q.trk    <= l3_q.req.tag.idx[WrTrkW-1:0];
      wr_q.resp   <= l3_q.data_access ? RespOkay : l3_q.done.resp;
      wr_q.credit <= l3_q.credit;
      wr_q.part   <= l3_q.req.part;
    end
  end

  assign ldec_hif_wr_valid_o = wr_valid_q;
  assign ldec_hif_wr_o       = wr_q;

  assign done_valid_o        = l3_valid_q && !l3_q.data_access && l3_push;
  assign done_o               = l3_q.done;

  // Write marker: a commit leaves locate once every operation ahead of it
  // has had its last beat accepted
  logic            mark_valid_q;
  logic [EngW-1:0] mark_eng_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= l3_local_retire && l3_q.commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l3_local_retire && l3_q.commit) begin
      mark_eng_q <= l3_q.req.tag.idx[EngW-1:0];
    end
  end

  assign ldec_eng_mark_valid_o = mark_valid_q;
  assign ldec_eng_mark_o       = mark_eng_q;

  // Line identity for the error report of a returning read
  assign info_wr_en_o          = ldec_msch_valid_o && l3_q.read && !l3_second_q;
  assign info_wr_idx_o         = asm_index(l3_q.req.tag);
  assign info_wr_o             = l3_q.info;

endmodule
