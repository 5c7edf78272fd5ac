// ============================================================================
// tb_common_cells.sv : random test of FIFO, arbiter and RAM wrappers
// ============================================================================

module tb_common_cells;

`ifdef SVR_ASAP7_MACROS
  localparam string TestName = "common_cells_asap7";
`else
  localparam string TestName = "common_cells";
`endif
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned DataW = 16;
  localparam int unsigned NumFifo = 3;
  localparam int unsigned ArbN = 5;
  localparam int unsigned ArbIdxW = $clog2(ArbN);
  localparam int unsigned RamWords = 256;
  localparam int unsigned RamWidth = 512;
  localparam int unsigned RfWords = 192;
  localparam int unsigned RfWidth = 576;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // FIFOs of depth 1, 3 and 4
  // ==========================================================================
  localparam int unsigned FifoDepth[NumFifo] = '{1, 3, 4};

  logic                    fifo_in_valid [NumFifo];
  logic                    fifo_in_ready [NumFifo];
  logic        [DataW-1:0] fifo_in_data  [NumFifo];
  logic                    fifo_out_valid[NumFifo];
  logic                    fifo_out_ready[NumFifo];
  logic        [DataW-1:0] fifo_out_data [NumFifo];
  int unsigned             fifo_count    [NumFifo];
  int unsigned             fifo_pushes   [NumFifo];
  int unsigned             fifo_full_pops[NumFifo];

  for (genvar f = 0; f < NumFifo; f++) begin : g_fifo
    localparam int unsigned Depth = FifoDepth[f];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic [CountW-1:0] count;

    svr_fifo #(
        .Width(DataW),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (fifo_in_valid[f]),
        .in_ready_o (fifo_in_ready[f]),
        .in_data_i  (fifo_in_data[f]),
        .out_valid_o(fifo_out_valid[f]),
        .out_ready_i(fifo_out_ready[f]),
        .out_data_o (fifo_out_data[f]),
        .count_o    (count)
    );

    assign fifo_count[f] = int'(count);
  end

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  logic [   ArbN-1:0] arb_req;
  logic               arb_ack;
  logic [   ArbN-1:0] arb_gnt;
  logic [ArbIdxW-1:0] arb_gnt_idx;
  logic               arb_gnt_valid;

  svr_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (arb_req),
      .ack_i      (arb_ack),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  // ==========================================================================
  // RAM wrappers
  // ==========================================================================
  logic                        ram_req;
  logic                        ram_we;
  logic [$clog2(RamWords)-1:0] ram_addr;
  logic [        RamWidth-1:0] ram_wdata;
  logic [        RamWidth-1:0] ram_rdata;
  logic                        rf_rd_en;
  logic [ $clog2(RfWords)-1:0] rf_rd_addr;
  logic [         RfWidth-1:0] rf_rd_data;
  logic                        rf_wr_en;
  logic [ $clog2(RfWords)-1:0] rf_wr_addr;
  logic [         RfWidth-1:0] rf_wr_data;

  svr_ram_1p #(
      .Words(RamWords),
      .Width(RamWidth)
  ) u_ram (
      .clk_i  (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  svr_ram_1r1w #(
      .Words(RfWords),
      .Width(RfWidth)
  ) u_rf (
      .clk_i    (clk),
      .rd_en_i  (rf_rd_en),
      .rd_addr_i(rf_rd_addr),
      .rd_data_o(rf_rd_data),
      .wr_en_i  (rf_wr_en),
      .wr_addr_i(rf_wr_addr),
      .wr_data_i(rf_wr_data)
  );

  // ==========================================================================
  // Reference models
  // ==========================================================================
  logic [DataW-1:0] fifo_model[NumFifo][$];
  int unsigned arb_ptr;
  logic [RamWidth-1:0] ram_model[RamWords];
  logic [RamWidth-1:0] ram_expect;
  logic ram_expect_valid;
  logic [RfWidth-1:0] rf_model[RfWords];
  logic [RfWidth-1:0] rf_expect;
  logic rf_expect_valid;

  function automatic logic [RamWidth-1:0] random_ram_word();
    logic [RamWidth-1:0] word;
    for (int i = 0; i < RamWidth / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic logic [RfWidth-1:0] random_rf_word();
    logic [RfWidth-1:0] word;
    for (int i = 0; i < RfWidth / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s (cycle %0d)", TestName, reason, cycle);
    $fatal(1);
  endtask

  function automatic int unsigned expected_grant(input logic [ArbN-1:0] req,
                                                 input int unsigned ptr);
    for (int unsigned offset = 0; offset < ArbN; offset++) begin
      if (req[(ptr+offset)%ArbN]) begin
        return (ptr + offset) % ArbN;
      end
    end
    return ArbN;
  endfunction

  // ==========================================================================
  // Stimulus and checks, one step per falling edge
  // ==========================================================================
  task automatic drive_random(input int unsigned phase);
    for (int f = 0; f < NumFifo; f++) begin
      // phases alternate between filling, draining and balanced traffic
      unique case (phase)
        0: begin
          fifo_in_valid[f]  = ($urandom % 4) != 0;
          fifo_out_ready[f] = ($urandom % 4) == 0;
        end
        1: begin
          fifo_in_valid[f]  = ($urandom % 4) == 0;
          fifo_out_ready[f] = ($urandom % 4) != 0;
        end
        default: begin
          fifo_in_valid[f]  = 1'b1;
          fifo_out_ready[f] = ($urandom % 8) != 0;
        end
      endcase
      fifo_in_data[f] = DataW'($urandom);
    end

    arb_req = (phase == 2) ? '1 : ArbN'($urandom);
    arb_ack = (phase == 2) ? 1'b1 : ($urandom % 2) == 0;

    ram_req = ($urandom % 4) != 0;
    ram_we = ($urandom % 2) == 0;
    ram_addr = ($urandom % 8 == 0) ? '0 : $urandom;
    ram_wdata = random_ram_word();

    rf_rd_en = ($urandom % 3) != 0;
    rf_wr_en = ($urandom % 3) != 0;
    rf_rd_addr = $urandom % RfWords;
    rf_wr_addr = ($urandom % 4 == 0) ? rf_rd_addr : $urandom % RfWords;
    rf_wr_data = random_rf_word();
  endtask

  task automatic check_and_step();
    int unsigned grant;

    for (int f = 0; f < NumFifo; f++) begin
      if (fifo_count[f] != fifo_model[f].size()) begin
        fail($sformatf("fifo %0d count %0d, expected %0d", f, fifo_count[f], fifo_model[f].size()));
      end
      if (fifo_in_ready[f] != (fifo_model[f].size() < FifoDepth[f])) begin
        fail($sformatf(
             "fifo %0d in_ready %0b with %0d held", f, fifo_in_ready[f], fifo_model[f].size()));
      end
      if (fifo_out_valid[f] != (fifo_model[f].size() != 0)) begin
        fail($sformatf("fifo %0d out_valid %0b", f, fifo_out_valid[f]));
      end
      if (fifo_out_valid[f] && fifo_out_data[f] != fifo_model[f][0]) begin
        fail($sformatf("fifo %0d data %h, expected %h", f, fifo_out_data[f], fifo_model[f][0]));
      end
    end

    grant = expected_grant(arb_req, arb_ptr);
    if (arb_gnt_valid != (grant != ArbN)) begin
      fail("arbiter grant valid");
    end
    if (grant != ArbN && (int'(arb_gnt_idx) != grant || arb_gnt != ArbN'(1 << grant))) begin
      fail($sformatf("arbiter granted %0d (%b), expected %0d", arb_gnt_idx, arb_gnt, grant));
    end
    if (grant == ArbN && arb_gnt != '0) begin
      fail("arbiter grant without request");
    end

    if (ram_expect_valid && ram_rdata != ram_expect) begin
      fail("svr_ram_1p read data");
    end
    if (rf_expect_valid && rf_rd_data != rf_expect) begin
      fail("svr_ram_1r1w read data");
    end

    // model update for the coming rising edge
    for (int f = 0; f < NumFifo; f++) begin
      logic push;
      logic pop;
      push = fifo_in_valid[f] && fifo_model[f].size() < FifoDepth[f];
      pop  = fifo_out_ready[f] && fifo_model[f].size() != 0;
      if (push && pop && fifo_model[f].size() == FifoDepth[f] - 1) begin
        fifo_full_pops[f]++;
      end
      if (pop) begin
        void'(fifo_model[f].pop_front());
      end
      if (push) begin
        fifo_model[f].push_back(fifo_in_data[f]);
        fifo_pushes[f]++;
      end
    end

    if (arb_ack && grant != ArbN) begin
      arb_ptr = (grant + 1) % ArbN;
    end

    if (ram_req && !ram_we) begin
      ram_expect = ram_model[ram_addr];
      ram_expect_valid = 1'b1;
    end
    if (ram_req && ram_we) begin
      ram_model[ram_addr] = ram_wdata;
    end

    if (rf_rd_en) begin
      rf_expect = rf_model[rf_rd_addr];
      rf_expect_valid = 1'b1;
    end
    if (rf_wr_en) begin
      rf_model[rf_wr_addr] = rf_wr_data;
    end
  endtask

  task automatic reset_models();
    for (int f = 0; f < NumFifo; f++) begin
      fifo_model[f].delete();
    end
    arb_ptr = 0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned phase;

    rst_n = 1'b0;
    for (int f = 0; f < NumFifo; f++) begin
      fifo_in_valid[f]  = 1'b0;
      fifo_out_ready[f] = 1'b0;
      fifo_in_data[f]   = '0;
      fifo_pushes[f]    = 0;
      fifo_full_pops[f] = 0;
    end
    arb_req = '0;
    arb_ack = 1'b0;
    ram_expect_valid = 1'b0;
    rf_expect_valid = 1'b0;

    // Both RAMs are written everywhere first so that reads compare against
    // known contents.
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    rf_rd_en = 1'b0;
    rf_rd_addr = '0;
    rf_wr_en = 1'b0;
    rf_wr_addr = '0;
    rf_wr_data = '0;
    reset_models();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned word = 0; word < RamWords; word++) begin
      @(negedge clk);
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = word[$clog2(RamWords)-1:0];
      ram_wdata = random_ram_word();
      ram_model[word] = ram_wdata;
    end
    for (int unsigned word = 0; word < RfWords; word++) begin
      @(negedge clk);
      ram_req = 1'b0;
      rf_wr_en = 1'b1;
      rf_wr_addr = word[$clog2(RfWords)-1:0];
      rf_wr_data = random_rf_word();
      rf_model[word] = rf_wr_data;
    end
    @(negedge clk);
    rf_wr_en = 1'b0;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // reset in mid-traffic once
      if (cycle == Cycles / 2) begin
        for (int f = 0; f < NumFifo; f++) begin
          fifo_in_valid[f]  = 1'b0;
          fifo_out_ready[f] = 1'b0;
        end
        arb_ack  = 1'b0;
        ram_req  = 1'b0;
        rf_rd_en = 1'b0;
        rf_wr_en = 1'b0;
        rst_n    = 1'b0;
        reset_models();
        @(negedge clk);
        rst_n = 1'b1;
      end

      phase = (cycle / 97) % 3;
      drive_random(phase);
      #1;
      check_and_step();
    end

    for (int f = 0; f < NumFifo; f++) begin
      if (fifo_pushes[f] < Cycles / 8) begin
        fail($sformatf("fifo %0d saw only %0d pushes", f, fifo_pushes[f]));
      end
      if (FifoDepth[f] > 1 && fifo_full_pops[f] == 0) begin
        fail($sformatf("fifo %0d never pushed and popped near full", f));
      end
    end

    $display("TEST PASSED: %s", TestName);
    $finish;
  end

  initial begin
    repeat (Watchdog + RamWords + RfWords) @(posedge clk);
    $display("TEST FAILED: %s: watchdog", TestName);
    $fatal(1);
  end

endmodule
