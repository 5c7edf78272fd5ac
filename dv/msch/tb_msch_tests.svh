// ============================================================================
// tb_msch_tests.svh : svr_msch test cases
// ============================================================================

  // ==========================================================================
  // Reservation monitor
  // ==========================================================================
  bit  host_rd_stalled;
  bit  mdc_taken_while_host_full;
  bit  wr_refused      [NumClient];
  int  shared_waits;
  int  shared_wait[NumClient];   // cycles a shared client with room has waited
  int  wr_open_max     [NumClient];
  bit  refused_before  [NumClient];  // the request was refused in the previous cycle
  bit  lane_full_before[NumClient];
  int  lane_refusals;                // first-cycle refusals for a full range of another type
  int  since_reset;

  // A range of the lane is full. The ldec lane counts its host reads only.
  function automatic bit lane_full(int c);
    int copies = 0;
    if (c == Host) begin
      foreach (copy_open[e]) copies += copy_open[e];
      return open_cnt[Host][0] - copies >= int'(RdqHostMax);
    end
    if (RdEntries[c] > 0 && open_cnt[c][0] >= int'(RdEntries[c])) return 1'b1;
    if (open_cnt[c][1] >= int'(WrEntries[c])) return 1'b1;
    for (int e = 0; e < NumEng; e++) begin
      if ((e == EngTier ? Tier : Rpk) == c && post_open[e] >= int'(EngPostMax)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A lane is refused only when the entries of its own range are all held,
  // or in the first cycle of a request while any range of the lane is full.
  // Ready is registered, so it is low in the first cycle after reset. The
  // counts here lag the entries by a cycle, so a range full in the previous
  // cycle counts as well.
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset      = 0;
      refused_before   = '{default: 1'b0};
      lane_full_before = '{default: 1'b0};
    end else begin
      for (int c = 0; c < NumClient; c++) begin
        // The clients other than the host share one port, whose owner is
        // chosen a cycle ahead among the waiting clients in turn, so a client
        // with room waits at most one cycle per shared client.
        bit held;
        bit refused;
        bit full;
        held    = 1'b0;
        refused = cl_valid[c] && !cl_ready[c];
        full    = lane_full(c) || lane_full_before[c];
        // a destination write may also wait for its engine's open writes
        if (refused && since_reset > 0) begin
          bit range_held;
          range_held = cl_req[c].write ? open_cnt[c][1] >= int'(WrEntries[c])
                                       : open_cnt[c][0] >= int'(RdEntries[c]);
          if (c == Host && !cl_req[c].write) host_rd_stalled = 1'b1;
          if (is_posted(c, cl_req[c]) && post_open[eng_of(c, cl_req[c])] >= int'(EngPostMax)) begin
            post_refused[eng_of(c, cl_req[c])] = 1'b1;
          end else if (range_held && (c != Host || !cl_req[c].write)) begin
            if (cl_req[c].write) wr_refused[c] = 1'b1;
          end else if (!refused_before[c] && full) begin
            lane_refusals++;
          end else if (c != Host && shared_wait[c] < NumClient - 1) begin
            held = 1'b1;
            shared_waits++;
          end else if (c == Host && cl_req[c].write) begin
            fail("host write refused");
          end else begin
            fail($sformatf("client %0d request refused with %0d reads and %0d writes open", c,
                           open_cnt[c][0], open_cnt[c][1]));
          end
        end
        shared_wait[c]      = held ? shared_wait[c] + 1 : 0;
        refused_before[c]   = refused;
        lane_full_before[c] = lane_full(c);
        if (open_cnt[c][1] > wr_open_max[c]) wr_open_max[c] = open_cnt[c][1];
      end
      since_reset++;
      if (cl_valid[Mdc] && cl_ready[Mdc] && open_cnt[Host][0] >= int'(RdqHostMax)) begin
        mdc_taken_while_host_full = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stimulus shapes
  // ==========================================================================
  function automatic longint far_line(int i);
    return make_line(8 + i % 16, 100 + (i / 16) % 64, (i / 1024) % 128);
  endfunction

  function automatic void background_reads(int count, int first);
    for (int i = 0; i < count; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0, far_line(first + i), PrioShare, 0));
    end
  endfunction

  function automatic void report(string what);
    $display("%s: %s: %0d cycles, %0d reads, %0d writes, max latency %0d, bound %0d, fwd %0d",
             test_name, what, cycle, reads_done, writes_done, max_latency, bound_base(), forwarded);
    $display("%s: %0d first-cycle refusals while another range of the lane was full", test_name,
             lane_refusals);
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_random(int count);
    gen_random(count, 24);
    wait_idle(100000);
    check_image();
  endtask

  task automatic test_fwd();
    longint l_full   = make_line(1, 1, 1);
    longint l_narrow = make_line(1, 1, 2);
    longint l_part   = make_line(1, 1, 3);
    longint l_mdc    = make_line(1, 1, 4);
    longint l_host   = make_line(1, 1, 5);
    longint l_same   = make_line(1, 1, 6);
    item_t  item;

    // keep reads waiting so that writes stay queued
    u_ddr.set_ready(100, 100, 40);
    ready_k = 3;
    background_reads(40, 0);
    add(Host, make_item(Host, 1'b1, 1'b0, l_full, PrioShare, 0));
    add(Host, make_item(Host, 1'b0, 1'b0, l_full, PrioShare, 0));
    add(Host, make_item(Host, 1'b0, 1'b1, l_full, PrioShare, 0));
    item = make_item(Host, 1'b1, 1'b1, l_narrow, PrioShare, 0);
    add(Host, item);
    add(Host, make_item(Host, 1'b0, 1'b1, l_narrow, PrioShare, 0));
    add(Host, make_item(Host, 1'b0, 1'b0, l_narrow, PrioShare, 0));
    item = make_item(Host, 1'b1, 1'b0, l_part, PrioShare, 0);
    item.wdata.strb = 64'h00ff_00ff_0f0f_f0f0;
    add(Host, item);
    add(Host, make_item(Host, 1'b0, 1'b0, l_part, PrioShare, 0));
    add(Mdc, make_item(Mdc, 1'b1, 1'b0, l_mdc, PrioShare, 0));
    background_reads(8, 40);
    item = make_item(Host, 1'b0, 1'b0, l_mdc, PrioShare, 0);
    item.after = seq - 8;
    add(Host, item);
    add(Host, make_item(Host, 1'b1, 1'b0, l_host, PrioShare, 0));
    background_reads(4, 48);
    item = make_item(Mdc, 1'b0, 1'b0, l_host, PrioShare, 0);
    item.after = seq - 4;
    add(Mdc, item);
    // a host write and an mdc read of one line in the same cycle
    background_reads(1, 52);
    item = make_item(Host, 1'b1, 1'b0, l_same, PrioShare, 0);
    item.after = seq;
    add(Host, item);
    item = make_item(Mdc, 1'b0, 1'b0, l_same, PrioShare, 0);
    item.after = seq - 1;
    add(Mdc, item);
    background_reads(200, 53);
    wait_idle(20000);
    check_image();
    if (ar_to_line.exists(l_same)) fail("same-cycle read of a written line went to DRAM");
    if (ar_to_line.exists(l_full)) fail("read of a fully written line went to DRAM");
    if (ar_to_line.exists(l_mdc)) fail("host read of a queued mdc write went to DRAM");
    if (ar_to_line.exists(l_host)) fail("mdc read of a queued host write went to DRAM");
    if (!ar_to_line.exists(l_narrow) || ar_to_line[l_narrow] != 1) begin
      fail("a full read after a narrow write must read DRAM once");
    end
    if (!ar_to_line.exists(l_part)) fail("a read of partly written line must read DRAM");
    report("forwarding");
  endtask

  task automatic test_merge();
    longint m1 = make_line(2, 7, 1);
    longint m2 = make_line(2, 7, 2);
    longint m3 = make_line(2, 7, 3);
    item_t  w1;
    item_t  w2;
    int     w2_ctx;
    int     w1_ctx;
    longint w1_resp_cycle;

    u_ddr.set_ready(100, 100, 40);
    ready_k = 3;
    background_reads(40, 0);
    w1 = make_item(Host, 1'b1, 1'b0, m1, PrioShare, 0);
    w1.wdata.strb = 64'h0000_0000_ffff_ffff;
    add(Host, w1);
    w1_ctx = seq;
    w2 = make_item(Host, 1'b1, 1'b0, m1, PrioExcess, 0);
    w2.wdata.strb = 64'hffff_ffff_0000_0000;
    add(Host, w2);
    w2_ctx = seq;
    add(Mdc, make_item(Mdc, 1'b1, 1'b0, m2, PrioShare, 0));
    add(Mdc, make_item(Mdc, 1'b1, 1'b0, m2, PrioShare, 0));
    add(Host, make_item(Host, 1'b1, 1'b0, m3, PrioShare, 1));
    add(Host, make_item(Host, 1'b0, 1'b0, m3, PrioShare, 0));
    add(Host, make_item(Host, 1'b1, 1'b0, m3, PrioShare, 1));
    background_reads(20, 40);
    add(Host, make_item(Host, 1'b0, 1'b0, m1, PrioShare, 0));
    background_reads(200, 60);
    w1_resp_cycle = -1;
    fork
      begin
        while (!accepted_seq.exists(w1_ctx) || open_req.exists(w1_ctx)) @(posedge clk);
        w1_resp_cycle = cycle;
      end
    join_none
    wait_idle(20000);
    check_image();
    if (!aw_to_line.exists(m1) || aw_to_line[m1] != 1) fail("two queued host writes did not merge");
    if (!aw_to_line.exists(m2) || aw_to_line[m2] != 2) fail("mdc writes must not merge");
    if (!aw_to_line.exists(m3) || aw_to_line[m3] != 2) fail("a write merged across a read");
    if (ar_to_line.exists(m1)) fail("read of the merged full line went to DRAM");
    if (w1_resp_cycle < 0 || w1_resp_cycle > first_aw_cycle) begin
      fail("the older write of a merge was not answered at the merge");
    end
    if (credit_cycle.size() == 0 || credit_cycle[0] > first_aw_cycle + 2) begin
      fail("credit of the merged write did not return at once");
    end
    report("merge");
  endtask

  task automatic test_watermark();
    cfg.wq_high = 7'd16;
    cfg.wq_low  = 7'd4;
    cfg.age_max = 10'd1023;
    u_ddr.set_ready(100, 100, 30);
    ready_k = 4;
    for (int i = 0; i < 300; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0, far_line(i), PrioShare, 0));
      if (i % 4 == 0 && i < 160) begin
        add(Host, make_item(Host, 1'b1, 1'b0, make_line(3, 9, i / 4), PrioShare, 0));
      end
    end
    wait_idle(40000);
    check_image();
    // acceptance runs three cycles ahead of the queue count
    if (pending_max_before_aw < int'(cfg.wq_high) || pending_max_before_aw > int'(cfg.wq_high) + 3)
    begin
      fail($sformatf("first write issued at %0d queued, high watermark %0d", pending_max_before_aw,
                     cfg.wq_high));
    end
    report($sformatf("watermark, first write issued at %0d queued", pending_max_before_aw));
  endtask

  task automatic test_watermark_drain();
    int level;
    cfg.wq_high = 7'd16;
    cfg.wq_low  = 7'd4;
    cfg.age_max = 10'd1023;
    u_ddr.set_ready(100, 100, 30);
    ready_k = 4;
    for (int i = 0; i < 400; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0, far_line(i), PrioShare, 0));
      if (i % 4 == 0 && i < 160) begin
        add(Host, make_item(Host, 1'b1, 1'b0, make_line(3, 9, i / 4), PrioShare, 0));
      end
    end
    // wait for the first drain and see where it stops
    while (first_aw_cycle < 0) @(posedge clk);
    level = 1000;
    for (int i = 0; i < 40; i++) begin
      @(posedge clk);
      if (pending_wr < level) level = pending_wr;
    end
    if (level > int'(cfg.wq_low)) fail($sformatf("drain stopped at %0d queued writes", level));
    // the drain issues one write per cycle
    if (aw_cycle.size() < 12 || aw_cycle[11] - aw_cycle[0] > 11 + 2) begin
      fail($sformatf("drain issued %0d writes, the 12th %0d cycles after the first",
                     aw_cycle.size(), aw_cycle.size() >= 12 ? aw_cycle[11] - aw_cycle[0] : -1));
    end
    wait_idle(40000);
    check_image();
    report($sformatf("drain, lowest level %0d", level));
  endtask

  task automatic test_runs();
    real dut_rate;
    real fcfs_rate;
    cfg.age_max = 10'd1023;
    cfg.run_max = 4'd8;
    u_ddr.set_ready(100, 100, 50);
    ready_k = 2;
    for (int i = 0; i < 4000; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0,
                          make_line($urandom_range(0, 3), $urandom_range(0, 3),
                                    $urandom_range(0, 127)),
                          PrioShare, 0));
    end
    wait_idle(60000);
    dut_rate  = real'(u_ddr.row_hits()) / real'(u_ddr.accesses());
    fcfs_rate = real'(fcfs_hits) / real'(fcfs_accesses);
    $display("%s: row hits %0.3f scheduled, %0.3f first come first served", test_name, dut_rate,
             fcfs_rate);
    $display("%s: longest run %0d, %0d of %0d reads past run_max %0d, %0d starved another row",
             test_name, run_max_seen, run_over, ar_count, cfg.run_max, run_starved);
    if (dut_rate < fcfs_rate + 0.10) fail("runs do not raise the row-hit fraction");
    if (run_starved != 0) begin
      fail($sformatf("%0d reads extended a run past run_max while another row waited",
                     run_starved));
    end
    report("runs");
  endtask

  task automatic test_dr6();
    longint      x = make_line(5, 5, 5);
    longint      y = make_line(5, 5, 6);
    longint      z = make_line(5, 5, 7);
    item_t       item;
    int unsigned wr_ctx;
    int unsigned chain_ctx;
    int unsigned read_ctx;
    int unsigned same_ctx;
    cfg.wq_high = 7'd60;
    cfg.age_max = 10'd1023;
    u_ddr.set_ready(100, 100, 60);
    ready_k = 2;
    background_reads(400, 0);
    item = make_item(Host, 1'b1, 1'b0, x, PrioShare, 0);
    item.wdata.strb = 64'h0000_0000_0000_ffff;
    add(Host, item);
    wr_ctx = seq;
    background_reads(20, 400);
    add(Host, make_item(Host, 1'b0, 1'b0, x, PrioShare, 0));
    background_reads(1000, 420);
    // an mdc write behind a queued host write, then a read: both writes turn urgent
    item = make_item(Host, 1'b1, 1'b0, y, PrioShare, 0);
    item.wdata.strb = 64'h0000_0000_00ff_0000;
    add(Host, item);
    chain_ctx = seq;
    item = make_item(Mdc, 1'b1, 1'b0, y, PrioShare, 0);
    item.wdata.strb = 64'h0000_ff00_0000_0000;
    item.after = seq;
    add(Mdc, item);
    background_reads(10, 1420);
    item = make_item(Host, 1'b0, 1'b0, y, PrioShare, 0);
    item.after = seq - 10;
    add(Host, item);
    read_ctx = seq;
    background_reads(1, 1430);
    item = make_item(Host, 1'b1, 1'b0, z, PrioShare, 0);
    item.wdata.strb = 64'h0000_00ff_0000_0000;
    item.after = seq;
    add(Host, item);
    item = make_item(Mdc, 1'b0, 1'b0, z, PrioShare, 0);
    item.after = seq - 1;
    add(Mdc, item);
    same_ctx = seq;
    background_reads(1000, 1431);
    while (!open_req.exists(wr_ctx) || cycle < 10) @(posedge clk);
    for (int i = 0; i < 600 && open_req.exists(wr_ctx); i++) @(posedge clk);
    if (open_req.exists(wr_ctx)) fail("partial write under a read stream not done in 600 cycles");
    while (!accepted_seq.exists(read_ctx)) @(posedge clk);
    for (int i = 0; i < 600 && open_req.exists(read_ctx); i++) @(posedge clk);
    if (open_req.exists(chain_ctx) || open_req.exists(read_ctx)) begin
      fail("read behind two queued writes not done in 600 cycles");
    end
    while (!accepted_seq.exists(same_ctx)) @(posedge clk);
    for (int i = 0; i < 600 && open_req.exists(same_ctx); i++) @(posedge clk);
    if (open_req.exists(same_ctx)) fail("read beside a partial write not done in 600 cycles");
    wait_idle(60000);
    check_image();
    report("urgent partial write");
  endtask

  task automatic test_credit();
    u_ddr.set_latency(300);
    latency = 300;
    for (int i = 0; i < 400; i++) begin
      longint line = $urandom_range(0, 3) == 0 ? make_line(6, 1, $urandom_range(0, 7))
                                               : make_line(6, 2 + i, 0);
      add(Host, make_item(Host, 1'b1, $urandom_range(0, 3) == 0, line, rand_prio(),
                          $urandom_range(0, 2)));
    end
    fork
      begin
        bit hit_zero = 1'b0;
        while (stim[Host].size() > 0) begin
          @(posedge clk);
          if (credits == 0) hit_zero = 1'b1;
        end
        if (!hit_zero) fail("credits never ran out");
      end
    join
    wait_idle(60000);
    check_image();
    report("credits");
  endtask

  task automatic test_reserve();
    u_ddr.set_latency(400);
    latency = 400;
    for (int i = 0; i < 300; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0, far_line(i), rand_prio(), 0));
    end
    for (int i = 0; i < 60; i++) begin
      add(Mdc, make_item(Mdc, i % 3 == 0, 1'b0, make_line(7, 3, i), PrioShare, 0));
    end
    offer_pct = '{100, 30, 100, 100, 100};
    wait_idle(60000);
    check_image();
    if (!host_rd_stalled) fail("host reads never filled their entries");
    if (!mdc_taken_while_host_full) fail("no mdc request accepted while host reads were full");
    report("reserved entries");
  endtask

  task automatic test_slverr();
    for (int i = 0; i < 4; i++) begin
      longint rl = make_line(9, 1, i);
      longint wl = make_line(9, 2, i);
      u_ddr.inject_error(1'b0, rl << LineOffW, 1);
      rd_err_left[rl] = 1;
      u_ddr.inject_error(1'b1, wl << LineOffW, 1);
      wr_err_left[wl] = 1;
      add(i % 2 ? Mdc : Host, make_item(i % 2 ? Mdc : Host, 1'b0, 1'b0, rl, PrioShare, 0));
      add(i % 2 ? Mdc : Host, make_item(i % 2 ? Mdc : Host, 1'b1, 1'b0, wl, PrioShare, 0));
      background_reads(10, 10 * i);
    end
    gen_random(300, 24);
    wait_idle(40000);
    check_image();
    report("SLVERR");
  endtask

  // The throughput target holds at 80 cycles downstream, so the stream runs
  // without the bank-conflict delay, which random rows would add to nearly
  // every read.
  task automatic test_stream();
    longint ar_first;
    real    rate;
    u_ddr.set_bank(13, 18, 18, 0);
    conflict = 0;
    for (int i = 0; i < 20000; i++) begin
      add(Host, make_item(Host, 1'b0, 1'b0,
                          make_line($urandom_range(0, 31), $urandom_range(0, 1023),
                                    $urandom_range(0, 127)), PrioShare, 0));
    end
    wait_idle(60000);
    rate = real'(ar_count) / real'(last_ar_cycle - first_ar_cycle + 1);
    $display("%s: %0d reads issued in %0d cycles, %0.3f per cycle", test_name, ar_count,
             last_ar_cycle - first_ar_cycle + 1, rate);
    if (rate < 0.95) fail($sformatf("read issue rate %0.3f below 0.95", rate));
    report("stream");
  endtask

  // reset in mid-traffic, then requests in the first cycle after it
  task automatic test_reset();
    gen_random(1500, 24);
    repeat (1500) @(posedge clk);
    if (open_req.size() == 0) fail("no traffic in flight at the reset");
    rst_n <= 1'b0;
    @(posedge clk);
    for (int c = 0; c < NumClient; c++) stim[c].delete();
    open_req.delete();
    shadow.delete();
    open_cnt    = '{default: 0};
    post_open   = '{default: 0};
    copy_open   = '{default: 0};
    foreach (post_queued[e]) post_queued[e].delete();
    foreach (post_order[e]) post_order[e].delete();
    aw_inflight.delete();
    credits     = WrqHostMax;
    pending_wr  = 0;
    ar_count    = 0;
    aw_count    = 0;
    beat_rd     = 0;
    beat_wr     = 0;
    cl_valid   <= '0;
    repeat (4) @(posedge clk);
    if (cl_ready != '0) fail("ready while in reset");
    // New lines only, because writes cut by the reset may or may not have
    // landed. The tier lane writes its ring here, so that the line may be
    // read after it.
    for (int c = 0; c < NumClient; c++) begin
      item_t item;
      item = make_item(c, 1'b1, 1'b0, make_line(20 + c, 500, 1), PrioShare, 0);
      if (c == Tier) item.req.tag.src = SrcRing;
      add(c, item);
      add(c, make_item(c, c == Rpk, 1'b0, make_line(20 + c, 500, 1), PrioShare, 0));
    end
    for (int c = 0; c < NumClient; c++) begin
      cl_valid[c] <= 1'b1;
      cl_req[c]   <= stim[c][0].req;
      cl_wdata[c] <= stim[c][0].wdata;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    // the host port and the shared port each take a request in that cycle
    if (!cl_ready[Host] || $countones(cl_ready[Rpk:Mdc]) != 1) begin
      fail("request not accepted in the first cycle after reset");
    end
    for (int i = 0; i < 300; i++) begin
      int    c = $urandom_range(0, NumClient - 1);
      item_t item;
      item = make_item(c, c == Rpk || $urandom_range(0, 1), 1'b0,
                       make_line(24, 600 + i % 8, i % 16), PrioShare, 0);
      if (is_posted(c, item.req)) item.req.addr = MemAddrW'(dest_line(i) << LineOffW);
      add(c, item);
    end
    wait_idle(40000);
    check_image();
    report("reset");
  endtask

  // a stream of host writes that merge every cycle, beside a queued write and its read
  task automatic test_merge_stream();
    longint a = make_line(10, 3, 1);
    longint b = make_line(10, 4, 2);
    item_t  item;
    item = make_item(Host, 1'b1, 1'b0, a, PrioShare, 0);
    item.wdata.strb = 64'h0000_0000_0000_ffff;
    add(Host, item);
    add(Host, make_item(Host, 1'b0, 1'b0, a, PrioShare, 0));
    for (int i = 0; i < 3000; i++) begin
      add(Host, make_item(Host, 1'b1, 1'b0, b, PrioShare, 0));
    end
    wait_idle(20000);
    check_image();
    if (!aw_to_line.exists(b) || aw_to_line[b] > 1500) fail("writes to one line did not merge");
    report("merge stream");
  endtask

  // a forwarded read beside a stream of host write launches
  task automatic test_fwd_launch();
    longint a = make_line(11, 3, 1);
    item_t  item;
    u_ddr.set_latency(10);
    latency = 10;
    for (int i = 0; i < 400; i++) begin
      add(Host, make_item(Host, 1'b1, 1'b0, make_line(12, 1 + i, 0), PrioShare, 0));
    end
    add(Host, make_item(Host, 1'b1, 1'b0, a, PrioShare, 0));
    item = make_item(Mdc, 1'b0, 1'b0, a, PrioShare, 0);
    item.after = seq;
    add(Mdc, item);
    for (int i = 0; i < 3000; i++) begin
      add(Host, make_item(Host, 1'b1, 1'b0, make_line(13 + i % 8, 1 + i / 8, i % 4), PrioShare,
                          0));
    end
    wait_idle(20000);
    check_image();
    if (ar_to_line.exists(a)) fail("read of a fully written line went to DRAM");
    report("forward beside launches");
  endtask

  // forwarded reads of one line keep arriving while a read of another line waits to forward
  task automatic test_fwd_fair();
    longint a = make_line(14, 3, 1);
    longint b = make_line(14, 3, 2);
    add(Host, make_item(Host, 1'b1, 1'b0, a, PrioShare, 0));
    add(Host, make_item(Host, 1'b1, 1'b0, b, PrioShare, 0));
    for (int i = 0; i < 50; i++) add(Host, make_item(Host, 1'b0, 1'b0, a, PrioShare, 0));
    add(Host, make_item(Host, 1'b0, 1'b0, b, PrioShare, 0));
    for (int i = 0; i < 3000; i++) add(Host, make_item(Host, 1'b0, 1'b0, a, PrioShare, 0));
    wait_idle(40000);
    check_image();
    if (forwarded < 50) fail($sformatf("only %0d reads forwarded", forwarded));
    report("forwarding order");
  endtask

  // a read forwarded from a write that later fails keeps the written data
  task automatic test_fwd_slverr();
    item_t item;
    for (int i = 0; i < 4; i++) begin
      longint line = make_line(15, 1, i);
      u_ddr.inject_error(1'b1, line << LineOffW, 1);
      wr_err_left[line] = 1;
      add(Host, make_item(Host, 1'b1, i % 2 == 1, line, PrioShare, 0));
      item = make_item(i < 2 ? Host : Mdc, 1'b0, i % 2 == 1, line, PrioShare, 0);
      item.after = seq;
      add(i < 2 ? Host : Mdc, item);
      add(Host, make_item(Host, 1'b0, 1'b0, far_line(i), PrioShare, 0));
    end
    wait_idle(20000);
    check_image();
    if (forwarded < 4) fail($sformatf("%0d of 4 reads forwarded", forwarded));
    report("forward from a failing write");
  endtask


  // aged reads go oldest first: the tier lane's reads hold high entries and
  // are committed before the host reads, which hold low entries
  task automatic test_age();
    longint tier_lines[$];
    longint host_lines[$];
    longint order[$];
    cfg.age_max = 10'd64;
    u_ddr.set_ready(100, 100, 0);
    ready_k = 2;
    for (int i = 0; i < 4; i++) begin
      tier_lines.push_back(make_line(i, 10 + i, 1));
      add(Tier, make_item(Tier, 1'b0, 1'b0, tier_lines[i], PrioBg, 0));
    end
    for (int i = 0; i < 12; i++) begin
      host_lines.push_back(make_line(4 + i, 20 + i, 2));
      add(Host, make_item(Host, 1'b0, 1'b0, host_lines[i], PrioShare, 0));
    end
    // host reads are offered only after the last tier read was accepted
    for (int i = 0; i < 12; i++) stim[Host][i].after = seq - 12;
    while (!accepted_seq.exists(seq)) @(posedge clk);
    repeat (int'(cfg.age_max) + 40) @(posedge clk);
    fork
      begin
        while (order.size() < 16) begin
          @(posedge clk);
          if (arvalid && arready) order.push_back(longint'(araddr) >> LineOffW);
        end
      end
    join_none
    u_ddr.set_ready(100, 100, 100);
    wait_idle(20000);
    for (int i = 0; i < 4; i++) begin
      if (order[i] != tier_lines[i]) begin
        fail($sformatf("aged read %0d issued %0d: line %0h, expected the older tier line %0h", i,
                       i, order[i], tier_lines[i]));
      end
    end
    for (int i = 0; i < 12; i++) begin
      if (order[4+i] != host_lines[i]) fail("aged host reads out of commit order");
    end
    report("age order");
  endtask

  // under the age limit, in-share reads go before excess reads before background reads
  task automatic test_prio();
    svr_prio_e issued[$];
    int        count[3];
    cfg.age_max = 10'd1023;
    u_ddr.set_ready(100, 100, 0);
    ready_k = 2;
    // a first read holds the AR register, so that none of the reads below issues early
    add(Host, make_item(Host, 1'b0, 1'b0, make_line(31, 500, 0), PrioShare, 0));
    while (!(beat_valid && !beat_write)) @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      svr_prio_e prio = svr_prio_e'(2 - i % 3);
      int        client = i % 5 == 0 ? Mdc : Host;
      add(client, make_item(client, 1'b0, 1'b0, make_line(i, 30 + i, 3), prio, 0));
    end
    // and writes, drained while the reads wait
    for (int i = 0; i < 12; i++) begin
      add(Tier, make_item(Tier, 1'b1, 1'b0, make_line(i, 200 + i, 4), svr_prio_e'(2 - i % 3), 0));
    end
    repeat (200) @(posedge clk);
    fork
      begin
        while (issued.size() < 30) begin
          @(posedge clk);
          if (beat_valid && !beat_write) issued.push_back(beat_prio);
        end
      end
    join_none
    u_ddr.set_ready(100, 100, 100);
    wait_idle(20000);
    count = '{0, 0, 0};
    foreach (issued[i]) begin
      count[int'(issued[i])]++;
      if (i > 0 && issued[i] < issued[i-1]) begin
        fail($sformatf("read %0d issued at priority %0d after priority %0d", i, issued[i],
                       issued[i-1]));
      end
    end
    if (count[0] != 10 || count[1] != 10 || count[2] != 10) begin
      fail($sformatf("beat priorities %0d/%0d/%0d, expected 10 of each", count[0], count[1],
                     count[2]));
    end
    report("priority order");
  endtask

  // the two beats of a compressed-tier line issue in consecutive cycles
  longint pair_first_ar[int unsigned];
  longint pair_second_ar[int unsigned];
  longint pair_line[longint];    // line -> pair number, first beats positive
  int     pairs_checked;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      longint line;
      line = longint'(araddr) >> LineOffW;
      if (pair_line.exists(line)) begin
        if (pair_line[line] > 0) pair_first_ar[int'(pair_line[line])] = cycle;
        else pair_second_ar[int'(-pair_line[line])] = cycle;
      end
    end
  end

  task automatic test_two_beat();
    item_t item;
    int    pairs = 200;
    int    late = 0;
    u_ddr.set_latency(20);
    latency = 20;
    for (int p = 1; p <= pairs; p++) begin
      longint first = make_line(2 * (p % 8), 40 + p, p % 64);
      longint second = make_line(2 * (p % 8) + 1, 40 + p, p % 64);
      svr_rdctx_t ctx;
      // background in-share reads compete with the background-priority pair
      for (int i = 0; i < 3; i++) begin
        add(Host, make_item(Host, 1'b0, 1'b0, make_line(16 + (p + i) % 16, 7, (p * 3 + i) % 128),
                            PrioShare, 0));
      end
      if (p % 4 == 0) add(Mdc, make_item(Mdc, 1'b0, 1'b0, make_line(17, 9, p % 128), PrioShare, 0));
      ctx = '0;
      ctx.two_beat = 1'b1;
      ctx.offset = 6'd40;
      ctx.cls = 4'd6;
      item = make_item(Host, 1'b0, 1'b0, first, PrioBg, 0);
      item.req.tag.src = SrcHostRd;
      item.req.ctx = CtxW'(ctx);
      add(Host, item);
      pair_line[first] = p;
      ctx.second = 1'b1;
      item = make_item(Host, 1'b0, 1'b0, second, PrioBg, 0);
      item.req.tag.src = SrcHostRd;
      item.req.ctx = CtxW'(ctx);
      add(Host, item);
      pair_line[second] = -p;
    end
    offer_pct = '{60, 30, 100, 100, 100};
    wait_idle(40000);
    check_image();
    for (int p = 1; p <= pairs; p++) begin
      if (!pair_first_ar.exists(p) || !pair_second_ar.exists(p)) begin
        fail($sformatf("a beat of pair %0d never issued (%0b %0b)", p, pair_first_ar.exists(p),
                       pair_second_ar.exists(p)));
      end
      if (pair_second_ar[p] != pair_first_ar[p] + 1) begin
        $display("%s: pair %0d: first beat issued at %0d, second at %0d", test_name, p,
                 pair_first_ar[p], pair_second_ar[p]);
        late++;
      end
    end
    $display("%s: %0d of %0d second beats not in the cycle after their first", test_name, late,
             pairs);
    if (late != 0) fail($sformatf("%0d second beats issued late", late));
    report("two-beat lines");
  endtask

  // Every write range fills up under slow write responses. The monitor above
  // fails a refusal that comes before the range is full. The repack lane
  // only posts destination writes, whose entries leave at the W handshake,
  // so its range is not expected to fill.
  task automatic test_wr_ranges();
    item_t item;
    u_ddr.set_latency(300);
    latency = 300;
    for (int c = 0; c < NumClient; c++) begin
      for (int i = 0; i < int'(WrEntries[c]) + 8; i++) begin
        item = make_item(c, 1'b1, 1'b0, make_line(8 + c, 40 + i, c), PrioShare, 0);
        if (c == Tier) item.req.tag.src = SrcRing;
        add(c, item);
      end
    end
    wait_idle(60000);
    check_image();
    for (int c = 0; c < NumClient; c++) begin
      $display("%s: client %0d held up to %0d of %0d write entries", test_name, c,
               wr_open_max[c], WrEntries[c]);
      if (c == Rpk) continue;
      if (wr_open_max[c] < int'(WrEntries[c])) begin
        fail($sformatf("client %0d never held all %0d of its write entries", c, WrEntries[c]));
      end
      if (c != Host && !wr_refused[c]) fail($sformatf("client %0d write never refused", c));
    end
    report("write ranges");
  endtask

  // random traffic on all five lanes with two-beat pairs, partial writes and merges
  task automatic test_lanes(int count);
    item_t item;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(0, 9) == 0) begin
        svr_rdctx_t ctx = '0;
        longint     line = make_line($urandom_range(0, 3), $urandom_range(0, 3),
                                     $urandom_range(0, 22));
        ctx.two_beat = 1'b1;
        item = make_item(Host, 1'b0, 1'b0, line, rand_prio(), 0);
        item.req.tag.src = SrcHostRd;
        item.req.ctx = CtxW'(ctx);
        add(Host, item);
        ctx.second = 1'b1;
        item = make_item(Host, 1'b0, 1'b0, line + 1, item.req.prio, 0);
        item.req.tag.src = SrcHostRd;
        item.req.ctx = CtxW'(ctx);
        add(Host, item);
      end else begin
        gen_random(1, 24);
      end
    end
    wait_idle(100000);
    check_image();
  endtask

  // ==========================================================================
  // Posted destination writes
  // ==========================================================================
  // Both engines post more writes than their lanes hold entries, under a slow
  // memory. Every answer comes back once and in order per engine, which the
  // response monitor checks, and the writes use the engine IDs.
  task automatic test_post_order();
    item_t item;
    u_ddr.set_latency(300);
    latency = 300;
    for (int i = 0; i < 3 * int'(EngPostMax); i++) begin
      item = make_item(Tier, 1'b1, 1'b0, make_line(10, 20 + i % 4, i), PrioBg, 0);
      item.req.tag.src = SrcTier;
      add(Tier, item);
      item = make_item(Rpk, 1'b1, 1'b0, make_line(11, 20 + i % 4, i), PrioBg, 0);
      item.eng = EngRpk + i % NumRpkEng;
      add(Rpk, item);
    end
    wait_idle(60000);
    check_image();
    $display("%s: unanswered writes up to %0d and %0d, %0d on one ID, %0d lane entries",
             test_name, post_open_max[EngTier], post_open_max[EngRpk], u_ddr.writes_on_one_id(),
             WrEntries[Tier]);
    for (int e = 0; e < NumEng; e++) begin
      if (post_open_max[e] <= int'(WrEntries[e == EngTier ? Tier : Rpk])) begin
        fail($sformatf("engine %0d never had more writes unanswered than lane entries", e));
      end
      if (post_open_max[e] > int'(EngPostMax)) fail("an engine went past its posted limit");
    end
    if (u_ddr.writes_on_one_id() < 2) fail("never two writes outstanding on one ID");
    if (aw_post_count != longint'(6 * EngPostMax)) begin
      fail($sformatf("%0d of %0d destination writes used an engine ID", aw_post_count,
                     6 * EngPostMax));
    end
    for (int e = 0; e < NumEng; e++) begin
      int sent = e == EngTier ? 3 * int'(EngPostMax) : 3 * int'(EngPostMax) / int'(NumRpkEng);
      if (post_aw[e] != sent || post_answers[e] != sent) begin
        fail($sformatf("engine %0d: %0d writes on its ID and %0d answers, %0d sent", e,
                       post_aw[e], post_answers[e], sent));
      end
    end
    report("posted writes");
  endtask

  // Two recopies of one destination beat with different strobes, and a write
  // of the other engine to the same line, are three writes with three
  // answers. The DRAM image proves that they landed in order.
  task automatic test_post_merge();
    longint d = make_line(12, 3, 1);
    item_t  item;
    u_ddr.set_ready(100, 100, 40);
    ready_k = 3;
    background_reads(40, 0);
    item = make_item(Tier, 1'b1, 1'b0, d, PrioBg, 0);
    item.req.tag.src = SrcTier;
    item.wdata.strb = 64'h0000_0000_ffff_ffff;
    add(Tier, item);
    item = make_item(Tier, 1'b1, 1'b0, d, PrioBg, 0);
    item.req.tag.src = SrcTier;
    item.wdata.strb = 64'h0000_ffff_ffff_0000;
    add(Tier, item);
    item = make_item(Rpk, 1'b1, 1'b0, d, PrioBg, 0);
    item.eng = EngRpk;
    item.wdata.strb = 64'hffff_0000_0000_00ff;
    item.after = seq;
    add(Rpk, item);
    background_reads(100, 40);
    wait_idle(40000);
    check_image();
    if (!aw_to_line.exists(d) || aw_to_line[d] != 3) begin
      fail($sformatf("%0d writes of three destination writes reached DRAM",
                     aw_to_line.exists(d) ? aw_to_line[d] : 0));
    end
    // the two recopies travel on the tier engine's ID and are answered twice
    if (post_aw[EngTier] != 2 || post_answers[EngTier] != 2 || post_aw[EngRpk] != 1
        || post_answers[EngRpk] != 1) begin
      fail($sformatf("engine IDs carried %0d/%0d writes with %0d/%0d answers, expected 2/1",
                     post_aw[EngTier], post_aw[EngRpk], post_answers[EngTier],
                     post_answers[EngRpk]));
    end
    report("destination writes do not merge");
  endtask

  // A destination write to a line with an older host or mdc write still
  // queued or unanswered waits for that write's answer. The in-flight
  // monitor fails any write to a line issued before an older one's B.
  task automatic test_post_hold();
    longint l_queued = make_line(13, 4, 1);
    longint l_issued = make_line(13, 4, 2);
    longint l_mdc    = make_line(13, 4, 3);
    item_t  item;
    int unsigned post_seq;
    bit          host_queued;
    u_ddr.set_latency(200);
    latency = 200;
    // host write held in the queue behind reads, then the destination write
    u_ddr.set_ready(100, 100, 40);
    ready_k = 3;
    background_reads(30, 0);
    add(Host, make_item(Host, 1'b1, 1'b0, l_queued, PrioShare, 1));
    item = make_item(Tier, 1'b1, 1'b0, l_queued, PrioBg, 0);
    item.req.tag.src = SrcTier;
    item.after = seq;
    add(Tier, item);
    post_seq = seq;
    add(Mdc, make_item(Mdc, 1'b1, 1'b0, l_mdc, PrioShare, 0));
    item = make_item(Rpk, 1'b1, 1'b0, l_mdc, PrioBg, 0);
    item.eng = EngRpk;
    item.after = seq;
    add(Rpk, item);
    // the host write is still queued when the destination write is taken
    while (!accepted_seq.exists(post_seq)) @(posedge clk);
    host_queued = !aw_to_line.exists(l_queued);
    wait_idle(40000);
    if (!host_queued) fail("the host write issued before the destination write arrived");
    // host write issued and waiting for its answer when the destination
    // write arrives
    add(Host, make_item(Host, 1'b1, 1'b0, l_issued, PrioShare, 0));
    while (!aw_to_line.exists(l_issued)) @(posedge clk);
    repeat (20) @(posedge clk);
    item = make_item(Rpk, 1'b1, 1'b0, l_issued, PrioBg, 2);
    item.eng = EngRpk;
    add(Rpk, item);
    item = make_item(Tier, 1'b1, 1'b0, l_issued, PrioBg, 1);
    item.req.tag.src = SrcTier;
    item.after = seq;
    add(Tier, item);
    wait_idle(40000);
    check_image();
    if (aw_to_line[l_queued] != 2 || aw_to_line[l_mdc] != 2 || aw_to_line[l_issued] != 3) begin
      fail("a write of the ordering cases is missing");
    end
    report("destination writes wait for older answers");
  endtask

  // A write error on a destination write comes back on its own tag, in
  // order among the engine's other answers.
  task automatic test_post_slverr();
    item_t item;
    u_ddr.set_latency(150);
    latency = 150;
    for (int i = 0; i < 24; i++) begin
      longint line = make_line(14, 5, i);
      if (i % 5 == 2) begin
        u_ddr.inject_error(1'b1, line << LineOffW, 1);
        wr_err_left[line] = 1;
      end
      item = make_item(i % 2 == 0 ? Tier : Rpk, 1'b1, 1'b0, line, PrioBg, 0);
      if (i % 2 == 0) item.req.tag.src = SrcTier;
      item.eng = EngRpk;
      add(i % 2 == 0 ? Tier : Rpk, item);
    end
    wait_idle(40000);
    check_image();
    if (u_ddr.errors_returned() != 5) begin
      fail($sformatf("%0d write errors returned, 5 injected", u_ddr.errors_returned()));
    end
    // lines 2, 12 and 22 are the tier engine's, 7 and 17 the repack engine's
    if (post_errors[EngTier] != 3 || post_errors[EngRpk] != 2 || post_answers[EngTier] != 12
        || post_answers[EngRpk] != 12) begin
      fail($sformatf("engine answers %0d/%0d with %0d/%0d SLVERR, expected 12/12 with 3/2",
                     post_answers[EngTier], post_answers[EngRpk], post_errors[EngTier],
                     post_errors[EngRpk]));
    end
    report("destination write errors");
  endtask

  // Both engines offer more destination writes than EngPostMax while no
  // answer can come back. Each engine lane is refused at exactly
  // EngPostMax open writes, takes more as the answers return, and every
  // write is answered once.
  task automatic test_post_full();
    item_t item;
    int    open_at_refusal[NumEng];
    bit    waiting;
    u_ddr.set_latency(1500);
    latency        = 1500;
    post_limit_off = 1'b1;
    for (int i = 0; i < int'(EngPostMax) + 16; i++) begin
      item = make_item(Tier, 1'b1, 1'b0, make_line(15, 30 + i % 4, i), PrioBg, 0);
      item.req.tag.src = SrcTier;
      add(Tier, item);
    end
    // the repack engines in turn, so that each meets its limit at the head
    for (int k = 0; k < NumRpkEng; k++) begin
      for (int i = 0; i < int'(EngPostMax) + 16; i++) begin
        item = make_item(Rpk, 1'b1, 1'b0, make_line(16 + k, 30 + i % 4, i), PrioBg, 0);
        item.eng = EngRpk + k;
        add(Rpk, item);
      end
    end
    open_at_refusal = '{default: -1};
    fork
      begin
        waiting = 1'b1;
        while (waiting) begin
          @(posedge clk);
          for (int c = Tier; c <= Rpk; c++) begin
            int e = eng_of(c, cl_req[c]);
            if (cl_valid[c] && !cl_ready[c] && open_at_refusal[e] < 0
                && !u_dut.post_room[e]) begin
              open_at_refusal[e] = post_open[e];
            end
          end
          waiting = 1'b0;
          foreach (open_at_refusal[e]) waiting |= open_at_refusal[e] < 0;
        end
      end
    join
    wait_idle(60000);
    check_image();
    for (int e = 0; e < NumEng; e++) begin
      $display("%s: engine %0d refused at %0d open writes, at most %0d open", test_name, e,
               open_at_refusal[e], post_open_max[e]);
      if (open_at_refusal[e] != int'(EngPostMax) || post_open_max[e] != int'(EngPostMax)) begin
        fail($sformatf("engine %0d refused at %0d open writes and held up to %0d, limit %0d", e,
                       open_at_refusal[e], post_open_max[e], EngPostMax));
      end
      if (!post_refused[e]) fail($sformatf("engine %0d never refused at its limit", e));
      if (post_answers[e] != int'(EngPostMax) + 16) begin
        fail($sformatf("engine %0d: %0d answers for %0d writes", e, post_answers[e],
                       EngPostMax + 16));
      end
    end
    report("destination write limit");
  endtask

  // Every engine holds EngPostMax unanswered destination writes. Ring writes
  // on the tier port whose copy-index bits name each engine field value, a
  // full repack engine and a value past the last engine among them, are
  // ordinary writes: they take their entries at once, no engine counts them,
  // and each is answered on its entry ID.
  task automatic test_post_ring();
    localparam int unsigned NumRing = 1 << EngW;
    item_t item;
    bit    full;
    int    ring_taken;
    u_ddr.set_latency(1500);
    latency = 1500;
    for (int i = 0; i < int'(EngPostMax); i++) begin
      item = make_item(Tier, 1'b1, 1'b0, make_line(15, 30 + i % 4, i), PrioBg, 0);
      item.req.tag.src = SrcTier;
      add(Tier, item);
      for (int k = 0; k < NumRpkEng; k++) begin
        item = make_item(Rpk, 1'b1, 1'b0, make_line(16 + k, 30 + i % 4, i), PrioBg, 0);
        item.eng = EngRpk + k;
        add(Rpk, item);
      end
    end
    full = 1'b0;
    for (int cycle = 0; cycle < 1000 && !full; cycle++) begin
      @(posedge clk);
      full = 1'b1;
      for (int e = 0; e < NumEng; e++) full &= post_open[e] == int'(EngPostMax);
    end
    if (!full) fail("the engines never reached their limit of open writes");

    // ring writes, the first named after the first repack engine
    for (int k = 0; k < NumRing; k++) begin
      item = make_item(Tier, 1'b1, 1'b0, make_line(17, 40, k), PrioBg, 0);
      item.req.tag.src = SrcRing;
      seq++;
      item.req.ctx = CtxW'(seq << CtxSeqLsb) | item.req.ctx;
      item.req.tag.idx = TrkW'(seq);
      item.req.tag.idx[CopyIdxW-1-:EngW] = EngW'((EngRpk + k) % NumRing);
      push(Tier, item);
    end
    ring_taken = 0;
    for (int cycle = 0; cycle < 200 && ring_taken < int'(WrqTierNum); cycle++) begin
      @(posedge clk);
      if (cl_valid[Tier] && cl_ready[Tier] && cl_req[Tier].tag.src == SrcRing) ring_taken++;
    end
    $display("%s: %0d ring writes taken with every engine at %0d open writes", test_name,
             ring_taken, EngPostMax);
    if (ring_taken != int'(WrqTierNum)) begin
      fail($sformatf("%0d ring writes taken while the tier lane had %0d free entries", ring_taken,
                     WrqTierNum));
    end
    for (int e = 0; e < NumEng; e++) begin
      if (post_answers[e] != 0 || post_open[e] != int'(EngPostMax)) begin
        fail($sformatf("engine %0d: %0d answers and %0d open writes after the ring writes", e,
                       post_answers[e], post_open[e]));
      end
    end
    wait_idle(60000);
    check_image();
    for (int e = 0; e < NumEng; e++) begin
      if (post_answers[e] != int'(EngPostMax) || post_open_max[e] != int'(EngPostMax)) begin
        fail($sformatf("engine %0d: %0d answers, at most %0d open, for %0d writes", e,
                       post_answers[e], post_open_max[e], EngPostMax));
      end
    end
    report("ring writes beside full engines");
  endtask

  // ==========================================================================
  // Copy reads and excess round robin
  // ==========================================================================
  // Copy reads of every engine take entries of their own engine lane. With
  // every host read entry held, copy reads still enter, and each engine lane
  // fills.
  task automatic add_reads(int count, int first, int copy_every);
    item_t item;
    for (int i = 0; i < count; i++) begin
      bit copy = copy_every != 0 && i % copy_every == copy_every - 1;
      item = make_item(Host, 1'b0, 1'b0, far_line(first + i), PrioShare, 0);
      item.req.tag.src = copy ? SrcCopyRd : SrcHostRd;
      item.eng = copy ? (i / copy_every) % NumEng : 0;
      add(Host, item);
    end
  endtask

  task automatic test_copy_lanes();
    int copy_while_full;
    u_ddr.set_latency(400);
    latency = 400;
    ready_k = 2;
    add_reads(int'(RdqHostMax), 0, 0);
    add_reads(int'(NumEng * RdqEngNum), 200, 1);
    add_reads(100, 300, 5);
    copy_while_full = 0;
    fork
      begin
        while (stim[Host].size() > 0) begin
          int copies;
          @(posedge clk);
          copies = 0;
          foreach (copy_open[e]) copies += copy_open[e];
          if (cl_valid[Host] && cl_ready[Host] && is_copy(Host, cl_req[Host])
              && open_cnt[Host][0] - copies >= int'(RdqHostMax)) begin
            copy_while_full++;
          end
          for (int c = 0; c < 2; c++) begin
            if (u_dut.u_enq.rd_cmt_o[c].valid) begin
              int unsigned idx = int'(u_dut.u_enq.rd_cmt_o[c].idx);
              bit          copy = u_dut.u_enq.rd_cmt_o[c].meta.tag.src == SrcCopyRd;
              int unsigned eng = int'(u_dut.u_enq.rd_cmt_o[c].meta.tag.idx[CopyIdxW-1-:EngW]);
              int unsigned base = RdqHostMax + eng * RdqEngNum;
              if (copy && (idx < base || idx >= base + RdqEngNum)) begin
                fail($sformatf("copy read of engine %0d took read entry %0d", eng, idx));
              end
              if (!copy && c == Host && idx >= RdqHostMax) begin
                fail($sformatf("host read took read entry %0d", idx));
              end
            end
          end
        end
      end
    join
    wait_idle(60000);
    $display("%s: %0d copy reads taken with host entries full", test_name, copy_while_full);
    if (!host_rd_stalled) fail("host reads never filled their entries");
    if (copy_while_full < int'(NumEng * RdqEngNum)) fail("copy reads waited for host entries");
    for (int e = 0; e < NumEng; e++) begin
      $display("%s: engine %0d copy reads in flight up to %0d", test_name, e, copy_open_max[e]);
      if (copy_open_max[e] != int'(RdqEngNum)) begin
        fail($sformatf("engine %0d lane held at most %0d copy reads", e, copy_open_max[e]));
      end
    end
    report("copy reads");
  endtask

  // Partition 1 queues excess reads well ahead of partition 2. The reads of
  // partition 2 share the issue slots from the cycle they are queued, where
  // arrival order would make them wait for all of partition 1.
  task automatic test_excess_rr();
    item_t item;
    int    ones_before;
    int    twos_seen;
    u_ddr.set_ready(100, 100, 25);
    ready_k = 5;
    cfg.age_max = 10'd1023;
    for (int i = 0; i < 80; i++) begin
      item = make_item(Host, 1'b0, 1'b0, far_line(i), PrioExcess, 0);
      item.req.part = PartW'(1);
      add(Host, item);
    end
    for (int i = 0; i < 24; i++) begin
      item = make_item(Host, 1'b0, 1'b0, far_line(200 + i), PrioExcess, 0);
      item.req.part = PartW'(2);
      add(Host, item);
    end
    ones_before = 0;
    twos_seen   = 0;
    fork
      begin
        while (twos_seen < 8) begin
          @(posedge clk);
          if (arvalid && arready) begin
            longint ar_line = longint'(araddr) >> LineOffW;
            bit     two = 1'b0;
            for (int i = 0; i < 24; i++) two |= ar_line == far_line(200 + i);
            if (two) twos_seen++;
            else if (twos_seen > 0) ones_before++;
          end
        end
      end
    join
    wait_idle(60000);
    $display("%s: %0d reads of partition 1 between the first and eighth of partition 2",
             test_name, ones_before);
    // three in a row at most while the turn passes
    if (ones_before > 7 * 3) begin
      fail($sformatf("partition 1 took %0d slots while partition 2 had 8", ones_before));
    end
    report("excess round robin");
  endtask

  // Every ready comes from flops. Halfway through each cycle every lane is
  // offered the other request type, then nothing, and every ready must stay
  // as it was. The inputs are restored before the next edge, so the traffic
  // itself runs unchanged. Slow answers fill the ranges, so that the types
  // of a lane differ in room.
  task automatic test_ready_flops();
    bit probing;
    int probes;
    int split;
    u_ddr.set_latency(300);
    latency = 300;
    ready_k = 2;
    gen_random(3000, 24);
    probing = 1'b1;
    probes  = 0;
    split   = 0;
    fork
      begin
        while (probing) begin
          logic       [NumClient-1:0] seen;
          logic       [NumClient-1:0] valid_saved;
          svr_dreq_t  [NumClient-1:0] req_saved;
          @(posedge clk);
          #2;
          if (!rst_n) continue;
          seen        = cl_ready;
          valid_saved = cl_valid;
          req_saved   = cl_req;
          for (int c = 0; c < NumClient; c++) begin
            if (lane_full(c)) split++;
            cl_valid[c]       = 1'b1;
            cl_req[c].write   = !req_saved[c].write;
            if (c == Host) begin
              cl_req[c].tag.src = cl_req[c].write ? SrcHostWr : SrcCopyRd;
              cl_req[c].tag.idx[CopyIdxW-1-:EngW] = '0;
            end
          end
          #1;
          if (cl_ready !== seen) begin
            fail($sformatf("ready %b became %b with the other request types", seen, cl_ready));
          end
          cl_valid = '0;
          #1;
          if (cl_ready !== seen) begin
            fail($sformatf("ready %b became %b with no request valid", seen, cl_ready));
          end
          cl_valid = valid_saved;
          cl_req   = req_saved;
          probes++;
        end
      end
      begin
        wait_idle(100000);
        probing = 1'b0;
      end
    join
    check_image();
    $display("%s: %0d probes, %0d lane-cycles with a full range", test_name, probes, split);
    if (split < 1000) fail("ranges were too seldom full for the probe to tell");
    report("ready from flops");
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

`define SVR_MSCH_TEST(NAME, CALL) \
  initial begin \
    @(tests_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      CALL; \
      test_over = 1'b1; \
    end \
  end

  `SVR_MSCH_TEST("msch_random",       test_random(4000))
  `SVR_MSCH_TEST("msch_backpressure", begin
      u_ddr.set_ready(50, 50, 50);
      offer_pct = '{70, 50, 40, 60, 50};
      ready_k   = 3;
      test_random(3000);
    end)
  `SVR_MSCH_TEST("msch_fwd",          test_fwd())
  `SVR_MSCH_TEST("msch_merge",        test_merge())
  `SVR_MSCH_TEST("msch_watermark",    test_watermark())
  `SVR_MSCH_TEST("msch_drain",        test_watermark_drain())
  `SVR_MSCH_TEST("msch_runs",         test_runs())
  `SVR_MSCH_TEST("msch_dr6",          test_dr6())
  `SVR_MSCH_TEST("msch_credit",       test_credit())
  `SVR_MSCH_TEST("msch_reserve",      test_reserve())
  `SVR_MSCH_TEST("msch_slverr",       test_slverr())
  `SVR_MSCH_TEST("msch_stream",       test_stream())
  `SVR_MSCH_TEST("msch_reset",        test_reset())
  `SVR_MSCH_TEST("msch_merge_stream", test_merge_stream())
  `SVR_MSCH_TEST("msch_fwd_launch",   test_fwd_launch())
  `SVR_MSCH_TEST("msch_fwd_fair",     test_fwd_fair())
  `SVR_MSCH_TEST("msch_fwd_slverr",   test_fwd_slverr())
  `SVR_MSCH_TEST("msch_age",          test_age())
  `SVR_MSCH_TEST("msch_prio",         test_prio())
  `SVR_MSCH_TEST("msch_two_beat",     test_two_beat())
  `SVR_MSCH_TEST("msch_wr_ranges",    test_wr_ranges())
  `SVR_MSCH_TEST("msch_lanes",        test_lanes(6000))
  `SVR_MSCH_TEST("msch_lanes_slow", begin
      u_ddr.set_ready(60, 70, 40);
      u_ddr.set_latency(150);
      latency   = 150;
      ready_k   = 3;
      offer_pct = '{80, 60, 50, 70, 60};
      test_lanes(4000);
    end)
  `SVR_MSCH_TEST("msch_post_order",   test_post_order())
  `SVR_MSCH_TEST("msch_post_merge",   test_post_merge())
  `SVR_MSCH_TEST("msch_post_hold",    test_post_hold())
  `SVR_MSCH_TEST("msch_post_slverr",  test_post_slverr())
  `SVR_MSCH_TEST("msch_post_full",    test_post_full())
  `SVR_MSCH_TEST("msch_post_ring",    test_post_ring())
  `SVR_MSCH_TEST("msch_copy_lanes",   test_copy_lanes())
  `SVR_MSCH_TEST("msch_excess_rr",    test_excess_rr())
  `SVR_MSCH_TEST("msch_ready_flops",  test_ready_flops())
  `SVR_MSCH_TEST("msch_aw_w", begin
      aw_waits_w = 1'b1;
      test_random(2000);
    end)

  // Checks at the end of every test
  task automatic final_checks();
    // every engine's count of open destination writes is back to zero
    for (int e = 0; e < NumEng; e++) begin
      if (post_open[e] != 0 || u_dut.post_open[e] != '0 || u_dut.post_count[e] != '0) begin
        fail($sformatf("engine %0d ends with %0d open writes, %0d counted, %0d unanswered", e,
                       post_open[e], u_dut.post_open[e], u_dut.post_count[e]));
      end
    end
    if (beat_rd != ar_count || beat_wr != aw_count) begin
      fail($sformatf("beat counts %0d/%0d differ from AR/AW %0d/%0d", beat_rd, beat_wr, ar_count,
                     aw_count));
    end
    report("done");
  endtask
