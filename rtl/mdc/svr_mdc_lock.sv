// ============================================================================
// svr_mdc_lock.sv : engine operation queues and page lock slots
// ============================================================================

module svr_mdc_lock
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    // copy engines
    input  logic      [NumEng-1:0] eng_mdc_valid_i,
    output logic      [NumEng-1:0] eng_mdc_ready_o,
    input  svr_eop_t  [NumEng-1:0] eng_mdc_op_i,
    input  svr_desc_t [NumEng-1:0] eng_mdc_stage_i,

    // issue, and the hit stage result of a blocking operation
    output logic     [NumEng-1:0] want_o,
    output mdc_req_t [NumEng-1:0] req_o,
    output logic     [NumEng-1:0] frees_o,
    input  logic     [NumEng-1:0] take_i,
    input  logic                  res_valid_i,
    input  logic                  res_retry_i,
    input  logic     [  EngW-1:0] res_eng_i,

    // pin set by a lock in the hit stage
    input  logic                              pin_set_i,
    input  logic [  EngW-1:0]                 pin_eng_i,
    input  logic [ MdcIdxW-1:0]               pin_idx_i,
    input  logic [MemLineW-1:0]               pin_line_i,
    input  logic                              pin_pend_i,
    input  logic                              settle_i,
    input  logic [ MdcIdxW-1:0]               settle_idx_i,
    output logic [  NumEng-1:0]               pin_valid_o,
    output logic [  NumEng-1:0][MdcIdxW-1:0] pin_idx_o,
    output logic [  NumEng-1:0]               pin_pend_o,

    // modify slot
    input  logic                  m_valid_i,
    input  logic                  m_eng_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the op fields the slots need
    input  mdc_req_t              m_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [MdcIdxW-1:0] m_idx_i,
    input  svr_desc_t             m_desc_i,
    input  mdc_lay_t              m_lay_i,
    input  logic                  m_dirty_i,
    input  logic                  m_poison_i,
    input  logic     [NumPart-1:0] append_ok_i,
    output logic                  locked_o,
    output logic                  hold_o,

    // engine operation outcome in the modify slot
    output logic       rsp_valid_o,
    output svr_ersp_t  rsp_o,
    output logic       change_o,
    output svr_desc_t  desc_o,
    output mdc_lay_t   lay_o,
    output logic       out_o,
    output logic       free_o,
    output svr_free_t  free_data_o,
    output logic       append_o,
    output svr_pgref_t append_pg_o,
    output logic       wake_o
);

  // ==========================================================================
  // Operation queues
  // ==========================================================================
  logic     [NumEng-1:0]                   head_valid;
  svr_eop_t [NumEng-1:0]                   head;
  logic     [NumEng-1:0]                   pop;
  logic     [NumEng-1:0]                   blocking;
  logic     [NumEng-1:0]                   flight_q;
  logic     [NumEng-1:0]                   res_q;
  logic     [NumEng-1:0]                   retry_q;
  logic     [NumEng-1:0]                   in_room;

  // lock slots
  logic     [NumEng-1:0]                   pin_valid_q;
  logic     [NumEng-1:0]                   pin_pend_q;
  logic     [NumEng-1:0][   MdcIdxW-1:0] pin_idx_q;
  logic     [NumEng-1:0][  MemLineW-1:0] pin_line_q;
  logic     [NumEng-1:0]                   lock_valid_q;
  logic     [NumEng-1:0]                   hold_q;
  logic     [NumEng-1:0]                   poisoned_q;
  logic     [NumEng-1:0][           1:0] fails_q;
  logic     [NumEng-1:0][ PageLines-1:0] dirty_q;

  // staged descriptors, summed two cycles behind
  logic     [NumEng-1:0][           7:0][6:0] stage_group_q;
  logic     [NumEng-1:0][ ChunkCntW-1:0] stage_chunks_q;
  mdc_lay_t [NumEng-1:0]                   stage_lay_q;

  logic     [NumEng-1:0]                   match;
  logic     [  EngW-1:0]                   e;
  logic                                    own;
  logic                                    other;

  for (genvar g = 0; g < NumEng; g++) begin : g_queue
    svr_fifo #(
        .Width($bits(svr_eop_t)),
        .Depth(MdcEngDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (eng_mdc_valid_i[g] && run_i),
        .in_ready_o (in_room[g]),
        .in_data_i  (eng_mdc_op_i[g]),
        .out_valid_o(head_valid[g]),
        .out_ready_i(pop[g]),
        .out_data_o (head[g]),
        /* verilator lint_off PINCONNECTEMPTY */  // the level is not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign eng_mdc_ready_o[g] = in_room[g] && run_i;

    // A copy read of the engine's own pinned page always hits, so it leaves
    // the queue at issue. Every other operation may be retried and stays at
    // the head until the hit stage has passed it. A lock replayed ahead of
    // other waiting requests pins a way that is still pending, and a copy
    // read stays blocking until that way settles, because it would meet the
    // wait queue there and could be refused when the queue is full.
    assign blocking[g] = !(head[g].op == LopCopyRd && pin_valid_q[g] && !pin_pend_q[g] &&
                           pin_line_q[g] == head[g].desc_line);
    assign want_o[g]   = head_valid[g] && !flight_q[g];
    assign frees_o[g]  = head[g].op == LopAge;
    assign pop[g]      = (take_i[g] && !blocking[g]) || (res_q[g] && !retry_q[g]);

    always_comb begin
      req_o[g]               = '0;
      req_o[g].kind          = KindEng;
      req_o[g].eng           = EngW'(g);
      req_o[g].hold          = head[g].hold;
      req_o[g].force_age     = head[g].force_age;
      req_o[g].poison        = head[g].poison;
      req_o[g].block         = blocking[g];
      req_o[g].cop.lop.op    = head[g].op;
      req_o[g].cop.lop.trk[CopyIdxW-1:0] = {head[g].eng, head[g].slot};
      req_o[g].cop.lop.part  = head[g].part;
      req_o[g].cop.lop.prio  = PrioBg;
      req_o[g].cop.lop.mode  = ModeTiered;
      req_o[g].cop.lop.region = head[g].region;
      req_o[g].cop.lop.page  = head[g].page;
      req_o[g].cop.lop.line  = head[g].line;
      req_o[g].cop.lop.desc_line = head[g].desc_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      res_q    <= '0;
      retry_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < NumEng; g++) begin
        res_q[g]   <= res_valid_i && res_eng_i == EngW'(g);
        retry_q[g] <= res_retry_i;
        if (take_i[g] && blocking[g]) begin
          flight_q[g] <= 1'b1;
        end else if (res_q[g]) begin
          flight_q[g] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Staged descriptor layout
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < NumEng; g++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        stage_group_q[g][k] <= cls_group_sum(eng_mdc_stage_i[g], k);
      end
      stage_chunks_q[g]     <= chunk_count(eng_mdc_stage_i[g]);
      stage_lay_q[g].chunks <= stage_chunks_q[g];
      stage_lay_q[g].sum    <= SumW'(stage_group_q[g][0]) + SumW'(stage_group_q[g][1]) +
                               SumW'(stage_group_q[g][2]) + SumW'(stage_group_q[g][3]) +
                               SumW'(stage_group_q[g][4]) + SumW'(stage_group_q[g][5]) +
                               SumW'(stage_group_q[g][6]) + SumW'(stage_group_q[g][7]);
    end
  end

  // ==========================================================================
  // Modify slot
  // ==========================================================================
  always_comb begin
    for (int unsigned g = 0; g < NumEng; g++) begin
      match[g] = lock_valid_q[g] && pin_idx_q[g] == m_idx_i;
    end
  end

  assign locked_o = |match;
  assign hold_o   = |(match & hold_q);
  assign e        = m_req_i.eng;
  assign own      = match[e];
  assign other    = |(match & ~(NumEng'(1) << e));

  assign pin_valid_o = pin_valid_q;
  assign pin_idx_o   = pin_idx_q;
  assign pin_pend_o  = pin_pend_q;

  typedef enum logic [1:0] {
    SlotKeep    = 2'd0,
    SlotLock    = 2'd1,
    SlotRelease = 2'd2,
    SlotFail    = 2'd3
  } slot_act_e;

  slot_act_e slot_act;

  always_comb begin
    svr_desc_t d;
    d                  = m_desc_i;
    rsp_valid_o        = 1'b0;
    rsp_o              = '0;
    rsp_o.op           = m_req_i.cop.lop.op;
    rsp_o.eng          = e;
    rsp_o.status       = EngOk;
    rsp_o.desc         = m_desc_i;
    change_o           = 1'b0;
    lay_o              = m_lay_i;
    out_o              = 1'b0;
    free_o             = 1'b0;
    free_data_o        = '0;
    free_data_o.part   = m_req_i.cop.lop.part;
    free_data_o.ptr[0] = m_desc_i.chunk[0];
    free_data_o.mask   = 8'h01;
    append_o           = 1'b0;
    append_pg_o.part   = m_req_i.cop.lop.part;
    append_pg_o.region = m_req_i.cop.lop.region;
    append_pg_o.page   = m_req_i.cop.lop.page;
    wake_o             = 1'b0;
    slot_act           = SlotKeep;

    if (m_valid_i && m_eng_i) begin
      rsp_valid_o = m_req_i.cop.lop.op != LopCopyRd;
      unique case (m_req_i.cop.lop.op)
        LopLock: begin
          if (m_req_i.fail || other) begin
            rsp_o.status = EngBusy;
            slot_act     = SlotFail;
          end else if (m_desc_i.poison) begin
            rsp_o.status = EngPoison;
            slot_act     = SlotFail;
          end else begin
            slot_act = SlotLock;
          end
        end
        LopCommit: begin
          if (!own) begin
            rsp_o.status = EngBusy;
          end else if (m_desc_i.poison || poisoned_q[e]) begin
            rsp_o.status = EngPoison;
          end else if (dirty_q[e] != '0) begin
            rsp_o.status = EngDirty;
            rsp_o.dirty  = dirty_q[e];
          end else if (eng_mdc_stage_i[e].tier && !eng_mdc_stage_i[e].ring &&
                       !append_ok_i[eng_mdc_stage_i[e].part]) begin
            rsp_o.status = EngBusy;
          end else begin
            d        = eng_mdc_stage_i[e];
            append_o = d.tier && !d.ring;
            d.ring   = d.ring || d.tier;
            lay_o    = stage_lay_q[e];
            change_o = 1'b1;
            out_o    = 1'b1;
            wake_o   = 1'b1;
            slot_act = SlotRelease;
            append_pg_o.part = d.part;
          end
        end
        LopAbort: begin
          wake_o   = 1'b1;
          slot_act = own ? SlotRelease : SlotKeep;
          if (own && m_req_i.poison) begin
            d.poison = 1'b1;
            change_o = 1'b1;
          end
        end
        LopAge: begin
          if (m_req_i.fail) begin
            rsp_o.status = EngFetchErr;
          end else if (!(m_desc_i.tier && m_desc_i.part == m_req_i.cop.lop.part && m_desc_i.ring)) begin
            // The ring bit of another partition's uncompressed page belongs
            // to that partition's ring entry and is left alone.
            rsp_o.status = EngStale;
            if (m_desc_i.ring && !m_desc_i.tier) begin
              d.ring   = 1'b0;
              change_o = 1'b1;
            end
          end else if (locked_o) begin
            rsp_o.status = EngKeep;
          end else if (m_lay_i.sum == '0) begin
            rsp_o.status = EngFreed;
            d            = '0;
            lay_o        = '0;
            change_o     = 1'b1;
            free_o       = 1'b1;
          end else if (m_desc_i.hotness == '0 || m_req_i.force_age) begin
            rsp_o.status = EngDemote;
          end else begin
            rsp_o.status = EngKeep;
            d.hotness    = m_desc_i.hotness - 1'b1;
            change_o     = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
    desc_o = d;
  end

  // ==========================================================================
  // Lock slots
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q  <= '0;
      pin_pend_q   <= '0;
      lock_valid_q <= '0;
      hold_q       <= '0;
      poisoned_q   <= '0;
      fails_q      <= '0;
      dirty_q      <= '0;
    end else begin
      // host writes and poisons of a locked page
      for (int unsigned g = 0; g < NumEng; g++) begin
        if (m_valid_i && !m_eng_i && match[g] && m_dirty_i) begin
          dirty_q[g][m_req_i.cop.lop.line] <= 1'b1;
        end
        if (m_valid_i && match[g] && m_poison_i) begin
          poisoned_q[g] <= 1'b1;
        end
      end

      if (m_valid_i && m_eng_i) begin
        if (m_req_i.cop.lop.op == LopCopyRd && own) begin
          dirty_q[e][m_req_i.cop.lop.line] <= 1'b0;
        end
        if (m_req_i.cop.lop.op == LopCommit && own && rsp_o.status == EngDirty) begin
          fails_q[e] <= fails_q[e] == 2'd3 ? fails_q[e] : fails_q[e] + 1'b1;
          if (fails_q[e] != '0) begin
            hold_q[e] <= 1'b1;
          end
        end
        unique case (slot_act)
          SlotLock: begin
            lock_valid_q[e] <= 1'b1;
            hold_q[e]       <= m_req_i.hold;
            poisoned_q[e]   <= 1'b0;
            fails_q[e]      <= '0;
            dirty_q[e]      <= '0;
          end
          SlotRelease, SlotFail: begin
            lock_valid_q[e] <= 1'b0;
            pin_valid_q[e]  <= 1'b0;
            pin_pend_q[e]   <= 1'b0;
          end
          default: begin
          end
        endcase
      end

      // the last waiting request settles a pending pinned way
      for (int unsigned g = 0; g < NumEng; g++) begin
        if (settle_i && pin_idx_q[g] == settle_idx_i) begin
          pin_pend_q[g] <= 1'b0;
        end
      end

      // a lock pins its way as it passes the hit stage
      if (pin_set_i) begin
        pin_valid_q[pin_eng_i] <= 1'b1;
        pin_pend_q[pin_eng_i]  <= pin_pend_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_set_i) begin
      pin_idx_q[pin_eng_i]  <= pin_idx_i;
      pin_line_q[pin_eng_i] <= pin_line_i;
    end
  end

endmodule
