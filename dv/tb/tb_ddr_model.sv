// ============================================================================
// tb_ddr_model.sv : self-test of the DDR5 AXI slave model
// ============================================================================

module tb_ddr_model;

  localparam int unsigned AddrW    = 36;
  localparam int unsigned DataW    = 512;
  localparam int unsigned RidW     = 7;
  localparam int unsigned WidW     = 6;
  localparam int unsigned StrbW    = DataW / 8;
  localparam int unsigned Watchdog = 200000;
  localparam string       Name     = "tb_ddr_model";

  logic               clk = 1'b0;
  logic               rst_n;
  logic               awvalid;
  logic               awready;
  logic [WidW-1:0]    awid;
  logic [AddrW-1:0]   awaddr;
  logic [2:0]         awsize;
  logic               wvalid;
  logic               wready;
  logic [DataW-1:0]   wdata;
  logic [StrbW-1:0]   wstrb;
  logic               bvalid;
  logic               bready;
  logic [WidW-1:0]    bid;
  logic [1:0]         bresp;
  logic               arvalid;
  logic               arready;
  logic [RidW-1:0]    arid;
  logic [AddrW-1:0]   araddr;
  logic [2:0]         arsize;
  logic               rvalid;
  logic               rready;
  logic [RidW-1:0]    rid;
  logic [DataW-1:0]   rdata;
  logic [1:0]         rresp;
  logic               rlast;

  always #1 clk = ~clk;

  svr_ddr_model #(
    .AddrW (AddrW),
    .DataW (DataW),
    .RidW  (RidW),
    .WidW  (WidW)
  ) u_ddr (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .m_awvalid_i (awvalid),
    .m_awready_o (awready),
    .m_awid_i    (awid),
    .m_awaddr_i  (awaddr),
    .m_awlen_i   (8'd0),
    .m_awsize_i  (awsize),
    .m_awburst_i (2'b01),
    .m_wvalid_i  (wvalid),
    .m_wready_o  (wready),
    .m_wdata_i   (wdata),
    .m_wstrb_i   (wstrb),
    .m_wlast_i   (1'b1),
    .m_bvalid_o  (bvalid),
    .m_bready_i  (bready),
    .m_bid_o     (bid),
    .m_bresp_o   (bresp),
    .m_arvalid_i (arvalid),
    .m_arready_o (arready),
    .m_arid_i    (arid),
    .m_araddr_i  (araddr),
    .m_arlen_i   (8'd0),
    .m_arsize_i  (arsize),
    .m_arburst_i (2'b01),
    .m_rvalid_o  (rvalid),
    .m_rready_i  (rready),
    .m_rid_o     (rid),
    .m_rdata_o   (rdata),
    .m_rresp_o   (rresp),
    .m_rlast_o   (rlast)
  );

  // ==========================================================================
  // Shadow image and bookkeeping
  // ==========================================================================
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [2:0]       size;
    logic [63:0]      issued;
    logic             expect_err;
  } pend_t;

  logic [DataW-1:0] shadow[longint unsigned];
  pend_t            rd_pend[int][$];
  pend_t            wr_pend[int][$];
  logic [DataW-1:0] wr_data[int][$];
  logic [StrbW-1:0] wr_strb[int][$];
  int               busy_line[longint unsigned];
  longint unsigned  cycle;
  int               n_rd_done;
  int               n_wr_done;
  int               min_rd_lat;

  function automatic void fail(string reason);
    $fatal(1, "TEST FAILED: %s: %s", Name, reason);
  endfunction

  function automatic logic [DataW-1:0] expected(longint unsigned key);
    if (shadow.exists(key)) return shadow[key];
    return u_ddr.unwritten_line(longint'(key << 6));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("watchdog expired");
  end

  // ==========================================================================
  // Response checking
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      pend_t            entry;
      logic [DataW-1:0] line;
      logic [StrbW-1:0] lanes;
      if (!rlast) fail("RLAST low on a single-beat read");
      if (!rd_pend.exists(int'(rid)) || rd_pend[int'(rid)].size() == 0)
        fail($sformatf("R for idle ID %0d", rid));
      entry = rd_pend[int'(rid)].pop_front();
      if (cycle - entry.issued < 64'(min_rd_lat))
        fail($sformatf("R after %0d cycles, below the set latency", cycle - entry.issued));
      line  = entry.expect_err ? '0 : expected(64'(entry.addr) >> 6);
      lanes = entry.size == 3'd5 ? (entry.addr[5] ? {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff})
                                 : '1;
      for (int lane = 0; lane < StrbW; lane++) begin
        if (lanes[lane] && rdata[8*lane+:8] !== line[8*lane+:8])
          fail($sformatf("read data mismatch at 0x%0h lane %0d size %0d id %0d: got %0h expected %0h", entry.addr, lane, entry.size, rid, rdata[8*lane+:8], line[8*lane+:8]));
      end
      if (rresp !== (entry.expect_err ? 2'b10 : 2'b00))
        fail($sformatf("RRESP %0d at 0x%0h", rresp, entry.addr));
      busy_line[longint'(entry.addr >> 6)]--;
      n_rd_done++;
    end
    if (rst_n && bvalid && bready) begin
      pend_t            entry;
      logic [DataW-1:0] data;
      logic [DataW-1:0] line;
      logic [StrbW-1:0] strb;
      longint unsigned  key;
      if (!wr_pend.exists(int'(bid)) || wr_pend[int'(bid)].size() == 0)
        fail($sformatf("B for idle ID %0d", bid));
      entry = wr_pend[int'(bid)].pop_front();
      data  = wr_data[int'(bid)].pop_front();
      strb  = wr_strb[int'(bid)].pop_front();
      key   = 64'(entry.addr) >> 6;
      if (bresp !== (entry.expect_err ? 2'b10 : 2'b00))
        fail($sformatf("BRESP %0d at 0x%0h", bresp, entry.addr));
      if (!entry.expect_err) begin
        line = expected(key);
        for (int lane = 0; lane < StrbW; lane++) if (strb[lane]) line[8*lane+:8] = data[8*lane+:8];
        shadow[key] = line;
      end
      busy_line[key]--;
      n_wr_done++;
    end
  end

  // ==========================================================================
  // Master
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Master signals change at the falling edge and ready is sampled there, so
  // no process resumed at the rising edge races the slave. Every driver task
  // starts and ends at a falling edge.
  task automatic issue(bit write, longint unsigned addr, int id, bit narrow,
                       logic [DataW-1:0] data, logic [StrbW-1:0] strb, bit expect_err);
    pend_t           entry;
    longint unsigned key = addr >> 6;
    bit              aw_fire;
    bit              w_fire;
    while (busy_line.exists(key) && busy_line[key] > 0) @(negedge clk);
    if (!busy_line.exists(key)) busy_line[key] = 0;
    busy_line[key]++;
    entry.addr       = AddrW'(addr);
    entry.size       = narrow ? 3'd5 : 3'd6;
    entry.expect_err = expect_err;
    if (write) begin
      awvalid = 1'b1;
      awid    = WidW'(id);
      awaddr  = AddrW'(addr);
      awsize  = entry.size;
      wvalid  = 1'b1;
      wdata   = data;
      wstrb   = strb;
      wr_pend[id].push_back(entry);
      wr_data[id].push_back(data);
      wr_strb[id].push_back(strb);
      while (awvalid || wvalid) begin
        aw_fire = awvalid && awready;
        w_fire  = wvalid && wready;
        @(negedge clk);
        if (aw_fire) awvalid = 1'b0;
        if (w_fire) wvalid = 1'b0;
      end
    end else begin
      arvalid = 1'b1;
      arid    = RidW'(id);
      araddr  = AddrW'(addr);
      arsize  = entry.size;
      while (!arready) @(negedge clk);
      @(negedge clk);
      arvalid      = 1'b0;
      entry.issued = cycle - 1;
      rd_pend[id].push_back(entry);
    end
  endtask

  task automatic drain();
    int guard = 0;
    while (n_rd_done + n_wr_done < issued_total || u_ddr.outstanding() > 0) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        $display("model rd_q %0d wr_q %0d aw_q %0d w_q %0d rvalid %b bvalid %b", u_ddr.rd_q.size(), u_ddr.wr_q.size(), u_ddr.aw_q.size(), u_ddr.w_q.size(), rvalid, bvalid);
        fail($sformatf("responses missing after drain: %0d issued, %0d done, %0d in model",
                       issued_total, n_rd_done + n_wr_done, u_ddr.outstanding()));
      end
    end
  endtask

  int issued_total;
  bit traffic_done;


  function automatic logic [DataW-1:0] random_line();
    logic [DataW-1:0] line;
    for (int word = 0; word < DataW / 32; word++) line[32*word+:32] = $urandom;
    return line;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    longint unsigned  base = 64'h1_0000_0000;
    logic [DataW-1:0] line;
    logic [StrbW-1:0] strb;
    longint           t0;
    void'($urandom(32'd1));
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 1;
    rready  = 1;
    cycle   = 0;
    rst_n   = 0;
    u_ddr.set_test_name(Name);
    wait_cycles(5);
    rst_n = 1;
    wait_cycles(2);

    // unwritten pattern, full write, narrow writes on both halves
    min_rd_lat = 80;
    issue(0, base, 1, 0, '0, '0, 0);
    line = random_line();
    issue(1, base, 2, 0, line, '1, 0);
    issue(0, base, 3, 0, '0, '0, 0);
    issue(1, base, 4, 1, random_line(), {32'h0, 32'h0f0f_f0f0}, 0);
    issue(1, base + 32, 5, 1, random_line(), {32'hffff_0001, 32'h0}, 0);
    issue(0, base, 6, 1, '0, '0, 0);
    issue(0, base + 32, 7, 1, '0, '0, 0);
    issue(0, base, 8, 0, '0, '0, 0);
    issued_total = 8;
    drain();

    // injected errors: reads return zero with SLVERR, failed writes are dropped
    u_ddr.inject_error(0, base, 2);
    u_ddr.inject_error(1, base + 64, 1);
    issue(0, base, 9, 0, '0, '0, 1);
    issue(0, base, 9, 0, '0, '0, 1);
    issue(0, base, 9, 0, '0, '0, 0);
    issue(1, base + 64, 10, 0, random_line(), '1, 1);
    issue(0, base + 64, 11, 0, '0, '0, 0);
    issued_total += 5;
    drain();
    if (u_ddr.errors_returned() != 3) fail("injected error count");

    // bank conflict: same bank, other row, pays the conflict delay
    u_ddr.set_bank(13, 18, 18, 20);
    u_ddr.reset_stats();
    t0 = longint'(cycle);
    issue(0, 64'h0004_0000, 12, 0, '0, '0, 0);
    issued_total += 1;
    drain();
    issue(0, 64'h0004_0040, 12, 0, '0, '0, 0);
    issued_total += 1;
    drain();
    if (u_ddr.row_hits() != 1) fail($sformatf("row hits %0d, expected 1", u_ddr.row_hits()));
    min_rd_lat = 100;
    issue(0, 64'h0008_0000, 12, 0, '0, '0, 0);
    issued_total += 1;
    drain();
    min_rd_lat = 80;

    // random traffic with back-pressure on every channel
    u_ddr.set_ready(60, 70, 50);
    u_ddr.set_resp_ready_check(1'b0);
    u_ddr.set_latency(30);
    min_rd_lat = 30;
    traffic_done = 0;
    fork
      begin
        for (int count = 0; count < 1500; count++) begin
          longint unsigned addr;
          bit              narrow;
          addr   = base + 64 * longint'($urandom_range(0, 63));
          narrow = $urandom_range(0, 3) == 0;
          if (narrow) addr += 32 * longint'($urandom_range(0, 1));
          strb = narrow ? (addr[5] ? {$urandom, 32'h0} : {32'h0, $urandom}) : {$urandom, $urandom};
          issue($urandom_range(0, 1), addr, $urandom_range(0, 7), narrow, random_line(), strb, 0);
          issued_total++;
        end
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          @(negedge clk);
          bready = $urandom_range(0, 2) != 0;
          rready = $urandom_range(0, 2) != 0;
        end
      end
    join
    bready = 1;
    rready = 1;
    drain();

    // the array persists across reset
    rst_n = 0;
    wait_cycles(3);
    rst_n = 1;
    wait_cycles(2);
    for (int count = 0; count < 64; count++) begin
      issue(0, base + 64 * count, count % 5, 0, '0, '0, 0);
      issued_total++;
    end
    drain();

    // backdoor agrees with the shadow
    foreach (shadow[key]) begin
      logic [DataW-1:0] peeked;
      u_ddr.backdoor_read(longint'(key << 6), peeked);
      if (peeked !== shadow[key]) fail($sformatf("backdoor mismatch at line 0x%0h", key));
    end
    if (n_rd_done + n_wr_done != issued_total) fail("response count");
    $display("ddr model: %0d reads, %0d writes, %0d row hits", n_rd_done, n_wr_done,
             u_ddr.row_hits());
    $display("TEST PASSED: %s", Name);
    $finish;
  end

endmodule
