// ============================================================================
// svr_hif_haz_prop.sv : hazard-order properties of svr_hif_haz
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_hif_haz_prop
  import svr_pkg::*;
#(
    parameter int unsigned RarBound      = 2,
    parameter int unsigned ProgressBound = 3,
    parameter int unsigned RetireBound   = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // table inputs
    input logic                 ord_rd_valid_i,
    input logic [   RdTrkW-1:0] ord_rd_idx_i,
    input logic [HostLineW-1:0] ord_rd_line_i,
    input logic                 ord_rd_err_i,
    input logic                 ord_wr_valid_i,
    input logic [   WrTrkW-1:0] ord_wr_idx_i,
    input logic [HostLineW-1:0] ord_wr_line_i,
    input logic                 ord_wr_err_i,
    input logic [ NumRdTrk-1:0] comp_rd_i,
    input logic [ NumWrTrk-1:0] comp_wr_i,

    // table outputs
    input logic [NumRdTrk-1:0] rd_clear_o,
    input logic [NumWrTrk-1:0] wr_clear_o,
    input logic                rd_ret_valid_o,
    input logic [  RdTrkW-1:0] rd_ret_idx_o,
    input logic                wr_ret_valid_o,
    input logic [  WrTrkW-1:0] wr_ret_idx_o
);

  // Reads take operation numbers 0 to NumRdTrk-1, writes the numbers above
  localparam int unsigned NumOp = NumRdTrk + NumWrTrk;
  localparam int unsigned MaxBound = ProgressBound > RetireBound ? ProgressBound : RetireBound;
  localparam int unsigned CntW = $clog2(MaxBound + 2);

  // ==========================================================================
  // Events per operation
  // ==========================================================================
  logic [NumOp-1:0] is_write;
  logic [NumOp-1:0] order;
  logic [NumOp-1:0] order_err;
  logic [NumOp-1:0][HostLineW-1:0] order_line;
  logic [NumOp-1:0] complete;
  logic [NumOp-1:0] clear;
  logic [NumOp-1:0] retire;

  always_comb begin
    for (int unsigned k = 0; k < NumRdTrk; k++) begin
      is_write[k]   = 1'b0;
      order[k]      = ord_rd_valid_i && ord_rd_idx_i == RdTrkW'(k);
      order_err[k]  = ord_rd_err_i;
      order_line[k] = ord_rd_line_i;
      complete[k]   = comp_rd_i[k];
      clear[k]      = rd_clear_o[k];
      retire[k]     = rd_ret_valid_o && rd_ret_idx_o == RdTrkW'(k);
    end
    for (int unsigned k = 0; k < NumWrTrk; k++) begin
      is_write[NumRdTrk+k]   = 1'b1;
      order[NumRdTrk+k]      = ord_wr_valid_i && ord_wr_idx_i == WrTrkW'(k);
      order_err[NumRdTrk+k]  = ord_wr_err_i;
      order_line[NumRdTrk+k] = ord_wr_line_i;
      complete[NumRdTrk+k]   = comp_wr_i[k];
      clear[NumRdTrk+k]      = wr_clear_o[k];
      retire[NumRdTrk+k]     = wr_ret_valid_o && wr_ret_idx_o == WrTrkW'(k);
    end
  end

  // ==========================================================================
  // Ghost of every operation
  // ==========================================================================
  // An operation is busy from the cycle after its ordering until the cycle
  // after its retirement. older_q[x][k] is set when k was ordered before x,
  // and a read ordered in the same cycle as a write is the older one.
  logic [NumOp-1:0] busy_q;
  logic [NumOp-1:0] err_q;
  logic [NumOp-1:0] done_q;
  logic [NumOp-1:0] held_q;
  logic [NumOp-1:0][HostLineW-1:0] line_q;
  logic [NumOp-1:0][NumOp-1:0] older_q;

  logic [NumOp-1:0] live;
  logic [NumOp-1:0] open;
  logic [NumOp-1:0] blocked;
  logic [NumOp-1:0] write_ahead;
  logic [NumOp-1:0] line_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      err_q  <= '0;
      done_q <= '0;
      held_q <= '0;
      for (int unsigned x = 0; x < NumOp; x++) begin
        older_q[x] <= '0;
      end
    end else begin
      for (int unsigned x = 0; x < NumOp; x++) begin
        if (retire[x]) begin
          busy_q[x] <= 1'b0;
        end
        if (complete[x]) begin
          done_q[x] <= 1'b1;
        end
        if (live[x] && blocked[x]) begin
          held_q[x] <= 1'b1;
        end
        if (order[x]) begin
          busy_q[x] <= 1'b1;
          err_q[x]  <= order_err[x];
          done_q[x] <= order_err[x];
          held_q[x] <= 1'b0;
        end
        for (int unsigned k = 0; k < NumOp; k++) begin
          if (order[x]) begin
            older_q[x][k] <= busy_q[k] || (order[k] && !is_write[k] && is_write[x]);
          end else if (order[k]) begin
            older_q[x][k] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < NumOp; x++) begin
      if (order[x]) begin
        line_q[x] <= order_line[x];
      end
    end
  end

  // Older operations on the same line: conflicting and incomplete (blocked),
  // unretired writes (write_ahead) and any unretired one (line_ahead)
  always_comb begin
    live    = busy_q & ~err_q;
    open    = busy_q & ~done_q;
    blocked = '0;
    write_ahead = '0;
    line_ahead = '0;
    for (int unsigned x = 0; x < NumOp; x++) begin
      for (int unsigned k = 0; k < NumOp; k++) begin
        if (k != x && older_q[x][k] && line_q[k] == line_q[x]) begin
          if (open[k] && (is_write[x] || is_write[k])) begin
            blocked[x] = 1'b1;
          end
          if (live[k] && is_write[k]) begin
            write_ahead[x] = 1'b1;
          end
          if (live[k]) begin
            line_ahead[x] = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================
  // Each counts the cycles in which an operation could already have moved
  // on and did not, and saturates at its bound.
  logic [NumOp-1:0] rar_ready;
  logic [NumOp-1:0] release_ready;
  logic [NumOp-1:0] retire_ready;
  logic [NumOp-1:0][CntW-1:0] rar_wait_q;
  logic [NumOp-1:0][CntW-1:0] release_wait_q;
  logic [NumOp-1:0][CntW-1:0] retire_wait_q;

  assign rar_ready     = live & ~is_write & ~write_ahead & ~clear;
  assign release_ready = live & ~blocked & ~clear;
  assign retire_ready  = busy_q & done_q & (err_q | ~line_ahead) & ~retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rar_wait_q     <= '0;
      release_wait_q <= '0;
      retire_wait_q  <= '0;
    end else begin
      for (int unsigned x = 0; x < NumOp; x++) begin
        if (order[x]) begin
          rar_wait_q[x]     <= '0;
          release_wait_q[x] <= '0;
          retire_wait_q[x]  <= '0;
        end else begin
          if (rar_ready[x] && rar_wait_q[x] < CntW'(RarBound)) begin
            rar_wait_q[x] <= rar_wait_q[x] + 1'b1;
          end
          if (release_ready[x] && release_wait_q[x] < CntW'(ProgressBound)) begin
            release_wait_q[x] <= release_wait_q[x] + 1'b1;
          end
          if (retire_ready[x] && retire_wait_q[x] < CntW'(RetireBound)) begin
            retire_wait_q[x] <= retire_wait_q[x] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Input protocol
  // ==========================================================================
  // A tracker is ordered only when free. An operation completes once, only
  // after its release, and an operation answered with an error at ordering
  // never completes again.
  logic rd_order_busy;
  logic wr_order_busy;
  logic [NumOp-1:0] bad_complete;

  assign rd_order_busy = |(order[NumRdTrk-1:0] & busy_q[NumRdTrk-1:0]);
  assign wr_order_busy = |(order[NumOp-1:NumRdTrk] & busy_q[NumOp-1:NumRdTrk]);
  assign bad_complete  = complete & ~(live & clear & ~done_q);

`ifdef SVR_FORMAL
  u_rd_order_free :
  assume property (@(posedge clk_i) !rst_ni || !rd_order_busy);

  u_wr_order_free :
  assume property (@(posedge clk_i) !rst_ni || !wr_order_busy);

  for (genvar x = 0; x < NumOp; x++) begin : g_complete
    u_complete_released :
    assume property (@(posedge clk_i) !rst_ni || !bad_complete[x]);
  end
`else
  u_rd_order_free_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ord_rd_valid_i |-> !rd_order_busy);

  u_wr_order_free_sva :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ord_wr_valid_i |-> !wr_order_busy);

  for (genvar x = 0; x < NumOp; x++) begin : g_complete_sva
    u_complete_released_sva :
    assume property (@(posedge clk_i) disable iff (!rst_ni) complete[x] |-> !bad_complete[x]);
  end
`endif

  // ==========================================================================
  // Proof form: one clocked expression each
  // ==========================================================================
`ifdef SVR_FORMAL
  for (genvar x = 0; x < NumOp; x++) begin : g_prop
    // Released only once every older conflicting operation has completed
    a_order :
    assert property (@(posedge clk_i) !rst_ni || !(live[x] && clear[x] && blocked[x]));

    // A read with no unretired older write on its line does not wait
    a_rar_no_wait :
    assert property (@(posedge clk_i) !rst_ni
        || !(rar_ready[x] && rar_wait_q[x] >= CntW'(RarBound)));

    // Released within the bound once nothing older conflicts
    a_release_bound :
    assert property (@(posedge clk_i) !rst_ni
        || !(release_ready[x] && release_wait_q[x] >= CntW'(ProgressBound)));

    // Retires once, complete, and in order along its line
    a_retire_once :
    assert property (@(posedge clk_i) !rst_ni || !(retire[x] && !(busy_q[x] && done_q[x])));

    a_retire_in_order :
    assert property (@(posedge clk_i) !rst_ni || !(retire[x] && live[x] && line_ahead[x]));

    a_retire_bound :
    assert property (@(posedge clk_i) !rst_ni
        || !(retire_ready[x] && retire_wait_q[x] >= CntW'(RetireBound)));
  end
`else
  // ==========================================================================
  // Simulation form: the same rules as implications
  // ==========================================================================
  for (genvar x = 0; x < NumOp; x++) begin : g_prop_sva
    a_order_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live[x] && clear[x] |-> !blocked[x]);

    a_rar_no_wait_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rar_ready[x] |-> rar_wait_q[x] < CntW'(RarBound));

    a_release_bound_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_ready[x] |-> release_wait_q[x] < CntW'(ProgressBound));

    a_retire_once_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire[x] |-> busy_q[x] && done_q[x]);

    a_retire_in_order_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire[x] && live[x] |-> !line_ahead[x]);

    a_retire_bound_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_ready[x] |-> retire_wait_q[x] < CntW'(RetireBound));
  end
`endif

  // ==========================================================================
  // Scenarios the proof must reach
  // ==========================================================================
  // Per operation pair of classes: a read held by a write, a write held by a
  // read, a write held by a write, a read passing an incomplete older read,
  // and a held operation released. Bit 5 is a read and a write of one line
  // ordered together.
  localparam int unsigned NumScene = 6;

  logic [NumOp-1:0] rd_open_ahead;
  logic [NumOp-1:0] rd_held_by_wr;
  logic [NumOp-1:0] wr_held_by_rd;
  logic [NumOp-1:0] wr_held_by_wr;
  logic [NumScene-1:0] scene;

  always_comb begin
    rd_open_ahead = '0;
    rd_held_by_wr = '0;
    wr_held_by_rd = '0;
    wr_held_by_wr = '0;
    for (int unsigned x = 0; x < NumOp; x++) begin
      for (int unsigned k = 0; k < NumOp; k++) begin
        if (k != x && live[x] && older_q[x][k] && line_q[k] == line_q[x] && open[k]) begin
          rd_open_ahead[x] = rd_open_ahead[x] || (!is_write[x] && !is_write[k]);
          rd_held_by_wr[x] = rd_held_by_wr[x] || (!is_write[x] && is_write[k] && !clear[x]);
          wr_held_by_rd[x] = wr_held_by_rd[x] || (is_write[x] && !is_write[k] && !clear[x]);
          wr_held_by_wr[x] = wr_held_by_wr[x] || (is_write[x] && is_write[k] && !clear[x]);
        end
      end
    end
  end

  assign scene[0] = |rd_held_by_wr;
  assign scene[1] = |wr_held_by_rd;
  assign scene[2] = |wr_held_by_wr;
  assign scene[3] = |(rd_open_ahead & clear & ~is_write);
  assign scene[4] = |(live & held_q & clear);
  assign scene[5] = ord_rd_valid_i && ord_wr_valid_i && !ord_rd_err_i && !ord_wr_err_i
      && ord_rd_line_i == ord_wr_line_i;

  for (genvar s = 0; s < NumScene; s++) begin : g_scene
    c_scene :
    cover property (@(posedge clk_i) rst_ni && scene[s]);
  end

endmodule
