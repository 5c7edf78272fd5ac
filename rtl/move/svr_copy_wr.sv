// ============================================================================
// svr_copy_wr.sv : destination write queue and scheduler lane
// ============================================================================

module svr_copy_wr
  import svr_pkg::*;
  import svr_copy_pkg::*;
#(
    parameter int unsigned Eng = EngTier
) (
    input logic clk_i,
    input logic rst_ni,

    // Move boundary: new epoch, error cleared
    input logic             move_i,
    input logic [PartW-1:0] part_i,

    // Beats from the packer
    input  logic           [1:0] push_i,
    input  svr_copy_beat_t [1:0] beat_i,
    output logic                 space_o,

    // Scheduler lane
    output logic       eng_msch_valid_o,
    input  logic       eng_msch_ready_i,
    output svr_dreq_t  eng_msch_req_o,
    output svr_wdata_t eng_msch_wdata_o,

    input logic     msch_wr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the engine, epoch and response are read
    input svr_dwr_t msch_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status of the current move
    output logic empty_o,
    output logic quiet_o,
    output logic err_o
);

  localparam svr_src_e Src = (Eng == EngTier) ? SrcTier : SrcRpk;
  localparam int unsigned OutW = $clog2(EngPostMax + 1);
  localparam int unsigned Depth = BeatQueueDepth;
  localparam int unsigned PtrW = BeatQueuePtrW;
  localparam int unsigned CntW = BeatQueueCntW;

  // ==========================================================================
  // Queue, two pushes a cycle
  // ==========================================================================
  svr_copy_beat_t [Depth-1:0] mem_q;
  logic           [ PtrW-1:0] wr_ptr_q;
  logic           [ PtrW-1:0] rd_ptr_q;
  logic           [ PtrW-1:0] second_ptr;
  logic           [ CntW-1:0] count_q;
  logic           [ CntW-1:0] pushes;
  logic                       pop;

  assign pushes  = CntW'(push_i[0]) + CntW'(push_i[1]);
  assign space_o = count_q <= CntW'(Depth - 2);
  assign second_ptr = push_i[0] ? wr_ptr_q + 1'b1 : wr_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(pushes);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + pushes - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      mem_q[wr_ptr_q] <= beat_i[0];
    end
    if (push_i[1]) begin
      mem_q[second_ptr] <= beat_i[1];
    end
  end

  // ==========================================================================
  // Lane: posted writes, at most EngPostMax unanswered
  // ==========================================================================
  // The scheduler frees its entry at the W handshake and answers on the
  // engine's own write ID in issue order, so only the count is kept here.
  logic           [ OutW-1:0] out_q;
  logic                       ans;
  logic                       epoch_q;
  logic                       err_q;
  logic           [PartW-1:0] part_q;
  svr_copy_beat_t             head;

  assign head             = mem_q[rd_ptr_q];
  assign ans              = msch_wr_valid_i && (msch_wr_i.tag.src == Src) &&
      (msch_wr_i.tag.idx[CopyIdxW-1-:EngW] == EngW'(Eng));

  assign eng_msch_valid_o = (count_q != '0) && (out_q < OutW'(EngPostMax));
  assign pop              = eng_msch_valid_o && eng_msch_ready_i;

  always_comb begin
    eng_msch_req_o         = '0;
    eng_msch_req_o.write   = 1'b1;
    eng_msch_req_o.addr    = head.addr;
    eng_msch_req_o.tag.src = Src;
    eng_msch_req_o.tag.idx[CopyIdxW-1-:EngW] = EngW'(Eng);
    eng_msch_req_o.ctx     = CtxW'({epoch_q, head.beat});
    eng_msch_req_o.prio    = PrioBg;
    eng_msch_req_o.part    = part_q;
  end

  assign eng_msch_wdata_o = head.wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      epoch_q <= 1'b0;
      err_q   <= 1'b0;
      part_q  <= '0;
    end else begin
      out_q <= out_q + OutW'(pop) - OutW'(ans);
      if (move_i) begin
        epoch_q <= !epoch_q;
        err_q   <= 1'b0;
        part_q  <= part_i;
      end else if (ans && msch_wr_i.ctx[EpochBit] == epoch_q &&
                   msch_wr_i.resp != RespOkay) begin
        err_q <= 1'b1;
      end
    end
  end

  assign empty_o = count_q == '0;
  assign quiet_o = (count_q == '0) && (out_q == '0);
  assign err_o   = err_q;

endmodule
