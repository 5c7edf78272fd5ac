// ============================================================================
// tb_mdc_tests.svh : svr_mdc test cases
// ============================================================================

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
    for (int i = 0; i < n_ops; i++) begin
      int unsigned set;
      int unsigned tag;
      set = $urandom_range(15) * 8;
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
    host_write_error(p, 1'b1);
    host_write_error(q, 1'b1);
    host_write_error(r, 1'b0);
    quiesce(60);
    if (err_count[ErrHostWr] != 3) fail("host write errors not logged");
    foreach (err_log[i]) begin
      if (err_log[i].addr != HostAddrW'(mem_line_addr(p)) &&
          err_log[i].addr != HostAddrW'(mem_line_addr(q)) &&
          err_log[i].addr != HostAddrW'(mem_line_addr(r))) fail("logged address");
    end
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
  // Update rate on a stream of writes to one page
  // ==========================================================================
  task automatic test_update_rate();
    int unsigned n;
    int unsigned start;
    int unsigned accepted;
    real rate;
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
    $display("THROUGHPUT mdc_update_rate: %0d writes over eight pages in %0d cycles, %0.3f per cycle",
             n, cycle - start, real'(n) / real'(cycle - start));
    quiesce();

    // 32 pages in one bank, so every write reads the bank and drains wait
    allow_nack = 1'b1;
    for (int i = 0; i < 32; i++) send_op(LopRead, line_of(32 + i, 0), 0, '0);
    drain();
    for (int i = 0; i < n; i++) begin
      drv_q.push_back(make_op(LopWrite, line_of(32 + i % 32, 0), i % 64, 4'($urandom_range(8))));
    end
    while (!(lcmp_valid && lcmp_ready)) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < n) begin
      if (lcmp_valid && lcmp_ready) accepted++;
      @(posedge clk);
    end
    $display("THROUGHPUT mdc_update_rate: %0d writes over 32 pages of one bank in %0d cycles, %0.3f per cycle",
             n, cycle - start, real'(n) / real'(cycle - start));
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

  task automatic run_test();
    case (test_name)
      "mdc_random":      test_random();
      "mdc_random_err":  test_random_err();
      "mdc_hit_miss":    test_hit_miss();
      "mdc_evict":       test_evict();
      "mdc_nack":        test_nack();
      "mdc_fill_err":    test_fill_err();
      "mdc_wb_err":      test_wb_err();
      "mdc_walk_clear":  test_walk_clear();
      "mdc_poison":      test_poison();
      "mdc_update_rate": test_update_rate();
      "mdc_reset":       test_reset();
      default:           fail("unknown test");
    endcase
  endtask
