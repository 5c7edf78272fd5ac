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
    input  logic                                       pop_slot_i,
    input  logic                                       pop_valid_i,
    input  logic           [NumPart-1:0]               pop_sel_i,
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
    output svr_err_t                                   err_o,
    output logic                                       charge_valid_o,
    output svr_bgchg_t                                 charge_o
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
        size_m1_q[p] <= csr_part_i[p].ring_size - RingPosW'(1);
      end
    end
  end

  // ==========================================================================
  // Append input stage
  // ==========================================================================
  // An append from svr_mdc is registered here and written to the ring in the
  // next cycle.
  logic stage_valid_q;
  svr_pgref_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= mdc_append_valid_i;
      if (mdc_append_valid_i) begin
        stage_q <= mdc_append_i;
      end
    end
  end

  // ==========================================================================
  // Room and append offer
  // ==========================================================================
  // Room for at least one and two more entries, in the ring and in the tail
  // buffer, from flops only
  logic [NumPart-1:0] room_one;
  logic [NumPart-1:0] room_two;

  for (genvar p = 0; p < NumPart; p++) begin : g_room
    logic ring_one;
    logic ring_two;
    logic tail_one;
    logic tail_two;

    assign ring_one = cnt_q[p] != RingCntW'(size_q[p]);
    assign ring_two = ring_one && cnt_q[p] != RingCntW'(size_m1_q[p]);
    assign tail_one = tail_cnt_q[p] != HeadCntW'(TopEnt);
    assign tail_two = tail_one && tail_cnt_q[p] != HeadCntW'(TopEnt - 1);
    assign room_one[p] = ring_one && tail_one;
    assign room_two[p] = ring_two && tail_two;

    assign pop_ready_o[p] = head_cnt_q[p] != '0 ||
                            (dram_cnt_q[p] == '0 && !fill_busy_q[p] && cnt_q[p] != '0);
  end

  assign count_o = cnt_q;

  // ==========================================================================
  // Append: the staged one first, the sweep in a cycle without one
  // ==========================================================================
  logic app_fire;
  logic [PartW-1:0] app_part;
  logic sweep_full;
  logic sweep_take;
  svr_ring_ent_t app_ent;
  logic [RingPosW-1:0] app_pos;
  logic app_last;
  logic [RingPosW-1:0] app_next;

  // An entry appended again to a ring that is full is dropped. This happens
  // only when svr_mdc cleared a ring bit of a page that still had an entry, and
  // waiting for room would stop the sweep of every partition.
  //
  // The sweep also waits while an append of svr_mdc arrives. That append was
  // offered a place in the cycle before and lands in the next one, so a sweep
  // append in between could take its place.
  logic sweep_slot;

  assign sweep_slot = !stage_valid_q && !mdc_append_valid_i;
  assign sweep_full = cnt_q[sweep_append_i.part] == RingCntW'(size_q[sweep_append_i.part]);
  assign sweep_take = sweep_slot && sweep_append_valid_i && room_one[sweep_append_i.part];
  assign sweep_append_ready_o = sweep_slot && (room_one[sweep_append_i.part] || sweep_full);

  always_comb begin
    if (stage_valid_q) begin
      app_fire = 1'b1;
      app_part = stage_q.part;
      app_ent  = '{valid: 1'b1, rsvd: '0, region: stage_q.region, page: stage_q.page};
    end else begin
      app_fire = sweep_take;
      app_part = sweep_append_i.part;
      app_ent  = '{valid: 1'b1, rsvd: '0, region: sweep_append_i.region, page: sweep_append_i.page};
    end
  end

  // An append shown to svr_mdc with the offer lands in the next cycle, so the
  // offer keeps a place for the append written in this cycle as well
  for (genvar p = 0; p < NumPart; p++) begin : g_ok
    assign append_ok_o[p] = app_fire && app_part == PartW'(p) ? room_two[p] : room_one[p];
  end

  assign app_pos  = tail_pos_q[app_part];
  assign app_last = app_pos == size_m1_q[app_part];
  assign app_next = app_last ? '0 : app_pos + 1'b1;

  // ==========================================================================
  // Pop: head buffer, or the tail buffer when the whole ring is on chip
  // ==========================================================================
  // The sweep pops only a ring that is ready, and names it both one-hot, for
  // the counts of each ring, and as an index, for the buffer read.
  logic pop_head;
  logic pop_fire;
  logic head_pop;
  logic tail_pop;
  logic tail_pick;
  logic [RingOffW-1:0] pop_off;

  assign pop_fire  = pop_valid_i;
  assign pop_head  = head_cnt_q[pop_part_i] != '0;
  assign head_pop  = pop_fire && pop_head;
  assign tail_pop  = pop_fire && !pop_head;
  assign pop_off   = head_pos_q[pop_part_i][RingOffW-1:0];

  // A spill is held back while the sweep's choice would pop from the tail,
  // whether or not it pops, so the spill does not wait for the pop decision
  assign tail_pick = pop_slot_i && !pop_head;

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
  logic req_busy;

  // The tail spills the entries from the spill position to the end of their
  // DRAM line once all of them are on chip. While head and DRAM are empty the
  // tail is popped directly, so then it spills only when it is full.
  // The entries that a spill or fill of p would move are formed per
  // partition from its own flops, so the counts of p take them without the
  // multiplexer of the granted partition.
  logic [NumPart-1:0][RingNumW-1:0] spill_cnt;
  logic [NumPart-1:0][RingNumW-1:0] fill_cnt;

  for (genvar p = 0; p < NumPart; p++) begin : g_want
    logic direct;
    logic [RingOffW-1:0] spill_last;
    logic [RingOffW-1:0] fill_last;

    assign direct = head_cnt_q[p] == '0 && dram_cnt_q[p] == '0 && !fill_busy_q[p];
    assign spill_last = ring_line_last(spill_pos_q[p][RingPosW-1:RingOffW], size_m1_q[p]);
    assign fill_last = ring_line_last(fill_pos_q[p][RingPosW-1:RingOffW], size_m1_q[p]);
    assign spill_cnt[p] = RingNumW'(spill_last) - RingNumW'(spill_pos_q[p][RingOffW-1:0]) + 1'b1;
    assign fill_cnt[p] = RingNumW'(fill_last) - RingNumW'(fill_pos_q[p][RingOffW-1:0]) + 1'b1;
    assign spill_want[p] = !spill_busy_q[p] && tail_cnt_q[p] >= HeadCntW'(spill_cnt[p]) &&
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
  assign can_issue          = !req_busy;
  assign spill_first_choice = spill_any && (prefer_spill_q || !fill_any);
  assign spill_fire         = can_issue && spill_first_choice && !tail_pick;
  assign fill_fire          = can_issue && fill_any && !spill_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_spill_q <= 1'b0;
    end else if (spill_fire) begin
      prefer_spill_q <= 1'b0;
    end else if (fill_fire) begin
      prefer_spill_q <= 1'b1;
    end
  end

  // Spilled line: from the spill position to the end of its DRAM line
  logic [RingPosW-1:0] spill_pos;
  logic [RingOffW-1:0] spill_end;
  logic [RingPosW-1:0] spill_next;

  assign spill_pos = spill_pos_q[spill_part];
  assign spill_end = ring_line_last(spill_pos[RingPosW-1:RingOffW], size_m1_q[spill_part]);
  assign spill_next = ring_line_next(
      spill_pos[RingPosW-1:RingOffW], size_m1_q[spill_part][RingPosW-1:RingOffW]
  );

  // Filled line: from the fill position to the end of its DRAM line
  logic [RingPosW-1:0] fill_pos;
  logic [RingOffW-1:0] fill_end;
  logic [RingPosW-1:0] fill_next;
  logic fill_slot;
  logic fill_bad;

  assign fill_pos = fill_pos_q[fill_part];
  assign fill_end = ring_line_last(fill_pos[RingPosW-1:RingOffW], size_m1_q[fill_part]);
  assign fill_next = ring_line_next(
      fill_pos[RingPosW-1:RingOffW], size_m1_q[fill_part][RingPosW-1:RingOffW]
  );
  assign fill_slot = head_slot_q[fill_part] ^ (head_lines_q[fill_part] != '0);
  assign fill_bad = lost_valid_q[fill_part] && lost_pos_q[fill_part] == fill_pos;

  // ==========================================================================
  // Responses
  // ==========================================================================
  // A fill answer is registered before it is taken, because its data is
  // written to the head buffer RAMs, and an input straight into a RAM pin
  // cannot meet hold against the later clock of the macros.
  logic rd_take;
  logic rd_valid_q;
  svr_drd_t rd_q;

  assign rd_take = msch_rd_valid_i && msch_rd_i.tag.src == SrcRing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      rd_q <= msch_rd_i;
    end
  end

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

  assign ret_fire = rd_valid_q;
  assign ret_part = rd_q.tag.idx[PartW-1:0];
  assign ret_ctx  = ring_ctx_t'(rd_q.ctx);
  assign ret_err  = rd_q.resp != RespOkay;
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
    logic pop_last;
    logic pop_line_end;
    logic [RingPosW-1:0] pop_next;
    logic spill_here;
    logic fill_here;
    logic ret_here;
    logic ack_here;

    assign app_here      = app_fire && app_part == PartW'(p);
    assign head_pop_here = pop_sel_i[p] && head_cnt_q[p] != '0;
    assign tail_pop_here = pop_sel_i[p] && head_cnt_q[p] == '0;
    assign pop_last      = head_pos_q[p] == size_m1_q[p];
    assign pop_line_end  = pop_last || head_pos_q[p][RingOffW-1:0] == '1;
    assign pop_next      = pop_last ? '0 : head_pos_q[p] + 1'b1;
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
        dram_cnt_q[p] <= dram_cnt_q[p] + (spill_here ? RingCntW'(spill_cnt[p]) : '0)
                                       - (fill_here ? RingCntW'(fill_cnt[p]) : '0);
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
          tail_rd_q[p] <= tail_rd_q[p] + spill_cnt[p];
        end
        tail_cnt_q[p] <= tail_cnt_q[p] + HeadCntW'(app_here) - HeadCntW'(tail_pop_here)
                                       - (spill_here ? HeadCntW'(spill_cnt[p]) : '0);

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
  // Head and tail buffers
  // ==========================================================================
  logic [RingLineEnt-1:0][RingEntW-1:0] tail_rd_data;
  logic [TailIdxW-1:0] spill_rd;
  logic [TailIdxW-1:0] pop_rd;
  logic [TailIdxW-1:0] app_wr;

  assign spill_rd = tail_rd_q[spill_part];
  assign pop_rd   = tail_rd_q[pop_part_i];
  assign app_wr   = tail_wr_q[app_part];

  svr_tier_ring_buf u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .app_fire_i    (app_fire),
      .app_part_i    (app_part),
      .app_wr_i      (app_wr),
      .app_ent_i     (app_ent),
      .tail_pop_i    (tail_pop),
      .spill_fire_i  (spill_fire),
      .spill_part_i  (spill_part),
      .spill_rd_i    (spill_rd),
      .ret_ok_i      (ret_ok),
      .ret_part_i    (ret_part),
      .ret_slot_i    (ret_ctx.slot),
      .ret_first_i   (ret_ctx.first),
      .ret_last_i    (ret_ctx.last),
      .ret_data_i    (rd_q.data),
      .pop_fire_i    (pop_fire),
      .pop_head_i    (pop_head),
      .head_pop_i    (head_pop),
      .pop_part_i    (pop_part_i),
      .head_slot_i   (head_slot_q[pop_part_i]),
      .head_bad_i    (head_bad_q[pop_part_i][head_slot_q[pop_part_i]]),
      .head_off_i    (pop_off),
      .pop_rd_i      (pop_rd),
      .ent_valid_o   (ent_valid_o),
      .ent_o         (ent_o),
      .tail_rd_data_o(tail_rd_data)
  );

  // ==========================================================================
  // Requests to svr_msch
  // ==========================================================================
  svr_tier_ring_req u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_part_i    (csr_part_i),
      .spill_fire_i  (spill_fire),
      .fill_fire_i   (fill_fire),
      .spill_part_i  (spill_part),
      .spill_pos_i   (spill_pos),
      .spill_end_i   (spill_end),
      .spill_rd_off_i(spill_rd[RingOffW-1:0]),
      .fill_part_i   (fill_part),
      .fill_pos_i    (fill_pos),
      .fill_end_i    (fill_end),
      .fill_slot_i   (fill_slot),
      .fill_bad_i    (fill_bad),
      .tail_rd_data_i(tail_rd_data),
      .busy_o        (req_busy),
      .ring_valid_o  (ring_valid_o),
      .ring_ready_i  (ring_ready_i),
      .ring_req_o    (ring_req_o),
      .ring_wdata_o  (ring_wdata_o),
      .charge_valid_o(charge_valid_o),
      .charge_o      (charge_o)
  );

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
