// ============================================================================
// svr_mdc_int.sv : walk, page clear, poison and write-back error ops
// ============================================================================

module svr_mdc_int
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host write responses
    input logic     msch_wr_valid_i,
    input svr_dwr_t msch_wr_i,

    // write-back errors
    input  logic                wb_err_valid_i,
    input  logic [  MdcWbW-1:0] wb_err_idx_i,
    input  logic [MemLineW-1:0] wb_err_line_i,
    input  logic                wb_err_logged_i,
    output logic                wb_err_ack_o,
    output logic [  MdcWbW-1:0] wb_err_ack_idx_o,
    input  logic                wb_walk_busy_i,

    // svr_csr
    input  logic                csr_mdc_walk_req_i,
    input  logic                csr_mdc_walk_inval_i,
    input  logic [MemLineW-1:0] csr_mdc_walk_lo_i,
    input  logic [MemLineW-1:0] csr_mdc_walk_hi_i,
    output logic                mdc_csr_walk_done_o,
    input  logic                run_i,
    input  logic                csr_mdc_clear_valid_i,
    output logic                csr_mdc_clear_ready_o,
    input  logic [MemLineW-1:0] csr_mdc_clear_line_i,
    input  svr_mode_e           csr_mdc_clear_mode_i,
    output logic                mdc_csr_clear_done_o,
    output logic                mdc_csr_clear_fail_o,

    // issue and hit stage result
    output logic      int_valid_o,
    output mdc_req_t  int_req_o,
    input  logic      int_take_i,
    input  mdc_ires_t int_res_i,
    input  logic      clear_applied_i,

    // walk range for the hit stage
    output logic                walk_inval_o,
    output logic [MemLineW-1:0] walk_lo_o,
    output logic [MemLineW-1:0] walk_hi_o,
    output logic [ MdcWays-1:0] walk_mask_o
);

  localparam int unsigned NumIntSrc = 4;

  typedef enum logic [1:0] {
    SrcWbErr  = 2'd0,
    SrcPoison = 2'd1,
    SrcClear  = 2'd2,
    SrcWalk   = 2'd3
  } int_src_e;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkSets  = 2'd1,
    WalkDrain = 2'd2,
    WalkDone  = 2'd3
  } walk_state_e;

  // ==========================================================================
  // Poison queue
  // ==========================================================================
  // At most 56 host writes are outstanding downstream, so 64 entries never
  // overflow.
  typedef struct packed {
    logic                managed;
    logic [PartW-1:0]    part;
    logic [RegionW-1:0]  region;
    logic [PageIdxW-1:0] page;
    logic [LineIdxW-1:0] line;
    logic [MemLineW-1:0] desc_line;
  } poison_t;

  logic                                    poison_push;
  /* verilator lint_off UNUSEDSIGNAL */  // room and level are not needed, see above
  logic                                    poison_room;
  logic       [$clog2(MdcPoisonNum+1)-1:0] poison_count;
  /* verilator lint_on UNUSEDSIGNAL */
  poison_t                                 poison_in;
  logic                                    poison_valid;
  logic                                    poison_pop;
  poison_t                                 poison_out;
  svr_wrctx_t                              wr_ctx;

  assign wr_ctx = svr_wrctx_t'(msch_wr_i.ctx);
  assign poison_push         = msch_wr_valid_i && msch_wr_i.tag.src == SrcHostWr &&
                               msch_wr_i.resp != RespOkay;
  assign poison_in.managed   = wr_ctx.managed;
  assign poison_in.part      = wr_ctx.part;
  assign poison_in.region    = wr_ctx.region;
  assign poison_in.page      = wr_ctx.page;
  assign poison_in.line      = wr_ctx.line;
  assign poison_in.desc_line = wr_ctx.desc_line;

  svr_fifo #(
      .Width($bits(poison_t)),
      .Depth(MdcPoisonNum)
  ) u_poison (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (poison_push),
      .in_ready_o (poison_room),
      .in_data_i  (poison_in),
      .out_valid_o(poison_valid),
      .out_ready_i(poison_pop),
      .out_data_o (poison_out),
      .count_o    (poison_count)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  logic                       busy_q;  // an op is between issue and hit stage
  mdc_ires_t                  res_q;  // hit stage result, a cycle later
  int_src_e                   src_q;
  logic                       skip_valid_q;
  int_src_e                   skip_src_q;
  logic        [  MdcWbW-1:0] wb_idx_q;
  logic                       clear_q;  // clear request held
  logic                       clear_wait_q;  // accepted, waiting for the modify slot
  logic        [MemLineW-1:0] clear_line_q;
  logic                       clear_tiered_q;
  logic                       clear_fail_q;
  logic        [ TryCntW-1:0] poison_tries_q;  // fetches started for the queue head
  logic        [ TryCntW-1:0] clear_tries_q;
  walk_state_e                walk_q;
  logic        [ MdcSetW-1:0] walk_set_q;
  logic                       walk_inval_q;
  logic        [MemLineW-1:0] walk_lo_q;
  logic        [MemLineW-1:0] walk_hi_q;
  logic        [ MdcWays-1:0] walk_mask_q;  // ways dirty when the walk reached the set
  logic                       walk_done_q;
  logic                       clear_done_q;

  logic                       want_wb;
  logic                       want_poison;
  logic                       want_clear;
  logic                       want_walk;
  int_src_e                   src;
  logic                       done;

  assign want_wb     = wb_err_valid_i;
  assign want_poison = poison_valid;
  assign want_clear  = clear_q && !clear_wait_q;
  assign want_walk   = walk_q == WalkSets;

  // A source whose op was just retried waits one turn while another source
  // has work, so a write-back error that finds its set full does not
  // starve the walk or a page clear.
  always_comb begin
    logic [NumIntSrc-1:0] want;
    want = {want_walk, want_clear, want_poison, want_wb};
    if (skip_valid_q && (want & ~(NumIntSrc'(1) << skip_src_q)) != '0) begin
      want[skip_src_q] = 1'b0;
    end
    src = SrcWalk;
    if (want[SrcWbErr]) begin
      src = SrcWbErr;
    end else if (want[SrcPoison]) begin
      src = SrcPoison;
    end else if (want[SrcClear]) begin
      src = SrcClear;
    end
  end

  assign int_valid_o = !busy_q && (want_wb || want_poison || want_clear || want_walk);

  always_comb begin
    int_req_o = '0;
    unique case (src)
      SrcWbErr: begin
        int_req_o.kind              = KindWbErr;
        int_req_o.wb                = wb_err_idx_i;
        int_req_o.again             = wb_err_logged_i;
        int_req_o.cop.lop.desc_line = wb_err_line_i;
      end
      SrcPoison: begin
        int_req_o.kind              = KindPoison;
        int_req_o.last              = poison_tries_q == TryCntW'(PoisonFetches);
        int_req_o.cop.lop.op        = LopPoison;
        int_req_o.cop.lop.mode      = poison_out.managed ? ModeCip : ModeBypass;
        int_req_o.cop.lop.part      = poison_out.part;
        int_req_o.cop.lop.region    = poison_out.region;
        int_req_o.cop.lop.page      = poison_out.page;
        int_req_o.cop.lop.line      = poison_out.line;
        int_req_o.cop.lop.desc_line = poison_out.desc_line;
      end
      SrcClear: begin
        int_req_o.kind              = KindClear;
        int_req_o.tiered            = clear_tiered_q;
        int_req_o.last              = clear_tries_q == TryCntW'(PoisonFetches);
        int_req_o.cop.lop.op        = LopClear;
        int_req_o.cop.lop.mode      = clear_tiered_q ? ModeTiered : ModeCip;
        int_req_o.cop.lop.desc_line = clear_line_q;
      end
      SrcWalk: begin
        int_req_o.kind              = KindWalk;
        int_req_o.cop.lop.desc_line = MemLineW'(walk_set_q);
      end
    endcase
  end

  assign done             = res_q.valid && !res_q.retry;
  assign wb_err_ack_o     = done && src_q == SrcWbErr;
  assign wb_err_ack_idx_o = wb_idx_q;
  assign poison_pop       = done && src_q == SrcPoison;

  // ==========================================================================
  // Issue tracking
  // ==========================================================================
  // The hit stage result is registered before it moves any queue, to keep
  // the hit stage decision off the queue pointers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q <= '0;
    end else begin
      res_q <= int_res_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      src_q        <= SrcWalk;
      wb_idx_q     <= '0;
      skip_valid_q <= 1'b0;
      skip_src_q   <= SrcWalk;
    end else begin
      if (int_take_i) begin
        busy_q   <= 1'b1;
        src_q    <= src;
        wb_idx_q <= wb_err_idx_i;
      end else if (res_q.valid) begin
        busy_q <= 1'b0;
      end
      if (res_q.valid) begin
        skip_valid_q <= res_q.retry;
        skip_src_q   <= src_q;
      end
    end
  end

  // ==========================================================================
  // Page clear
  // ==========================================================================
  // A clear that gives up (fetch failed every time, or every way of its set
  // pinned for an error) ends with done and fail together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q       <= 1'b0;
      clear_wait_q  <= 1'b0;
      clear_done_q  <= 1'b0;
      clear_fail_q  <= 1'b0;
      clear_tries_q <= '0;
    end else begin
      clear_done_q <= clear_applied_i || (done && src_q == SrcClear && res_q.quit);
      clear_fail_q <= done && src_q == SrcClear && res_q.quit;
      if (csr_mdc_clear_valid_i && csr_mdc_clear_ready_o) begin
        clear_q       <= 1'b1;
        clear_tries_q <= '0;
      end
      if (res_q.valid && src_q == SrcClear && res_q.fetch) begin
        clear_tries_q <= clear_tries_q + 1'b1;
      end
      if (done && src_q == SrcClear && !res_q.quit) begin
        clear_wait_q <= 1'b1;
      end
      if (clear_applied_i || (done && src_q == SrcClear && res_q.quit)) begin
        clear_q      <= 1'b0;
        clear_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_mdc_clear_valid_i && csr_mdc_clear_ready_o) begin
      clear_line_q   <= csr_mdc_clear_line_i;
      clear_tiered_q <= csr_mdc_clear_mode_i == ModeTiered;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_tries_q <= '0;
    end else if (poison_pop) begin
      poison_tries_q <= '0;
    end else if (res_q.valid && src_q == SrcPoison && res_q.fetch) begin
      poison_tries_q <= poison_tries_q + 1'b1;
    end
  end

  assign csr_mdc_clear_ready_o = run_i && !clear_q;
  assign mdc_csr_clear_done_o  = clear_done_q;
  assign mdc_csr_clear_fail_o  = clear_fail_q;

  // ==========================================================================
  // Walk
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= WalkIdle;
      walk_set_q   <= '0;
      walk_done_q  <= 1'b0;
      walk_inval_q <= 1'b0;
      walk_lo_q    <= '0;
      walk_hi_q    <= '0;
      walk_mask_q  <= '1;
    end else begin
      walk_done_q <= 1'b0;
      unique case (walk_q)
        WalkIdle: begin
          if (csr_mdc_walk_req_i) begin
            walk_q       <= WalkSets;
            walk_set_q   <= '0;
            walk_mask_q  <= '1;
            walk_inval_q <= csr_mdc_walk_inval_i;
            walk_lo_q    <= csr_mdc_walk_lo_i;
            walk_hi_q    <= csr_mdc_walk_hi_i;
          end
        end
        // Each set is passed once: only the ways found in its first look are
        // written, so a write stream to the set cannot hold the walk there.
        WalkSets: begin
          if (done && src_q == SrcWalk && res_q.more) begin
            walk_mask_q <= res_q.left;
          end else if (done && src_q == SrcWalk) begin
            walk_set_q  <= walk_set_q + 1'b1;
            walk_mask_q <= '1;
            if (walk_set_q == MdcSetW'(MdcSets - 1)) begin
              walk_q <= WalkDrain;
            end
          end
        end
        WalkDrain: begin
          if (!wb_walk_busy_i) begin
            walk_q      <= WalkDone;
            walk_done_q <= 1'b1;
          end
        end
        WalkDone: begin
          if (!csr_mdc_walk_req_i) begin
            walk_q <= WalkIdle;
          end
        end
      endcase
    end
  end

  assign mdc_csr_walk_done_o = walk_done_q;
  assign walk_inval_o        = walk_inval_q;
  assign walk_lo_o           = walk_lo_q;
  assign walk_hi_o           = walk_hi_q;
  assign walk_mask_o         = walk_mask_q;

endmodule
