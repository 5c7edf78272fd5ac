// ============================================================================
// svr_msch_wrq.sv : write queue entries, hazards and merges
// ============================================================================

module svr_msch_wrq
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic [AgeW-1:0] age_max_i,

    // allocation
    input  logic [NumClient-1:0]             alloc_take_i,
    output logic [NumClient-1:0]             alloc_avail_o,
    output logic [NumClient-1:0]             alloc_avail_next_o,
    output logic [NumClient-1:0][WrIdxW-1:0] alloc_idx_o,

    // address compare for the lanes in stage E1
    input  logic [NumPort-1:0][MemLineW-1:0] cmp_line_i,
    output logic [NumPort-1:0][WrqDepth-1:0] cmp_match_o,

    // entry state seen by stage E2
    output logic [WrqDepth-1:0] valid_o,
    output logic [WrqDepth-1:0] issued_o,
    output logic [WrqDepth-1:0] host_o,
    output logic [WrqDepth-1:0] urgent_o,
    output logic [WrqDepth-1:0] old_o,
    output logic [WrqDepth-1:0] fwd_zero_o,
    output logic [WrqDepth-1:0] cov_lo_o,
    output logic [WrqDepth-1:0] cov_hi_o,
    output logic [WrqDepth-1:0] post_o,
    output logic [WrqDepth-1:0][EngW-1:0] eng_o,

    // write data of the lanes other than the host, stored at acceptance
    input svr_msch_wline_t [NumClient-1:0] e0_wline_i,

    // commit from stage E2
    input  svr_msch_wr_cmt_t [  NumPort-1:0]             cmt_i,
    input  svr_msch_wline_t                              cmt_wline_i,
    input  logic             [NumClient-1:0]             merge_rsv_i,
    output logic             [NumClient-1:0]             rsv_yield_o,
    input  logic             [  NumPort-1:0]             urgent_set_i,
    input  logic             [  NumPort-1:0]             fwd_inc_i,
    input  logic             [ WrqDepth-1:0]             fwd_hold_i,
    input  logic             [  NumPort-1:0][WrIdxW-1:0] rd_widx_i,

    // response of a write merged into a newer one, its tag and context read
    // in E1 at the newest write of the host line
    output logic                        mresp_valid_o,
    output svr_msch_meta_t              mresp_meta_o,
    input  logic           [WrIdxW-1:0] mresp_look_idx_i,

    // reads done
    input logic              rd_cnt_dec_i,
    input logic [WrIdxW-1:0] rd_cnt_dec_idx_i,
    input logic              fwd_dec_i,
    input logic [WrIdxW-1:0] fwd_dec_idx_i,

    // open-row update from the launch stage
    input logic               row_upd_valid_i,
    input logic [  BankW-1:0] row_upd_bank_i,
    input logic [RowKeyW-1:0] row_upd_row_i,
    input logic               row_upd_capped_i,

    // selection and launch
    output logic            [NumLevel-1:0][WrqDepth-1:0] level_o,
    input  logic                                         pick_valid_i,
    input  logic            [  WrIdxW-1:0]               pick_idx_i,
    input  logic                                         pick_urgent_i,
    input  logic            [  NumCap-1:0]               cap_valid_i,
    output logic                                         cand_valid_o,
    output logic            [  WrIdxW-1:0]               cand_idx_o,
    output logic                                         cand_ok_o,
    output logic                                         cand_urgent_o,
    output logic                                         cand_old_o,
    output logic                                         cand_hold_o,
    output logic                                         cand_open_o,
    output logic                                         cand_post_o,
    output logic            [    EngW-1:0]               cand_eng_o,
    output svr_msch_ent_t                                cand_ent_o,
    output logic            [MemLineW-1:0]               launch_line_o,
    input  logic                                         launch_i,
    output logic                                         wdata_valid_o,
    output svr_msch_wline_t                              wdata_o,
    output logic            [    WrIdxW:0]               pending_o,

    // forwarding reads
    input  logic                fwd_req_i,
    input  logic [  WrIdxW-1:0] fwd_req_idx_i,
    output logic                fwd_gnt_o,
    output logic                fwd_data_valid_o,
    output logic [MemDataW-1:0] fwd_data_o,

    // write response frees the entry, its tag and context read a cycle
    // earlier as the B arrives
    input  logic                        free_look_i,
    input  logic           [WrIdxW-1:0] free_look_idx_i,
    input  logic                        free_i,
    input  logic           [WrIdxW-1:0] free_idx_i,
    output svr_msch_meta_t              free_meta_o,
    output logic                        free_host_o,
    output logic           [ PartW-1:0] free_part_o,

    // W handshake frees a destination write, whose answer is then awaited
    // through the answer FIFO of its engine
    input  logic                                        post_look_i,
    input  logic           [  WrIdxW-1:0]               post_look_idx_i,
    input  logic                                        post_free_i,
    input  logic           [  WrIdxW-1:0]               post_free_idx_i,
    output svr_msch_meta_t                              post_meta_o,
    output logic           [MemLineW-1:0]               post_line_o,
    input  logic           [  NumEng-1:0][PostPtrW-1:0] post_head_i,
    input  logic           [  NumEng-1:0][PostPtrW-1:0] post_mark_i
);

  localparam int unsigned CntW = RdIdxW + 1;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  logic          [ WrqDepth-1:0]                           valid_q;
  logic          [ WrqDepth-1:0]                           issued_q;
  logic          [ WrqDepth-1:0]                           host_q;
  logic          [ WrqDepth-1:0]                           newest_q;
  logic          [ WrqDepth-1:0]                           waw_q;
  logic          [ WrqDepth-1:0]                           urgent_q;
  logic          [ WrqDepth-1:0]                           busy_q;
  logic          [ WrqDepth-1:0]                           cov_lo_q;
  logic          [ WrqDepth-1:0]                           cov_hi_q;
  logic          [ WrqDepth-1:0]                           old_q;
  logic          [ WrqDepth-1:0]                           aged_q;
  logic          [ WrqDepth-1:0]                           aged_set;
  logic          [ WrqDepth-1:0][WrIdxW-1:0]               waw_idx_q;
  logic          [ WrqDepth-1:0]                           succ_q;
  logic          [ WrqDepth-1:0][WrIdxW-1:0]               succ_idx_q;
  logic          [ WrqDepth-1:0][  CntW-1:0]               rd_cnt_q;
  logic          [ WrqDepth-1:0][  CntW-1:0]               fwd_cnt_q;
  logic          [ WrqDepth-1:0][  CntW-1:0]               fwd_cnt_d;
  logic          [ WrqDepth-1:0]                           urgent_up;
  logic          [  NumPort-1:0]                           fwd_inc_q;
  logic          [  NumPort-1:0]                           urgent_set_q;
  logic          [  NumPort-1:0][WrIdxW-1:0]               rd_widx_q;
  logic          [ WrqDepth-1:0]                           fwd_pend;
  logic          [ WrqDepth-1:0][  AgeW-1:0]               age_q;
  svr_msch_ent_t [ WrqDepth-1:0]                           ent_q;
  logic          [ WrqDepth-1:0]                           post_q;
  logic          [ WrqDepth-1:0][  EngW-1:0]               eng_q;
  logic          [ WrqDepth-1:0][NumEng-1:0]               pwait_q;
  logic          [ WrqDepth-1:0][NumEng-1:0][PostPtrW-1:0] pmark_q;

  logic          [ WrqDepth-1:0]                           elig;
  logic          [ WrqDepth-1:0]                           free_vec;
  logic          [ WrqDepth-1:0]                           post_free_vec;
  logic          [ WrqDepth-1:0]                           launch_vec;
  logic          [NumClient-1:0]                           merge_release;
  logic          [NumClient-1:0][WrIdxW-1:0]               merge_release_idx;

  logic                                                    cand_elig;

  // stage E3 of the host lane: write data store
  logic                                                    e3_valid;
  logic          [   WrIdxW-1:0]                           e3_idx;
  logic                                                    e3_cov_lo;
  logic                                                    e3_cov_hi;

  always_comb begin
    free_vec = '0;
    post_free_vec = '0;
    launch_vec = '0;
    free_vec[free_idx_i] = free_i;
    post_free_vec[post_free_idx_i] = post_free_i;
    free_vec = free_vec | post_free_vec;
    launch_vec[cand_idx_o] = launch_i;
  end

  assign valid_o  = valid_q;
  assign issued_o = issued_q;
  assign host_o   = host_q;
  assign urgent_o = urgent_q;
  assign old_o    = old_q;
  assign cov_lo_o = cov_lo_q;
  assign cov_hi_o = cov_hi_q;
  assign post_o   = post_q;
  assign eng_o    = eng_q;

  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      fwd_zero_o[i] = fwd_cnt_q[i] == '0 && !fwd_pend[i];
    end
  end

  // ==========================================================================
  // Allocators, one per client range
  // ==========================================================================
  for (genvar c = 0; c < NumClient; c++) begin : g_alloc
    localparam int unsigned LocalW = $clog2(WrSize[c]);

    logic [LocalW-1:0]    local_idx;
    logic [WrSize[c]-1:0] release_vec;

    // entries come back at their BRESP, or at once when the write merged
    always_comb begin
      release_vec = free_vec[WrBase[c]+:WrSize[c]];
      if (merge_release[c]) begin
        release_vec[LocalW'(int'(merge_release_idx[c])-int'(WrBase[c]))] = 1'b1;
      end
    end

    svr_msch_alloc #(
        .Size(WrSize[c])
    ) u_alloc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .take_i      (alloc_take_i[c]),
        .release_i   (release_vec),
        .avail_o     (alloc_avail_o[c]),
        .avail_next_o(alloc_avail_next_o[c]),
        .idx_o       (local_idx)
    );

    assign alloc_idx_o[c]       = WrIdxW'(int'(WrBase[c]) + int'(local_idx));

    // a merged write gives its own entry back at once
    assign merge_release[c]     = c == ClientHost && cmt_i[PortHost].valid && cmt_i[PortHost].merge;
    assign merge_release_idx[c] = cmt_i[PortHost].own_idx;
  end

  // ==========================================================================
  // Address compare against the newest write of each line
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      for (int i = 0; i < WrqDepth; i++) begin
        cmp_match_o[p][i] = valid_q[i] && newest_q[i] && ent_q[i].line == cmp_line_i[p];
      end
    end
  end

  // ==========================================================================
  // Commit decode
  // ==========================================================================
  // Only the host port merges, and only into a host entry.
  svr_msch_wr_cmt_t [NumClient-1:0] client_cmt;
  logic             [ WrqDepth-1:0] load;
  logic             [ WrqDepth-1:0] load_open;
  logic             [ WrqDepth-1:0] load_hit;
  logic             [ WrqDepth-1:0] merge_into;

  always_comb begin
    load       = '0;
    load_open  = '0;
    load_hit   = '0;
    merge_into = '0;
    for (int c = 0; c < NumClient; c++) begin
      client_cmt[c] = cmt_i[client_port(c)];
      for (int i = WrBase[c]; i < WrBase[c] + WrSize[c]; i++) begin
        load[i] = client_cmt[c].valid && !client_cmt[c].merge
            && client_cmt[c].own_idx == WrIdxW'(i);
        load_open[i] = client_cmt[c].ent.row_open;
        load_hit[i] = client_cmt[c].ent.row_hit;
      end
    end
    for (int i = WrBase[ClientHost]; i < WrBase[ClientHost] + WrSize[ClientHost]; i++) begin
      merge_into[i] = cmt_i[PortHost].valid && cmt_i[PortHost].merge
          && cmt_i[PortHost].wait_idx == WrIdxW'(i);
    end
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // An urgent write makes the older write it waits for urgent too. Only the
  // next write of a line waits for a write, so each entry looks up that one.
  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      urgent_up[i] = succ_q[i] && urgent_q[succ_idx_q[i]];
    end
  end

  // Forward counts and urgent marks from E2 are applied one cycle late, to
  // keep the counter update off the hazard logic. A write with a count
  // increment still registered is treated as having a forwarded read
  // pending. A freed entry always left with zero, so a read of a higher lane
  // can count a write committed in its cycle.
  localparam int unsigned IncW = $clog2(NumPort + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_inc_q    <= '0;
      urgent_set_q <= '0;
      rd_widx_q    <= '0;
    end else begin
      fwd_inc_q    <= fwd_inc_i;
      urgent_set_q <= urgent_set_i;
      rd_widx_q    <= rd_widx_i;
    end
  end

  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      logic [IncW-1:0] inc;
      inc = '0;
      for (int p = 0; p < NumPort; p++) begin
        inc = inc + IncW'(fwd_inc_q[p] && rd_widx_q[p] == WrIdxW'(i));
      end
      fwd_pend[i]  = inc != '0;
      fwd_cnt_d[i] = fwd_cnt_q[i] + CntW'(inc) - CntW'(fwd_dec_i && fwd_dec_idx_i == WrIdxW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      issued_q   <= '0;
      host_q     <= '0;
      newest_q   <= '0;
      waw_q      <= '0;
      urgent_q   <= '0;
      busy_q     <= '0;
      cov_lo_q   <= '0;
      cov_hi_q   <= '0;
      old_q      <= '0;
      aged_q     <= '0;
      waw_idx_q  <= '0;
      succ_q     <= '0;
      succ_idx_q <= '0;
      rd_cnt_q   <= '0;
      fwd_cnt_q  <= '0;
      age_q      <= '0;
      ent_q      <= '0;
      post_q     <= '0;
      eng_q      <= '0;
      pwait_q    <= '0;
      pmark_q    <= '0;
    end else begin
      for (int i = 0; i < WrqDepth; i++) begin
        if (valid_q[i] && !issued_q[i] && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        old_q[i] <= valid_q[i] && !issued_q[i] && age_q[i] >= age_max_i;
        if (aged_set[i]) begin
          aged_q[i] <= 1'b1;
        end

        if (free_i && waw_q[i] && waw_idx_q[i] == free_idx_i) begin
          waw_q[i] <= 1'b0;
        end

        // answers of an engine up to the mark
        for (int e = 0; e < NumEng; e++) begin
          if (pwait_q[i][e] && post_head_i[e] == pmark_q[i][e]) begin
            pwait_q[i][e] <= 1'b0;
          end
        end

        // A write waiting for a destination write that leaves its entry
        // now waits for that engine's answers up to and including it. The
        // new mark is never below an older one.
        if (post_free_i && waw_q[i] && waw_idx_q[i] == post_free_idx_i) begin
          waw_q[i]                           <= 1'b0;
          pwait_q[i][eng_q[post_free_idx_i]] <= 1'b1;
          pmark_q[i][eng_q[post_free_idx_i]] <= post_mark_i[eng_q[post_free_idx_i]];
        end

        if (launch_vec[i]) begin
          issued_q[i] <= 1'b1;
          urgent_q[i] <= 1'b0;
          aged_q[i]   <= 1'b0;
        end

        if (free_vec[i]) begin
          valid_q[i]  <= 1'b0;
          newest_q[i] <= 1'b0;
        end
      end

      // host data store done, exact coverage known
      for (int i = 0; i < WrqHostMax; i++) begin
        if (e3_valid && e3_idx == WrIdxW'(i)) begin
          busy_q[i]   <= 1'b0;
          cov_lo_q[i] <= e3_cov_lo;
          cov_hi_q[i] <= e3_cov_hi;
        end
      end

      // Commits, each written only by the port of the entry's client. A merge
      // names its target as the write it waits for, and a new entry is the
      // one taken at acceptance, so the decode does not wait for the merge.
      for (int c = 0; c < NumClient; c++) begin
        for (int i = WrBase[c]; i < WrBase[c] + WrSize[c]; i++) begin
          if (merge_into[i]) begin
            ent_q[i].narrow <= ent_q[i].narrow && cmt_i[PortHost].ent.narrow;
            ent_q[i].prio <= cmt_i[PortHost].ent.prio;
            busy_q[i] <= 1'b1;
            // coverage of the halves either write filled alone, until the
            // merged strobes are known
            cov_lo_q[i] <= cmt_i[PortHost].cov_lo
                || (e3_valid && e3_idx == WrIdxW'(i) ? e3_cov_lo : cov_lo_q[i]);
            cov_hi_q[i] <= cmt_i[PortHost].cov_hi
                || (e3_valid && e3_idx == WrIdxW'(i) ? e3_cov_hi : cov_hi_q[i]);
          end
          if (load[i]) begin
            valid_q[i]   <= 1'b1;
            issued_q[i]  <= 1'b0;
            host_q[i]    <= client_cmt[c].host;
            newest_q[i]  <= 1'b1;
            waw_q[i]     <= client_cmt[c].wait_wr;
            waw_idx_q[i] <= client_cmt[c].wait_idx;
            succ_q[i]    <= 1'b0;
            urgent_q[i]  <= 1'b0;
            // only the host lane stores its line after the commit
            busy_q[i]    <= c == ClientHost;
            cov_lo_q[i]  <= client_cmt[c].cov_lo;
            cov_hi_q[i]  <= client_cmt[c].cov_hi;
            rd_cnt_q[i]  <= client_cmt[c].rd_cnt;
            age_q[i]     <= '0;
            old_q[i]     <= 1'b0;
            aged_q[i]    <= 1'b0;
            ent_q[i]     <= client_cmt[c].ent;
            post_q[i]    <= client_cmt[c].post;
            eng_q[i]     <= client_cmt[c].eng;
            pwait_q[i]   <= client_cmt[c].post_wait;
            pmark_q[i]   <= client_cmt[c].post_mark;
          end
        end
      end

      // a newer write to the line takes over as newest and waits for it
      for (int p = 0; p < NumPort; p++) begin
        if (cmt_i[p].valid && !cmt_i[p].merge && cmt_i[p].wait_wr) begin
          newest_q[cmt_i[p].wait_idx]   <= 1'b0;
          succ_q[cmt_i[p].wait_idx]     <= 1'b1;
          succ_idx_q[cmt_i[p].wait_idx] <= cmt_i[p].own_idx;
        end
      end

      // counters of reads that hold a write back
      for (int i = 0; i < WrqDepth; i++) begin
        fwd_cnt_q[i] <= fwd_cnt_d[i];
        if (rd_cnt_dec_i && rd_cnt_dec_idx_i == WrIdxW'(i)) begin
          rd_cnt_q[i] <= rd_cnt_q[i] - 1'b1;
        end
        for (int p = 0; p < NumPort; p++) begin
          if (urgent_set_q[p] && rd_widx_q[p] == WrIdxW'(i) && !issued_q[i] && !launch_vec[i]) begin
            urgent_q[i] <= 1'b1;
          end
        end
        if (urgent_up[i] && !issued_q[i] && !launch_vec[i]) begin
          urgent_q[i] <= 1'b1;
        end
      end
    end
  end

  // The older write of a merge is answered at once: its bytes now travel
  // in the newer entry, which gives the line its BRESP.
  assign mresp_valid_o = cmt_i[PortHost].valid && cmt_i[PortHost].merge;

  // ==========================================================================
  // Write data
  // ==========================================================================
  svr_msch_wdata u_wdata (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_take_i    (alloc_take_i),
      .alloc_idx_i     (alloc_idx_o),
      .e0_wline_i      (e0_wline_i),
      .cmt_valid_i     (cmt_i[PortHost].valid),
      .cmt_merge_i     (cmt_i[PortHost].merge),
      .cmt_idx_i       (cmt_i[PortHost].idx),
      .cmt_target_i    (cmt_i[PortHost].wait_idx),
      .cmt_wline_i     (cmt_wline_i),
      .merge_rsv_i     (merge_rsv_i),
      .rsv_yield_o     (rsv_yield_o),
      .e3_valid_o      (e3_valid),
      .e3_idx_o        (e3_idx),
      .e3_cov_lo_o     (e3_cov_lo),
      .e3_cov_hi_o     (e3_cov_hi),
      .cand_elig_i     (cand_elig),
      .cand_idx_i      (cand_idx_o),
      .launch_i        (launch_i),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_o         (wdata_o),
      .fwd_req_i       (fwd_req_i),
      .fwd_req_idx_i   (fwd_req_idx_i),
      .fwd_busy_i      (busy_q[fwd_req_idx_i]),
      .fwd_gnt_o       (fwd_gnt_o),
      .fwd_data_valid_o(fwd_data_valid_o),
      .fwd_data_o      (fwd_data_o)
  );

  // ==========================================================================
  // Open rows and run caps
  // ==========================================================================
  logic [WrqDepth-1:0][  BankW-1:0] bank;
  logic [WrqDepth-1:0][RowKeyW-1:0] row;
  logic [WrqDepth-1:0]              row_open;
  logic [WrqDepth-1:0]              row_hit;
  logic [WrqDepth-1:0]              row_hold;

  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      bank[i] = ent_q[i].bank;
      row[i]  = ent_q[i].row;
    end
  end

  svr_msch_rows #(
      .N(WrqDepth)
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
  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      elig[i] = valid_q[i] && !issued_q[i] && !waw_q[i] && !busy_q[i] && pwait_q[i] == '0
          && rd_cnt_q[i] == '0 && fwd_zero_o[i] && !(fwd_hold_i[i] && !old_q[i]);
    end
  end

  logic [WrqDepth-1:0][   PartW-1:0] part;
  logic [WrqDepth-1:0]               turn;
  logic [   NumPort:0]               excess_add;
  logic [   NumPort:0][   PartW-1:0] excess_add_part;
  logic                              excess_sub;
  logic [   PartW-1:0]               excess_sub_part;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic [ NumPart-1:0][WrCountW-1:0] excess_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Excess entries enter at commit and leave at launch. A merge keeps the
  // target's partition and may change its priority.
  always_comb begin
    logic merge;
    logic merge_old;
    logic merge_new;
    for (int i = 0; i < WrqDepth; i++) begin
      part[i] = ent_q[i].part;
    end
    for (int p = 0; p < NumPort; p++) begin
      excess_add[p]      = cmt_i[p].valid && !cmt_i[p].merge && cmt_i[p].ent.prio == PrioExcess;
      excess_add_part[p] = cmt_i[p].ent.part;
    end
    merge                    = cmt_i[PortHost].valid && cmt_i[PortHost].merge;
    merge_old                = ent_q[cmt_i[PortHost].wait_idx].prio == PrioExcess;
    merge_new                = cmt_i[PortHost].ent.prio == PrioExcess;
    excess_add[NumPort]      = merge && merge_new && !merge_old;
    excess_add_part[NumPort] = ent_q[cmt_i[PortHost].wait_idx].part;
    excess_sub               = merge && merge_old && !merge_new;
    excess_sub_part          = ent_q[cmt_i[PortHost].wait_idx].part;
  end

  svr_msch_excess #(
      .N     (WrqDepth),
      .NumAdd(NumPort + 1),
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
    for (int i = 0; i < WrqDepth; i++) begin
      logic [LevelW-1:0] level;
      level = urgent_q[i] ? LevelW'(LvlUrgent) : entry_level(ent_q[i].prio, row_hit[i], turn[i]);
      level_o[level][i] = elig[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_o <= '0;
    end else begin
      pending_o <= (WrIdxW + 1)'($countones(valid_q & ~issued_q));
    end
  end

  // ==========================================================================
  // Aged entries, oldest first
  // ==========================================================================
  // Same scheme as the read queue: one FIFO of aged entries per client in
  // commit order, the oldest head offered after an urgent write.
  logic [WrqDepth-1:0] ripe;
  logic                old_valid;
  logic [  WrIdxW-1:0] old_idx;

  assign ripe = old_q & ~aged_q & ~issued_q;

  svr_msch_age #(
      .Depth(WrqDepth),
      .Base (WrBase),
      .Size (WrSize)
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
  // Candidate: urgent write, then aged entry, then the select
  // ==========================================================================
  // Eligibility, merge reservation, open-row and hold bits of both sources
  // are read beside the choice, because the launch depends on them. The
  // other fields follow the choice.
  logic old_ok;
  logic old_rsv;
  logic pick_elig;
  logic pick_rsv;

  // A write whose store is held for a merge cannot launch
  function automatic logic reserved(input logic [WrIdxW-1:0] idx, input logic [NumClient-1:0] rsv);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NumClient; c++) begin
      hit |= rsv[c] && in_range(int'(idx), WrBase[c], WrSize[c]);
    end
    return hit;
  endfunction

  assign old_ok    = old_valid && elig[old_idx] && aged_q[old_idx];
  assign old_rsv   = reserved(old_idx, merge_rsv_i);
  assign pick_elig = elig[pick_idx_i];
  assign pick_rsv  = reserved(pick_idx_i, merge_rsv_i);

  always_comb begin
    cand_urgent_o = 1'b0;
    cand_old_o    = 1'b0;
    if (pick_valid_i && pick_urgent_i) begin
      cand_idx_o    = pick_idx_i;
      cand_urgent_o = 1'b1;
    end else if (old_ok) begin
      cand_idx_o = old_idx;
      cand_old_o = 1'b1;
    end else begin
      cand_idx_o = pick_idx_i;
    end
  end

  assign cand_elig    = cand_old_o || pick_elig;
  assign cand_valid_o = cand_old_o || (pick_valid_i && pick_elig);
  assign cand_ok_o    = cand_old_o ? !old_rsv : pick_valid_i && pick_elig && !pick_rsv;
  assign cand_hold_o  = cand_old_o ? row_hold[old_idx] : row_hold[pick_idx_i];
  assign cand_open_o  = cand_old_o ? row_open[old_idx] : row_open[pick_idx_i];

  assign cand_post_o = post_q[cand_idx_o];
  assign cand_eng_o  = eng_q[cand_idx_o];
  assign cand_ent_o  = ent_q[cand_idx_o];

  // ==========================================================================
  // Write response
  // ==========================================================================
  assign free_host_o = host_q[free_idx_i];
  assign free_part_o = ent_q[free_idx_i].part;

  assign post_line_o = ent_q[post_free_idx_i].line;

  // ==========================================================================
  // Tag and context store
  // ==========================================================================
  svr_msch_wmeta u_wmeta (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_valid_i     (cmt_i[PortHost].valid),
      .host_idx_i       (cmt_i[PortHost].idx),
      .host_meta_i      (cmt_i[PortHost].meta),
      .host_target_idx_i(cmt_i[PortHost].wait_idx),
      .other_valid_i    (cmt_i[PortOther].valid),
      .other_idx_i      (cmt_i[PortOther].idx),
      .other_meta_i     (cmt_i[PortOther].meta),
      .free_look_i      (free_look_i),
      .free_look_idx_i  (free_look_idx_i),
      .free_meta_o      (free_meta_o),
      .post_look_i      (post_look_i),
      .post_look_idx_i  (post_look_idx_i),
      .post_meta_o      (post_meta_o),
      .mresp_look_idx_i (mresp_look_idx_i),
      .mresp_meta_o     (mresp_meta_o),
      .host_new_i       (cmt_i[PortHost].valid && !cmt_i[PortHost].merge),
      .host_own_idx_i   (cmt_i[PortHost].own_idx),
      .host_line_i      (cmt_i[PortHost].ent.line),
      .other_new_i      (cmt_i[PortOther].valid && !cmt_i[PortOther].merge),
      .other_line_i     (cmt_i[PortOther].ent.line),
      .cand_idx_i       (cand_idx_o),
      .launch_i         (launch_i),
      .launch_line_o    (launch_line_o)
  );

endmodule
