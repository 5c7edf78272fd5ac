// ============================================================================
// svr_msch_rdq.sv : read queue entries, hazard state and allocators
// ============================================================================

module svr_msch_rdq
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic [AgeW-1:0] age_max_i,

    // allocation
    /* verilator lint_off UNUSEDSIGNAL */  // a client may have no read entries
    input  logic [NumRdAlloc-1:0]             alloc_take_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumRdAlloc-1:0]             alloc_avail_o,
    output logic [NumRdAlloc-1:0]             alloc_avail_next_o,
    output logic [NumRdAlloc-1:0][RdIdxW-1:0] alloc_idx_o,

    // address compare for the lanes in stage E1
    input  logic [NumPort-1:0][MemLineW-1:0] cmp_line_i,
    output logic [NumPort-1:0][RdqDepth-1:0] cmp_match_o,

    // commit from stage E2
    input  svr_msch_rd_cmt_t [ NumPort-1:0]               cmt_i,
    input  logic             [ NumPort-1:0]               claim_valid_i,
    input  logic             [ NumPort-1:0][RdqDepth-1:0] claim_vec_i,
    input  logic             [ NumPort-1:0][  WrIdxW-1:0] claim_widx_i,
    output logic             [RdqDepth-1:0]               valid_o,
    output logic             [RdqDepth-1:0]               blk_o,

    // write completions wake waiting reads
    input logic              wr_free_valid_i,
    input logic [WrIdxW-1:0] wr_free_idx_i,
    input logic              wr_post_free_i,
    input logic [WrIdxW-1:0] wr_post_free_idx_i,

    // open-row update from the launch stage
    input logic               row_upd_valid_i,
    input logic [  BankW-1:0] row_upd_bank_i,
    input logic [RowKeyW-1:0] row_upd_row_i,
    input logic               row_upd_capped_i,

    // selection and launch
    output logic           [NumLevel-1:0][RdqDepth-1:0] level_o,
    input  logic                                        pick_valid_i,
    input  logic           [  RdIdxW-1:0]               pick_idx_i,
    input  logic           [  NumCap-1:0]               cap_valid_i,
    output logic                                        cand_valid_o,
    output logic           [  RdIdxW-1:0]               cand_idx_o,
    output logic                                        cand_old_o,
    output logic                                        cand_pair_o,
    output logic                                        cand_hold_o,
    output logic                                        cand_open_o,
    output svr_msch_rent_t                              cand_ent_o,
    output logic           [MemLineW-1:0]               launch_line_o,
    input  logic                                        launch_i,
    output logic                                        waiting_o,

    // forwarding
    output logic              fwd_valid_o,
    output logic [RdIdxW-1:0] fwd_idx_o,
    output logic [WrIdxW-1:0] fwd_widx_o,
    input  logic              fwd_take_i,

    // completion and tag lookup
    input  logic                        meta_rd_en_i,
    input  logic           [RdIdxW-1:0] meta_rd_idx_i,
    output svr_msch_meta_t              meta_rd_data_o,
    input  logic                        done_valid_i,
    input  logic           [RdIdxW-1:0] done_idx_i,
    output logic                        done_blk_o,
    output logic           [WrIdxW-1:0] done_blk_widx_o
);

  // Entry range of each port: the host lane, then every other client
  localparam int unsigned PortBase[NumPort] = '{0, RdqHostLane};
  localparam int unsigned PortSize[NumPort] = '{RdqHostLane, RdqDepth - RdqHostLane};

  // ==========================================================================
  // Entry state
  // ==========================================================================
  logic           [RdqDepth-1:0]             valid_q;
  logic           [RdqDepth-1:0]             issued_q;
  logic           [RdqDepth-1:0]             wait_q;
  logic           [RdqDepth-1:0]             fwd_q;
  logic           [RdqDepth-1:0]             blk_q;
  logic           [RdqDepth-1:0]             old_q;
  logic           [RdqDepth-1:0]             aged_q;
  logic           [RdqDepth-1:0]             link_q;
  logic           [RdqDepth-1:0]             follow_q;
  logic           [RdqDepth-1:0][RdIdxW-1:0] link_idx_q;
  logic           [RdqDepth-1:0][WrIdxW-1:0] widx_q;
  logic           [RdqDepth-1:0][WrIdxW-1:0] blk_widx_q;
  logic           [RdqDepth-1:0][  AgeW-1:0] age_q;
  svr_msch_rent_t [RdqDepth-1:0]             ent_q;

  logic           [RdqDepth-1:0]             done_vec;
  logic           [RdqDepth-1:0]             launch_vec;
  logic           [RdqDepth-1:0]             fwd_take_vec;
  logic           [RdqDepth-1:0]             elig;
  logic           [RdqDepth-1:0]             claim_any;
  logic           [RdqDepth-1:0]             aged_set;
  logic                                      pair_valid_q;
  logic                                      link_set;
  logic           [  RdIdxW-1:0]             pair_idx_q;

  always_comb begin
    done_vec                = '0;
    launch_vec              = '0;
    fwd_take_vec            = '0;
    done_vec[done_idx_i]    = done_valid_i;
    launch_vec[cand_idx_o]  = launch_i;
    fwd_take_vec[fwd_idx_o] = fwd_take_i && fwd_valid_o;
  end

  assign link_set = cmt_i[PortHost].valid && cmt_i[PortHost].link
      && !fwd_q[cmt_i[PortHost].link_idx];

  always_comb begin
    claim_any = '0;
    for (int p = 0; p < NumPort; p++) begin
      claim_any |= claim_valid_i[p] ? claim_vec_i[p] : '0;
    end
  end

  assign valid_o = valid_q;
  assign blk_o   = blk_q;

  // ==========================================================================
  // Allocators, one per client range and one per engine lane
  // ==========================================================================
  for (genvar a = 0; a < NumRdAlloc; a++) begin : g_alloc
    localparam int unsigned Size = rd_alloc_size(a);
    localparam int unsigned Base = rd_alloc_base(a);

    if (Size == 0) begin : g_none
      assign alloc_avail_o[a]      = 1'b0;
      assign alloc_avail_next_o[a] = 1'b0;
      assign alloc_idx_o[a]        = '0;
    end else begin : g_range
      localparam int unsigned LocalW = Size > 1 ? $clog2(Size) : 1;

      logic [LocalW-1:0] local_idx;

      svr_msch_alloc #(
          .Size(Size)
      ) u_alloc (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .take_i      (alloc_take_i[a]),
          .release_i   (done_vec[Base+:Size]),
          .avail_o     (alloc_avail_o[a]),
          .avail_next_o(alloc_avail_next_o[a]),
          .idx_o       (local_idx)
      );

      assign alloc_idx_o[a] = RdIdxW'(Base + int'(local_idx));
    end
  end

  // ==========================================================================
  // Address compare
  // ==========================================================================
  // Only a write uses the read matches, to wait for older reads of its line,
  // so a folded key is enough: a false match only delays the write.
  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      for (int i = 0; i < RdqDepth; i++) begin
        cmp_match_o[p][i] = valid_q[i] && ent_q[i].key == rd_key(cmp_line_i[p]);
      end
    end
  end

  // ==========================================================================
  // Commit decode
  // ==========================================================================
  // Each entry is written only by the port of its client. A launched first
  // beat releases the second beat that follows it.
  logic [RdqDepth-1:0] load;
  logic [RdqDepth-1:0] load_open;
  logic [RdqDepth-1:0] load_hit;
  logic                follow_clear;
  logic [  RdIdxW-1:0] follow_clear_idx;

  always_comb begin
    load      = '0;
    load_open = '0;
    load_hit  = '0;
    for (int p = 0; p < NumPort; p++) begin
      for (int i = PortBase[p]; i < PortBase[p] + PortSize[p]; i++) begin
        load[i]      = cmt_i[p].valid && cmt_i[p].idx == RdIdxW'(i);
        load_open[i] = cmt_i[p].ent.row_open;
        load_hit[i]  = cmt_i[p].ent.row_hit;
      end
    end
  end

  assign follow_clear     = launch_i && link_q[cand_idx_o];
  assign follow_clear_idx = link_idx_q[cand_idx_o];

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      issued_q   <= '0;
      wait_q     <= '0;
      fwd_q      <= '0;
      blk_q      <= '0;
      old_q      <= '0;
      aged_q     <= '0;
      link_q     <= '0;
      follow_q   <= '0;
      link_idx_q <= '0;
      widx_q     <= '0;
      blk_widx_q <= '0;
      age_q      <= '0;
      ent_q      <= '0;
    end else begin
      for (int i = 0; i < RdqDepth; i++) begin
        // age
        if (valid_q[i] && !issued_q[i] && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        old_q[i] <= valid_q[i] && !issued_q[i] && age_q[i] >= age_max_i;
        if (aged_set[i]) begin
          aged_q[i] <= 1'b1;
        end

        // wake on the BRESP of the write waited for, or when a destination
        // write leaves its entry
        if (wr_free_valid_i && wait_q[i] && widx_q[i] == wr_free_idx_i) begin
          wait_q[i] <= 1'b0;
        end
        if (wr_post_free_i && wait_q[i] && widx_q[i] == wr_post_free_idx_i) begin
          wait_q[i] <= 1'b0;
        end

        // a later write to the line waits for this read
        for (int p = 0; p < NumPort; p++) begin
          if (claim_valid_i[p] && claim_vec_i[p][i]) begin
            blk_q[i]      <= 1'b1;
            blk_widx_q[i] <= claim_widx_i[p];
          end
        end

        if (launch_vec[i] || fwd_take_vec[i]) begin
          issued_q[i] <= 1'b1;
          aged_q[i]   <= 1'b0;
        end

        if (done_vec[i]) begin
          valid_q[i] <= 1'b0;
        end
      end

      // new entries
      for (int p = 0; p < NumPort; p++) begin
        for (int i = PortBase[p]; i < PortBase[p] + PortSize[p]; i++) begin
          if (load[i]) begin
            valid_q[i]  <= 1'b1;
            issued_q[i] <= 1'b0;
            wait_q[i]   <= cmt_i[p].wait_wr;
            fwd_q[i]    <= cmt_i[p].fwd;
            widx_q[i]   <= cmt_i[p].wr_idx;
            age_q[i]    <= '0;
            old_q[i]    <= 1'b0;
            aged_q[i]   <= 1'b0;
            link_q[i]   <= 1'b0;
            follow_q[i] <= 1'b0;
            ent_q[i]    <= rent_of(cmt_i[p].ent);
            blk_q[i]    <= claim_any[i];
          end
        end
      end

      // The second beat of a two-beat line waits for the launch of its first,
      // which offers it ahead of the select in the next cycle. A first beat
      // that takes its data from a queued write does not hold its second.
      for (int i = 0; i < RdqHostLane; i++) begin
        if (link_set && cmt_i[PortHost].link_idx == RdIdxW'(i)) begin
          link_q[i]     <= 1'b1;
          link_idx_q[i] <= cmt_i[PortHost].idx;
        end
        if (link_set && cmt_i[PortHost].idx == RdIdxW'(i)) begin
          follow_q[i] <= 1'b1;
        end
        if (follow_clear && follow_clear_idx == RdIdxW'(i)) begin
          follow_q[i] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Tag and context store
  // ==========================================================================
  // One RAM per port, so that both ports can commit in every cycle
  logic           [NumPort-1:0] meta_sel_q;
  svr_msch_meta_t [NumPort-1:0] meta_rd_data;

  for (genvar p = 0; p < NumPort; p++) begin : g_meta
    localparam int unsigned Words = ram_words(PortSize[p]);
    localparam int unsigned AddrW = $clog2(Words);

    logic             in_range_rd;
    logic [AddrW-1:0] wr_addr;
    logic [AddrW-1:0] rd_addr;

    assign in_range_rd = in_range(int'(meta_rd_idx_i), PortBase[p], PortSize[p]);
    assign wr_addr = AddrW'(int'(cmt_i[p].idx) - int'(PortBase[p]));
    assign rd_addr = AddrW'(int'(meta_rd_idx_i) - int'(PortBase[p]));

    svr_ram_1r1w #(
        .Words(Words),
        .Width(MetaW)
    ) u_meta_ram (
        .clk_i    (clk_i),
        .rd_en_i  (meta_rd_en_i && in_range_rd),
        .rd_addr_i(rd_addr),
        .rd_data_o(meta_rd_data[p]),
        .wr_en_i  (cmt_i[p].valid),
        .wr_addr_i(wr_addr),
        .wr_data_i(cmt_i[p].meta)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_sel_q[p] <= 1'b0;
      end else if (meta_rd_en_i) begin
        meta_sel_q[p] <= in_range_rd;
      end
    end
  end

  assign meta_rd_data_o = meta_sel_q[PortOther] ? meta_rd_data[PortOther] : meta_rd_data[PortHost];

  // ==========================================================================
  // Line store
  // ==========================================================================
  // The line of the candidate is read in every cycle, so that the launch
  // stays off the RAM enable. The line of a launch appears in the next
  // cycle, when AR is offered, and is held until the next launch.
  logic                              line_launch_q;
  logic                              line_sel_q;
  logic [ NumPort-1:0][MemLineW-1:0] line_rd_data;
  logic [MemLineW-1:0]               line_hold_q;

  for (genvar p = 0; p < NumPort; p++) begin : g_line
    localparam int unsigned Words = ram_words(PortSize[p]);
    localparam int unsigned AddrW = $clog2(Words);

    svr_ram_1r1w #(
        .Words(Words),
        .Width(MemLineW)
    ) u_line_ram (
        .clk_i    (clk_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(AddrW'(int'(cand_idx_o) - int'(PortBase[p]))),
        .rd_data_o(line_rd_data[p]),
        .wr_en_i  (cmt_i[p].valid),
        .wr_addr_i(AddrW'(int'(cmt_i[p].idx) - int'(PortBase[p]))),
        .wr_data_i(cmt_i[p].ent.line)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_launch_q <= 1'b0;
      line_sel_q    <= 1'b0;
      line_hold_q   <= '0;
    end else begin
      line_launch_q <= launch_i;
      line_sel_q    <= cand_idx_o >= RdIdxW'(PortBase[PortOther]);
      if (line_launch_q) begin
        line_hold_q <= launch_line_o;
      end
    end
  end

  assign launch_line_o = !line_launch_q ? line_hold_q
      : line_sel_q ? line_rd_data[PortOther] : line_rd_data[PortHost];

  // ==========================================================================
  // Open rows and run caps
  // ==========================================================================
  logic [RdqDepth-1:0][  BankW-1:0] bank;
  logic [RdqDepth-1:0][RowKeyW-1:0] row;
  logic [RdqDepth-1:0]              row_open;
  logic [RdqDepth-1:0]              row_hit;
  logic [RdqDepth-1:0]              row_hold;

  always_comb begin
    for (int i = 0; i < RdqDepth; i++) begin
      bank[i] = ent_q[i].bank;
      row[i]  = ent_q[i].row;
    end
  end

  svr_msch_rows #(
      .N(RdqDepth)
  ) u_rows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bank_i          (bank),
      .row_i           (row),
      .load_i          (load),
      .load_open_i     (load_open),
      .load_hit_i      (load_hit),
      .row_upd_valid_i (row_upd_valid_i),
      .row_upd_bank_i  (row_upd_bank_i),
      .row_upd_row_i   (row_upd_row_i),
      .row_upd_capped_i(row_upd_capped_i),
      .cap_valid_i     (cap_valid_i),
      .open_o          (row_open),
      .hit_o           (row_hit),
      .hold_o          (row_hold)
  );

  // ==========================================================================
  // Selection levels
  // ==========================================================================
  assign elig = valid_q & ~issued_q & ~wait_q & ~fwd_q & ~follow_q;

  logic [RdqDepth-1:0][   PartW-1:0] part;
  logic [RdqDepth-1:0]               turn;
  logic [ NumPort-1:0]               excess_add;
  logic [ NumPort-1:0][   PartW-1:0] excess_add_part;
  logic                              excess_sub;
  logic [   PartW-1:0]               excess_sub_part;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic [ NumPart-1:0][RdCountW-1:0] excess_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // excess entries enter at commit and leave at launch or forward
  always_comb begin
    for (int i = 0; i < RdqDepth; i++) begin
      part[i] = ent_q[i].part;
    end
    for (int p = 0; p < NumPort; p++) begin
      excess_add[p]      = cmt_i[p].valid && cmt_i[p].ent.prio == PrioExcess;
      excess_add_part[p] = cmt_i[p].ent.part;
    end
    excess_sub      = fwd_take_i && fwd_valid_o && ent_q[fwd_idx_o].prio == PrioExcess;
    excess_sub_part = ent_q[fwd_idx_o].part;
  end

  svr_msch_excess #(
      .N     (RdqDepth),
      .NumAdd(NumPort),
      .NumSub(1)
  ) u_excess (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .add_i          (excess_add),
      .add_part_i     (excess_add_part),
      .sub_i          (excess_sub),
      .sub_part_i     (excess_sub_part),
      .part_i         (part),
      .launch_i       (launch_i),
      .launch_excess_i(cand_ent_o.prio == PrioExcess),
      .launch_part_i  (cand_ent_o.part),
      .turn_o         (turn),
      .count_o        (excess_count)
  );

  always_comb begin
    level_o = '0;
    for (int i = 0; i < RdqDepth; i++) begin
      level_o[entry_level(ent_q[i].prio, row_hit[i], turn[i])][i] = elig[i];
    end
  end

  assign waiting_o = |(valid_q & ~issued_q & ~fwd_q);

  // ==========================================================================
  // Aged entries, oldest first
  // ==========================================================================
  // An entry turns old age_max cycles after its commit. With age_max held,
  // each client commits at most one entry per cycle, so each client's aged
  // entries enter its FIFO in commit order. The oldest head of the client
  // FIFOs is offered ahead of the select. A head that issued through the
  // select is dropped from its FIFO.
  logic [RdqDepth-1:0] ripe;
  logic                old_valid;
  logic [  RdIdxW-1:0] old_idx;

  assign ripe = old_q & ~aged_q & ~fwd_q & ~issued_q;

  svr_msch_age #(
      .Depth(RdqDepth),
      .Base (RdBase),
      .Size (RdSize)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ripe_i       (ripe),
      .aged_i       (aged_q),
      .age_i        (age_q),
      .aged_set_o   (aged_set),
      .slot_launch_i(launch_i && cand_old_o),
      .old_valid_o  (old_valid),
      .old_idx_o    (old_idx)
  );

  // ==========================================================================
  // Candidate: second beat, then aged entry, then the select
  // ==========================================================================
  // The open-row and hold bits of every source are read beside the choice
  // among them, because the launch depends on them. The other fields are
  // only registered at launch and follow the choice.
  logic pair_ok;
  logic old_ok;

  assign pair_ok = pair_valid_q && elig[pair_idx_q];
  assign old_ok  = old_valid && elig[old_idx] && aged_q[old_idx];

  always_comb begin
    cand_pair_o = 1'b0;
    cand_old_o  = 1'b0;
    if (pair_ok) begin
      cand_idx_o   = pair_idx_q;
      cand_valid_o = 1'b1;
      cand_pair_o  = 1'b1;
      cand_hold_o  = row_hold[pair_idx_q];
      cand_open_o  = row_open[pair_idx_q];
    end else if (old_ok) begin
      cand_idx_o   = old_idx;
      cand_valid_o = 1'b1;
      cand_old_o   = 1'b1;
      cand_hold_o  = row_hold[old_idx];
      cand_open_o  = row_open[old_idx];
    end else begin
      cand_idx_o   = pick_idx_i;
      cand_valid_o = pick_valid_i && elig[pick_idx_i];
      cand_hold_o  = row_hold[pick_idx_i];
      cand_open_o  = row_open[pick_idx_i];
    end
  end

  assign cand_ent_o = ent_q[cand_idx_o];

  // the launch of a first beat offers its second beat in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_idx_q   <= '0;
    end else begin
      pair_valid_q <= follow_clear;
      pair_idx_q   <= follow_clear_idx;
    end
  end

  // ==========================================================================
  // Forwarding pick
  // ==========================================================================
  // Round robin over the entries, because freed entries are taken again
  // lowest first and a fixed order would starve a high entry. The grant is
  // registered in a pick slot, because the search over the queue is too long
  // to reach the write store in the same cycle. The slot is refilled in the
  // cycle its read takes its data, and the arbiter leaves the read in the
  // slot out, so forwarded reads can leave back to back.
  logic [RdqDepth-1:0] fwd_req;
  /* verilator lint_off UNUSEDSIGNAL */  // only the index of the grant is used
  logic [RdqDepth-1:0] fwd_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                fwd_arb_valid;
  logic [  RdIdxW-1:0] fwd_arb_idx;
  logic [RdqDepth-1:0] fwd_slot_vec;
  logic                fwd_load;
  logic                fwd_valid_q;
  logic [  RdIdxW-1:0] fwd_idx_q;
  logic [  WrIdxW-1:0] fwd_widx_q;

  always_comb begin
    fwd_slot_vec            = '0;
    fwd_slot_vec[fwd_idx_q] = fwd_valid_q;
  end

  assign fwd_req  = valid_q & fwd_q & ~issued_q & ~fwd_slot_vec;
  assign fwd_load = !fwd_valid_q || fwd_take_i;

  svr_rr_arb #(
      .N(RdqDepth)
  ) u_fwd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fwd_req),
      .ack_i      (fwd_load),
      .gnt_o      (fwd_gnt),
      .gnt_idx_o  (fwd_arb_idx),
      .gnt_valid_o(fwd_arb_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_idx_q   <= '0;
      fwd_widx_q  <= '0;
    end else if (fwd_load) begin
      fwd_valid_q <= fwd_arb_valid;
      fwd_idx_q   <= fwd_arb_idx;
      fwd_widx_q  <= widx_q[fwd_arb_idx];
    end
  end

  assign fwd_valid_o     = fwd_valid_q;
  assign fwd_idx_o       = fwd_idx_q;
  assign fwd_widx_o      = fwd_widx_q;
  assign done_blk_o      = blk_q[done_idx_i];
  assign done_blk_widx_o = blk_widx_q[done_idx_i];

endmodule
