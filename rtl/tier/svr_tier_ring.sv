// ============================================================================
// svr_tier_ring.sv : per-partition sweep rings with on-chip ends
// ============================================================================

module svr_tier_ring
  import svr_pkg::*;
  import svr_tier_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  svr_part_pool_t [NumPart-1:0]               csr_part_i,
    input  logic                                       mdc_append_valid_i,
    input  svr_pgref_t                                 mdc_append_i,
    input  logic                                       sweep_append_valid_i,
    output logic                                       sweep_append_ready_o,
    input  svr_pgref_t                                 sweep_append_i,
    output logic           [NumPart-1:0]               append_ok_o,
    output logic           [NumPart-1:0]               pop_ready_o,
    output logic           [NumPart-1:0][RingCntW-1:0] count_o,
    input  logic                                       pop_valid_i,
    input  logic           [  PartW-1:0]               pop_part_i,
    output logic                                       ent_valid_o,
    output svr_ring_ent_t                              ent_o,
    output logic                                       ring_valid_o,
    input  logic                                       ring_ready_i,
    output svr_dreq_t                                  ring_req_o,
    output svr_wdata_t                                 ring_wdata_o,
    input  logic                                       msch_rd_valid_i,
    input  svr_drd_t                                   msch_rd_i,
    input  logic                                       msch_wr_valid_i,
    input  svr_dwr_t                                   msch_wr_i,
    output logic                                       err_valid_o,
    input  logic                                       err_ready_i,
    output svr_err_t                                   err_o
);

  localparam int unsigned TopEnt = RingTopLines * RingLineEnt;
  localparam int unsigned HeadCntW = $clog2(TopEnt + 1);
  localparam int unsigned TailIdxW = $clog2(TopEnt);
  localparam int unsigned LinesW = $clog2(RingTopLines + 1);

  // Fill and spill context returned with the response
  typedef struct packed {
    logic [CtxW-RingLineW-2*RingOffW-3:0] rsvd;
    logic                                 bad;    // fill of a line whose spill failed
    logic                                 slot;   // head slot being filled
    logic [RingOffW-1:0]                  first;
    logic [RingOffW-1:0]                  last;
    logic [RingLineW-1:0]                 line;
  } ring_ctx_t;

  typedef struct packed {
    logic                 spill;
    logic                 bad;
    logic                 slot;
    logic [RingOffW-1:0]  rot;    // tail bank less DRAM entry
    logic [PartW-1:0]     part;
    logic [RingOffW-1:0]  first;
    logic [RingOffW-1:0]  last;
    logic [RingLineW-1:0] line;
  } ring_issue_t;

  // ==========================================================================
  // Per-partition state
  // ==========================================================================
  logic [NumPart-1:0][RingPosW-1:0] size_q;
  logic [NumPart-1:0][RingPosW-1:0] size_m1_q;
  logic [NumPart-1:0][RingPosW-1:0] head_pos_q;
  logic [NumPart-1:0][RingPosW-1:0] tail_pos_q;
  logic [NumPart-1:0][RingPosW-1:0] spill_pos_q;
  logic [NumPart-1:0][RingPosW-1:0] fill_pos_q;
  logic [NumPart-1:0][RingCntW-1:0] cnt_q;
  logic [NumPart-1:0][RingCntW-1:0] dram_cnt_q;
  logic [NumPart-1:0][HeadCntW-1:0] head_cnt_q;
  logic [NumPart-1:0][LinesW-1:0] head_lines_q;
  logic [NumPart-1:0] head_slot_q;
  logic [NumPart-1:0][RingTopLines-1:0] head_bad_q;
  logic [NumPart-1:0][TailIdxW-1:0] tail_rd_q;
  logic [NumPart-1:0][TailIdxW-1:0] tail_wr_q;
  logic [NumPart-1:0][HeadCntW-1:0] tail_cnt_q;
  logic [NumPart-1:0] fill_busy_q;
  logic [NumPart-1:0] spill_busy_q;
  logic [NumPart-1:0][RingLineW-1:0] spill_line_q;
  logic [NumPart-1:0] lost_valid_q;
  logic [NumPart-1:0][RingPosW-1:0] lost_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q    <= '0;
      size_m1_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        size_q[p]    <= csr_part_i[p].ring_size;
        size_m1_q[p] <= csr_part_i[p].ring_size - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Append: svr_mdc first, the sweep in a cycle without one
  // ==========================================================================
  logic app_fire;
  logic sweep_full;
  logic [PartW-1:0] app_part;
  svr_ring_ent_t app_ent;
  logic [RingPosW-1:0] app_pos;
  logic app_last;
  logic [RingPosW-1:0] app_next;

  for (genvar p = 0; p < NumPart; p++) begin : g_ok
    assign append_ok_o[p] = tail_cnt_q[p] != HeadCntW'(TopEnt) && cnt_q[p] != RingCntW'(size_q[p]);
    assign pop_ready_o[p] = head_cnt_q[p] != '0 ||
                            (dram_cnt_q[p] == '0 && !fill_busy_q[p] && cnt_q[p] != '0);
  end

  assign count_o = cnt_q;
  // An entry appended again to a ring that is full is dropped. This happens
  // only when svr_mdc cleared a ring bit of a page that still had an entry, and
  // waiting for room would stop the sweep of every partition.
  assign sweep_full = cnt_q[sweep_append_i.part] == RingCntW'(size_q[sweep_append_i.part]);
  assign sweep_append_ready_o = !mdc_append_valid_i &&
                                (append_ok_o[sweep_append_i.part] || sweep_full);

  // A refused append from svr_mdc is dropped here and flagged by the checker
  always_comb begin
    if (mdc_append_valid_i) begin
      app_fire = append_ok_o[mdc_append_i.part];
      app_part = mdc_append_i.part;
      app_ent  = '{valid: 1'b1, rsvd: '0, region: mdc_append_i.region, page: mdc_append_i.page};
    end else begin
      app_fire = sweep_append_valid_i && sweep_append_ready_o && !sweep_full;
      app_part = sweep_append_i.part;
      app_ent  = '{valid: 1'b1, rsvd: '0, region: sweep_append_i.region, page: sweep_append_i.page};
    end
  end

  assign app_pos  = tail_pos_q[app_part];
  assign app_last = app_pos == size_m1_q[app_part];
  assign app_next = app_last ? '0 : app_pos + 1'b1;

  // ==========================================================================
  // Pop: head buffer, or the tail buffer when the whole ring is on chip
  // ==========================================================================
  logic pop_head;
  logic pop_fire;
  logic head_pop;
  logic tail_pop;
  logic [RingPosW-1:0] pop_pos;
  logic pop_last;
  logic pop_line_end;
  logic [RingPosW-1:0] pop_next;

  assign pop_fire     = pop_valid_i && pop_ready_o[pop_part_i];
  assign pop_head     = head_cnt_q[pop_part_i] != '0;
  assign head_pop     = pop_fire && pop_head;
  assign tail_pop     = pop_fire && !pop_head;
  assign pop_pos      = head_pos_q[pop_part_i];
  assign pop_last     = pop_pos == size_m1_q[pop_part_i];
  assign pop_line_end = pop_last || pop_pos[RingOffW-1:0] == '1;
  assign pop_next     = pop_last ? '0 : pop_pos + 1'b1;

  // ==========================================================================
  // Spill and fill selection
  // ==========================================================================
  logic [NumPart-1:0] spill_want;
  logic [NumPart-1:0] fill_want;
  logic [PartW-1:0] spill_part;
  logic [PartW-1:0] fill_part;
  logic spill_any;
  logic fill_any;
  /* verilator lint_off UNUSEDSIGNAL */  // only the index of a grant is used
  logic [NumPart-1:0] spill_gnt;
  logic [NumPart-1:0] fill_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic spill_fire;
  logic fill_fire;
  logic spill_first_choice;
  logic prefer_spill_q;
  logic can_issue;
  logic issue_valid_q;
  ring_issue_t issue_q;
  logic req_valid_q;

  // The tail spills the entries from the spill position to the end of their
  // DRAM line once all of them are on chip. While head and DRAM are empty the
  // tail is popped directly, so then it spills only when it is full.
  for (genvar p = 0; p < NumPart; p++) begin : g_want
    logic direct;
    logic last_line;
    logic [RingOffW-1:0] line_end;
    logic [HeadCntW-1:0] line_num;

    assign direct = head_cnt_q[p] == '0 && dram_cnt_q[p] == '0 && !fill_busy_q[p];
    assign last_line = spill_pos_q[p][RingPosW-1:RingOffW] == size_m1_q[p][RingPosW-1:RingOffW];
    assign line_end = last_line ? size_m1_q[p][RingOffW-1:0] : '1;
    assign line_num = HeadCntW'(line_end) - HeadCntW'(spill_pos_q[p][RingOffW-1:0]) + 1'b1;
    assign spill_want[p] = !spill_busy_q[p] && tail_cnt_q[p] >= line_num &&
                           (!direct || tail_cnt_q[p] == HeadCntW'(TopEnt));
    assign fill_want[p]  = dram_cnt_q[p] != '0 && head_lines_q[p] < LinesW'(RingTopLines) &&
                           !fill_busy_q[p] &&
                           !(spill_busy_q[p] && spill_line_q[p] == fill_pos_q[p][RingPosW-1:RingOffW]);
  end

  svr_rr_arb #(
      .N(NumPart)
  ) u_spill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (spill_want),
      .ack_i      (spill_fire),
      .gnt_o      (spill_gnt),
      .gnt_idx_o  (spill_part),
      .gnt_valid_o(spill_any)
  );

  svr_rr_arb #(
      .N(NumPart)
  ) u_fill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fill_want),
      .ack_i      (fill_fire),
      .gnt_o      (fill_gnt),
      .gnt_idx_o  (fill_part),
      .gnt_valid_o(fill_any)
  );

  // The tail RAM has one read port, and a pop from the tail takes it first
  assign can_issue          = !issue_valid_q && !req_valid_q;
  assign spill_first_choice = spill_any && (prefer_spill_q || !fill_any);
  assign spill_fire         = can_issue && spill_first_choice && !tail_pop;
  assign fill_fire          = can_issue && fill_any && !spill_fire;

  // Spilled line: from the spill position to the end of its DRAM line
  logic [RingPosW-1:0] spill_pos;
  logic spill_last_line;
  logic [RingOffW-1:0] spill_end;
  logic [RingNumW-1:0] spill_num;
  logic [RingPosW-1:0] spill_next;

  assign spill_pos = spill_pos_q[spill_part];
  assign spill_last_line = spill_pos[RingPosW-1:RingOffW] ==
                           size_m1_q[spill_part][RingPosW-1:RingOffW];
  assign spill_end = spill_last_line ? size_m1_q[spill_part][RingOffW-1:0] : '1;
  assign spill_num = RingNumW'(spill_end) - RingNumW'(spill_pos[RingOffW-1:0]) + 1'b1;
  assign spill_next      = spill_last_line ? '0 :
                           {spill_pos[RingPosW-1:RingOffW] + 1'b1, {RingOffW{1'b0}}};

  // Filled line: from the fill position to the end of its DRAM line
  logic [RingPosW-1:0] fill_pos;
  logic fill_last_line;
  logic [RingOffW-1:0] fill_end;
  logic [RingNumW-1:0] fill_num;
  logic [RingPosW-1:0] fill_next;
  logic fill_slot;
  logic fill_bad;

  assign fill_pos = fill_pos_q[fill_part];
  assign fill_last_line = fill_pos[RingPosW-1:RingOffW] ==
                          size_m1_q[fill_part][RingPosW-1:RingOffW];
  assign fill_end = fill_last_line ? size_m1_q[fill_part][RingOffW-1:0] : '1;
  assign fill_num = RingNumW'(fill_end) - RingNumW'(fill_pos[RingOffW-1:0]) + 1'b1;
  assign fill_next = fill_last_line ? '0 : {fill_pos[RingPosW-1:RingOffW] + 1'b1, {RingOffW{1'b0}}};
  assign fill_slot = head_slot_q[fill_part] ^ (head_lines_q[fill_part] != '0);
  assign fill_bad = lost_valid_q[fill_part] && lost_pos_q[fill_part] == fill_pos;

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic ret_fire;
  logic [PartW-1:0] ret_part;
  /* verilator lint_off UNUSEDSIGNAL */  // a spill answer needs only its line and first entry
  ring_ctx_t ret_ctx;
  logic ret_err;
  logic ret_ok;
  logic [RingNumW-1:0] ret_num;
  logic ack_fire;
  logic [PartW-1:0] ack_part;
  ring_ctx_t ack_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ack_err;

  assign ret_fire = msch_rd_valid_i && msch_rd_i.tag.src == SrcRing;
  assign ret_part = msch_rd_i.tag.idx[PartW-1:0];
  assign ret_ctx  = ring_ctx_t'(msch_rd_i.ctx);
  assign ret_err  = msch_rd_i.resp != RespOkay;
  assign ret_ok   = ret_fire && !ret_err && !ret_ctx.bad;
  assign ret_num  = RingNumW'(ret_ctx.last) - RingNumW'(ret_ctx.first) + 1'b1;
  assign ack_fire = msch_wr_valid_i && msch_wr_i.tag.src == SrcRing;
  assign ack_part = msch_wr_i.tag.idx[PartW-1:0];
  assign ack_ctx  = ring_ctx_t'(msch_wr_i.ctx);
  assign ack_err  = msch_wr_i.resp != RespOkay;

  // ==========================================================================
  // State update
  // ==========================================================================
  for (genvar p = 0; p < NumPart; p++) begin : g_part
    logic app_here;
    logic head_pop_here;
    logic tail_pop_here;
    logic spill_here;
    logic fill_here;
    logic ret_here;
    logic ack_here;

    assign app_here      = app_fire && app_part == PartW'(p);
    assign head_pop_here = head_pop && pop_part_i == PartW'(p);
    assign tail_pop_here = tail_pop && pop_part_i == PartW'(p);
    assign spill_here    = spill_fire && spill_part == PartW'(p);
    assign fill_here     = fill_fire && fill_part == PartW'(p);
    assign ret_here      = ret_fire && ret_part == PartW'(p);
    assign ack_here      = ack_fire && ack_part == PartW'(p);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_pos_q[p]   <= '0;
        tail_pos_q[p]   <= '0;
        spill_pos_q[p]  <= '0;
        fill_pos_q[p]   <= '0;
        cnt_q[p]        <= '0;
        dram_cnt_q[p]   <= '0;
        head_cnt_q[p]   <= '0;
        head_lines_q[p] <= '0;
        head_slot_q[p]  <= 1'b0;
        head_bad_q[p]   <= '0;
        tail_rd_q[p]    <= '0;
        tail_wr_q[p]    <= '0;
        tail_cnt_q[p]   <= '0;
        fill_busy_q[p]  <= 1'b0;
        spill_busy_q[p] <= 1'b0;
        spill_line_q[p] <= '0;
        lost_valid_q[p] <= 1'b0;
        lost_pos_q[p]   <= '0;
      end else begin
        // positions
        if (app_here) begin
          tail_pos_q[p] <= app_next;
        end
        if (head_pop_here || tail_pop_here) begin
          head_pos_q[p] <= pop_next;
        end
        if (tail_pop_here) begin
          spill_pos_q[p] <= pop_next;
          fill_pos_q[p]  <= pop_next;
        end
        if (spill_here) begin
          spill_pos_q[p]  <= spill_next;
          spill_line_q[p] <= spill_pos[RingPosW-1:RingOffW];
        end
        if (fill_here) begin
          fill_pos_q[p] <= fill_next;
        end

        // counts
        cnt_q[p] <= cnt_q[p] + RingCntW'(app_here) - RingCntW'(head_pop_here || tail_pop_here);
        dram_cnt_q[p] <= dram_cnt_q[p] + (spill_here ? RingCntW'(spill_num) : '0)
                                       - (fill_here ? RingCntW'(fill_num) : '0);
        head_cnt_q[p] <= head_cnt_q[p] + (ret_here ? HeadCntW'(ret_num) : '0)
                                       - HeadCntW'(head_pop_here);
        head_lines_q[p] <= head_lines_q[p] + LinesW'(fill_here)
                                           - LinesW'(head_pop_here && pop_line_end);

        // head slots
        if (head_pop_here && pop_line_end) begin
          head_slot_q[p] <= !head_slot_q[p];
        end
        if (ret_here) begin
          head_bad_q[p][ret_ctx.slot] <= !ret_ok;
        end

        // tail buffer
        if (app_here) begin
          tail_wr_q[p] <= tail_wr_q[p] + 1'b1;
        end
        if (tail_pop_here) begin
          tail_rd_q[p] <= tail_rd_q[p] + 1'b1;
        end else if (spill_here) begin
          tail_rd_q[p] <= tail_rd_q[p] + spill_num;
        end
        tail_cnt_q[p] <= tail_cnt_q[p] + HeadCntW'(app_here) - HeadCntW'(tail_pop_here)
                                       - (spill_here ? HeadCntW'(spill_num) : '0);

        // requests in flight
        if (fill_here) begin
          fill_busy_q[p] <= 1'b1;
        end else if (ret_here) begin
          fill_busy_q[p] <= 1'b0;
        end
        if (spill_here) begin
          spill_busy_q[p] <= 1'b1;
        end else if (ack_here) begin
          spill_busy_q[p] <= 1'b0;
        end

        // One failed spill is remembered per partition, so that the fill of
        // that line is dropped instead of reading whatever DRAM holds
        if (fill_here && fill_bad) begin
          lost_valid_q[p] <= 1'b0;
        end else if (ack_here && ack_err && !lost_valid_q[p]) begin
          lost_valid_q[p] <= 1'b1;
          lost_pos_q[p]   <= {ack_ctx.line, ack_ctx.first};
        end
      end
    end
  end

  // ==========================================================================
  // Buffer RAMs, one bank per entry of a line
  // ==========================================================================
  logic [RingLineEnt-1:0][RingEntW-1:0] tail_rd_data;
  logic [RingLineEnt-1:0][RingEntW-1:0] head_rd_data;
  logic tail_rd_en;
  logic [TailIdxW-1:0] spill_rd;
  logic [RingLineEnt-1:0] spill_wrap;
  logic [TailIdxW-1:0] pop_rd;
  logic [TailIdxW-1:0] app_wr;
  logic [RingRamAddrW-1:0] tail_wr_addr;
  logic [RingRamAddrW-1:0] head_rd_addr;
  logic [RingRamAddrW-1:0] head_wr_addr;

  assign spill_rd     = tail_rd_q[spill_part];
  assign spill_wrap   = ~({RingLineEnt{1'b1}} << spill_rd[RingOffW-1:0]);
  assign pop_rd       = tail_rd_q[pop_part_i];
  assign app_wr       = tail_wr_q[app_part];
  assign tail_rd_en   = tail_pop || spill_fire;
  assign tail_wr_addr = {app_part, app_wr[TailIdxW-1]};
  assign head_rd_addr = {pop_part_i, head_slot_q[pop_part_i]};
  assign head_wr_addr = {ret_part, ret_ctx.slot};

  logic [RingLineEnt-1:0] ret_mask;

  assign ret_mask = ring_mask(ret_ctx.first, ret_ctx.last);

  // The tail is a circular buffer of both lines. A spill reads the next
  // entries from every bank, each bank in the line that holds its entry.
  for (genvar b = 0; b < RingLineEnt; b++) begin : g_bank
    logic tail_wr_en;
    logic head_wr_en;
    logic spill_slot;
    logic [RingRamAddrW-1:0] tail_rd_addr;

    assign spill_slot   = spill_rd[TailIdxW-1] ^ spill_wrap[b];
    assign tail_rd_addr = spill_fire ? {spill_part, spill_slot} : {pop_part_i, pop_rd[TailIdxW-1]};
    assign tail_wr_en   = app_fire && app_wr[RingOffW-1:0] == RingOffW'(b);
    assign head_wr_en   = ret_ok && ret_mask[b];

    svr_ram_1r1w #(
        .Words(RingRamWords),
        .Width(RingEntW)
    ) u_tail_ram (
        .clk_i    (clk_i),
        .rd_en_i  (tail_rd_en),
        .rd_addr_i(tail_rd_addr),
        .rd_data_o(tail_rd_data[b]),
        .wr_en_i  (tail_wr_en),
        .wr_addr_i(tail_wr_addr),
        .wr_data_i(app_ent)
    );

    svr_ram_1r1w #(
        .Words(RingRamWords),
        .Width(RingEntW)
    ) u_head_ram (
        .clk_i    (clk_i),
        .rd_en_i  (head_pop),
        .rd_addr_i(head_rd_addr),
        .rd_data_o(head_rd_data[b]),
        .wr_en_i  (head_wr_en),
        .wr_addr_i(head_wr_addr),
        .wr_data_i(msch_rd_i.data[b*RingEntW+:RingEntW])
    );
  end

  // ==========================================================================
  // Popped entry
  // ==========================================================================
  logic pop_q;
  logic pop_head_q;
  logic pop_bad_q;
  logic [RingOffW-1:0] pop_off_q;
  svr_ring_ent_t pop_ent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q      <= 1'b0;
      pop_head_q <= 1'b0;
      pop_bad_q  <= 1'b0;
      pop_off_q  <= '0;
    end else begin
      pop_q <= pop_fire;
      if (pop_fire) begin
        pop_head_q <= pop_head;
        pop_bad_q  <= pop_head && head_bad_q[pop_part_i][head_slot_q[pop_part_i]];
        pop_off_q  <= pop_head ? pop_pos[RingOffW-1:0] : pop_rd[RingOffW-1:0];
      end
    end
  end

  assign pop_ent = svr_ring_ent_t'(pop_head_q ? head_rd_data[pop_off_q] : tail_rd_data[pop_off_q]);
  assign ent_valid_o = pop_q;

  always_comb begin
    ent_o       = pop_ent;
    ent_o.valid = pop_ent.valid && !pop_bad_q;
  end

  // ==========================================================================
  // Issue stage, then the request register
  // ==========================================================================
  ring_issue_t issue_d;
  logic [MemAddrW-1:0] issue_addr;
  logic [MemStrbW-1:0] issue_strb;
  svr_dreq_t req_q;
  svr_wdata_t wdata_q;

  always_comb begin
    if (spill_fire) begin
      issue_d = '{
          spill: 1'b1,
          bad: 1'b0,
          slot: 1'b0,
          rot: spill_rd[RingOffW-1:0] - spill_pos[RingOffW-1:0],
          part: spill_part,
          first: spill_pos[RingOffW-1:0],
          last: spill_end,
          line: spill_pos[RingPosW-1:RingOffW]
      };
    end else begin
      issue_d = '{
          spill: 1'b0,
          bad: fill_bad,
          slot: fill_slot,
          rot: '0,
          part: fill_part,
          first: fill_pos[RingOffW-1:0],
          last: fill_end,
          line: fill_pos[RingPosW-1:RingOffW]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_q        <= '0;
      prefer_spill_q <= 1'b0;
    end else begin
      issue_valid_q <= spill_fire || fill_fire;
      if (spill_fire || fill_fire) begin
        issue_q <= issue_d;
      end
      if (spill_fire) begin
        prefer_spill_q <= 1'b0;
      end else if (fill_fire) begin
        prefer_spill_q <= 1'b1;
      end
    end
  end

  assign issue_addr = {csr_part_i[issue_q.part].ring_base, {PageOffW{1'b0}}} +
                      MemAddrW'({issue_q.line, {LineOffW{1'b0}}});

  logic [RingLineEnt-1:0] issue_mask;
  logic [RingLineEnt-1:0][RingEntW-1:0] spill_data;

  assign issue_mask = ring_mask(issue_q.first, issue_q.last);

  // Entry o of the DRAM line comes from tail bank o + rot
  always_comb begin
    for (int unsigned e = 0; e < RingLineEnt; e++) begin
      issue_strb[e*4+:4] = {4{issue_mask[e]}};
      spill_data[e]      = tail_rd_data[RingOffW'(e)+issue_q.rot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      wdata_q     <= '0;
    end else begin
      if (issue_valid_q) begin
        req_valid_q <= 1'b1;
        req_q.write <= issue_q.spill;
        req_q.narrow <= 1'b0;
        req_q.addr <= issue_addr;
        req_q.tag.src <= SrcRing;
        req_q.tag.idx <= TrkW'({issue_q.spill, issue_q.part});
        req_q.ctx <= CtxW'({issue_q.bad, issue_q.slot, issue_q.first, issue_q.last, issue_q.line});
        req_q.prio <= PrioBg;
        req_q.part <= issue_q.part;
        wdata_q.strb <= issue_q.spill ? issue_strb : '0;
        wdata_q.data <= spill_data;
      end else if (ring_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign ring_valid_o = req_valid_q;
  assign ring_req_o   = req_q;
  assign ring_wdata_o = wdata_q;

  // ==========================================================================
  // Error reports: a fill and a spill error are held, newer ones dropped
  // ==========================================================================
  logic fill_err_q;
  logic [PartW-1:0] fill_err_part_q;
  logic [RingLineW-1:0] fill_err_line_q;
  logic spill_err_q;
  logic [PartW-1:0] spill_err_part_q;
  logic [RingLineW-1:0] spill_err_line_q;
  logic err_take;
  logic take_fill;
  logic [PartW-1:0] rep_part;
  logic [RingLineW-1:0] rep_line;
  logic err_valid_q;
  svr_err_t err_q;

  assign err_take  = (fill_err_q || spill_err_q) && (!err_valid_q || err_ready_i);
  assign take_fill = fill_err_q;
  assign rep_part  = take_fill ? fill_err_part_q : spill_err_part_q;
  assign rep_line  = take_fill ? fill_err_line_q : spill_err_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_err_q       <= 1'b0;
      fill_err_part_q  <= '0;
      fill_err_line_q  <= '0;
      spill_err_q      <= 1'b0;
      spill_err_part_q <= '0;
      spill_err_line_q <= '0;
      err_valid_q      <= 1'b0;
      err_q            <= '0;
    end else begin
      if (ret_fire && ret_err && (!fill_err_q || (err_take && take_fill))) begin
        fill_err_q      <= 1'b1;
        fill_err_part_q <= ret_part;
        fill_err_line_q <= ret_ctx.line;
      end else if (err_take && take_fill) begin
        fill_err_q <= 1'b0;
      end
      if (ack_fire && ack_err && (!spill_err_q || (err_take && !take_fill))) begin
        spill_err_q      <= 1'b1;
        spill_err_part_q <= ack_part;
        spill_err_line_q <= ack_ctx.line;
      end else if (err_take && !take_fill) begin
        spill_err_q <= 1'b0;
      end

      if (err_take) begin
        err_valid_q <= 1'b1;
        err_q.code <= ErrRing;
        err_q.part <= rep_part;
        err_q.region <= '0;
        err_q.addr    <= HostAddrW'({csr_part_i[rep_part].ring_base, {PageOffW{1'b0}}} +
                                    MemAddrW'({rep_line, {LineOffW{1'b0}}}));
      end else if (err_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

endmodule
