// ============================================================================
// svr_rpk.sv : repack requests and the repack copy engine
// ============================================================================

module svr_rpk
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input svr_region_t    [NumRegion-1:0] csr_rpk_region_i,
    input logic           [NumRegion-1:0] csr_rpk_region_hold_i,
    /* verilator lint_off UNUSEDSIGNAL */  // quotas act in svr_alloc, the repack needs none
    input svr_part_pool_t [  NumPart-1:0] csr_rpk_part_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                      mdc_rpk_req_valid_i,
    input  svr_rpkreq_t               mdc_rpk_req_i,
    output logic        [NumPart-1:0] rpk_mdc_capfail_o,
    output svr_pgref_t  [NumPart-1:0] rpk_mdc_capfail_pg_o,

    output logic      rpk_mdc_valid_o,
    input  logic      rpk_mdc_ready_i,
    output svr_eop_t  rpk_mdc_op_o,
    output svr_desc_t rpk_mdc_stage_o,
    input  logic      mdc_eng_rsp_valid_i,
    input  svr_ersp_t mdc_eng_rsp_i,

    input logic                ldec_eng_rd_valid_i,
    input svr_crd_t            ldec_eng_rd_i,
    input logic                ldec_eng_mark_valid_i,
    input logic     [EngW-1:0] ldec_eng_mark_i,

    output logic      rpk_alloc_req_valid_o,
    input  logic      rpk_alloc_req_ready_i,
    output svr_areq_t rpk_alloc_req_o,
    input  logic      alloc_rpk_rsp_valid_i,
    input  svr_arsp_t alloc_rpk_rsp_i,
    output logic      rpk_alloc_free_valid_o,
    input  logic      rpk_alloc_free_ready_i,
    output svr_free_t rpk_alloc_free_o,

    output logic rpk_hif_fence_req_o,
    input  logic hif_rpk_fence_done_i,

    input  logic [NumPart-1:0] qos_rpk_bg_ok_i,
    output logic               rpk_qos_start_valid_o,
    output logic [  PartW-1:0] rpk_qos_start_part_o,

    output logic       rpk_msch_valid_o,
    input  logic       rpk_msch_ready_i,
    output svr_dreq_t  rpk_msch_req_o,
    output svr_wdata_t rpk_msch_wdata_o,
    input  logic       msch_wr_valid_i,
    input  svr_dwr_t   msch_wr_i,

    output logic                     rpk_csr_err_valid_o,
    output svr_err_t                 rpk_csr_err_o,
    output logic     [NumRegion-1:0] rpk_csr_busy_o
);

  // ==========================================================================
  // Pending page per partition
  // ==========================================================================
  localparam int unsigned PageKeyW = RegionW + PageIdxW;

  logic        [  NumPart-1:0]                pend_q;
  svr_pgref_t  [  NumPart-1:0]                pend_pg_q;
  logic        [  NumPart-1:0][PageLines-1:0] pend_lines_q;
  logic        [  NumPart-1:0]                hold_q;
  svr_pgref_t  [  NumPart-1:0]                hold_pg_q;
  logic        [  NumPart-1:0]                capfail_q;
  svr_pgref_t  [  NumPart-1:0]                capfail_pg_q;

  logic                                       active_q;
  svr_pgref_t                                 active_pg_q;
  logic                                       saw_err_q;
  logic                                       saw_poison_q;

  logic                                       cmd_valid;
  logic                                       cmd_ready;
  svr_mvcmd_t                                 cmd;
  logic                                       done_valid;
  svr_mvdone_t                                done;
  logic                                       issue;
  logic        [  NumPart-1:0]                eligible;
  logic        [  NumPart-1:0]                pend_held;
  /* verilator lint_off UNUSEDSIGNAL */  // the index form of the grant is used
  logic        [  NumPart-1:0]                grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    PartW-1:0]                grant_idx;
  logic                                       grant_valid;
  logic                                       req_take;
  logic                                       req_freed;
  logic                                       req_issued;
  logic                                       req_join;
  logic        [    PartW-1:0]                req_part;
  logic        [PageLines-1:0]                req_line;
  logic        [  NumPart-1:0][ PageKeyW-1:0] last_key_q;
  logic        [ PageKeyW-1:0]                req_key;
  logic        [ PageKeyW-1:0]                pend_key;
  logic        [ PageKeyW-1:0]                last_key;
  logic                                       req_after;
  logic                                       pend_after;
  logic                                       req_sooner;

  assign req_part = mdc_rpk_req_i.pg.part;
  assign req_line = PageLines'(1) << mdc_rpk_req_i.line;
  // The slot that is issued in this cycle is free for a request of another
  // page. A request for the page being issued is dropped with its line.
  assign req_freed = issue && grant_idx == req_part;
  assign req_issued = req_freed && pend_pg_q[req_part] == mdc_rpk_req_i.pg;
  assign req_take = mdc_rpk_req_valid_i && (!pend_q[req_part] || req_freed || req_sooner) &&
      !(active_q && active_pg_q == mdc_rpk_req_i.pg) && !req_issued;

  // A request for the pending page adds its line, so that the repack makes
  // room for every write waiting on the page. Sized for the first write
  // alone, the others race for the new slots and one can lose every time.
  assign req_join = mdc_rpk_req_valid_i && pend_q[req_part] &&
      pend_pg_q[req_part] == mdc_rpk_req_i.pg && !req_freed;

  // ==========================================================================
  // Round-robin service of partitions with background tokens
  // ==========================================================================
  // A page of a held region stays pending until its region commit ends
  for (genvar part = 0; part < NumPart; part++) begin : g_held
    assign pend_held[part] = csr_rpk_region_hold_i[pend_pg_q[part].region];
  end

  assign eligible = pend_q & ~pend_held & qos_rpk_bg_ok_i;

  svr_rr_arb #(
      .N(NumPart)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .ack_i      (issue),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  svr_pgref_t  gnt_pg;
  /* verilator lint_off UNUSEDSIGNAL */  // only the descriptor base is used
  svr_region_t gnt_region;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gnt_pg = pend_pg_q[grant_idx];
  assign gnt_region = csr_rpk_region_i[gnt_pg.region];

  assign cmd_valid = grant_valid && !active_q;
  assign issue = cmd_valid && cmd_ready;
  assign cmd.kind = MoveRepack;
  assign cmd.hold = hold_q[grant_idx] && (hold_pg_q[grant_idx] == gnt_pg);
  assign cmd.pg = gnt_pg;
  assign cmd.desc_line = {gnt_region.desc_base, {LineIdxW{1'b0}}} + MemLineW'(gnt_pg.page);
  assign cmd.wait_lines = pend_lines_q[grant_idx];

  // ==========================================================================
  // Page order within a partition
  // ==========================================================================
  // A request displaces the pending page of its partition when its page
  // comes sooner after the page last issued there, so the pages of a
  // partition are repacked in circular page order. Served first come, the
  // slot went to the write that retried first after an issue, and one page
  // could lose it every time while other pages were repacked twice.
  assign req_key = {mdc_rpk_req_i.pg.region, mdc_rpk_req_i.pg.page};
  assign pend_key = {pend_pg_q[req_part].region, pend_pg_q[req_part].page};
  assign last_key = last_key_q[req_part];
  assign req_after = req_key > last_key;
  assign pend_after = pend_key > last_key;
  assign req_sooner = pend_q[req_part] && !req_freed &&
      ((req_after && !pend_after) || (req_after == pend_after && req_key < pend_key));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_key_q <= '0;
    end else if (issue) begin
      last_key_q[grant_idx] <= {gnt_pg.region, gnt_pg.page};
    end
  end

  // ==========================================================================
  // Outcome of the running repack
  // ==========================================================================
  logic             own_rsp;
  logic             commit_ok;
  logic [PartW-1:0] commit_part;
  logic             capacity;

  assign own_rsp = mdc_eng_rsp_valid_i && (mdc_eng_rsp_i.eng == EngW'(EngRpk));
  assign commit_ok   = mdc_eng_rsp_valid_i && (mdc_eng_rsp_i.op == LopCommit) &&
      (mdc_eng_rsp_i.status == EngOk);
  assign commit_part = own_rsp ? active_pg_q.part : mdc_eng_rsp_i.desc.part;

  // A repack that became a promotion and found no frame waits for a frame
  // under the sweep's rule, so only a compressed destination counts here
  assign capacity = (done.kind == MoveRepack) && ((done.status == MvNoSpace) ||
      (done.status == MvAborted && !saw_err_q && !saw_poison_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '0;
      pend_pg_q    <= '0;
      pend_lines_q <= '0;
      hold_q       <= '0;
      hold_pg_q    <= '0;
      capfail_q    <= '0;
      capfail_pg_q <= '0;
      active_q     <= 1'b0;
      active_pg_q  <= '0;
      saw_err_q    <= 1'b0;
      saw_poison_q <= 1'b0;
    end else begin
      if (issue) begin
        pend_q[grant_idx] <= 1'b0;
        active_q          <= 1'b1;
        active_pg_q       <= gnt_pg;
        saw_err_q         <= 1'b0;
        saw_poison_q      <= 1'b0;
        if (cmd.hold) begin
          hold_q[grant_idx] <= 1'b0;
        end
      end
      if (req_take) begin
        pend_q[req_part]       <= 1'b1;
        pend_pg_q[req_part]    <= mdc_rpk_req_i.pg;
        pend_lines_q[req_part] <= req_line;
      end
      if (req_join) begin
        pend_lines_q[req_part] <= pend_lines_q[req_part] | req_line;
      end
      if (rpk_csr_err_valid_o) begin
        saw_err_q <= 1'b1;
      end
      if (own_rsp && mdc_eng_rsp_i.op == LopCommit && mdc_eng_rsp_i.status == EngPoison) begin
        saw_poison_q <= 1'b1;
      end
      if (commit_ok) begin
        capfail_q[commit_part] <= 1'b0;
      end
      if (done_valid) begin
        active_q <= 1'b0;
        if (done.status == MvAborted || done.status == MvNoSpace) begin
          hold_q[done.pg.part]    <= 1'b1;
          hold_pg_q[done.pg.part] <= done.pg;
        end
        if (capacity) begin
          capfail_q[done.pg.part]    <= 1'b1;
          capfail_pg_q[done.pg.part] <= done.pg;
        end
      end
    end
  end

  assign rpk_mdc_capfail_o    = capfail_q;
  assign rpk_mdc_capfail_pg_o = capfail_pg_q;

  // ==========================================================================
  // Copy engine
  // ==========================================================================
  svr_copy #(
      .Eng(EngRpk)
  ) u_copy (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (cmd_valid),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd),
      .done_valid_o          (done_valid),
      .done_o                (done),
      .eng_mdc_valid_o       (rpk_mdc_valid_o),
      .eng_mdc_ready_i       (rpk_mdc_ready_i),
      .eng_mdc_op_o          (rpk_mdc_op_o),
      .eng_mdc_stage_o       (rpk_mdc_stage_o),
      .mdc_eng_rsp_valid_i   (mdc_eng_rsp_valid_i),
      .mdc_eng_rsp_i         (mdc_eng_rsp_i),
      .ldec_eng_rd_valid_i   (ldec_eng_rd_valid_i),
      .ldec_eng_rd_i         (ldec_eng_rd_i),
      .ldec_eng_mark_valid_i (ldec_eng_mark_valid_i),
      .ldec_eng_mark_i       (ldec_eng_mark_i),
      .eng_alloc_req_valid_o (rpk_alloc_req_valid_o),
      .eng_alloc_req_ready_i (rpk_alloc_req_ready_i),
      .eng_alloc_req_o       (rpk_alloc_req_o),
      .alloc_eng_rsp_valid_i (alloc_rpk_rsp_valid_i),
      .alloc_eng_rsp_i       (alloc_rpk_rsp_i),
      .eng_alloc_free_valid_o(rpk_alloc_free_valid_o),
      .eng_alloc_free_ready_i(rpk_alloc_free_ready_i),
      .eng_alloc_free_o      (rpk_alloc_free_o),
      .eng_hif_fence_req_o   (rpk_hif_fence_req_o),
      .hif_eng_fence_done_i  (hif_rpk_fence_done_i),
      .qos_eng_bg_ok_i       (qos_rpk_bg_ok_i),
      .eng_qos_start_valid_o (rpk_qos_start_valid_o),
      .eng_qos_start_part_o  (rpk_qos_start_part_o),
      .eng_msch_valid_o      (rpk_msch_valid_o),
      .eng_msch_ready_i      (rpk_msch_ready_i),
      .eng_msch_req_o        (rpk_msch_req_o),
      .eng_msch_wdata_o      (rpk_msch_wdata_o),
      .msch_wr_valid_i       (msch_wr_valid_i),
      .msch_wr_i             (msch_wr_i),
      .eng_err_valid_o       (rpk_csr_err_valid_o),
      .eng_err_o             (rpk_csr_err_o),
      .eng_busy_region_o     (rpk_csr_busy_o),
      .csr_eng_region_i      (csr_rpk_region_i)
  );

endmodule
