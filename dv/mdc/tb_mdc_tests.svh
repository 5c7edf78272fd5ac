// ============================================================================
// tb_mdc_tests.svh : svr_mdc test cases
// ============================================================================

  // Command-line overrides of the random traffic settings, for seed sweeps
  int unsigned sets_used = 16;

  task automatic apply_overrides();
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("msch_pct=%d", msch_ready_pct));
    void'($value$plusargs("ldec_pct=%d", ldec_ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("sets=%d", sets_used));
  endtask

  // ==========================================================================
  // Random traffic with evictions, NACKs and walks under traffic
  // ==========================================================================
  task automatic test_random();
    int unsigned n_ops;
    n_ops          = 8000;
    allow_nack     = 1'b1;
    lat_min        = 10;
    lat_max        = 150;
    msch_ready_pct = 70;
    ldec_ready_pct = 75;
    gap_pct        = 15;
    part_cfg[3].mshr_max = 5'd3;
    apply_overrides();
    for (int i = 0; i < n_ops; i++) begin
      int unsigned set;
      int unsigned tag;
      set = $urandom_range(sets_used - 1) * 8;
      tag = $urandom_range(11);
      send_random(line_of(set, tag), PartW'($urandom_range(3)));
      if (i % 500 == 499) resend_nacked();
      if (i == 3000 || i == 6000) begin
        fork
          flush();
        join_none
      end
    end
    drain();
    flush();
    check_dram();
    $display("random: %0d outputs, %0d NACKs, %0d wakes, %0d fills, %0d write-backs",
             outputs, nacks, wakes, fills_total, wbs_total);
    if (wbs_total == 0 || fills_total < 192) fail("random traffic did not evict");
  endtask

  // ==========================================================================
  // Hits, misses, hits under a miss, secondary misses
  // ==========================================================================
  task automatic test_hit_miss();
    logic [MemLineW-1:0] a;
    logic [MemLineW-1:0] b;
    logic [MemLineW-1:0] c;
    logic [MemLineW-1:0] d;
    int trk_c;
    int trk_b;
    lat_min = 30;
    lat_max = 30;
    msch_ready_pct = 100;
    a = line_of(1, 3);
    b = line_of(2, 4);
    c = line_of(2, 9);
    d = line_of(7, 1);

    // miss then hit
    send_op(LopRead, a, 5, '0);
    quiesce();
    send_op(LopWrite, a, 5, 4'd3);
    send_op(LopRead, a, 5, '0);
    quiesce();
    if (fill_count[a] != 1) fail("a hit fetched again");

    // hits to b continue under a long miss on c in the same set
    send_op(LopRead, b, 0, '0);
    quiesce();
    lat_min = 300;
    lat_max = 300;
    trk_c = int'(trk_next);
    send_op(LopWrite, c, 1, 4'd6);
    for (int i = 0; i < 10; i++) begin
      trk_b = int'(trk_next);
      send_op(i % 2 ? LopRead : LopWrite, b, i, 4'(i % 9));
    end
    quiesce();
    if (out_cycle[trk_b] + 250 > out_cycle[trk_c]) fail("hits were not served under the miss");

    // secondary misses queue behind one fill, the fifth is refused
    allow_nack = 1'b1;
    send_op(LopRead, d, 1, '0);
    send_op(LopWrite, d, 1, 4'd7);
    send_op(LopMerge, d, 1, '0);
    send_op(LopWrite, d, 2, 4'd0);
    send_op(LopRead, d, 2, '0);
    quiesce();
    if (fill_count[d] != 1) fail("secondary misses fetched again");
    if (nacks != 1) fail($sformatf("expected one NACK for a full wait queue, got %0d", nacks));
    resend_nacked();
    quiesce();
    if (fill_count[d] != 1) fail("retry fetched again");
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Eviction with write-back and refetch from the write-back buffer
  // ==========================================================================
  task automatic test_evict();
    lat_min = 20;
    lat_max = 40;
    msch_ready_pct = 100;
    for (int t = 0; t < 8; t++) begin
      send_op(LopWrite, line_of(5, t), t, 4'(t + 1));
      quiesce();
    end
    hold_wb_resp = 1'b1;
    send_op(LopRead, line_of(5, 8), 0, '0);
    repeat (150) @(posedge clk);
    if (!wb_count.exists(line_of(5, 0)) || wbs_total != 1) fail("least recent way not written back");
    // the write is still unanswered, so the line must come from the buffer
    send_op(LopRead, line_of(5, 0), 0, '0);
    send_op(LopWrite, line_of(5, 0), 9, 4'd2);
    repeat (200) @(posedge clk);
    if (ops.size() != 0) fail("refetch from the write-back buffer did not complete");
    if (fill_count[line_of(5, 0)] != 1) fail("evicted line fetched from stale DRAM");
    hold_wb_resp = 1'b0;
    quiesce();

    // stream through the set so that every line is evicted several times
    allow_nack = 1'b1;
    for (int i = 0; i < 400; i++) begin
      send_random(line_of(5, $urandom_range(15)));
      if (i % 50 == 49) resend_nacked();
    end
    drain();
    flush();
    check_dram();
    $display("evict: %0d fills, %0d write-backs", fills_total, wbs_total);
  endtask

  // ==========================================================================
  // MSHR exhaustion and partition quota
  // ==========================================================================
  task automatic test_nack();
    int unsigned w0;
    allow_nack = 1'b1;
    lat_min = 400;
    lat_max = 400;
    msch_ready_pct = 100;
    part_cfg[1].mshr_max = 5'd2;
    for (int i = 0; i < 4; i++) send_op(LopRead, line_of(i, 1), 0, '0, 4'd1);
    repeat (60) @(posedge clk);
    if (fills_total != 2 || nacks != 2) fail($sformatf("quota: %0d fills, %0d NACKs", fills_total, nacks));
    for (int i = 0; i < 14; i++) send_op(LopRead, line_of(20 + i, 1), 0, '0, 4'd2);
    repeat (60) @(posedge clk);
    if (fills_total != 16 || nacks != 2) fail("second partition refused below its quota");
    send_op(LopRead, line_of(60, 1), 0, '0, 4'd3);
    // a hit still passes while every MSHR is busy
    repeat (60) @(posedge clk);
    if (nacks != 3) fail("no NACK with every MSHR busy");
    w0 = wakes;
    while (wakes == w0) @(posedge clk);
    resend_nacked();
    while (nack_q.size() > 0 || ops.size() > 0) begin
      repeat (100) @(posedge clk);
      resend_nacked();
    end
    quiesce();
    if (wakes < 19) fail($sformatf("%0d wake pulses for 19 fills", wakes));
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Fill errors
  // ==========================================================================
  task automatic test_fill_err();
    logic [MemLineW-1:0] bad;
    bad = line_of(11, 2);
    lat_min = 50;
    lat_max = 50;
    fill_err_line[bad] = 1;
    send_op(LopRead, bad, 0, '0);
    send_op(LopWrite, bad, 1, 4'd5);
    send_op(LopRead, line_of(11, 3), 0, '0);
    send_op(LopMerge, bad, 1, '0);
    quiesce();
    if (err_count[ErrDescFill] != 1) fail("fill error not logged exactly once");
    if (err_log[0].addr != HostAddrW'(mem_line_addr(bad))) fail("fill error address");
    send_op(LopRead, bad, 1, '0);
    quiesce();
    if (fill_count[bad] != 2 || err_count[ErrDescFill] != 2) fail("failed fill installed");
    fill_err_line.delete(bad);
    send_op(LopRead, bad, 1, '0);
    quiesce();
    if (fill_count[bad] != 3) fail("line not fetched after the error");
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Write-back errors pin their descriptors; a fully pinned set refuses
  // ==========================================================================
  task automatic test_wb_err();
    lat_min = 20;
    lat_max = 40;
    msch_ready_pct = 100;
    allow_nack = 1'b1;
    // nine failing lines for eight ways: the ninth stays in the buffer
    for (int t = 0; t < 9; t++) wb_err_line[line_of(9, t)] = 1;
    for (int t = 0; t < 9; t++) begin
      send_op(LopWrite, line_of(9, t), t, 4'(t));
      drain();
    end
    repeat (300) @(posedge clk);
    if (err_count[ErrDescWb] != 9) fail($sformatf("%0d write-back errors logged", err_count[ErrDescWb]));
    // pinned descriptors still hit with their latest content
    for (int t = 0; t < 8; t++) send_op(LopRead, line_of(9, t), t, '0);
    quiesce();
    for (int t = 0; t < 9; t++) if (fill_count[line_of(9, t)] != 1) fail("pinned line refetched");
    // every way is pinned, so a new line in the set is refused, and a walk
    // still finishes while the ninth error waits for a way
    send_op(LopRead, line_of(9, 9), 0, '0);
    quiesce();
    if (nacks != 1) fail("fully pinned set did not refuse");
    void'(nack_q.pop_front());
    flush();
    // a page clear releases a pin, and the ninth descriptor takes the way
    wb_err_line.delete(line_of(9, 0));
    clear_page(line_of(9, 0));
    repeat (100) @(posedge clk);
    quiesce();
    send_op(LopRead, line_of(9, 8), 8, '0);
    quiesce();
    if (fill_count[line_of(9, 8)] != 1) fail("ninth descriptor read from DRAM");
    if (nacks != 1) fail("ninth descriptor not installed after the clear");
    // the cleared line was evicted for it, and the set is full again
    send_op(LopRead, line_of(9, 0), 3, '0);
    quiesce();
    if (nacks != 2 || wb_count[line_of(9, 0)] != 2) fail("cleared line not evicted for the ninth");
    void'(nack_q.pop_front());
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Walk with invalidate, then page clear
  // ==========================================================================
  task automatic test_walk_clear();
    logic [MemLineW-1:0] lo;
    logic [MemLineW-1:0] hi;
    msch_ready_pct = 100;
    allow_nack = 1'b1;
    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 4; t++) send_op(LopWrite, line_of(s, t), s + t, 4'(t + 2));
    end
    drain();
    lo = line_of(0, 1);
    hi = line_of(127, 2);
    flush(1'b1, lo, hi);
    check_dram(lo, hi);
    for (int s = 0; s < 16; s++) begin
      if (wb_count.exists(line_of(s, 0)) || wb_count.exists(line_of(s, 3))) begin
        fail("walk wrote a line outside its range");
      end
      if (!wb_count.exists(line_of(s, 1)) || !wb_count.exists(line_of(s, 2))) begin
        fail("walk missed a dirty line in range");
      end
    end
    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 4; t++) send_op(LopRead, line_of(s, t), 0, '0);
    end
    drain();
    for (int s = 0; s < 16; s++) begin
      if (fill_count[line_of(s, 0)] != 1 || fill_count[line_of(s, 1)] != 2) begin
        fail("invalidation wrong");
      end
    end
    // clear a cached dirty page and a page not in the cache
    send_op(LopWrite, line_of(3, 0), 4, 4'd8);
    quiesce();
    clear_page(line_of(3, 0));
    clear_page(line_of(3, 7));
    send_op(LopRead, line_of(3, 0), 4, '0);
    send_op(LopRead, line_of(3, 7), 9, '0);
    quiesce();
    if (fill_count.exists(line_of(3, 7))) fail("page clear fetched the descriptor");
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Poison from host write errors
  // ==========================================================================
  // Region-relative byte address of host line line_idx of page index page
  function automatic logic [HostAddrW-1:0] region_addr(input logic [PageIdxW-1:0] page,
                                                       input int unsigned line_idx);
    return HostAddrW'(page) * 4096 + HostAddrW'(line_idx) * 64;
  endfunction

  // The host write errors logged so far carry these addresses, in order
  task automatic expect_host_wr_log(input logic [HostAddrW-1:0] addr[]);
    int unsigned n;
    n = 0;
    foreach (err_log[i]) begin
      if (err_log[i].code == ErrHostWr) begin
        if (n >= addr.size()) begin
          fail($sformatf("host write error %0d logged beyond the %0d expected", n, addr.size()));
        end else if (err_log[i].addr != addr[n]) begin
          fail($sformatf("host write error %0d logged at 0x%0h, expected 0x%0h", n,
                         err_log[i].addr, addr[n]));
        end
        n++;
      end
    end
    if (n != addr.size()) fail($sformatf("%0d host write errors logged, %0d expected", n,
                                         addr.size()));
  endtask

  task automatic test_poison();
    logic [MemLineW-1:0] p;
    logic [MemLineW-1:0] q;
    logic [MemLineW-1:0] r;
    svr_desc_t d;
    p = line_of(4, 1);
    q = line_of(4, 2);
    r = line_of(6, 6);
    send_op(LopRead, p, 0, '0);
    quiesce();
    host_write_error(p, 1'b1, 4'd0, 4'd1, 25'd5, 6'd3);
    host_write_error(q, 1'b1, 4'd0, 4'd1, 25'h1ab_cdef, 6'd63);
    host_write_error(r, 1'b0, 4'd0, 4'd0, 25'd2, 6'd2);
    quiesce(60);
    if (err_count[ErrHostWr] != 3) fail("host write errors not logged");
    expect_host_wr_log('{region_addr(5, 3), region_addr(25'h1ab_cdef, 63), region_addr(2, 2)});
    if (fill_count.exists(r)) fail("bypass write error touched a descriptor");
    if (fill_count[q] != 1) fail("poison did not fetch the descriptor");
    d = model_get(p);
    d.poison = 1'b1;
    model[p] = d;
    d = model_get(q);
    d.poison = 1'b1;
    model[q] = d;
    send_op(LopRead, p, 1, '0);
    send_op(LopWrite, p, 1, 4'd4);
    send_op(LopWrite, q, 2, 4'd1);
    send_op(LopMerge, q, 2, '0);
    quiesce();
    clear_page(p);
    send_op(LopRead, p, 1, '0);
    send_op(LopWrite, p, 1, 4'd4);
    quiesce();
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Host write error addresses
  // ==========================================================================
  // A bypass write (region 0, page 2, line 2) whose descriptor line names
  // nothing, a compress-in-place write (region 1, page 5, line 3, descriptor
  // array at frame 0x2000) and a poison dropped after its fetch failed every
  // time are all logged at the line's region-relative address.
  task automatic test_poison_addr();
    logic [MemLineW-1:0] cip;
    logic [MemLineW-1:0] bad;
    svr_desc_t           d;
    int unsigned         start;
    lat_min        = 30;
    lat_max        = 30;
    msch_ready_pct = 100;
    cip = MemLineW'(32'h2000 * 64 + 5);
    bad = line_of(9, 4);
    host_write_error(MemLineW'(2), 1'b0, 4'd2, 4'd0, 25'd2, 6'd2);
    host_write_error(cip, 1'b1, 4'd4, 4'd1, 25'd5, 6'd3);
    quiesce(60);
    expect_host_wr_log('{HostAddrW'(48'h2080), HostAddrW'(48'h50c0)});
    if (err_log.size() != 2 || err_log[0].part != 2 || err_log[0].region != 0 ||
        err_log[1].part != 4 || err_log[1].region != 1) begin
      fail("host write error partition or region");
    end
    if (fill_count[cip] != 1) fail("compress-in-place poison did not fetch its descriptor");

    fill_err_line[bad] = 1'b1;
    host_write_error(bad, 1'b1, 4'd6, 4'd2, 25'h155_5555, 6'd17);
    start = cycle;
    while (!(err_count.exists(ErrHostWr) && err_count[ErrHostWr] == 3)) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the poison of a failing fetch was never dropped");
    end
    expect_host_wr_log('{HostAddrW'(48'h2080), HostAddrW'(48'h50c0),
                         region_addr(25'h155_5555, 17)});
    fill_err_line.delete(bad);

    d = model_get(cip);
    d.poison = 1'b1;
    model[cip] = d;
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Update rate on a stream of writes to one page
  // ==========================================================================
  task automatic test_update_rate();
    int unsigned n;
    int unsigned start;
    int unsigned accepted;
    real rate;
    real rate_eight;
    real rate_bank;
    real rate_random;
    msch_ready_pct = 100;
    ldec_ready_pct = 100;
    gap_pct = 0;
    n = 2000;
    send_op(LopRead, line_of(12, 0), 0, '0);
    quiesce();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopWrite, line_of(12, 0), i % 64, 4'($urandom_range(8))));
    end
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < n) begin
      if (lcmp_valid && lcmp_ready) accepted++;
      @(posedge clk);
    end
    rate = real'(n) / real'(cycle - start);
    $display("THROUGHPUT mdc_update_rate: %0d writes to one page in %0d cycles, %0.3f per cycle",
             n, cycle - start, rate);
    quiesce();

    // eight pages spread over the four banks
    for (int i = 0; i < 8; i++) send_op(LopRead, line_of(13, i), 0, '0);
    quiesce();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopWrite, line_of(13, i % 8), i % 64, 4'($urandom_range(8))));
    end
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < n) begin
      if (lcmp_valid && lcmp_ready) accepted++;
      @(posedge clk);
    end
    rate_eight = real'(n) / real'(cycle - start);
    $display("THROUGHPUT mdc_update_rate: %0d writes over eight pages in %0d cycles, %0.3f per cycle",
             n, cycle - start, rate_eight);
    quiesce();

    // 32 pages in one bank, so every write reads the bank and drains wait
    allow_nack = 1'b1;
    for (int i = 0; i < 32; i++) send_op(LopRead, line_of(32 + i, 0), 0, '0);
    drain();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopWrite, line_of(32 + i % 32, 0), i % 64, 4'($urandom_range(8))));
    end
    measure_rate(n, rate_bank);
    $display("THROUGHPUT mdc_update_rate: %0d writes over 32 pages of one bank, %0.3f per cycle",
             n, rate_bank);
    quiesce();

    // random pages spread over the cache: sets 64 to 127 filled with eight
    // pages each, so the pages lie in every way and so in every bank
    for (int i = 0; i < 512; i++) begin
      send_op(LopRead, line_of(64 + i % 64, i / 64), 0, '0);
      if (i % 16 == 15) drain();
    end
    drain();
    for (int i = 0; i < n; i++) begin
      int unsigned k;
      k = $urandom_range(511);
      drv_q.push_back(make_op(LopWrite, line_of(64 + k % 64, k / 64), $urandom_range(63),
                              4'($urandom_range(8))));
    end
    measure_rate(n, rate_random);
    $display("THROUGHPUT mdc_update_rate: %0d writes over 512 random pages, %0.3f per cycle",
             n, rate_random);
    quiesce();

    // reads over 64 cached pages
    for (int i = 0; i < 32; i++) send_op(LopRead, line_of(32 + i, 1), 0, '0);
    drain();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopRead, line_of(32 + i % 32, (i / 32) % 2), i % 64, '0));
    end
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < n) begin
      if (lcmp_valid && lcmp_ready) accepted++;
      @(posedge clk);
    end
    $display("THROUGHPUT mdc_update_rate: %0d reads over 64 cached pages in %0d cycles, %0.3f per cycle",
             n, cycle - start, real'(n) / real'(cycle - start));
    quiesce();
    flush();
    check_dram();
    if (rate < 0.99) fail($sformatf("update rate %0.3f below one per cycle", rate));
    if (rate_eight < 0.99) fail($sformatf("eight-page rate %0.3f below one per cycle", rate_eight));
    if (rate_random < 0.99) fail($sformatf("random-page rate %0.3f below one per cycle", rate_random));
    if (rate_bank < 0.69) fail($sformatf("one-bank rate %0.3f below 0.69", rate_bank));
  endtask

  // Accepted writes per cycle from the first handshake of the queued stream
  task automatic measure_rate(input int unsigned n, output real r);
    int unsigned start;
    int unsigned accepted;
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    start    = cycle;
    accepted = 0;
    while (accepted < n) begin
      if (lcmp_valid && lcmp_ready) accepted++;
      @(posedge clk);
    end
    r = real'(n) / real'(cycle - start);
  endtask

  // ==========================================================================
  // Reset in mid-traffic, then traffic from the first cycle after it
  // ==========================================================================
  task automatic test_reset();
    allow_nack = 1'b1;
    lat_min = 10;
    lat_max = 80;
    for (int i = 0; i < 300; i++) send_random(line_of($urandom_range(7), $urandom_range(9)));
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    // the responder is reset with the cache, and dirty descriptors are lost
    drv_q.delete();
    pend_q.delete();
    host_wr_q.delete();
    ops.delete();
    dq.delete();
    bq.delete();
    nack_q.delete();
    trk_busy.delete();
    model.delete();
    rd_out = 0;
    wr_out = 0;
    repeat (3) begin
      @(posedge clk);
      if (lcmp_ready || ldec_valid || msch_valid || clear_ready || nack_valid || err_valid) begin
        fail("port active in reset");
      end
    end
    rst_n <= 1'b1;
    for (int i = 0; i < 600; i++) send_random(line_of($urandom_range(7), $urandom_range(9)));
    drain();
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Random traffic with fill and write-back errors
  // ==========================================================================
  task automatic test_random_err();
    allow_nack     = 1'b1;
    lat_min        = 10;
    lat_max        = 120;
    msch_ready_pct = 60;
    ldec_ready_pct = 70;
    gap_pct        = 10;
    apply_overrides();
    for (int s = 0; s < 16; s += 3) begin
      fill_err_line[line_of(s * 8, 5)] = 1;
      wb_err_line[line_of(s * 8, 1)]   = 1;
      wb_err_line[line_of(s * 8, 2)]   = 1;
    end
    for (int i = 0; i < 6000; i++) begin
      send_random(line_of($urandom_range(15) * 8, $urandom_range(10)), PartW'($urandom_range(7)));
      if (i % 300 == 299) resend_nacked();
      if (i == 2500) begin
        fork
          flush();
        join_none
      end
    end
    drain();
    flush();
    check_dram();
    $display("random_err: %0d outputs, %0d NACKs, %0d fill errors, %0d write-back errors",
             outputs, nacks, err_count.exists(ErrDescFill) ? err_count[ErrDescFill] : 0,
             err_count.exists(ErrDescWb) ? err_count[ErrDescWb] : 0);
    if (!err_count.exists(ErrDescFill) || !err_count.exists(ErrDescWb)) fail("no errors injected");
  endtask

  // ==========================================================================
  // Two write-back copies of one descriptor reach DRAM in eviction order
  // ==========================================================================
  // The older copy takes a write-back entry above a busy one while a stalled
  // fill holds the port. The busy entry then frees, a walk puts the newer
  // copy below the older one, and the port resumes.
  task automatic test_wb_order();
    logic [MemLineW-1:0] x;
    logic [ClassW-1:0]   cls;
    lat_min        = 20;
    lat_max        = 20;
    msch_ready_pct = 100;
    x = line_of(6, 0);
    for (int t = 0; t < 8; t++) begin
      send_op(LopWrite, line_of(5, t), t, 4'(t + 1));
      quiesce();
    end
    for (int t = 0; t < 8; t++) begin
      send_op(LopWrite, line_of(6, t), t, 4'(t + 1));
      quiesce();
    end

    // entry 0 holds the first line of set 5 until its response is let go
    hold_wb_resp = 1'b1;
    send_op(LopRead, line_of(5, 8), 0, '0);
    repeat (100) @(posedge clk);
    if (wbs_total != 1) fail("setup: set 5 eviction not sent");

    // entry 1 takes the older copy of x, behind a fill stalled in the port
    msch_ready_pct = 0;
    repeat (2) @(posedge clk);
    send_op(LopRead, line_of(6, 8), 0, '0);
    repeat (20) @(posedge clk);
    if (u_dut.u_cache.u_wb.valid_q[1] !== 1'b1 || u_dut.u_cache.u_wb.line_q[1] != x) begin
      fail("setup: older copy not in write-back entry 1");
    end

    // x comes back from entry 1 and is written again
    cls = ClassW'((model_get(x).cls[5] + 1) % 9);
    send_op(LopWrite, x, 5, cls);
    repeat (40) @(posedge clk);
    if (ops.exists(int'(trk_next) - 1)) fail("setup: write to x not served from the buffer");

    // entry 0 frees, and a walk puts the newer copy there
    hold_wb_resp = 1'b0;
    repeat (30) @(posedge clk);
    fork
      flush(1'b0, x, x);
    join_none
    repeat (30) @(posedge clk);
    if (u_dut.u_cache.u_wb.valid_q[0] !== 1'b1 || u_dut.u_cache.u_wb.line_q[0] != x) begin
      fail("setup: newer copy not in write-back entry 0");
    end
    msch_ready_pct = 100;
    quiesce(100);
    flush();
    // DRAM must hold the newer copy
    check_dram();
  endtask

  // ==========================================================================
  // A write-back fails after its descriptor was fetched back from the buffer
  // ==========================================================================
  task automatic test_wb_err_remiss();
    logic [MemLineW-1:0] x;
    lat_min        = 20;
    lat_max        = 20;
    msch_ready_pct = 100;
    allow_nack     = 1'b1;
    x              = line_of(5, 0);
    for (int t = 0; t < 8; t++) begin
      send_op(LopWrite, line_of(5, t), t, 4'(t + 1));
      quiesce();
    end
    wb_err_line[x] = 1'b1;
    hold_wb_resp   = 1'b1;
    send_op(LopRead, line_of(5, 8), 0, '0);
    repeat (100) @(posedge clk);
    if (wb_count[x] != 1) fail("setup: x not evicted");

    // x comes back from the buffer and is written while its write-back waits
    send_op(LopRead, x, 3, '0);
    send_op(LopWrite, x, 4, ClassW'((model_get(x).cls[4] + 1) % 9));
    repeat (60) @(posedge clk);
    if (fill_count[x] != 1) fail("x fetched from DRAM while its write-back was held");
    hold_wb_resp = 1'b0;
    repeat (60) @(posedge clk);
    if (!err_count.exists(ErrDescWb) || err_count[ErrDescWb] != 1) fail("write-back error not logged once");

    // x is pinned: misses through the set never evict or refetch it
    for (int round = 0; round < 3; round++) begin
      for (int t = 9; t < 16; t++) send_op(LopRead, line_of(5, t), 0, '0);
      drain();
    end
    send_op(LopRead, x, 4, '0);
    quiesce();
    if (fill_count[x] != 1) fail("pinned x fetched again");
    if (wb_count[x] != 1) fail("pinned x written back again");

    // a page clear releases it
    wb_err_line.delete(x);
    clear_page(x);
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // A flush finishes under a write stream to one cached page
  // ==========================================================================
  // The page is dirty when the walk reaches its set, so it is written back
  // once, and the later writes may stay dirty.
  task automatic test_walk_traffic();
    logic [MemLineW-1:0] x;
    int unsigned         n;
    int unsigned         start;
    int unsigned         done_cycle;
    int unsigned         left;
    msch_ready_pct = 100;
    ldec_ready_pct = 100;
    gap_pct        = 0;
    lat_min        = 20;
    lat_max        = 20;
    n              = 3000;
    x              = line_of(64, 0);
    send_op(LopWrite, x, 0, 4'd3);
    quiesce();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopWrite, x, i % 64, 4'($urandom_range(8))));
    end
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    repeat (20) @(posedge clk);
    walk_inval <= 1'b0;
    walk_lo    <= '0;
    walk_hi    <= '1;
    walk_req   <= 1'b1;
    start = cycle;
    do @(posedge clk); while (!walk_done && drv_q.size() > 0);
    done_cycle = cycle;
    left       = drv_q.size();
    while (!walk_done) @(posedge clk);
    walk_req <= 1'b0;
    quiesce();
    $display("walk_traffic: walk done after %0d cycles with %0d writes left, %0d write-backs of the page",
             done_cycle - start, left, wb_count[x]);
    if (left == 0) fail("flush did not finish under the write stream");
    if (wb_count[x] > 2) fail($sformatf("page written back %0d times by one flush", wb_count[x]));
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Poison, page clear and invalidating walks under random traffic
  // ==========================================================================
  bit frozen[logic [MemLineW-1:0]];
  int unsigned clears_done;

  function automatic bit line_idle(input logic [MemLineW-1:0] line);
    if (dq.exists(line) && dq[line].size() > 0) return 1'b0;
    foreach (drv_q[i]) if (drv_q[i].lop.desc_line == line) return 1'b0;
    foreach (nack_q[i]) if (retry_ops[nack_q[i]].lop.desc_line == line) return 1'b0;
    return 1'b1;
  endfunction

  // Stop traffic to one page, clear it while other pages run, and resume
  task automatic clear_under_traffic(input logic [MemLineW-1:0] line);
    frozen[line] = 1'b1;
    while (!line_idle(line)) @(posedge clk);
    clear_page(line);
    clears_done++;
    frozen.delete(line);
  endtask

  task automatic test_random_int();
    int unsigned n_poison;
    n_poison       = 0;
    allow_nack     = 1'b1;
    lat_min        = 10;
    lat_max        = 120;
    msch_ready_pct = 70;
    ldec_ready_pct = 40;
    gap_pct        = 10;
    sets_used      = 8;
    apply_overrides();
    for (int i = 0; i < 6000; i++) begin
      logic [MemLineW-1:0] line;
      line = line_of($urandom_range(sets_used - 1) * 8, $urandom_range(11));
      if (!frozen.exists(line)) send_random(line);
      if (i % 300 == 299) resend_nacked();
      if (i % 97 == 50) begin
        line = line_of($urandom_range(7) * 8, $urandom_range(11));
        if (!poison_due.exists(line) && !frozen.exists(line)) begin
          poison_due[line] = 1'b1;
          host_write_error(line, 1'b1);
          n_poison++;
        end
      end
      if (i % 400 == 200) begin
        line = line_of($urandom_range(7) * 8, $urandom_range(11));
        if (!poison_due.exists(line) && !frozen.exists(line)) begin
          fork
            clear_under_traffic(line);
          join_none
        end
      end
      if (i == 1500 || i == 4500) begin
        fork
          flush(1'b1);
        join_none
      end
    end
    drain();
    while (frozen.size() > 0) @(posedge clk);
    flush();
    // every queued poison has been applied by now
    foreach (poison_due[line]) begin
      svr_desc_t d;
      d = model_get(line);
      d.poison = 1'b1;
      model[line] = d;
    end
    check_dram();
    if (!err_count.exists(ErrHostWr) || err_count[ErrHostWr] != n_poison) begin
      fail($sformatf("%0d host write errors sent, %0d logged", n_poison,
                     err_count.exists(ErrHostWr) ? err_count[ErrHostWr] : 0));
    end
    $display("random_int: %0d outputs, %0d NACKs, %0d poisons, %0d clears", outputs, nacks, n_poison,
             clears_done);
    if (clears_done == 0) fail("no page clear under traffic");
  endtask

  // ==========================================================================
  // A poison whose descriptor fetch fails is applied once a fetch succeeds
  // ==========================================================================
  task automatic test_poison_fill_err();
    logic [MemLineW-1:0] p;
    lat_min        = 30;
    lat_max        = 30;
    msch_ready_pct = 100;
    p              = line_of(9, 4);
    fill_err_line[p] = 1'b1;
    poison_due[p]    = 1'b1;
    host_write_error(p, 1'b1);
    repeat (300) @(posedge clk);
    if (!err_count.exists(ErrDescFill)) fail("setup: the descriptor fetch did not fail");
    fill_err_line.delete(p);
    repeat (300) @(posedge clk);
    send_op(LopRead, p, 7, '0);
    quiesce();
    if (!model[p].poison) fail("page not poisoned after its descriptor fetch failed once");
    if (err_count[ErrHostWr] != 1) fail("host write error not logged once");
    flush();
    check_dram();
  endtask

  // ==========================================================================
  // Page clears against traffic to the same page
  // ==========================================================================
  // The outcome for the cleared page is undefined while its requests are in
  // flight, so only order, completion and the other pages are checked. The
  // pages are cleared again at rest and must then read as zero.
  task automatic test_clear_traffic();
    allow_nack     = 1'b1;
    lat_min        = 10;
    lat_max        = 100;
    msch_ready_pct = 70;
    ldec_ready_pct = 60;
    gap_pct        = 5;
    sets_used      = 4;
    apply_overrides();
    for (int i = 0; i < 5000; i++) begin
      send_random(line_of($urandom_range(sets_used - 1) * 8, $urandom_range(11)));
      if (i % 300 == 299) resend_nacked();
      if (i % 150 == 75) begin
        logic [MemLineW-1:0] line;
        line = line_of($urandom_range(sets_used - 1) * 8, $urandom_range(11));
        undefined_line[line] = 1'b1;
        fork
          clear_page(line);
        join_none
      end
      if (i == 2500) begin
        fork
          flush(1'b1);
        join_none
      end
    end
    drain();
    while (clear_busy) @(posedge clk);
    quiesce(100);
    foreach (undefined_line[line]) begin
      clear_page(line);
    end
    undefined_line.delete();
    for (int s = 0; s < int'(sets_used); s++) begin
      for (int t = 0; t < 12; t++) send_op(LopRead, line_of(s * 8, t), $urandom_range(63), '0);
    end
    drain();
    flush();
    check_dram();
    $display("clear_traffic: %0d outputs, %0d NACKs", outputs, nacks);
  endtask

  // ==========================================================================
  // Writes to one page while svr_ldec stalls and the update buffer drains
  // ==========================================================================
  // An update-buffer entry must not drain under an operation on its
  // descriptor that carries an older bank read, or that operation decides on
  // a stale descriptor and a class update is lost. Each case sends writes to
  // different lines of one page back to back, optionally behind writes that
  // fill the buffer and with a read of the page among them, and holds
  // svr_ldec not ready for a while from a swept offset.
  int unsigned stall_drain_under_read;
  int unsigned stall_issue_held;
  int unsigned stall_buffer_full;

  always @(posedge clk) begin
    if (rst_n && test_name == "mdc_stall_same_page") begin
      if (u_dut.u_data.drain && u_dut.u_data.s4_read_q &&
          u_dut.u_data.buf_idx_q[u_dut.u_data.drain_entry] == u_dut.u_data.s4_idx_q) begin
        stall_drain_under_read++;
      end
      if (lcmp_valid && !lcmp_ready) stall_issue_held++;
      if (!u_dut.room_ok) stall_buffer_full++;
    end
  end

  task automatic stall_hold(input int trk, input int unsigned offset, input int unsigned cycles);
    while (!ops.exists(trk)) @(posedge clk);
    repeat (offset) @(posedge clk);
    ldec_hold = 1'b1;
    repeat (cycles) @(posedge clk);
    ldec_hold = 1'b0;
  endtask

  task automatic test_stall_same_page();
    localparam int unsigned Fillers = 16;
    int unsigned fill_levels[5] = '{0, 8, 12, 14, 16};
    logic [MemLineW-1:0] pages[4];
    logic [MemLineW-1:0] fillers[Fillers];
    int unsigned cases;
    cases          = 0;
    msch_ready_pct = 100;
    ldec_ready_pct = 100;
    gap_pct        = 0;
    lat_min        = 20;
    lat_max        = 40;

    // target pages share set 0 with fillers from set 0 and from other sets,
    // so drains compete with the target's bank reads
    for (int i = 0; i < 4; i++) pages[i] = line_of(0, i);
    for (int k = 0; k < 4; k++) fillers[k] = line_of(0, 4 + k);
    for (int k = 4; k < Fillers; k++) fillers[k] = line_of(k, 0);
    foreach (pages[i]) send_op(LopRead, pages[i], 0, '0);
    quiesce();
    foreach (fillers[k]) send_op(LopRead, fillers[k], 0, '0);
    quiesce();
    if (fills_total != 20) fail("setup: pages not cached");

    for (int n = 2; n <= 8; n++) begin
      for (int hold = 1; hold <= 10; hold++) begin
        foreach (fill_levels[f]) begin
          for (int rd = 0; rd < 2; rd++) begin
            logic [MemLineW-1:0] page;
            int unsigned         first_line;
            int                  first_trk;
            int unsigned         offset;
            int unsigned         read_at;
            page       = pages[cases % 4];
            first_line = $urandom_range(63);
            offset     = cases % 7;
            read_at    = 1 + cases % (n - 1);

            // fillers go first, so the buffer is full when the page arrives
            for (int k = 0; k < int'(fill_levels[f]); k++) begin
              send_op(LopWrite, fillers[k], $urandom_range(63), ClassW'($urandom_range(8)));
            end

            // every write changes its line, so a lost update shows
            for (int w = 0; w < n; w++) begin
              int unsigned line;
              logic [ClassW-1:0] cls;
              line = (first_line + w * 5) % 64;
              cls  = ClassW'((int'(model_get(page).cls[line]) + 1 + $urandom_range(7)) % 9);
              if (rd == 1 && w == int'(read_at)) send_op(LopRead, page, first_line, '0);
              send_op(LopWrite, page, line, cls);
              if (w == 0) first_trk = int'(drv_q[$].lop.trk);
            end
            send_op(LopRead, page, first_line, '0);
            send_op(LopRead, page, (first_line + 5) % 64, '0);

            stall_hold(first_trk, offset, hold);
            quiesce();
            cases++;
          end
        end
      end
      flush();
      check_dram();
    end
    $display("stall_same_page: %0d cases, %0d outputs, %0d drains under an older bank read, %0d cycles issue held, %0d cycles issue held for buffer room",
             cases, outputs, stall_drain_under_read, stall_issue_held, stall_buffer_full);
    if (nacks != 0) fail("unexpected NACK");
    if (stall_drain_under_read == 0) fail("no drain under an operation with an older bank read");
    if (stall_issue_held == 0) fail("the stall never held issue");
    // with 16 entries draining over four banks the buffer seldom fills
    // here; the one-bank phase of mdc_update_rate covers a full buffer
  endtask

  // ==========================================================================
  // Replay order under a steady miss stream
  // ==========================================================================
  // Fills return faster than the replay engine drains them, so several
  // filled MSHRs wait at once and a freed MSHR is refilled at once. Every
  // miss brings three more reads of its descriptor, so each replay is an
  // install and four operations. No operation may wait longer than
  // ReplayWaitMax cycles from its issue to its output.
  localparam int unsigned ReplayLines   = 2000;
  localparam int unsigned ReplayWaitMax = 2000;

  task automatic test_replay_order();
    int unsigned issued[int];
    int unsigned longest;
    int unsigned longest_trk;
    bit          running;
    allow_nack = 1'b1;
    lat_min = 20;
    lat_max = 20;
    msch_ready_pct = 100;
    longest = 0;
    longest_trk = 0;
    running = 1'b1;
    fork
      while (running) begin
        @(posedge clk);
        if (lcmp_valid && lcmp_ready) issued[int'(lcmp_op.lop.trk)] = cycle;
        if (ldec_valid && ldec_ready && issued.exists(int'(ldec_op.lop.trk))) begin
          int unsigned wait_cycles;
          wait_cycles = cycle - issued[int'(ldec_op.lop.trk)];
          if (wait_cycles > longest) begin
            longest     = wait_cycles;
            longest_trk = int'(ldec_op.lop.trk);
          end
          issued.delete(int'(ldec_op.lop.trk));
        end
      end
      begin
        for (int unsigned n = 0; n < ReplayLines; n++) begin
          for (int unsigned k = 0; k < svr_mdc_pkg::MdcQueueNum; k++) begin
            send_op(LopRead, line_of(n % MdcSets, 8 + n / MdcSets), k, '0);
          end
        end
        drain();
        running = 1'b0;
      end
    join
    $display("MEASURE mdc_replay_order: %0d lines, %0d fills, %0d NACKs, longest issue to output %0d cycles (tracker %0d), bound %0d",
             ReplayLines, fills_total, nacks, longest, longest_trk, ReplayWaitMax);
    if (fills_total < ReplayLines) fail($sformatf("%0d fills for %0d new lines", fills_total, ReplayLines));
    if (longest > ReplayWaitMax) fail($sformatf("an operation waited %0d cycles for its output", longest));
  endtask

  // ==========================================================================
  // Fill order
  // ==========================================================================
  // Fill requests are the bottleneck (svr_msch ready in one cycle in ten)
  // and every MSHR is refilled as soon as it is released. Each MSHR that
  // waits to send its fill may see at most FillPassMax fills of other MSHRs
  // go first.
  localparam int unsigned FillLines   = 1500;
  localparam int unsigned FillPassMax = NumMshr - 1;

  task automatic test_fill_order();
    int unsigned alloc_cycle[NumMshr];
    int unsigned passed[NumMshr];
    bit          waiting[NumMshr];
    int unsigned most;
    int unsigned most_mshr;
    int unsigned longest;
    bit          running;
    allow_nack = 1'b1;
    lat_min = 20;
    lat_max = 20;
    msch_ready_pct = 10;
    most = 0;
    most_mshr = 0;
    longest = 0;
    running = 1'b1;
    fork
      while (running) begin
        int m;
        @(posedge clk);
        if (msch_valid && msch_ready && !msch_req.write) begin
          m = int'(msch_req.tag.idx[MshrW-1:0]);
          if (!waiting[m]) fail($sformatf("fill of MSHR %0d not waiting", m));
          waiting[m] = 1'b0;
          if (cycle - alloc_cycle[m] > longest) longest = cycle - alloc_cycle[m];
          for (int k = 0; k < NumMshr; k++) begin
            if (waiting[k]) passed[k]++;
            if (passed[k] > most) begin
              most      = passed[k];
              most_mshr = k;
            end
          end
        end
        if (u_dut.u_cache.m_alloc && !u_dut.u_cache.m_alloc_wb) begin
          m = int'(u_dut.u_cache.mshr_free_idx);
          waiting[m]     = 1'b1;
          passed[m]      = 0;
          alloc_cycle[m] = cycle;
        end
      end
      while (running) begin
        repeat (20) @(posedge clk);
        resend_nacked();
      end
      begin
        for (int unsigned n = 0; n < FillLines; n++) begin
          send_op(LopRead, line_of(n % MdcSets, 8 + n / MdcSets), 0, '0);
        end
        drain();
        running = 1'b0;
      end
    join
    $display("MEASURE mdc_fill_order: %0d lines, %0d fills, most fills ahead of a waiting one %0d (MSHR %0d), bound %0d, longest wait %0d cycles",
             FillLines, fills_total, most, most_mshr, FillPassMax, longest);
    if (fills_total < FillLines) fail($sformatf("%0d fills for %0d new lines", fills_total, FillLines));
    if (most > FillPassMax) fail($sformatf("MSHR %0d passed by %0d fills", most_mshr, most));
  endtask

  // ==========================================================================
  // Order of refused operations
  // ==========================================================================
  // Every read misses on a descriptor of its own, so the MSHRs stay busy
  // and most reads are refused. The refused reads are sent again at every
  // wake-up, the most recently refused first, so that a retry order of its
  // own would serve the youngest read.
  // A refused read must not wait behind ever younger reads: from its first
  // refusal to its output it may wait at most NackWaitMax cycles, the time
  // for every other tracker to hold the reserved MSHR once. A turn ends at
  // most one release interval (latency over NumMshr) after the turn begins,
  // plus the time for every refused read to be sent again (one per cycle)
  // and the pipeline.
  localparam int unsigned NackLines   = 3000;
  localparam int unsigned NackLatency = 400;
  localparam int unsigned NackTurnMax = NackLatency / NumMshr + NumRdTrk + 8;
  localparam int unsigned NackWaitMax = NumRdTrk * NackTurnMax;

  task automatic test_nack_order();
    int unsigned first_nack[int];
    int unsigned longest;
    int unsigned longest_trk;
    int unsigned refusals;
    bit          running;
    allow_nack = 1'b1;
    lat_min = NackLatency;
    lat_max = NackLatency;
    msch_ready_pct = 100;
    longest = 0;
    longest_trk = 0;
    refusals = 0;
    running = 1'b1;
    fork
      while (running) begin
        @(posedge clk);
        if (nack_valid && !first_nack.exists(int'(nack.trk))) begin
          first_nack[int'(nack.trk)] = cycle;
          refusals++;
        end
        if (ldec_valid && ldec_ready && first_nack.exists(int'(ldec_op.lop.trk))) begin
          int unsigned wait_cycles;
          wait_cycles = cycle - first_nack[int'(ldec_op.lop.trk)];
          if (wait_cycles > longest) begin
            longest     = wait_cycles;
            longest_trk = int'(ldec_op.lop.trk);
          end
          first_nack.delete(int'(ldec_op.lop.trk));
        end
      end
      while (running) begin
        @(posedge clk);
        if (wake) begin
          nack_q.reverse();
          resend_nacked();
        end
      end
      begin
        for (int unsigned n = 0; n < NackLines; n++) begin
          send_op(LopRead, line_of(n % MdcSets, 8 + n / MdcSets), 0, '0);
        end
        drain();
        running = 1'b0;
      end
    join
    $display("MEASURE mdc_nack_order: %0d lines, %0d reads refused, longest wait from first refusal to output %0d cycles (tracker %0d), bound %0d",
             NackLines, refusals, longest, longest_trk, NackWaitMax);
    if (fills_total < NackLines) fail($sformatf("%0d fills for %0d new lines", fills_total, NackLines));
    if (refusals == 0) fail("no read was refused");
    if (longest > NackWaitMax) fail($sformatf("tracker %0d waited %0d cycles after its first refusal",
                                              longest_trk, longest));
  endtask

  // ==========================================================================
  // Reservation of a tracker that is not sent again
  // ==========================================================================
  // svr_hif keeps a refused tracker of a held region back for as long as the
  // hold lasts. Its reservation must lapse once what it holds has been free
  // for longer than the retry timer, or the last quota slot of its
  // partition stays closed to every other operation.
  localparam int unsigned LapseLatency = 300;
  localparam int unsigned LapseWait    = svr_mdc_pkg::MdcResvLapse + 200;

  task automatic test_resv_lapse();
    int          gone;
    int unsigned nacks0;
    int unsigned start;
    allow_nack           = 1'b1;
    lat_min              = LapseLatency;
    lat_max              = LapseLatency;
    part_cfg[2].mshr_max = 5'd2;

    // two misses fill the quota, the third is refused and reserved
    for (int unsigned n = 1; n <= 3; n++) send_op(LopRead, line_of(n, 20), 0, '0, PartW'(2));
    start = cycle;
    while (nack_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("resv_lapse: the third miss was not refused");
    end
    gone = nack_q.pop_front();
    while (ops.size() > 0 || drv_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 4000) fail("resv_lapse: the first misses were not answered");
    end

    // the refused tracker stays away, and two misses need the whole quota
    repeat (LapseWait) @(posedge clk);
    nacks0 = nacks;
    send_op(LopRead, line_of(4, 20), 0, '0, PartW'(2));
    send_op(LopRead, line_of(5, 20), 0, '0, PartW'(2));
    start = cycle;
    while (ops.size() > 0 || drv_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 4000) fail("resv_lapse: the later misses were not answered");
    end
    if (nacks != nacks0) begin
      fail($sformatf("resv_lapse: %0d misses refused while the reserved tracker was away",
                     nacks - nacks0));
    end

    // the tracker comes back and is served
    nack_q.push_back(gone);
    drain();
    $display("resv_lapse: tracker %0d away for %0d cycles, later misses taken", gone, LapseWait);
  endtask

  // ==========================================================================
  // Reservation of a tracker that changes partition
  // ==========================================================================
  // A region commit can move the region of a refused tracker to another
  // partition between two of its tries. The reservation must then guard
  // the last quota slot of the new partition, or later misses take it and
  // the tracker is refused again at its return.
  localparam int unsigned MoveLatency = 300;

  task automatic wait_answered(input string what);
    int unsigned start;
    start = cycle;
    while (ops.size() > 0 || drv_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 4000) fail($sformatf("resv_move: %s not answered", what));
    end
  endtask

  task automatic test_resv_move();
    int          moved;
    int          late;
    int unsigned start;
    svr_cop_t    c;
    allow_nack           = 1'b1;
    lat_min              = MoveLatency;
    lat_max              = MoveLatency;
    part_cfg[2].mshr_max = 5'd2;
    part_cfg[3].mshr_max = 5'd2;

    // third miss of partition 2 is refused and reserved
    for (int unsigned n = 1; n <= 3; n++) send_op(LopRead, line_of(n, 30), 0, '0, PartW'(2));
    start = cycle;
    while (nack_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("resv_move: the third miss was not refused");
    end
    moved = nack_q.pop_front();
    repeat (4) @(posedge clk);
    if (!u_dut.u_cache.resv_valid || u_dut.u_cache.resv_idx != svr_mdc_pkg::MdcWaitW'(moved) ||
        !u_dut.u_cache.resv_known || u_dut.u_cache.resv_part != PartW'(2)) begin
      fail("resv_move: no reservation in partition 2");
    end

    // the region moves to partition 3 while two misses fill its quota
    send_op(LopRead, line_of(4, 30), 0, '0, PartW'(3));
    send_op(LopRead, line_of(5, 30), 0, '0, PartW'(3));
    c = retry_ops[moved];
    c.lop.part = PartW'(3);
    send(c);
    wait_answered("the misses of partition 3");
    if (nack_q.size() != 1 || !nack_pending(moved)) begin
      fail("resv_move: the moved tracker was not refused in a full partition");
    end
    void'(nack_q.pop_front());
    if (!u_dut.u_cache.resv_valid || u_dut.u_cache.resv_part != PartW'(3)) begin
      fail("resv_move: the reservation stayed in partition 2");
    end

    // two new misses of partition 3 come first, and the second is refused
    c = make_op(LopRead, line_of(6, 30), 0, '0, PartW'(3));
    send(c);
    c = make_op(LopRead, line_of(7, 30), 0, '0, PartW'(3));
    late = int'(c.lop.trk);
    send(c);
    send(retry_ops[moved]);
    wait_answered("the tracker back in partition 3");
    if (nack_pending(moved)) begin
      fail($sformatf("resv_move: tracker %0d refused again in its new partition", moved));
    end
    if (!nack_pending(late)) fail("resv_move: the reserved quota slot went to a later miss");
    drain();
    $display("resv_move: tracker %0d kept its reservation in partition 3", moved);
  endtask

  // ==========================================================================
  // MSHR limits changed under traffic
  // ==========================================================================
  // Software may write PART_MSHR at any time. Reads and writes of four
  // partitions keep the MSHRs full while the limits of partitions 0 and 1
  // change every few cycles, so that refused trackers hold the reservation
  // while a limit falls or rises. The hit stage takes the limits a cycle
  // after svr_csr, and the bound checkers must judge each allocation by the
  // limit it used.
  localparam int unsigned LimitOps     = 4000;
  localparam int unsigned LimitOpen    = 64;
  localparam int unsigned LimitChanges = 200;

  // Reads take trackers from 0 and writes from 64, each no more than the
  // hit stage has wait indices for, so that no two trackers in flight share
  // a wait index
  localparam int unsigned LimitRdTrk = NumRdTrk < 64 ? NumRdTrk : 64;
  localparam int unsigned LimitWrTrk = NumWrTrk < 64 ? NumWrTrk : 64;

  task automatic limit_send(input svr_lop_e op, input logic [MemLineW-1:0] line,
                            input logic [PartW-1:0] part);
    svr_cop_t    c;
    int          trk;
    int unsigned base;
    int unsigned span;
    base = op == LopRead ? 0 : 64;
    span = op == LopRead ? LimitRdTrk : LimitWrTrk;
    trk  = -1;
    while (trk < 0) begin
      for (int unsigned t = base; t < base + span; t++) begin
        if (trk < 0 && !trk_busy.exists(int'(t))) trk = int'(t);
      end
      if (trk < 0) @(posedge clk);
    end
    c = make_op(op, line, $urandom_range(63), op == LopWrite ? ClassW'($urandom_range(8)) : '0,
                part);
    c.lop.trk = TrkW'(trk);
    send(c);
  endtask

  task automatic test_resv_limit_change();
    int unsigned changes;
    int unsigned lag_allocs;
    int unsigned lag_below;
    int unsigned lag_last;
    int unsigned refusals;
    bit          running;
    allow_nack           = 1'b1;
    lat_min              = 60;
    lat_max              = 200;
    msch_ready_pct       = 100;
    ldec_ready_pct       = 100;
    gap_pct              = 0;
    part_cfg[0].mshr_max = 5'd4;
    part_cfg[1].mshr_max = 5'd4;
    part_cfg[2].mshr_max = 5'd6;
    part_cfg[3].mshr_max = 5'd6;
    changes    = 0;
    lag_allocs = 0;
    lag_below  = 0;
    lag_last   = 0;
    refusals   = 0;
    running    = 1'b1;
    fork
      // limit writes
      while (running) begin
        int unsigned part;
        repeat ($urandom_range(6, 2)) @(posedge clk);
        part = $urandom_range(1);
        part_cfg[part].mshr_max <= 5'($urandom_range(4, 1));
        changes++;
      end

      // allocations while another tracker holds the reservation, and the
      // limit at the port differs from the one the hit stage holds: of the
      // allocating partition, or of the reserved one for the last free MSHR
      while (running) begin
        logic [PartW-1:0] part;
        logic [PartW-1:0] resv_part;
        logic [MshrW:0]   limit_in;
        bit               other;
        @(posedge clk);
        if (nack_valid) refusals++;
        part      = u_dut.u_cache.lop.part;
        resv_part = u_dut.u_cache.resv_part;
        limit_in  = part_cfg[part].mshr_max;
        other     = u_dut.u_cache.resv_valid && !(u_dut.u_cache.resv_host &&
                    u_dut.u_cache.resv_wait_idx == u_dut.u_cache.resv_idx);
        if (u_dut.u_cache.m_alloc && u_dut.s2_req_q.kind == svr_mdc_pkg::KindHost && other &&
            (!u_dut.u_cache.resv_known || resv_part == part) &&
            limit_in != u_dut.u_cache.u_hit.mshr_max_q[part]) begin
          lag_allocs++;
          if (u_dut.u_cache.part_count[part] + (MshrW + 1)'(2) > limit_in) lag_below++;
        end
        if (u_dut.u_cache.m_alloc && other && u_dut.u_cache.resv_known &&
            !u_dut.u_cache.mshr_free_two &&
            u_dut.u_cache.part_count[resv_part] < part_cfg[resv_part].mshr_max &&
            u_dut.u_cache.part_count[resv_part] >= u_dut.u_cache.u_hit.mshr_max_q[resv_part]) begin
          lag_last++;
        end
      end

      // svr_hif sends a refused tracker again at the next wake
      while (running) begin
        @(posedge clk);
        if (wake) resend_nacked();
      end

      begin
        for (int unsigned n = 0; n < LimitOps; n++) begin
          int unsigned r;
          while (ops.size() + drv_q.size() >= LimitOpen) @(posedge clk);
          r = $urandom_range(9);
          limit_send(r < 5 ? LopRead : LopWrite,
                     line_of($urandom_range(MdcSets - 1), $urandom_range(23)),
                     PartW'($urandom_range(3)));
          if (n % 200 == 199) resend_nacked();
        end
        drain();
        running = 1'b0;
      end
    join
    flush();
    check_dram();
    $display("MEASURE mdc_resv_limit_change: %0d ops, %0d limit writes, %0d refusals, %0d fills, %0d allocations under a reservation with the limit input changed, %0d of them above the new limit, %0d last free MSHRs taken below a raised limit of the reserved partition",
             LimitOps, changes, refusals, fills_total, lag_allocs, lag_below, lag_last);
    if (changes < LimitChanges) fail($sformatf("only %0d limit writes", changes));
    if (refusals == 0) fail("no operation was refused for an MSHR");
    if (lag_below == 0) fail("no allocation under a reservation above a limit just lowered");
    if (lag_last == 0) fail("no last free MSHR taken below a limit just raised");
  endtask

  // ==========================================================================
  // Test processes
  // ==========================================================================
  // Every test runs from a process of its own, because Verilator inlines the
  // tasks a process calls and the C++ build of one huge coroutine takes far
  // longer than that of many small ones.
  event tests_go;
  bit   test_known;
  bit   test_over;

`define SVR_MDC_TEST(NAME, CALL) \
  initial begin \
    @(tests_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      CALL; \
      test_over = 1'b1; \
    end \
  end

  `SVR_MDC_TEST("mdc_random",             test_random())
  `SVR_MDC_TEST("mdc_random_err",         test_random_err())
  `SVR_MDC_TEST("mdc_hit_miss",           test_hit_miss())
  `SVR_MDC_TEST("mdc_evict",              test_evict())
  `SVR_MDC_TEST("mdc_nack",               test_nack())
  `SVR_MDC_TEST("mdc_fill_err",           test_fill_err())
  `SVR_MDC_TEST("mdc_wb_err",             test_wb_err())
  `SVR_MDC_TEST("mdc_walk_clear",         test_walk_clear())
  `SVR_MDC_TEST("mdc_poison",             test_poison())
  `SVR_MDC_TEST("mdc_poison_addr",        test_poison_addr())
  `SVR_MDC_TEST("mdc_update_rate",        test_update_rate())
  `SVR_MDC_TEST("mdc_reset",              test_reset())
  `SVR_MDC_TEST("mdc_random_int",         test_random_int())
  `SVR_MDC_TEST("mdc_wb_order",           test_wb_order())
  `SVR_MDC_TEST("mdc_walk_traffic",       test_walk_traffic())
  `SVR_MDC_TEST("mdc_wb_err_remiss",      test_wb_err_remiss())
  `SVR_MDC_TEST("mdc_clear_traffic",      test_clear_traffic())
  `SVR_MDC_TEST("mdc_poison_fill_err",    test_poison_fill_err())
  `SVR_MDC_TEST("mdc_stall_same_page",    test_stall_same_page())
  `SVR_MDC_TEST("mdc_tier_place",         test_tier_place())
  `SVR_MDC_TEST("mdc_tier_frame_claim",   test_tier_frame_claim())
  `SVR_MDC_TEST("mdc_tier_take_hide",     test_tier_take_hide())
  `SVR_MDC_TEST("mdc_tier_append_order",  test_tier_append_order())
  `SVR_MDC_TEST("mdc_tier_capfail_page",  test_tier_capfail_page())
  `SVR_MDC_TEST("mdc_tier_capfail_edge",  test_tier_capfail_edge())
  `SVR_MDC_TEST("mdc_tier_engine",        test_tier_engine())
  `SVR_MDC_TEST("mdc_tier_commit_poison", test_tier_commit_poison())
  `SVR_MDC_TEST("mdc_tier_clear_locked",  test_tier_clear_locked())
  `SVR_MDC_TEST("mdc_tier_age",           test_tier_age())
  `SVR_MDC_TEST("mdc_tier_age_fetch_err", test_tier_age_fetch_err())
  `SVR_MDC_TEST("mdc_tier_hot",           test_tier_hot())
  `SVR_MDC_TEST("mdc_tier_pipe_stall",    test_tier_pipe_stall())
  `SVR_MDC_TEST("mdc_tier_copy_pend",     test_tier_copy_pend())
  `SVR_MDC_TEST("mdc_poison_fetch_fail",  test_poison_fetch_fail())
  `SVR_MDC_TEST("mdc_clear_pinned",       test_clear_pinned())
  `SVR_MDC_TEST("mdc_wb_err_turns",       test_wb_err_turns())
  `SVR_MDC_TEST("mdc_issue_host_first",   test_issue_host_first())
  `SVR_MDC_TEST("mdc_issue_move_time",    test_issue_move_time())
  `SVR_MDC_TEST("mdc_replay_order",       test_replay_order())
  `SVR_MDC_TEST("mdc_fill_order",         test_fill_order())
  `SVR_MDC_TEST("mdc_nack_order",         test_nack_order())
  `SVR_MDC_TEST("mdc_resv_lapse",         test_resv_lapse())
  `SVR_MDC_TEST("mdc_resv_move",          test_resv_move())
  `SVR_MDC_TEST("mdc_resv_limit_change",  test_resv_limit_change())
  `SVR_MDC_TEST("mdc_tier_zero_free",     test_tier_zero_free())
  `SVR_MDC_TEST("mdc_tier_promote_edge",  test_tier_promote_edge())
