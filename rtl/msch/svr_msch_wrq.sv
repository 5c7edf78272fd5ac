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

    // write data of the lanes other than the host, stored at acceptance
    /* verilator lint_off UNUSEDSIGNAL */  // the host lane stores its line in stage E3
    input svr_msch_wline_t [NumClient-1:0] e0_wline_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // commit from stage E2
    input  svr_msch_wr_cmt_t [NumClient-1:0]             cmt_i,
    input  svr_msch_wline_t                              cmt_wline_i,
    input  logic             [NumClient-1:0]             merge_rsv_i,
    output logic             [NumClient-1:0]             rsv_yield_o,
    input  logic             [NumClient-1:0]             urgent_set_i,
    input  logic             [NumClient-1:0]             fwd_inc_i,
    input  logic             [NumClient-1:0][WrIdxW-1:0] rd_widx_i,

    // response of a write merged into a newer one
    output logic           mresp_valid_o,
    output svr_msch_meta_t mresp_meta_o,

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
    input  logic                                         pick_valid_i,
    input  logic            [  WrIdxW-1:0]               pick_idx_i,
    input  logic                                         pick_urgent_i,
    output logic                                         cand_valid_o,
    output logic            [  WrIdxW-1:0]               cand_idx_o,
    output logic                                         cand_ok_o,
    output logic                                         cand_urgent_o,
    output logic                                         cand_old_o,
    output svr_msch_ent_t                                cand_ent_o,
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
  logic            [ WrqDepth-1:0]             aged_q;
  logic            [ WrqDepth-1:0]             aged_set;
  logic            [ WrqDepth-1:0][WrIdxW-1:0] waw_idx_q;
  logic            [ WrqDepth-1:0]             succ_q;
  logic            [ WrqDepth-1:0][WrIdxW-1:0] succ_idx_q;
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

  // stage E3 of the host lane: write data store
  logic                                        e3_valid_q;
  logic                                        e3_merge_q;
  logic            [   WrIdxW-1:0]             e3_idx_q;
  svr_msch_wline_t                             e3_wline_q;
  svr_msch_wline_t                             e3_store;
  logic                                        e3_cov_lo;
  logic                                        e3_cov_hi;

  always_comb begin
    free_vec = '0;
    launch_vec = '0;
    free_vec[free_idx_i] = free_i;
    launch_vec[cand_idx_o] = launch_i;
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
  // An urgent write makes the older write it waits for urgent too. Only the
  // next write of a line waits for a write, so each entry looks up that one.
  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      urgent_up[i] = succ_q[i] && urgent_q[succ_idx_q[i]];
    end
  end

  // forwarded reads pending per write; a freed entry always left with zero,
  // so a read of a higher lane can count a write committed in its cycle
  localparam int unsigned IncW = $clog2(NumClient + 1);

  always_comb begin
    for (int i = 0; i < WrqDepth; i++) begin
      logic [IncW-1:0] inc;
      inc = '0;
      for (int c = 0; c < NumClient; c++) begin
        inc = inc + IncW'(fwd_inc_i[c] && rd_widx_i[c] == WrIdxW'(i));
      end
      fwd_cnt_d[i] = fwd_cnt_q[i] + CntW'(inc)
          - CntW'(fwd_dec_i && fwd_dec_idx_i == WrIdxW'(i));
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
      meta_q     <= '0;
    end else begin
      for (int i = 0; i < WrqDepth; i++) begin
        if (valid_q[i] && !issued_q[i] && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        old_q[i] <= valid_q[i] && !issued_q[i] && age_q[i] >= age_max_i;
        if (aged_set[i]) begin
          aged_q[i] <= 1'b1;
        end

        if (row_upd_valid_i && ent_q[i].bank == row_upd_bank_i) begin
          ent_q[i].row_hit <= (ent_q[i].row == row_upd_row_i) != row_upd_capped_i;
        end

        if (free_i && waw_q[i] && waw_idx_q[i] == free_idx_i) begin
          waw_q[i] <= 1'b0;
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
        if (e3_valid_q && e3_idx_q == WrIdxW'(i)) begin
          busy_q[i]   <= 1'b0;
          cov_lo_q[i] <= e3_cov_lo;
          cov_hi_q[i] <= e3_cov_hi;
        end
      end

      // commits, each written only by the lane that owns the entry
      for (int c = 0; c < NumClient; c++) begin
        for (int i = WrBase[c]; i < WrBase[c] + WrSize[c]; i++) begin
          if (cmt_i[c].valid && cmt_i[c].idx == WrIdxW'(i)) begin
            if (cmt_i[c].merge) begin
              ent_q[i].narrow <= ent_q[i].narrow && cmt_i[c].ent.narrow;
              ent_q[i].prio   <= cmt_i[c].ent.prio;
              meta_q[i]       <= cmt_i[c].meta;
              busy_q[i]       <= 1'b1;
              // coverage of the halves either write filled alone, until the
              // merged strobes are known
              cov_lo_q[i] <= cmt_i[c].cov_lo
                  || (e3_valid_q && e3_idx_q == WrIdxW'(i) ? e3_cov_lo : cov_lo_q[i]);
              cov_hi_q[i] <= cmt_i[c].cov_hi
                  || (e3_valid_q && e3_idx_q == WrIdxW'(i) ? e3_cov_hi : cov_hi_q[i]);
            end else begin
              valid_q[i]   <= 1'b1;
              issued_q[i]  <= 1'b0;
              host_q[i]    <= cmt_i[c].host;
              newest_q[i]  <= 1'b1;
              waw_q[i]     <= cmt_i[c].wait_wr;
              waw_idx_q[i] <= cmt_i[c].wait_idx;
              succ_q[i]    <= 1'b0;
              urgent_q[i]  <= 1'b0;
              // only the host lane stores its line after the commit
              busy_q[i]    <= c == ClientHost;
              cov_lo_q[i]  <= cmt_i[c].cov_lo;
              cov_hi_q[i]  <= cmt_i[c].cov_hi;
              rd_cnt_q[i]  <= cmt_i[c].rd_cnt;
              age_q[i]     <= '0;
              old_q[i]     <= 1'b0;
              aged_q[i]    <= 1'b0;
              ent_q[i]     <= cmt_i[c].ent;
              meta_q[i]    <= cmt_i[c].meta;
            end
          end
        end
      end

      // a newer write to the line takes over as newest and waits for it
      for (int c = 0; c < NumClient; c++) begin
        if (cmt_i[c].valid && !cmt_i[c].merge && cmt_i[c].wait_wr) begin
          newest_q[cmt_i[c].wait_idx]   <= 1'b0;
          succ_q[cmt_i[c].wait_idx]     <= 1'b1;
          succ_idx_q[cmt_i[c].wait_idx] <= cmt_i[c].idx;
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

  // The older write of a merge is answered at once: its bytes now travel
  // in the newer entry, which gives the line its BRESP.
  assign mresp_valid_o = cmt_i[ClientHost].valid && cmt_i[ClientHost].merge;
  assign mresp_meta_o  = meta_q[cmt_i[ClientHost].idx];

  // ==========================================================================
  // Write data store, one per client
  // ==========================================================================
  // Every client writes only its own store, so one write port is enough.
  // The host lane writes in stage E3, because a merge reads the older line
  // in E2 and writes the merged line back in E3. The other lanes never merge
  // and write their line at acceptance.
  typedef enum logic [1:0] {
    RamIdle,
    RamMerge,
    RamLaunch,
    RamFwd
  } ram_use_e;

  logic            [NumClient-1:0] cand_here;
  logic            [NumClient-1:0] launch_here;
  logic            [NumClient-1:0] fwd_here;
  logic            [NumClient-1:0] fwd_ok;
  ram_use_e        [NumClient-1:0] ram_use_q;
  svr_msch_wline_t [NumClient-1:0] ram_rd_data;
  logic                            cand_elig;

  for (genvar c = 0; c < NumClient; c++) begin : g_data
    localparam bit Small = WrSize[c] * WLineW <= SmallStoreBits;
    localparam int unsigned Words = Small ? WrSize[c] : ram_words(WrSize[c]);
    localparam int unsigned AddrW = Words > 1 ? $clog2(Words) : 1;

    logic             rd_en;
    logic [AddrW-1:0] rd_addr;
    logic             wr_en;
    logic [AddrW-1:0] wr_addr;
    svr_msch_wline_t  wr_data;
    ram_use_e         ram_use;

    assign cand_here[c] = in_range(int'(cand_idx_o), WrBase[c], WrSize[c]);
    assign fwd_here[c] = in_range(int'(fwd_req_idx_i), WrBase[c], WrSize[c]);
    assign launch_here[c] = launch_i && cand_here[c];
    assign fwd_ok[c] = fwd_req_i && fwd_here[c] && !merge_rsv_i[c] && !launch_here[c]
        && !busy_q[fwd_req_idx_i];
    assign rsv_yield_o[c] = merge_rsv_i[c] && ((cand_here[c] && cand_elig)
        || (fwd_req_i && fwd_here[c] && !busy_q[fwd_req_idx_i]));

    // read port: merge, then launch, then forwarding
    always_comb begin
      ram_use = RamIdle;
      rd_addr = '0;
      if (c == ClientHost && cmt_i[c].valid && cmt_i[c].merge) begin
        ram_use = RamMerge;
        rd_addr = AddrW'(int'(cmt_i[c].idx) - int'(WrBase[c]));
      end else if (launch_here[c]) begin
        ram_use = RamLaunch;
        rd_addr = AddrW'(int'(cand_idx_o) - int'(WrBase[c]));
      end else if (fwd_ok[c]) begin
        ram_use = RamFwd;
        rd_addr = AddrW'(int'(fwd_req_idx_i) - int'(WrBase[c]));
      end
    end
    assign rd_en = ram_use != RamIdle;

    if (c == ClientHost) begin : g_host_wr
      assign wr_en   = e3_valid_q;
      assign wr_addr = AddrW'(int'(e3_idx_q) - int'(WrBase[c]));
      assign wr_data = e3_store;
    end else begin : g_lane_wr
      assign wr_en   = alloc_take_i[c];
      assign wr_addr = AddrW'(int'(alloc_idx_o[c]) - int'(WrBase[c]));
      assign wr_data = e0_wline_i[c];
    end

    if (Small) begin : g_flops
      svr_msch_wline_t  mem_q     [Words];
      logic [AddrW-1:0] rd_addr_q;

      // The address is registered rather than the line. The word read cannot
      // change before it is used, because its entry is held until its BRESP.
      always_ff @(posedge clk_i) begin
        if (wr_en) begin
          mem_q[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_addr_q <= rd_addr;
        end
      end

      assign ram_rd_data[c] = mem_q[rd_addr_q];
    end else begin : g_ram
      svr_ram_1r1w #(
          .Words(Words),
          .Width(WLineW)
      ) u_data_ram (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(ram_rd_data[c]),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data)
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_use_q[c] <= RamIdle;
      end else begin
        ram_use_q[c] <= ram_use;
      end
    end

    // a merged write gives its own entry back at once
    assign merge_release[c]     = c == ClientHost && cmt_i[c].valid && cmt_i[c].merge;
    assign merge_release_idx[c] = cmt_i[c].own_idx;
  end

  // ==========================================================================
  // Host stage E3: new line, or older line merged under the newer strobes
  // ==========================================================================
  logic                last_valid_q;
  logic [WrIdxW-1:0]   last_idx_q;
  svr_msch_wline_t     last_wline_q;
  svr_msch_wline_t     older;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_merge_q <= 1'b0;
      e3_idx_q   <= '0;
    end else begin
      e3_valid_q <= cmt_i[ClientHost].valid;
      e3_merge_q <= cmt_i[ClientHost].merge;
      e3_idx_q   <= cmt_i[ClientHost].idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmt_i[ClientHost].valid) begin
      e3_wline_q <= cmt_wline_i;
    end
  end

  // the RAM returns the old line when E3 wrote it in the cycle of the read
  assign older = (last_valid_q && last_idx_q == e3_idx_q) ? last_wline_q
                                                          : ram_rd_data[ClientHost];

  always_comb begin
    e3_store = e3_wline_q;
    if (e3_merge_q) begin
      for (int b = 0; b < MemStrbW; b++) begin
        if (!e3_wline_q.strb[b]) begin
          e3_store.data[8*b+:8] = older.data[8*b+:8];
          e3_store.strb[b]      = older.strb[b];
        end
      end
    end
  end

  assign e3_cov_lo = &e3_store.strb[MemStrbW/2-1:0];
  assign e3_cov_hi = &e3_store.strb[MemStrbW-1:MemStrbW/2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
    end else begin
      last_valid_q <= e3_valid_q;
      last_idx_q   <= e3_idx_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_valid_q) begin
      last_wline_q <= e3_store;
    end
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
    cand_ok_o        = 1'b0;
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
      if (cand_here[c] && !merge_rsv_i[c]) begin
        cand_ok_o = cand_valid_o;
      end
    end
  end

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
  // Aged entries, oldest first
  // ==========================================================================
  // Same scheme as the read queue: one FIFO of aged entries per client in
  // commit order, the oldest head offered after an urgent write.
  logic                             old_valid_q;
  logic [WrIdxW-1:0]                old_idx_q;
  logic [NumClient-1:0]             head_valid;
  logic [NumClient-1:0][WrIdxW-1:0] head_idx;
  logic [NumClient-1:0][  AgeW-1:0] head_age;

  logic [NumClient-1:0] take;

  for (genvar c = 0; c < NumClient; c++) begin : g_age
    localparam int unsigned LocalW = $clog2(WrSize[c]);

    logic [WrSize[c]-1:0]           ripe;
    logic [WrSize[c]-1:0]           set_local;
    logic [WrSize[c]-1:0]           aged_local;
    logic [WrSize[c]-1:0][AgeW-1:0] age_local;
    logic                           push;
    logic [   LocalW-1:0]           push_idx;
    logic                           fifo_ready;
    logic                           fifo_valid;
    logic [   LocalW-1:0]           fifo_head;
    logic                           stale;
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed
    logic [$clog2(WrSize[c]+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign aged_local = aged_q[WrBase[c]+:WrSize[c]];
    assign age_local  = age_q[WrBase[c]+:WrSize[c]];
    assign ripe = old_q[WrBase[c]+:WrSize[c]] & ~aged_local & ~issued_q[WrBase[c]+:WrSize[c]];

    always_comb begin
      push      = 1'b0;
      push_idx  = '0;
      set_local = '0;
      for (int i = WrSize[c] - 1; i >= 0; i--) begin
        if (ripe[i]) begin
          push         = 1'b1;
          push_idx     = LocalW'(i);
          set_local    = '0;
          set_local[i] = fifo_ready;
        end
      end
    end

    assign aged_set[WrBase[c]+:WrSize[c]] = set_local;

    svr_fifo #(
        .Width(LocalW),
        .Depth(WrSize[c])
    ) u_age_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push),
        .in_ready_o (fifo_ready),
        .in_data_i  (push_idx),
        .out_valid_o(fifo_valid),
        .out_ready_i(stale || take[c]),
        .out_data_o (fifo_head),
        .count_o    (fifo_count)
    );

    assign stale         = fifo_valid && !aged_local[fifo_head];
    assign head_valid[c] = fifo_valid && aged_local[fifo_head];
    assign head_idx[c]   = WrIdxW'(WrBase[c] + int'(fifo_head));
    assign head_age[c]   = age_local[fifo_head];
  end

  // The oldest live head moves to the old slot when the slot is empty,
  // stale, or launched in this cycle, so that aged entries can launch in
  // consecutive cycles. The lowest client wins a tie.
  logic                 slot_free;
  logic                 best_found;
  logic [WrIdxW-1:0]    best_idx;
  logic [NumClient-1:0] best_client;

  assign slot_free = !old_valid_q || !aged_q[old_idx_q] || (launch_i && cand_old_o);

  always_comb begin
    logic [AgeW-1:0] best_age;
    best_found  = 1'b0;
    best_age    = '0;
    best_idx    = '0;
    best_client = '0;
    for (int c = 0; c < NumClient; c++) begin
      if (head_valid[c] && (!best_found || head_age[c] > best_age)) begin
        best_found  = 1'b1;
        best_age    = head_age[c];
        best_idx    = head_idx[c];
        best_client = '0;
        best_client[c] = 1'b1;
      end
    end
  end

  assign take = slot_free ? best_client : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_valid_q <= 1'b0;
      old_idx_q   <= '0;
    end else if (slot_free) begin
      old_valid_q <= best_found;
      old_idx_q   <= best_idx;
    end
  end

  // ==========================================================================
  // Candidate: urgent write, then aged entry, then the select
  // ==========================================================================
  logic old_ok;

  assign old_ok = old_valid_q && elig[old_idx_q] && aged_q[old_idx_q];

  always_comb begin
    cand_urgent_o = 1'b0;
    cand_old_o    = 1'b0;
    if (pick_valid_i && pick_urgent_i) begin
      cand_idx_o    = pick_idx_i;
      cand_urgent_o = 1'b1;
    end else if (old_ok) begin
      cand_idx_o = old_idx_q;
      cand_old_o = 1'b1;
    end else begin
      cand_idx_o = pick_idx_i;
    end
  end

  assign cand_elig    = elig[cand_idx_o];
  assign cand_valid_o = cand_old_o || (pick_valid_i && cand_elig);
  assign cand_ent_o   = ent_q[cand_idx_o];

  // ==========================================================================
  // Write response
  // ==========================================================================
  assign free_meta_o = meta_q[free_idx_i];
  assign free_host_o = host_q[free_idx_i];
  assign free_part_o = ent_q[free_idx_i].part;

endmodule
