// ============================================================================
// tb_haz_sva.sv : random traffic against the hazard-order properties
// ============================================================================

module tb_haz_sva
  import svr_pkg::*;
#(
    parameter int unsigned RarBound      = 2,
    parameter int unsigned RetireBound   = (NumRdTrk > NumWrTrk ? NumRdTrk : NumWrTrk) - 1,
    parameter int unsigned ProgressBound = 3 + (NumRdTrk + NumWrTrk) * (RetireBound + 1)
);

  localparam int unsigned NumOp = NumRdTrk + NumWrTrk;
  localparam int unsigned NumLines = 4;
  localparam int unsigned NumScene = 6;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned cycles = 10000;
  int unsigned watchdog = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: haz_sva: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Table and properties
  // ==========================================================================
  logic                                ord_rd_valid;
  logic [   RdTrkW-1:0]                ord_rd_idx;
  logic [HostLineW-1:0]                ord_rd_line;
  logic                                ord_rd_err;
  logic                                ord_wr_valid;
  logic [   WrTrkW-1:0]                ord_wr_idx;
  logic [HostLineW-1:0]                ord_wr_line;
  logic                                ord_wr_err;
  logic [ NumRdTrk-1:0]                comp_rd;
  logic [ NumWrTrk-1:0]                comp_wr;
  logic [ NumRdTrk-1:0]                rd_clear;
  logic [ NumWrTrk-1:0]                wr_clear;
  logic                                rd_ret_valid;
  logic [   RdTrkW-1:0]                rd_ret_idx;
  logic                                wr_ret_valid;
  logic [   WrTrkW-1:0]                wr_ret_idx;
  logic [ NumRdTrk-1:0][HostLineW-1:0] rd_line;
  logic [ NumWrTrk-1:0][HostLineW-1:0] wr_line;

  svr_hif_haz u_haz (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ord_rd_valid_i(ord_rd_valid),
      .ord_rd_idx_i  (ord_rd_idx),
      .ord_rd_line_i (ord_rd_line),
      .ord_rd_err_i  (ord_rd_err),
      .ord_wr_valid_i(ord_wr_valid),
      .ord_wr_idx_i  (ord_wr_idx),
      .ord_wr_line_i (ord_wr_line),
      .ord_wr_err_i  (ord_wr_err),
      .comp_rd_i     (comp_rd),
      .comp_wr_i     (comp_wr),
      .rd_clear_o    (rd_clear),
      .wr_clear_o    (wr_clear),
      .rd_ret_valid_o(rd_ret_valid),
      .rd_ret_idx_o  (rd_ret_idx),
      .wr_ret_valid_o(wr_ret_valid),
      .wr_ret_idx_o  (wr_ret_idx),
      .rd_line_o     (rd_line),
      .wr_line_o     (wr_line)
  );

  svr_hif_haz_prop #(
      .RarBound     (RarBound),
      .ProgressBound(ProgressBound),
      .RetireBound  (RetireBound)
  ) u_prop (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ord_rd_valid_i(ord_rd_valid),
      .ord_rd_idx_i  (ord_rd_idx),
      .ord_rd_line_i (ord_rd_line),
      .ord_rd_err_i  (ord_rd_err),
      .ord_wr_valid_i(ord_wr_valid),
      .ord_wr_idx_i  (ord_wr_idx),
      .ord_wr_line_i (ord_wr_line),
      .ord_wr_err_i  (ord_wr_err),
      .comp_rd_i     (comp_rd),
      .comp_wr_i     (comp_wr),
      .rd_clear_o    (rd_clear),
      .wr_clear_o    (wr_clear),
      .rd_ret_valid_o(rd_ret_valid),
      .rd_ret_idx_o  (rd_ret_idx),
      .wr_ret_valid_o(wr_ret_valid),
      .wr_ret_idx_o  (wr_ret_idx)
  );

  // ==========================================================================
  // Driver state
  // ==========================================================================
  // Own copy of the tracker state, kept from the table's outputs, so that a
  // driver fault shows up as a failed assumption.
  bit [NumOp-1:0] busy;
  bit [NumOp-1:0] done;
  bit [NumOp-1:0] err;
  int unsigned ordered = 0;
  int unsigned retired = 0;
  int unsigned scene_hits[NumScene];
  int unsigned release_max = 0;
  int unsigned retire_max = 0;
  logic [NumLines-1:0][HostLineW-1:0] lines;
  int unsigned order_pct = 40;
  int unsigned comp_pct = 20;

  function automatic int pick_free(int unsigned base, int unsigned count);
    int unsigned start = $urandom_range(0, count - 1);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned k = (start + i) % count;
      if (!busy[base+k]) begin
        return int'(k);
      end
    end
    return -1;
  endfunction

  task automatic drive_idle();
    ord_rd_valid <= 1'b0;
    ord_rd_idx   <= '0;
    ord_rd_line  <= '0;
    ord_rd_err   <= 1'b0;
    ord_wr_valid <= 1'b0;
    ord_wr_idx   <= '0;
    ord_wr_line  <= '0;
    ord_wr_err   <= 1'b0;
    comp_rd      <= '0;
    comp_wr      <= '0;
  endtask

  // One cycle of traffic: orders to free trackers on a few shared lines and
  // completions of released operations after a random delay
  task automatic drive_cycle(bit allow_order);
    int rd_pick;
    int wr_pick;
    logic [NumOp-1:0] comp;

    rd_pick = allow_order && $urandom_range(0, 99) < order_pct ? pick_free(0, NumRdTrk) : -1;
    wr_pick = allow_order && $urandom_range(0, 99) < order_pct ? pick_free(NumRdTrk, NumWrTrk) : -1;
    ord_rd_valid <= rd_pick >= 0;
    ord_rd_idx   <= RdTrkW'(rd_pick);
    ord_rd_line  <= lines[$urandom_range(0, NumLines-1)];
    ord_rd_err   <= $urandom_range(0, 19) == 0;
    ord_wr_valid <= wr_pick >= 0;
    ord_wr_idx   <= WrTrkW'(wr_pick);
    ord_wr_line  <= lines[$urandom_range(0, NumLines-1)];
    ord_wr_err   <= $urandom_range(0, 19) == 0;

    comp = '0;
    for (int unsigned x = 0; x < NumOp; x++) begin
      bit released = x < NumRdTrk ? rd_clear[x] : wr_clear[x-NumRdTrk];
      if (busy[x] && !err[x] && !done[x] && released && $urandom_range(0, 99) < comp_pct) begin
        comp[x] = 1'b1;
      end
    end
    comp_rd <= comp[NumRdTrk-1:0];
    comp_wr <= comp[NumOp-1:NumRdTrk];
  endtask

  // Tracker state follows the same edge as the table
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_ret_valid) begin
        busy[rd_ret_idx] <= 1'b0;
      end
      if (wr_ret_valid) begin
        busy[NumRdTrk+32'(wr_ret_idx)] <= 1'b0;
      end
      for (int unsigned x = 0; x < NumOp; x++) begin
        if (x < NumRdTrk ? comp_rd[x] : comp_wr[x-NumRdTrk]) begin
          done[x] <= 1'b1;
        end
      end
      if (ord_rd_valid) begin
        busy[ord_rd_idx] <= 1'b1;
        err[ord_rd_idx]  <= ord_rd_err;
        done[ord_rd_idx] <= ord_rd_err;
      end
      if (ord_wr_valid) begin
        busy[NumRdTrk+32'(ord_wr_idx)] <= 1'b1;
        err[NumRdTrk+32'(ord_wr_idx)]  <= ord_wr_err;
        done[NumRdTrk+32'(ord_wr_idx)] <= ord_wr_err;
      end
      ordered <= ordered + 32'(ord_rd_valid) + 32'(ord_wr_valid);
      retired <= retired + 32'(rd_ret_valid) + 32'(wr_ret_valid);
      for (int unsigned s = 0; s < NumScene; s++) begin
        scene_hits[s] <= scene_hits[s] + 32'(u_prop.scene[s]);
      end
      // longest waits seen
      for (int unsigned x = 0; x < NumOp; x++) begin
        if (32'(u_prop.release_wait_q[x]) > release_max) begin
          release_max <= 32'(u_prop.release_wait_q[x]);
        end
        if (32'(u_prop.retire_wait_q[x]) > retire_max) begin
          retire_max <= 32'(u_prop.retire_wait_q[x]);
        end
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned seed;
    int unsigned drain;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($urandom(seed));
    watchdog = cycles + 20 * ProgressBound + 1000;
    busy = '0;
    done = '0;
    err = '0;
    for (int unsigned s = 0; s < NumScene; s++) begin
      scene_hits[s] = 0;
    end
    for (int unsigned l = 0; l < NumLines; l++) begin
      lines[l] = HostLineW'({$urandom, $urandom});
    end
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic phases: light, then heavy with slow completion
    for (int unsigned c = 0; c < cycles; c++) begin
      order_pct = c < cycles / 2 ? 30 : 90;
      comp_pct  = c < cycles / 2 ? 30 : 5;
      @(posedge clk);
      #1;
      drive_cycle(1'b1);
    end

    // Drain: every ordered operation must retire
    comp_pct = 50;
    drain = 0;
    while (busy != '0 && drain < 20 * ProgressBound + 500) begin
      @(posedge clk);
      #1;
      drive_cycle(1'b0);
      drain++;
    end
    @(posedge clk);
    #1;
    drive_idle();
    repeat (4) @(posedge clk);

    if (busy != '0) begin
      $display("TEST FAILED: haz_sva: %0d operations never retired", $countones(busy));
      $fatal(1);
    end
    if (retired != ordered) begin
      $display("TEST FAILED: haz_sva: %0d ordered, %0d retired", ordered, retired);
      $fatal(1);
    end
    for (int unsigned s = 0; s < NumScene; s++) begin
      if (scene_hits[s] == 0) begin
        $display("TEST FAILED: haz_sva: scene %0d never reached", s);
        $fatal(1);
      end
    end
    $display("haz_sva: %0d operations, scenes %p", ordered, scene_hits);
    $display("haz_sva: release wait %0d of %0d, retire wait %0d of %0d", release_max,
             ProgressBound, retire_max, RetireBound);
    $display("TEST PASSED: haz_sva");
    $finish;
  end

endmodule
