// ============================================================================
// svr_hif_disp.sv : dispatcher, translation and write credits
// ============================================================================

module svr_hif_disp
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ready lists
    input  logic [NumPart-1:0]             rd_nonempty_i,
    input  logic [NumPart-1:0][RdTrkW-1:0] rd_head_i,
    input  logic [NumPart-1:0]             wr_nonempty_i,
    input  logic [NumPart-1:0][WrTrkW-1:0] wr_head_i,
    output logic                           rd_pop_o,
    output logic                           wr_pop_o,
    output logic [  PartW-1:0]             pop_part_o,

    // tracker attributes
    input logic [ NumRdTrk-1:0][RegionW-1:0] rd_region_i,
    input logic [ NumWrTrk-1:0][RegionW-1:0] wr_region_i,
    input logic [ NumWrTrk-1:0]              wr_partial_i,
    input logic                              rd_alloc_i,
    input logic [   RdTrkW-1:0]              rd_alloc_idx_i,
    input logic [HostLineW-1:0]              rd_alloc_line_i,
    input logic [  RegionW-1:0]              rd_alloc_region_i,
    input logic                              wr_alloc_i,
    input logic [   WrTrkW-1:0]              wr_alloc_idx_i,
    input logic [HostLineW-1:0]              wr_alloc_line_i,
    input logic [  RegionW-1:0]              wr_alloc_region_i,
    input logic [ NumWrTrk-1:0]              wr_merged_set_i,

    // configuration and regulator
    input  svr_region_t [NumRegion-1:0]           region_i,
    input  logic        [NumRegion-1:0]           hold_i,
    output logic        [NumRegion-1:0]           busy_o,
    input  logic        [  NumPart-1:0][WrTrkW:0] wq_max_i,
    input  logic        [  NumPart-1:0]           allow_i,
    input  svr_prio_e   [  NumPart-1:0]           prio_i,

    // partitions with a line operation ready for a grant
    output logic [NumPart-1:0] want_o,

    // outcomes at the check stage
    output logic                  held_rd_o,
    output logic                  held_wr_o,
    output logic     [RdTrkW-1:0] held_idx_o,
    output logic                  decerr_rd_o,
    output logic                  decerr_wr_o,
    output logic     [RdTrkW-1:0] decerr_idx_o,
    output logic                  err_valid_o,
    output svr_err_t              err_o,

    // ends of flight: read completion and NACK; write completion, merge
    // data and NACK
    input logic [1:0]             rd_end_valid_i,
    input logic [1:0][RdTrkW-1:0] rd_end_idx_i,
    input logic [2:0]             wr_end_valid_i,
    input logic [2:0][WrTrkW-1:0] wr_end_idx_i,

    // write credits
    input logic              credit_msch_valid_i,
    input logic [ PartW-1:0] credit_msch_part_i,
    input logic              credit_ldec_valid_i,
    input logic [       1:0] credit_ldec_cnt_i,
    input logic [ PartW-1:0] credit_ldec_part_i,
    input logic              credit_nack_valid_i,
    input logic [WrTrkW-1:0] credit_nack_idx_i,
    input logic [ PartW-1:0] credit_nack_part_i,

    // write buffer and merge buffer reads
    output logic                 buf_rd_en_o,
    output logic [   WrTrkW-1:0] buf_rd_addr_o,
    input  logic [HostDataW-1:0] buf_data_i,
    input  logic [HostStrbW-1:0] buf_strb_i,
    input  logic [HostDataW-1:0] merge_data_i,

    // svr_lcmp
    output logic       lcmp_valid_o,
    input  logic       lcmp_ready_i,
    output svr_lop_t   lcmp_op_o,
    output svr_wdata_t lcmp_wdata_o,

    // first grant of each line, one cycle after it
    output logic                 disp_valid_o,
    output svr_lop_e             disp_op_o,
    output logic     [PartW-1:0] disp_part_o,

    // read fences, one per engine
    input  logic [NumEng-1:0] fence_req_i,
    output logic [NumEng-1:0] fence_done_o
);

  localparam int unsigned CreditW = WrTrkW + 1;

  logic stall;
  logic out_valid_q;

  assign stall = out_valid_q && !lcmp_ready_i;

  // ==========================================================================
  // Write credits
  // ==========================================================================
  // A write to a tiered region takes two credits, because a compressed-tier
  // line that spans a beat boundary takes two scheduler entries. svr_ldec
  // returns the credits that its beats did not take. With a share of one,
  // a tiered write may go alone and hold two entries, so that it cannot
  // wait forever.
  logic [NumPart-1:0][CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_total_q;
  logic [NumPart-1:0] credit_ok;
  logic d1_valid_q;
  logic d1_wr_q;
  logic d1_two_q;
  logic [PartW-1:0] d1_part_q;
  logic [RdTrkW-1:0] d1_idx_q;
  logic d2_valid_q;
  logic d2_wr_q;
  logic d2_two_q;
  logic [PartW-1:0] d2_part_q;
  logic credit_take;
  logic [1:0] credit_take_cnt;
  logic [PartW-1:0] credit_take_part;
  logic [1:0] credit_nack_cnt;
  logic [NumRegion-1:0] region_tiered;
  logic [NumWrTrk-1:0] wr_tiered_q;
  logic [NumWrTrk-1:0] wr_two_q;
  logic [NumPart-1:0] head_two;
  logic [PartW-1:0] part_idx;
  logic pop;
  logic pop_wr;

  // Tiered flag per write tracker, a cycle behind the region table. A
  // write whose region became tiered since is sent back at the check stage.
  always_comb begin
    for (int unsigned n = 0; n < NumRegion; n++) begin
      region_tiered[n] = region_i[n].mode == ModeTiered;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_tiered_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumWrTrk; t++) begin
        wr_tiered_q[t] <= region_tiered[wr_region_i[t]];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      head_two[p] = wr_tiered_q[wr_head_i[p]];
    end
  end

  // The counts hold the credits of write-class operations in the fetch and
  // check stages as well. A grant reserves them at once, and the check
  // stage converts the reservation into the credits it takes, so the grant
  // compares registered counts. The grant is the last select of the update.
  logic [NumPart-1:0] credit_one_ok;
  logic [NumPart-1:0] credit_two_ok;
  logic [CreditW-1:0] credit_leave_cnt;
  logic [NumPart-1:0][CreditW-1:0] credit_base;
  logic [CreditW-1:0] credit_total_base;
  logic credit_reserve;
  logic credit_reserve_two;

  // A tiered head that fits its share but not the host total keeps one
  // credit back from one-credit writes, which could otherwise take every
  // credit as it returns. The flag follows the blocked head and falls when
  // that write is granted or leaves.
  logic [NumPart-1:0] share_one_ok;
  logic [NumPart-1:0] share_two_ok;
  logic [NumPart-1:0] tier_short;
  logic total_one_ok;
  logic total_two_ok;
  logic tier_wait_q;

  always_comb begin
    logic [CreditW:0] share;
    logic [CreditW:0] share_two;
    logic [CreditW:0] total;
    total = (CreditW + 1)'(credit_total_q);
    total_one_ok = total + (CreditW + 1)'(1) + (CreditW + 1)'(tier_wait_q)
                <= (CreditW + 1)'(WrqHostMax);
    total_two_ok = total + (CreditW + 1)'(2) <= (CreditW + 1)'(WrqHostMax);
    for (int unsigned p = 0; p < NumPart; p++) begin
      share = (CreditW + 1)'(wq_max_i[p]);
      share_two = (wq_max_i[p] == (WrTrkW + 1)'(1)) ? (CreditW + 1)'(2) : share;
      share_one_ok[p] = (CreditW + 1)'(credit_q[p]) + (CreditW + 1)'(1) <= share;
      share_two_ok[p] = (CreditW + 1)'(credit_q[p]) + (CreditW + 1)'(2) <= share_two;
      credit_one_ok[p] = share_one_ok[p] && total_one_ok;
      credit_two_ok[p] = share_two_ok[p] && total_two_ok;
      credit_ok[p] = head_two[p] ? credit_two_ok[p] : credit_one_ok[p];
      tier_short[p] = allow_i[p] && wr_nonempty_i[p] && head_two[p] && share_two_ok[p]
                   && !total_two_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tier_wait_q <= 1'b0;
    end else begin
      tier_wait_q <= tier_short != '0;
    end
  end

  assign credit_nack_cnt    = wr_two_q[credit_nack_idx_i] ? 2'd2 : 2'd1;
  assign credit_leave_cnt   = d2_valid_q && !stall && d2_wr_q ? CreditW'(d2_two_q) + 1'b1 : '0;
  assign credit_reserve     = pop && pop_wr;
  assign credit_reserve_two = head_two[part_idx];

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      credit_base[p] = credit_q[p]
                     + (credit_take && credit_take_part == PartW'(p) ?
                        CreditW'(credit_take_cnt) : '0)
                     - (d2_part_q == PartW'(p) ? credit_leave_cnt : '0)
                     - CreditW'(credit_msch_valid_i && credit_msch_part_i == PartW'(p))
                     - (credit_ldec_valid_i && credit_ldec_part_i == PartW'(p) ?
                        CreditW'(credit_ldec_cnt_i) : '0)
                     - (credit_nack_valid_i && credit_nack_part_i == PartW'(p) ?
                        CreditW'(credit_nack_cnt) : '0);
    end
    credit_total_base = credit_total_q
                      + (credit_take ? CreditW'(credit_take_cnt) : '0)
                      - credit_leave_cnt
                      - CreditW'(credit_msch_valid_i)
                      - (credit_ldec_valid_i ? CreditW'(credit_ldec_cnt_i) : '0)
                      - (credit_nack_valid_i ? CreditW'(credit_nack_cnt) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q       <= '0;
      credit_total_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (credit_reserve && part_idx == PartW'(p)) begin
          credit_q[p] <= credit_base[p] + (credit_reserve_two ? CreditW'(2) : CreditW'(1));
        end else begin
          credit_q[p] <= credit_base[p];
        end
      end
      if (credit_reserve) begin
        credit_total_q <= credit_total_base + (credit_reserve_two ? CreditW'(2) : CreditW'(1));
      end else begin
        credit_total_q <= credit_total_base;
      end
    end
  end

  // ==========================================================================
  // Grant: partition and class
  // ==========================================================================
  logic [NumPart-1:0] rd_elig;
  logic [NumPart-1:0] wr_elig;
  logic part_valid;
  logic [RdTrkW-1:0] pop_idx;
  logic pop_first;
  logic [NumRdTrk-1:0] rd_granted_q;
  logic [NumWrTrk-1:0] wr_granted_q;

  assign want_o  = rd_nonempty_i | (wr_nonempty_i & credit_ok);
  assign rd_elig = allow_i & rd_nonempty_i;
  assign wr_elig = allow_i & wr_nonempty_i & credit_ok;

  svr_hif_grant u_grant (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .rd_req_i(rd_elig),
      .wr_req_i(wr_elig),
      .prio_i  (prio_i),
      .ack_i   (pop),
      .valid_o (part_valid),
      .part_o  (part_idx),
      .wr_o    (pop_wr)
  );

  assign pop        = part_valid && !stall;
  assign rd_pop_o   = pop && !pop_wr;
  assign wr_pop_o   = pop && pop_wr;
  assign pop_part_o = part_idx;
  assign pop_idx    = pop_wr ? RdTrkW'(wr_head_i[part_idx]) : rd_head_i[part_idx];

  // Whether each partition's heads were granted before is looked up ahead of
  // the grant, which then only picks a partition.
  logic [NumPart-1:0] rd_head_first;
  logic [NumPart-1:0] wr_head_first;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      rd_head_first[p] = !rd_granted_q[rd_head_i[p]];
      wr_head_first[p] = !wr_granted_q[wr_head_i[p]];
    end
  end

  assign pop_first = pop_wr ? wr_head_first[part_idx] : rd_head_first[part_idx];

  // A line is reported once, at its first grant. A merge read is reported as
  // its write, and a retry after a NACK or a hold is not reported again.
  // The granted bit is set from the fetch stage, a cycle after the grant,
  // which keeps the tracker select off the grant path. A tracker in flight
  // is never granted again that soon.
  logic disp_valid_q;
  logic disp_wr_q;
  logic [PartW-1:0] disp_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= 1'b0;
      rd_granted_q <= '0;
      wr_granted_q <= '0;
    end else begin
      disp_valid_q <= pop && pop_first;
      if (d1_valid_q && !d1_wr_q) begin
        rd_granted_q[d1_idx_q] <= 1'b1;
      end
      if (d1_valid_q && d1_wr_q) begin
        wr_granted_q[WrTrkW'(d1_idx_q)] <= 1'b1;
      end
      if (rd_alloc_i) begin
        rd_granted_q[rd_alloc_idx_i] <= 1'b0;
      end
      if (wr_alloc_i) begin
        wr_granted_q[wr_alloc_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      disp_wr_q   <= pop_wr;
      disp_part_q <= part_idx;
    end
  end

  assign disp_valid_o = disp_valid_q;
  assign disp_op_o    = disp_wr_q ? LopWrite : LopRead;
  assign disp_part_o  = disp_part_q;

  // ==========================================================================
  // Fetch stage
  // ==========================================================================
  svr_prio_e d1_prio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else if (!stall) begin
      d1_valid_q <= pop;
    end
  end

  // the class of the grant travels with the operation
  always_ff @(posedge clk_i) begin
    if (pop) begin
      d1_wr_q   <= pop_wr;
      d1_two_q  <= pop_wr && head_two[part_idx];
      d1_idx_q  <= pop_idx;
      d1_part_q <= part_idx;
      d1_prio_q <= prio_i[part_idx];
    end
  end

  // Line and region of every tracker, written at admission and read with
  // the grant. A stalled fetch stage reads its tracker again, so that the
  // entry stays on the RAM output.
  localparam int unsigned AttrW = RegionW + HostLineW;

  logic attr_rd_en;
  logic attr_rd_wr;
  logic [RdTrkW-1:0] attr_rd_idx;
  logic [AttrW-1:0] rd_attr;
  logic [AttrW-1:0] wr_attr;
  logic [RegionW-1:0] d1_region;
  logic [HostLineW-1:0] d1_line;

  assign attr_rd_en  = pop || (stall && d1_valid_q);
  assign attr_rd_wr  = pop ? pop_wr : d1_wr_q;
  assign attr_rd_idx = pop ? pop_idx : d1_idx_q;

  svr_ram_1r1w #(
      .Words(NumRdTrk),
      .Width(AttrW)
  ) u_rd_attr_ram (
      .clk_i    (clk_i),
      .rd_en_i  (attr_rd_en && !attr_rd_wr),
      .rd_addr_i(attr_rd_idx),
      .rd_data_o(rd_attr),
      .wr_en_i  (rd_alloc_i),
      .wr_addr_i(rd_alloc_idx_i),
      .wr_data_i({rd_alloc_region_i, rd_alloc_line_i})
  );

  svr_ram_1r1w #(
      .Words(NumWrTrk),
      .Width(AttrW)
  ) u_wr_attr_ram (
      .clk_i    (clk_i),
      .rd_en_i  (attr_rd_en && attr_rd_wr),
      .rd_addr_i(WrTrkW'(attr_rd_idx)),
      .rd_data_o(wr_attr),
      .wr_en_i  (wr_alloc_i),
      .wr_addr_i(wr_alloc_idx_i),
      .wr_data_i({wr_alloc_region_i, wr_alloc_line_i})
  );

  assign {d1_region, d1_line} = d1_wr_q ? wr_attr : rd_attr;

  // ==========================================================================
  // Check and translate stage: hold, range, operation, credit, addresses
  // ==========================================================================
  logic [RdTrkW-1:0] d2_idx_q;
  logic [RegionW-1:0] d2_region_q;
  logic [HostLineW-1:0] d2_line_q;
  svr_prio_e d2_prio_q;
  logic d2_partial_q;
  logic d2_merged_q;
  logic [NumWrTrk-1:0] merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= 1'b0;
    end else if (!stall) begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall && d1_valid_q) begin
      d2_wr_q      <= d1_wr_q;
      d2_two_q     <= d1_two_q;
      d2_idx_q     <= d1_idx_q;
      d2_part_q    <= d1_part_q;
      d2_prio_q    <= d1_prio_q;
      d2_region_q  <= d1_region;
      d2_line_q    <= d1_line;
      d2_partial_q <= wr_partial_i[WrTrkW'(d1_idx_q)];
    end
  end

  svr_region_t d2_entry;
  logic [HostPageW-1:0] d2_page;
  logic d2_in_range;
  logic d2_held;
  logic d2_short;
  logic d2_go;
  logic [PageIdxW-1:0] d2_page_idx;
  svr_lop_e d2_op;
  svr_lop_t d2_lop;

  assign d2_entry    = region_i[d2_region_q];
  assign d2_page     = d2_line_q[HostLineW-1:LineIdxW];
  assign d2_in_range = d2_entry.en && (d2_page >= d2_entry.base) && (d2_page <= d2_entry.limit);
  assign d2_held     = hold_i[d2_region_q];
  assign d2_page_idx = PageIdxW'(d2_page - d2_entry.base);
  assign d2_go       = d2_valid_q && !stall && !d2_held && d2_in_range && !d2_short;

  // An operation stalled here can outlast a whole region commit, so its
  // merged bit is cleared under the hold as well.
  always_ff @(posedge clk_i) begin
    if (!stall && d1_valid_q) begin
      d2_merged_q <= merged_q[WrTrkW'(d1_idx_q)];
    end else if (d2_held) begin
      d2_merged_q <= 1'b0;
    end
  end

  always_comb begin
    if (!d2_wr_q) begin
      d2_op = LopRead;
    end else if (d2_partial_q && !d2_merged_q && d2_entry.mode != ModeBypass) begin
      d2_op = LopMerge;
    end else begin
      d2_op = LopWrite;
    end
  end

  // The DRAM addresses add the page to the entry's bases directly, so no
  // separate translate stage is needed.
  always_comb begin
    d2_lop.op = d2_op;
    d2_lop.trk = d2_idx_q;
    d2_lop.part = d2_part_q;
    d2_lop.prio = d2_prio_q;
    d2_lop.mode = d2_entry.mode;
    d2_lop.region = d2_region_q;
    d2_lop.page = d2_page_idx;
    d2_lop.line = d2_line_q[LineIdxW-1:0];
    d2_lop.mem_line = {
      d2_entry.frame_base + MemFrameW'(d2_page) - MemFrameW'(d2_entry.base), d2_line_q[LineIdxW-1:0]
    };
    d2_lop.desc_line = {d2_entry.desc_base, {LineIdxW{1'b0}}} + MemLineW'(d2_page)
                     - MemLineW'(d2_entry.base);
    d2_lop.partial = d2_op == LopWrite && d2_partial_q && !d2_merged_q;
  end

  // A tiered write granted with one credit goes back to its list
  assign d2_short         = d2_op == LopWrite && d2_entry.mode == ModeTiered && !d2_two_q;

  assign credit_take      = d2_go && d2_op == LopWrite;
  assign credit_take_cnt  = d2_entry.mode == ModeTiered ? 2'd2 : 2'd1;
  assign credit_take_part = d2_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_two_q <= '0;
    end else if (credit_take) begin
      wr_two_q[WrTrkW'(d2_idx_q)] <= credit_take_cnt[1];
    end
  end

  assign held_rd_o = d2_valid_q && !stall && d2_held && !d2_wr_q;
  assign held_wr_o = d2_valid_q && !stall && d2_wr_q && (d2_held || (d2_in_range && d2_short));
  assign held_idx_o = d2_idx_q;
  assign decerr_rd_o = d2_valid_q && !stall && !d2_held && !d2_in_range && !d2_wr_q;
  assign decerr_wr_o = d2_valid_q && !stall && !d2_held && !d2_in_range && d2_wr_q;
  assign decerr_idx_o = d2_idx_q;

  // Merged bits are cleared while the region is held, because the merge
  // read was made under the old entry. After the commit the write merges
  // again, or goes out as a bypass partial write with its own strobes.
  logic [NumWrTrk-1:0] wr_region_held;

  always_comb begin
    for (int unsigned t = 0; t < NumWrTrk; t++) begin
      wr_region_held[t] = hold_i[wr_region_i[t]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q <= '0;
    end else begin
      merged_q <= (merged_q | wr_merged_set_i) & ~wr_region_held;
      if (wr_alloc_i) begin
        merged_q[wr_alloc_idx_i] <= 1'b0;
      end
    end
  end

  // A line held for a region commit that falls outside the new entry is
  // answered DECERR here, and logged like an admission DECERR.
  logic err_valid_q;
  svr_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= decerr_rd_o || decerr_wr_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decerr_rd_o || decerr_wr_o) begin
      err_q.code   <= ErrDecerr;
      err_q.part   <= d2_part_q;
      err_q.region <= d2_region_q;
      err_q.addr   <= {d2_line_q, {LineOffW{1'b0}}};
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ==========================================================================
  // Output register
  // ==========================================================================
  svr_lop_t out_op_q;
  logic out_merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!stall) begin
      out_valid_q <= d2_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_go) begin
      out_op_q     <= d2_lop;
      out_merged_q <= d2_merged_q;
    end
  end

  // The buffers are read as the operation enters the output register, and
  // read again every stalled cycle so the data stays with it.
  assign buf_rd_en_o   = stall || d2_go;
  assign buf_rd_addr_o = stall ? WrTrkW'(out_op_q.trk) : WrTrkW'(d2_idx_q);

  always_comb begin
    lcmp_wdata_o.strb = '0;
    lcmp_wdata_o.data = '0;
    if (out_op_q.op == LopWrite) begin
      if (out_merged_q) begin
        lcmp_wdata_o.strb = '1;
        for (int unsigned b = 0; b < HostStrbW; b++) begin
          lcmp_wdata_o.data[b*8+:8] = buf_strb_i[b] ? buf_data_i[b*8+:8] : merge_data_i[b*8+:8];
        end
      end else begin
        lcmp_wdata_o.strb = buf_strb_i;
        lcmp_wdata_o.data = buf_data_i;
      end
    end
  end

  assign lcmp_valid_o = out_valid_q;
  assign lcmp_op_o    = out_op_q;

  // ==========================================================================
  // In-flight operations per region
  // ==========================================================================
  // One count per region. An operation leaving the check stage is counted a
  // cycle later and marks its region busy beside the count meanwhile, which
  // keeps the range compare off the counter.
  localparam int unsigned FlightW = RdTrkW + 1;

  logic [NumRdTrk-1:0] rd_flight_q;
  logic [NumWrTrk-1:0] wr_flight_q;
  logic [NumRdTrk-1:0] rd_flight_d;
  logic [NumWrTrk-1:0] wr_flight_d;
  logic [1:0] rd_end;
  logic [1:0][RegionW-1:0] rd_end_region;
  logic [2:0] wr_end;
  logic [2:0][RegionW-1:0] wr_end_region;
  logic go_q;
  logic [RegionW-1:0] go_region_q;
  logic [NumRegion-1:0][FlightW-1:0] flight_cnt_q;
  logic [NumRegion-1:0][FlightW-1:0] flight_cnt_d;
  logic [NumRegion-1:0] busy_q;
  logic [NumRegion-1:0] busy_d;

  always_comb begin
    rd_flight_d = rd_flight_q;
    wr_flight_d = wr_flight_q;
    for (int unsigned k = 0; k < 2; k++) begin
      rd_end[k]        = rd_end_valid_i[k] && rd_flight_q[rd_end_idx_i[k]];
      rd_end_region[k] = rd_region_i[rd_end_idx_i[k]];
      if (rd_end_valid_i[k]) begin
        rd_flight_d[rd_end_idx_i[k]] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < 3; k++) begin
      wr_end[k]        = wr_end_valid_i[k] && wr_flight_q[wr_end_idx_i[k]];
      wr_end_region[k] = wr_region_i[wr_end_idx_i[k]];
      if (wr_end_valid_i[k]) begin
        wr_flight_d[wr_end_idx_i[k]] = 1'b0;
      end
    end
    if (d2_go && d2_wr_q) begin
      wr_flight_d[WrTrkW'(d2_idx_q)] = 1'b1;
    end
    if (d2_go && !d2_wr_q) begin
      rd_flight_d[d2_idx_q] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < NumRegion; n++) begin
      flight_cnt_d[n] = flight_cnt_q[n] + FlightW'(go_q && go_region_q == RegionW'(n));
      for (int unsigned k = 0; k < 2; k++) begin
        flight_cnt_d[n] = flight_cnt_d[n] - FlightW'(rd_end[k] && rd_end_region[k] == RegionW'(n));
      end
      for (int unsigned k = 0; k < 3; k++) begin
        flight_cnt_d[n] = flight_cnt_d[n] - FlightW'(wr_end[k] && wr_end_region[k] == RegionW'(n));
      end
      busy_d[n] = flight_cnt_d[n] != '0 || (d2_go && d2_region_q == RegionW'(n));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_flight_q  <= '0;
      wr_flight_q  <= '0;
      go_q         <= 1'b0;
      go_region_q  <= '0;
      flight_cnt_q <= '0;
      busy_q       <= '0;
    end else begin
      rd_flight_q  <= rd_flight_d;
      wr_flight_q  <= wr_flight_d;
      go_q         <= d2_go;
      go_region_q  <= d2_region_q;
      flight_cnt_q <= flight_cnt_d;
      busy_q       <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // ==========================================================================
  // Read fences
  // ==========================================================================
  // Every host read in flight is counted in the epoch current at its
  // dispatch. A fence closes the current epoch and is done when that
  // epoch's count drains. Requests that arrive while a fence is open wait
  // together for the next one, which closes the epoch they arrived in.
  //
  // A read refused by svr_mdc has read nothing. It leaves its epoch at the
  // NACK and joins the current one at its next dispatch, so that a refused
  // read parked behind a region hold cannot keep a fence open.
  logic [NumRdTrk-1:0] rd_epoch_q;
  logic [1:0][RdTrkW:0] epoch_cnt_q;
  logic epoch_q;
  logic fence_active_q;
  logic fence_epoch_q;
  logic [NumEng-1:0] fence_eng_q;
  logic [NumEng-1:0] fence_queued_q;
  logic [NumEng-1:0] fence_done_q;
  logic count_up;
  logic fence_drained;
  logic [NumEng-1:0] fence_next;

  assign count_up      = d2_go && !d2_wr_q;
  assign fence_drained = fence_active_q && epoch_cnt_q[fence_epoch_q] == '0;
  assign fence_next    = fence_queued_q | fence_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_epoch_q     <= '0;
      epoch_cnt_q    <= '0;
      epoch_q        <= 1'b0;
      fence_active_q <= 1'b0;
      fence_epoch_q  <= 1'b0;
      fence_eng_q    <= '0;
      fence_queued_q <= '0;
      fence_done_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        epoch_cnt_q[e] <= epoch_cnt_q[e]
                        + (RdTrkW + 1)'(count_up && epoch_q == e[0])
                        - (RdTrkW + 1)'(rd_end[0] && rd_epoch_q[rd_end_idx_i[0]] == e[0])
                        - (RdTrkW + 1)'(rd_end[1] && rd_epoch_q[rd_end_idx_i[1]] == e[0]);
      end
      if (count_up) begin
        rd_epoch_q[d2_idx_q] <= epoch_q;
      end

      fence_done_q <= fence_drained ? fence_eng_q : '0;
      if (fence_drained) begin
        fence_active_q <= fence_next != '0;
        fence_eng_q    <= fence_next;
        fence_queued_q <= '0;
        if (fence_next != '0) begin
          fence_epoch_q <= epoch_q;
          epoch_q       <= !epoch_q;
        end
      end else if (fence_req_i != '0 && !fence_active_q) begin
        fence_active_q <= 1'b1;
        fence_eng_q    <= fence_req_i;
        fence_epoch_q  <= epoch_q;
        epoch_q        <= !epoch_q;
      end else begin
        fence_queued_q <= fence_queued_q | fence_req_i;
      end
    end
  end

  assign fence_done_o = fence_done_q;

endmodule
