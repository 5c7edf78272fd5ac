// ============================================================================
// svr_msch_wrq.sv : write queue entries, write data store and merges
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
    output logic [NumClient-1:0][WrIdxW-1:0] alloc_idx_o,

    // address compare for the lanes in stage E1
    input  logic [NumClient-1:0][MemLineW-1:0] cmp_line_i,
    output logic [NumClient-1:0][WrqDepth-1:0] cmp_match_o,

    // entry state seen by stage E2
    output logic [WrqDepth-1:0] valid_o,
    output logic [WrqDepth-1:0] issued_o,
    output logic [WrqDepth-1:0] host_o,
    output logic [WrqDepth-1:0] urgent_o,
    output logic [WrqDepth-1:0] old_o,
    output logic [WrqDepth-1:0] fwd_zero_o,
    output logic [WrqDepth-1:0] cov_lo_o,
    output logic [WrqDepth-1:0] cov_hi_o,

    // commit from stage E2
    input  svr_msch_wr_cmt_t [NumClient-1:0]             cmt_i,
    input  svr_msch_wline_t  [NumClient-1:0]             cmt_wline_i,
    input  logic             [NumClient-1:0]             merge_rsv_i,
    output logic             [NumClient-1:0]             rsv_yield_o,
    input  logic             [NumClient-1:0]             urgent_set_i,
    input  logic             [NumClient-1:0]             fwd_inc_i,
    input  logic             [NumClient-1:0][WrIdxW-1:0] rd_widx_i,

    // reads done
    input logic              rd_cnt_dec_i,
    input logic [WrIdxW-1:0] rd_cnt_dec_idx_i,
    input logic              fwd_dec_i,
    input logic [WrIdxW-1:0] fwd_dec_idx_i,

    // open-row update from the launch stage
    input logic             row_upd_valid_i,
    input logic [BankW-1:0] row_upd_bank_i,
    input logic [ RowW-1:0] row_upd_row_i,
    input logic             row_upd_capped_i,

    // selection and launch
    output logic            [NumLevel-1:0][WrqDepth-1:0] level_o,
    input  logic            [  WrIdxW-1:0]               pick_idx_i,
    output logic                                         pick_ok_o,
    output svr_msch_ent_t                                pick_ent_o,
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

    // write response frees the entry
    input  logic                        free_i,
    input  logic           [WrIdxW-1:0] free_idx_i,
    output svr_msch_meta_t              free_meta_o,
    output logic                        free_host_o,
    output logic           [ PartW-1:0] free_part_o
);

  localparam int unsigned CntW = RdIdxW + 1;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  logic            [ WrqDepth-1:0]             valid_q;
  logic            [ WrqDepth-1:0]             issued_q;
  logic            [ WrqDepth-1:0]             host_q;
  logic            [ WrqDepth-1:0]             newest_q;
  logic            [ WrqDepth-1:0]             waw_q;
  logic            [ WrqDepth-1:0]             urgent_q;
  logic            [ WrqDepth-1:0]             busy_q;
  logic            [ WrqDepth-1:0]             cov_lo_q;
  logic            [ WrqDepth-1:0]             cov_hi_q;
  logic            [ WrqDepth-1:0]             old_q;
  logic            [ WrqDepth-1:0][WrIdxW-1:0] waw_idx_q;
  logic            [ WrqDepth-1:0][  CntW-1:0] rd_cnt_q;
  logic            [ WrqDepth-1:0][  CntW-1:0] fwd_cnt_q;
  logic            [ WrqDepth-1:0][  CntW-1:0] fwd_cnt_d;
  logic            [ WrqDepth-1:0]             urgent_up;
  logic            [ WrqDepth-1:0][  AgeW-1:0] age_q;
  svr_msch_ent_t   [ WrqDepth-1:0]             ent_q;
  svr_msch_meta_t  [ WrqDepth-1:0]             meta_q;

  logic            [ WrqDepth-1:0]             elig;
  logic            [ WrqDepth-1:0]             free_vec;
  logic            [ WrqDepth-1:0]             launch_vec;
  logic            [NumClient-1:0]             merge_release;
  logic            [NumClient-1:0][WrIdxW-1:0] merge_release_idx;

  // stage E3: write data store
  logic            [NumClient-1:0]             e3_valid_q;
  logic            [NumClient-1:0]             e3_merge_q;
  logic            [NumClient-1:0][WrIdxW-1:0] e3_idx_q;
  svr_msch_wline_t [NumClient-1:0]             e3_wline_q;
  logic            [NumClient-1:0]             e3_valid;
  logic            [NumClient-1:0][WrIdxW-1:0] e3_idx;
  svr_msch_wline_t [NumClient-1:0]             e3_store;
  logic            [NumClient-1:0]             e3_cov_lo;
  logic            [NumClient-1:0]             e3_cov_hi;

  always_comb begin
    free_vec = '0;
    launch_vec = '0;
    free_vec[free_idx_i] = free_i;
    launch_vec[pick_idx_i] = launch_i;
  end

  assign valid_o  = valid_q;
  assign issued_o = issued_q;
  assign host_o   = host_q;
  assign urgent_o = urgent_q;
  assign old_o    = old_q;
  assign cov_lo_o = cov_lo_q;
  assign cov_hi_o = cov_hi_q;

  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      fwd_zero_o[i] = fwd_cnt_q[i] == '0;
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
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .take_i   (alloc_take_i[c]),
        .release_i(release_vec),
        .avail_o  (alloc_avail_o[c]),
        .idx_o    (local_idx)
    );

    assign alloc_idx_o[c] = WrIdxW'(int'(WrBase[c]) + int'(local_idx));
  end

  // ==========================================================================
  // Address compare against the newest write of each line
  // ==========================================================================
  always_comb begin
    for (int c = 0; c < NumClient; c++) begin
      for (int i = 0; i < WrqDepth; i++) begin
        cmp_match_o[c][i] = valid_q[i] && newest_q[i] && ent_q[i].line == cmp_line_i[c];
      end
    end
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // an urgent write makes the older write it waits for urgent too
  always_comb begin
    urgent_up = '0;
    for (int j = 0; j < WrqDepth; j++) begin
      if (urgent_q[j] && waw_q[j]) begin
        urgent_up[waw_idx_q[j]] = 1'b1;
      end
    end
  end

  // forwarded reads pending per write; a freed entry always left with zero,
  // so a read of a higher lane can count a write committed in its cycle
  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      fwd_cnt_d[i] = fwd_cnt_q[i];
      for (int c = 0; c < NumClient; c++) begin
        if (fwd_inc_i[c] && rd_widx_i[c] == WrIdxW'(i)) begin
          fwd_cnt_d[i] = fwd_cnt_d[i] + 1'b1;
        end
      end
      if (fwd_dec_i && fwd_dec_idx_i == WrIdxW'(i)) begin
        fwd_cnt_d[i] = fwd_cnt_d[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      issued_q  <= '0;
      host_q    <= '0;
      newest_q  <= '0;
      waw_q     <= '0;
      urgent_q  <= '0;
      busy_q    <= '0;
      cov_lo_q  <= '0;
      cov_hi_q  <= '0;
      old_q     <= '0;
      waw_idx_q <= '0;
      rd_cnt_q  <= '0;
      fwd_cnt_q <= '0;
      age_q     <= '0;
      ent_q     <= '0;
      meta_q    <= '0;
    end else begin
      for (int i = 0; i < WrqDepth; i++) begin
        if (valid_q[i] && !issued_q[i] && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        old_q[i] <= valid_q[i] && !issued_q[i] && age_q[i] >= age_max_i;

        if (row_upd_valid_i && ent_q[i].bank == row_upd_bank_i) begin
          ent_q[i].row_hit <= (ent_q[i].row == row_upd_row_i) != row_upd_capped_i;
        end

        if (free_i && waw_q[i] && waw_idx_q[i] == free_idx_i) begin
          waw_q[i] <= 1'b0;
        end

        if (launch_vec[i]) begin
          issued_q[i] <= 1'b1;
          urgent_q[i] <= 1'b0;
        end

        if (free_vec[i]) begin
          valid_q[i]  <= 1'b0;
          newest_q[i] <= 1'b0;
        end
      end

      // data store done, exact coverage known
      for (int c = 0; c < NumClient; c++) begin
        if (e3_valid[c]) begin
          busy_q[e3_idx[c]]   <= 1'b0;
          cov_lo_q[e3_idx[c]] <= e3_cov_lo[c];
          cov_hi_q[e3_idx[c]] <= e3_cov_hi[c];
        end
      end

      // commits
      for (int c = 0; c < NumClient; c++) begin
        if (cmt_i[c].valid && cmt_i[c].merge) begin
          ent_q[cmt_i[c].idx].narrow <= ent_q[cmt_i[c].idx].narrow && cmt_i[c].ent.narrow;
          ent_q[cmt_i[c].idx].prio <= cmt_i[c].ent.prio;
          meta_q[cmt_i[c].idx] <= cmt_i[c].meta;
          busy_q[cmt_i[c].idx] <= 1'b1;
          // coverage of the halves either write filled alone, until the
          // merged strobes are known
          cov_lo_q[cmt_i[c].idx] <= cmt_i[c].cov_lo
              || (e3_valid[c] && e3_idx[c] == cmt_i[c].idx ? e3_cov_lo[c] : cov_lo_q[cmt_i[c].idx]);
          cov_hi_q[cmt_i[c].idx] <= cmt_i[c].cov_hi
              || (e3_valid[c] && e3_idx[c] == cmt_i[c].idx ? e3_cov_hi[c] : cov_hi_q[cmt_i[c].idx]);
        end else if (cmt_i[c].valid) begin
          valid_q[cmt_i[c].idx]   <= 1'b1;
          issued_q[cmt_i[c].idx]  <= 1'b0;
          host_q[cmt_i[c].idx]    <= cmt_i[c].host;
          newest_q[cmt_i[c].idx]  <= 1'b1;
          waw_q[cmt_i[c].idx]     <= cmt_i[c].wait_wr;
          waw_idx_q[cmt_i[c].idx] <= cmt_i[c].wait_idx;
          urgent_q[cmt_i[c].idx]  <= 1'b0;
          busy_q[cmt_i[c].idx]    <= 1'b1;
          cov_lo_q[cmt_i[c].idx]  <= cmt_i[c].cov_lo;
          cov_hi_q[cmt_i[c].idx]  <= cmt_i[c].cov_hi;
          rd_cnt_q[cmt_i[c].idx]  <= cmt_i[c].rd_cnt;
          age_q[cmt_i[c].idx]     <= '0;
          old_q[cmt_i[c].idx]     <= 1'b0;
          ent_q[cmt_i[c].idx]     <= cmt_i[c].ent;
          meta_q[cmt_i[c].idx]    <= cmt_i[c].meta;
        end
      end

      // a newer write to the line takes over as newest
      for (int c = 0; c < NumClient; c++) begin
        if (cmt_i[c].valid && !cmt_i[c].merge && cmt_i[c].wait_wr) begin
          newest_q[cmt_i[c].wait_idx] <= 1'b0;
        end
      end

      // counters of reads that hold a write back
      for (int i = 0; i < WrqDepth; i++) begin
        fwd_cnt_q[i] <= fwd_cnt_d[i];
        if (rd_cnt_dec_i && rd_cnt_dec_idx_i == WrIdxW'(i)) begin
          rd_cnt_q[i] <= rd_cnt_q[i] - 1'b1;
        end
        for (int c = 0; c < NumClient; c++) begin
          if (urgent_set_i[c] && rd_widx_i[c] == WrIdxW'(i)) begin
            urgent_q[i] <= 1'b1;
          end
        end
        if (urgent_up[i] && !issued_q[i] && !launch_vec[i]) begin
          urgent_q[i] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Write data store, one RAM per client
  // ==========================================================================
  // Each client writes only its own RAM, in stage E3, so one write port per
  // RAM is enough. A merge reads the older line in E2 and writes the merged
  // line back in E3.
  typedef enum logic [1:0] {
    RamIdle,
    RamMerge,
    RamLaunch,
    RamFwd
  } ram_use_e;

  logic            [NumClient-1:0]             launch_here;
  logic            [NumClient-1:0]             fwd_here;
  logic            [NumClient-1:0]             fwd_free;
  logic            [NumClient-1:0]             fwd_ok;
  ram_use_e        [NumClient-1:0]             ram_use_q;
  svr_msch_wline_t [NumClient-1:0]             ram_rd_data;
  logic            [NumClient-1:0]             last_valid_q;
  logic            [NumClient-1:0][WrIdxW-1:0] last_idx_q;
  svr_msch_wline_t [NumClient-1:0]             last_wline_q;
  logic            [NumClient-1:0]             pick_here;

  for (genvar c = 0; c < NumClient; c++) begin : g_data
    localparam int unsigned Words = ram_words(WrSize[c]);
    localparam int unsigned AddrW = $clog2(Words);

    logic                        rd_en;
    logic            [AddrW-1:0] rd_addr;
    ram_use_e                    ram_use;
    svr_msch_wline_t             older;
    svr_msch_wline_t             merged;

    assign pick_here[c] = in_range(int'(pick_idx_i), WrBase[c], WrSize[c]);
    assign fwd_here[c] = in_range(int'(fwd_req_idx_i), WrBase[c], WrSize[c]);
    assign launch_here[c] = launch_i && pick_here[c];
    assign fwd_free[c] = !merge_rsv_i[c] && !launch_here[c];
    assign fwd_ok[c] = fwd_req_i && fwd_here[c] && fwd_free[c] && !busy_q[fwd_req_idx_i];
    assign rsv_yield_o[c] = merge_rsv_i[c] && ((pick_here[c] && elig[pick_idx_i])
        || (fwd_req_i && fwd_here[c] && !busy_q[fwd_req_idx_i]));

    // read port: merge, then launch, then forwarding
    always_comb begin
      ram_use = RamIdle;
      rd_addr = '0;
      if (cmt_i[c].valid && cmt_i[c].merge) begin
        ram_use = RamMerge;
        rd_addr = AddrW'(int'(cmt_i[c].idx) - int'(WrBase[c]));
      end else if (launch_here[c]) begin
        ram_use = RamLaunch;
        rd_addr = AddrW'(int'(pick_idx_i) - int'(WrBase[c]));
      end else if (fwd_ok[c]) begin
        ram_use = RamFwd;
        rd_addr = AddrW'(int'(fwd_req_idx_i) - int'(WrBase[c]));
      end
    end
    assign rd_en = ram_use != RamIdle;

    svr_ram_1r1w #(
        .Words(Words),
        .Width(WLineW)
    ) u_data_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(ram_rd_data[c]),
        .wr_en_i  (e3_valid[c]),
        .wr_addr_i(AddrW'(int'(e3_idx[c]) - int'(WrBase[c]))),
        .wr_data_i(e3_store[c])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_use_q[c] <= RamIdle;
      end else begin
        ram_use_q[c] <= ram_use;
      end
    end

    // stage E3: new line, or older line merged under the newer strobes
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e3_valid_q[c] <= 1'b0;
        e3_merge_q[c] <= 1'b0;
        e3_idx_q[c]   <= '0;
      end else begin
        e3_valid_q[c] <= cmt_i[c].valid;
        e3_merge_q[c] <= cmt_i[c].merge;
        e3_idx_q[c]   <= cmt_i[c].idx;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmt_i[c].valid) begin
        e3_wline_q[c] <= cmt_wline_i[c];
      end
    end

    // the RAM returns the old line when E3 wrote it in the cycle of the read
    assign older = (last_valid_q[c] && last_idx_q[c] == e3_idx_q[c]) ? last_wline_q[c]
                                                                     : ram_rd_data[c];

    always_comb begin
      merged = e3_wline_q[c];
      if (e3_merge_q[c]) begin
        for (int b = 0; b < MemStrbW; b++) begin
          if (!e3_wline_q[c].strb[b]) begin
            merged.data[8*b+:8] = older.data[8*b+:8];
            merged.strb[b]      = older.strb[b];
          end
        end
      end
    end

    assign e3_valid[c]  = e3_valid_q[c];
    assign e3_idx[c]    = e3_idx_q[c];
    assign e3_store[c]  = merged;
    assign e3_cov_lo[c] = &merged.strb[MemStrbW/2-1:0];
    assign e3_cov_hi[c] = &merged.strb[MemStrbW-1:MemStrbW/2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q[c] <= 1'b0;
        last_idx_q[c]   <= '0;
      end else begin
        last_valid_q[c] <= e3_valid[c];
        last_idx_q[c]   <= e3_idx[c];
      end
    end

    always_ff @(posedge clk_i) begin
      if (e3_valid[c]) begin
        last_wline_q[c] <= merged;
      end
    end

    // a merged write gives its own entry back at once
    assign merge_release[c]     = cmt_i[c].valid && cmt_i[c].merge;
    assign merge_release_idx[c] = cmt_i[c].own_idx;
  end

  // ==========================================================================
  // Launch and forwarding data
  // ==========================================================================
  always_comb begin
    wdata_valid_o    = 1'b0;
    wdata_o          = '0;
    fwd_data_valid_o = 1'b0;
    fwd_data_o       = '0;
    fwd_gnt_o        = 1'b0;
    pick_ok_o        = 1'b0;
    for (int c = 0; c < NumClient; c++) begin
      if (ram_use_q[c] == RamLaunch) begin
        wdata_valid_o = 1'b1;
        wdata_o       = ram_rd_data[c];
      end
      if (ram_use_q[c] == RamFwd) begin
        fwd_data_valid_o = 1'b1;
        fwd_data_o       = ram_rd_data[c].data;
      end
      if (fwd_ok[c]) begin
        fwd_gnt_o = 1'b1;
      end
      if (pick_here[c] && !merge_rsv_i[c]) begin
        pick_ok_o = elig[pick_idx_i];
      end
    end
  end

  assign pick_ent_o = ent_q[pick_idx_i];

  // ==========================================================================
  // Selection levels
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      elig[i] = valid_q[i] && !issued_q[i] && !waw_q[i] && !busy_q[i]
          && rd_cnt_q[i] == '0 && fwd_cnt_q[i] == '0;
    end
  end

  always_comb begin
    level_o = '0;
    for (int i = 0; i < WrqDepth; i++) begin
      if (elig[i]) begin
        if (urgent_q[i]) begin
          level_o[LvlUrgent][i] = 1'b1;
        end else if (old_q[i]) begin
          level_o[LvlOld][i] = 1'b1;
        end else begin
          unique case (ent_q[i].prio)
            PrioShare:  level_o[ent_q[i].row_hit ? LvlShareHit : LvlShare][i] = 1'b1;
            PrioExcess: level_o[ent_q[i].row_hit ? LvlExcessHit : LvlExcess][i] = 1'b1;
            default:    level_o[ent_q[i].row_hit ? LvlBgHit : LvlBg][i] = 1'b1;
          endcase
        end
      end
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
  // Write response
  // ==========================================================================
  assign free_meta_o = meta_q[free_idx_i];
  assign free_host_o = host_q[free_idx_i];
  assign free_part_o = ent_q[free_idx_i].part;

endmodule
