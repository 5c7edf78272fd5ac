// ============================================================================
// tb_quiesce_tests.svh : rest of the background units after host traffic
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Partition 0 gets a ring of 4,096 entries (four frames) of its own, clear
  // of the one-frame rings that tier_init gives the other partitions.
  localparam int          QuiescePart     = 0;
  localparam int unsigned QuiesceRing     = RingFrame + 16;
  localparam int unsigned QuiesceRingSize = 4096;
  localparam int          QuiesceSettle   = 15000;
  localparam int          QuiesceHold     = 5000;
  localparam int unsigned QuiesceHigh     = 4;
  localparam int unsigned QuiesceLow      = 2;

  // Class-2 lines pack into 16 bytes, so a page of them takes 1,024 bytes
  // and, with its two slots, three chunks
  localparam int unsigned Class2Chunks    = 3;

  // ==========================================================================
  // Memory-port watch
  // ==========================================================================
  longint unsigned quiesce_mem_requests = 0;
  longint unsigned quiesce_ring_writes  = 0;
  longint unsigned quiesce_ring_errors  = 0;

  function automatic bit in_quiesce_ring(longint unsigned addr);
    longint unsigned first = 64'(QuiesceRing) << 12;
    return addr >= first && addr < first + 4 * 64'(QuiesceRingSize);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if ((m_arvalid && m_arready) || (m_awvalid && m_awready)) quiesce_mem_requests++;
      if (m_awvalid && m_awready && in_quiesce_ring(64'(m_awaddr))) quiesce_ring_writes++;
      if (m_bvalid && m_bready && m_bresp == RespSlverr && in_quiesce_ring(u_ddr.b_addr_q))
        quiesce_ring_errors++;
      if (m_rvalid && m_rready && m_rlast && m_rresp == RespSlverr
          && in_quiesce_ring(u_ddr.r_addr_q))
        quiesce_ring_errors++;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // The ring is sized before the quota, because a frame quota above the
  // ring size is refused
  task automatic quiesce_part(int unsigned frame_quota, int unsigned chunk_quota,
                              int unsigned high, int unsigned low);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_RING_BASE), QuiesceRing);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_RING_SIZE), QuiesceRingSize);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_FRAME_QUOTA), frame_quota);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_FRAME_RSV), 0);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_CHUNK_QUOTA), chunk_quota);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_CHUNK_RSV), 0);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_FRAME_LOW), low);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_FRAME_HIGH), high);
    tier_fq[QuiescePart]   = frame_quota;
    tier_frsv[QuiescePart] = 0;
    tier_cq[QuiescePart]   = chunk_quota;
    tier_crsv[QuiescePart] = 0;
    svr_sb_tier_ring_set(QuiescePart, int'(QuiesceRing), int'(QuiesceRingSize));
    svr_sb_tier_quota_set(QuiescePart, int'(frame_quota), 0, int'(chunk_quota), 0);
  endtask

  task automatic quiesce_chunk_quota(int unsigned chunk_quota);
    csr_write(svr_part_addr(QuiescePart, SVR_PART_CHUNK_QUOTA), chunk_quota);
    if (chunk_quota > tier_cq[QuiescePart]) tier_cq[QuiescePart] = chunk_quota;
    svr_sb_tier_quota_set(QuiescePart, int'(tier_fq[QuiescePart]), 0,
                          int'(tier_cq[QuiescePart]), 0);
  endtask

  function automatic bit at_rest(int unsigned status, int unsigned sweeps);
    return status == SVR_IDLE_RESET && sweeps == SVR_TIER_IDLE_RESET;
  endfunction

  // Rest must be reached within QuiesceSettle cycles of `start`, and hold
  // for QuiesceHold cycles of polling with no memory-port request. With
  // `track` set the start moves to every change of the partition's frames,
  // so a sweep that is still freeing is given its time.
  task automatic quiesce_rest(string what, longint unsigned start, bit track = 1'b0);
    int unsigned     status;
    int unsigned     sweeps;
    int unsigned     frames;
    int unsigned     frames_seen;
    longint unsigned reached;

    cnt_frames(QuiescePart, frames_seen);
    forever begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      if (at_rest(status, sweeps)) break;
      if (track) begin
        cnt_frames(QuiescePart, frames);
        if (frames != frames_seen) begin
          frames_seen = frames;
          start       = cycle;
        end
      end
      if (cycle - start > longint'(QuiesceSettle)) begin
        cnt_frames(QuiescePart, frames);
        fail($sformatf("%s: no rest within %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h, CNT_%0d_FRAMES %0d",
                       what, QuiesceSettle, status, sweeps, QuiescePart, frames));
        return;
      end
      clocks(16);
    end
    reached = cycle;
    $display("MEASURE %s: rest %0d cycles after its start", what, reached - start);
    quiesce_hold(what, reached, QuiesceHold);
  endtask

  // Rest must hold from `reached` for `cycles` cycles of polling, with no
  // memory-port request and none left open
  task automatic quiesce_hold(string what, longint unsigned reached, int cycles);
    int unsigned     status;
    int unsigned     sweeps;
    longint unsigned requests;

    requests = quiesce_mem_requests;
    while (cycle - reached < longint'(cycles)) begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      if (!at_rest(status, sweeps)) begin
        fail($sformatf("%s: rest left after %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h", what,
                       cycle - reached, status, sweeps));
        return;
      end
      clocks(16);
    end
    if (quiesce_mem_requests != requests || u_ddr.outstanding() > 0)
      fail($sformatf("%s: %0d memory-port requests while at rest, %0d open", what,
                     quiesce_mem_requests - requests, u_ddr.outstanding()));
  endtask

  task automatic expect_chunks(int part, int unsigned expected, string what);
    int unsigned value;
    cnt_chunks(part, value);
    if (value != expected)
      fail($sformatf("%s: CNT_%0d_CHUNKS is %0d, expected %0d", what, part, value, expected));
  endtask

  task automatic write_pages(longint unsigned first, int count, int cls);
    int classes[64];
    foreach (classes[line]) classes[line] = cls;
    for (int page = 0; page < count; page++)
      write_page(TierRgn, first + 64'(page), QuiescePart, classes, rng);
  endtask

  task automatic read_pages(int count);
    for (int page = 0; page < count; page++) read_page(TierRgn, page, QuiescePart);
    quiesce();
  endtask

  // Pools and partition 0 as the defect report gives them: 64 frames and
  // 4,096 chunks on the shared lists, TIER_SAMPLE and TIER_PROMOTE at 0
  task automatic quiesce_setup(int unsigned chunk_quota, int pages);
    tier_init(64, 4096, 1'b1, 0, 0);
    quiesce_part(32, chunk_quota, QuiesceHigh, QuiesceLow);
    tier_region(TierRgn, TierPage, pages, TierDescFrame);
  endtask

  // ==========================================================================
  // Incompressible pages above the high watermark
  // ==========================================================================
  // Six pages of random lines are too large to demote, so the sweep has
  // nothing to free and must end with all six frames in use.
  task automatic test_quiesce_incompressible();
    watchdog = 2000000;
    quiesce_setup(2048, 6);
    write_pages(0, 6, 8);
    host_idle();
    quiesce_rest("incompressible pages", cycle);
    expect_frames(QuiescePart, 6, "incompressible pages at rest");
    expect_chunks(QuiescePart, 0, "incompressible pages at rest");
    read_pages(6);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Class-2 pages short of chunks, then a quota raise
  // ==========================================================================
  // A chunk quota of 20 less the headroom of 14 admits two demotions. The
  // other six pages abort for chunks, and the sweep must end at six frames.
  // Raising the quota re-arms it, and it must then end at the low watermark
  // with every other page demoted.
  task automatic test_quiesce_class2();
    watchdog = 3000000;
    quiesce_setup(20, 8);
    write_pages(0, 8, 2);
    host_idle();
    quiesce_rest("class-2 pages short of chunks", cycle);
    expect_frames(QuiescePart, 6, "class-2 pages short of chunks");
    expect_chunks(QuiescePart, 2 * Class2Chunks, "class-2 pages short of chunks");

    quiesce_chunk_quota(2048);
    wait_frames(QuiescePart, QuiesceLow, 1'b1, 400000, "sweep after the chunk quota raise");
    quiesce_rest("sweep after the chunk quota raise", cycle);
    expect_frames(QuiescePart, QuiesceLow, "sweep after the chunk quota raise");
    expect_chunks(QuiescePart, 6 * Class2Chunks, "sweep after the chunk quota raise");
    read_pages(8);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Ring write error leaving pages unnamed
  // ==========================================================================
  // 120 first writes with the sweep off fill ring lines 0 to 7. Writes of
  // lines 2 to 5 fail, so unless the ring keeps 96 entries on chip, entries
  // are lost there and later ones come back by fills. The sweep then demotes
  // the pages its ring still names and must end with the unnamed pages
  // above the high watermark.
  localparam int RingErrPages = 120;
  localparam int RingErrFirst = 2;
  localparam int RingErrLines = 4;

  task automatic test_quiesce_ring_err();
    longint unsigned ring_line = (64'(QuiesceRing) << 12) + 64 * RingErrFirst;
    int unsigned     value;
    int unsigned     addr_lo;
    int unsigned     addr_hi;
    int unsigned     frames;

    watchdog = 4000000;
    tier_init(160, 4096);
    quiesce_part(150, 2048, TierNoSweep, TierNoSweep);
    tier_region(TierRgn, TierPage, RingErrPages, TierDescFrame);
    void'(svr_sb_option(SvrSbOptTierRingLost, 1));
    for (int line = 0; line < RingErrLines; line++)
      u_ddr.inject_error(1'b1, longint'(ring_line + 64 * line), 1);
    csr_write(SVR_ERR_STATUS, SVR_ERR_STATUS_MASK);
    csr_write(SVR_ERR_COUNT, 0);
    csr_write(SVR_ERR_LOG, SVR_ERR_LOG_VALID_MASK);

    for (int page = 0; page < RingErrPages; page++)
      write_line(QuiescePart, host_addr(TierRgn, page, 4), checked_line(2, rng));
    host_idle();
    long_quiet();
    if (quiesce_ring_writes == 0) fail($sformatf("%0d first writes made no ring write", RingErrPages));
    if (quiesce_ring_errors == 0) fail("no ring write was answered SLVERR");
    $display("MEASURE tb_quiesce_ring_err: %0d ring writes, %0d answered SLVERR",
             quiesce_ring_writes, quiesce_ring_errors);

    // error log, 9 and 11.4
    csr_read(SVR_ERR_STATUS, value);
    if (value != 32'd1 << SVR_ERR_CODE_RING)
      fail($sformatf("ERR_STATUS 0x%08h after ring write errors, expected code 11 alone", value));
    csr_read(SVR_ERR_COUNT, value);
    if (value == 0 || 64'(value) > quiesce_ring_errors)
      fail($sformatf("ERR_COUNT %0d after %0d ring write errors", value, quiesce_ring_errors));
    csr_read(SVR_ERR_LOG, value);
    if ((value & SVR_ERR_LOG_VALID_MASK) == 0
        || ((value & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT) != SVR_ERR_CODE_RING
        || ((value & SVR_ERR_LOG_PART_MASK) >> SVR_ERR_LOG_PART_SHIFT) != QuiescePart)
      fail($sformatf("ERR_LOG 0x%08h after a ring write error, expected code 11 of partition %0d",
                     value, QuiescePart));
    csr_read(SVR_ERR_ADDR_LO, addr_lo);
    csr_read(SVR_ERR_ADDR_HI, addr_hi);
    if (addr_hi != 0 || 64'(addr_lo) < ring_line || 64'(addr_lo) >= ring_line + 64 * RingErrLines)
      fail($sformatf("ring write error logged at 0x%04h_%08h, outside the failed ring lines",
                     addr_hi, addr_lo));

    // sweep over what the ring still names
    tier_sweep(QuiescePart, QuiesceHigh, QuiesceLow);
    quiesce_rest("sweep after ring write errors", cycle, 1'b1);
    cnt_frames(QuiescePart, frames);
    $display("MEASURE tb_quiesce_ring_err: %0d frames left after the sweep", frames);
    if (frames <= QuiesceHigh)
      fail($sformatf("only %0d frames left after the sweep, the case was not reached", frames));
    read_pages(8);
    tier_final_walk();
    void'(svr_sb_option(SvrSbOptTierRingLost, 0));
  endtask

  // ==========================================================================
  // Re-arming after rest
  // ==========================================================================
  // From rest with six incompressible pages: page 0 is rewritten with class-2
  // lines in its frame, which changes no frame count, quota or watermark, so
  // the sweep stays ended. A new high watermark re-arms it and page 0 is
  // demoted. A first write to page 6 then takes a frame, which re-arms it
  // again, and page 6 is demoted.
  task automatic test_quiesce_rearm();
    watchdog = 3000000;
    quiesce_setup(2048, 8);
    write_pages(0, 6, 8);
    host_idle();
    quiesce_rest("incompressible pages", cycle);
    expect_frames(QuiescePart, 6, "incompressible pages at rest");

    write_pages(0, 1, 2);
    host_idle();
    quiesce_rest("page 0 rewritten in place", cycle);
    expect_frames(QuiescePart, 6, "page 0 rewritten in place");
    expect_chunks(QuiescePart, 0, "page 0 rewritten in place");

    tier_sweep(QuiescePart, QuiesceHigh + 1, QuiesceLow);
    wait_frames(QuiescePart, 5, 1'b1, 200000, "sweep after a high watermark write");
    quiesce_rest("sweep after a high watermark write", cycle);
    expect_frames(QuiescePart, 5, "sweep after a high watermark write");
    expect_chunks(QuiescePart, Class2Chunks, "sweep after a high watermark write");

    write_pages(6, 1, 2);
    host_idle();
    wait_frames(QuiescePart, 5, 1'b1, 200000, "sweep after a first write");
    quiesce_rest("sweep after a first write", cycle);
    expect_frames(QuiescePart, 5, "sweep after a first write");
    expect_chunks(QuiescePart, 2 * Class2Chunks, "sweep after a first write");
    read_pages(7);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Descriptor fetch that always fails
  // ==========================================================================
  // Six incompressible pages of region entry 0 rest above the high
  // watermark. A compress-in-place region pushes their descriptors out of
  // the cache, and every fetch of the descriptor of page 3 is then answered
  // SLVERR. Each change of partition 0 must look the page up once more and
  // let the sweep rest again, because a failed fetch keeps no page.
  localparam int              FetchTierRgn   = 0;
  localparam int              FetchCipRgn    = 1;
  localparam longint unsigned FetchTierPage  = 64'hA0_0000;
  localparam longint unsigned FetchCipPage   = 64'hB0_0000;
  localparam int unsigned     FetchTierDesc  = 24'h01_9000;
  localparam int unsigned     FetchCipDesc   = 24'h01_A000;
  localparam int unsigned     FetchCipFrame  = 24'h06_0000;
  localparam int unsigned     FetchFramePool = 24'h04_0000;
  localparam int unsigned     FetchChunkPool = 27'h20_8000;
  localparam int              FetchFrames    = 64;
  localparam int              FetchChunks    = 4096;
  localparam int              FetchTierPages = 6;
  localparam int              FetchCipPages  = 4096;
  localparam longint unsigned FetchFailAddr  = 64'h1900_00C0;
  localparam int              FetchQuiet     = 8000;

  // Rest bound after a change, from the lap duration of a forced lap with
  // W = 1 and C = 6. A look-up that fetches its descriptor is answered
  // within A = 362 cycles: 6 in the cache, the scheduler's AGE_MAX of 256,
  // and the DRAM model's latency of 80 and bank conflict of 20. The other
  // five pages have hotness 0 and each costs one move that is given up as
  // too large, a lock and a release, each issued within 25 engine slots at
  // ENG_EVERY 8 and answered within A. The background bucket is off, so no
  // demotion waits for tokens. The change can fall into the first lap, so
  // rest comes at the end of the second, and 32 cycles cover the polling.
  localparam int FetchAnswer = 6 + 256 + 80 + 20;
  localparam int FetchLap    = 6 * (FetchAnswer + 6) + 5 * 2 * (25 + FetchAnswer);
  localparam int FetchRest   = 2 * FetchLap + 32;

  longint unsigned fetch_desc_reads = 0;
  longint unsigned fetch_desc_fails = 0;
  longint unsigned fetch_desc_okays = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid && m_arready && 64'(m_araddr) == FetchFailAddr) fetch_desc_reads++;
      if (m_rvalid && m_rready && m_rlast && u_ddr.r_addr_q == FetchFailAddr) begin
        if (m_rresp == RespSlverr) fetch_desc_fails++;
        else fetch_desc_okays++;
      end
    end
  end

  // Pools and partition 0 of the case, every other register at reset
  task automatic fetch_fail_setup();
    tier_frames = FetchFrames;
    tier_chunks = FetchChunks;
    tier_on     = 1'b1;
    csr_write(SVR_FRAME_POOL_BASE, FetchFramePool);
    csr_write(SVR_FRAME_POOL_LIMIT, FetchFramePool + FetchFrames - 1);
    csr_write(SVR_CHUNK_POOL_BASE, FetchChunkPool);
    csr_write(SVR_CHUNK_POOL_LIMIT, FetchChunkPool + FetchChunks - 1);
    csr_write(SVR_STACK_BASE, StackFrame);
    csr_write(SVR_STACK_SIZE, StackShift);
    svr_sb_tier_pool_set(int'(FetchFramePool), int'(FetchFramePool) + FetchFrames - 1,
                         int'(FetchChunkPool), int'(FetchChunkPool) + FetchChunks - 1,
                         int'(StackFrame), int'(StackShift), int'(BankLsb));
    free_push(SharedList, 1'b0, FetchFramePool, FetchFrames);
    free_push(SharedList, 1'b1, FetchChunkPool, FetchChunks);
    quiesce_part(32, 2048, QuiesceHigh, QuiesceLow);
    tier_region(FetchTierRgn, FetchTierPage, FetchTierPages, FetchTierDesc);
  endtask

  // Code 3 of the sweep's fetch, registers section 11.4
  task automatic fetch_err_log(string what);
    int unsigned value;
    int unsigned addr_lo;
    int unsigned addr_hi;

    csr_read(SVR_ERR_STATUS, value);
    if (value != 32'd1 << SVR_ERR_CODE_DESC_FILL)
      fail($sformatf("%s: ERR_STATUS 0x%08h, expected code 3 alone", what, value));
    csr_read(SVR_ERR_LOG, value);
    if ((value & SVR_ERR_LOG_VALID_MASK) == 0
        || ((value & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT) != SVR_ERR_CODE_DESC_FILL
        || ((value & SVR_ERR_LOG_PART_MASK) >> SVR_ERR_LOG_PART_SHIFT) != QuiescePart
        || ((value & SVR_ERR_LOG_REGION_MASK) >> SVR_ERR_LOG_REGION_SHIFT) != FetchTierRgn)
      fail($sformatf("%s: ERR_LOG 0x%08h, expected code 3 of partition %0d, entry %0d", what,
                     value, QuiescePart, FetchTierRgn));
    csr_read(SVR_ERR_ADDR_LO, addr_lo);
    csr_read(SVR_ERR_ADDR_HI, addr_hi);
    if ({32'(addr_hi), 32'(addr_lo)} != FetchFailAddr)
      fail($sformatf("%s: fetch error logged at 0x%04h_%08h, expected 0x%09h", what, addr_hi,
                     addr_lo, FetchFailAddr));
  endtask

  // One register write that changes partition 0. The rest counts only once
  // the page has been looked up, by a failed fetch or, with `okay` set, by
  // an answered one.
  task automatic fetch_change(string what, int unsigned offset, int unsigned value, bit okay);
    int unsigned     status;
    int unsigned     sweeps;
    int unsigned     errors_before;
    int unsigned     errors_rest;
    int unsigned     errors_after;
    longint unsigned fails_before;
    longint unsigned okays_before;
    longint unsigned fails;
    longint unsigned reads;
    longint unsigned start;
    longint unsigned reached;
    bit              looked;

    csr_write(SVR_ERR_STATUS, SVR_ERR_STATUS_MASK);
    csr_write(SVR_ERR_LOG, SVR_ERR_LOG_VALID_MASK);
    csr_read(SVR_ERR_COUNT, errors_before);
    fails_before = fetch_desc_fails;
    okays_before = fetch_desc_okays;
    csr_write(svr_part_addr(QuiescePart, offset), value);
    start = cycle;

    // look-up, then rest
    forever begin
      looked = okay ? fetch_desc_okays > okays_before : fetch_desc_fails > fails_before;
      if (looked) begin
        csr_read(SVR_IDLE, status);
        csr_read(SVR_TIER_IDLE, sweeps);
        if (at_rest(status, sweeps)) break;
      end
      if (cycle - start > longint'(FetchRest)) begin
        csr_read(SVR_IDLE, status);
        csr_read(SVR_TIER_IDLE, sweeps);
        fail($sformatf({"%s: no rest within %0d cycles of the write, IDLE 0x%08h TIER_IDLE ",
                        "0x%08h, %0d failed and %0d answered fetches of 0x%09h since the write"},
                       what, FetchRest, status, sweeps, fetch_desc_fails - fails_before,
                       fetch_desc_okays - okays_before, FetchFailAddr));
        return;
      end
      clocks(16);
    end
    reached = cycle;
    fails   = fetch_desc_fails - fails_before;
    $display("MEASURE tb_quiesce_fetch_fail %s: rest %0d cycles after the write (bound %0d), %0d failed and %0d answered fetches",
             what, reached - start, FetchRest, fails, fetch_desc_okays - okays_before);

    // outcome at rest
    expect_frames(QuiescePart, FetchTierPages, what);
    expect_chunks(QuiescePart, 0, what);
    csr_read(SVR_ERR_COUNT, errors_rest);
    if (okay) begin
      if (fails != 0) fail($sformatf("%s: %0d failed fetches with no error injected", what, fails));
      if (errors_rest != errors_before)
        fail($sformatf("%s: ERR_COUNT went from %0d to %0d with no error", what, errors_before,
                       errors_rest));
      csr_read(SVR_ERR_STATUS, status);
      if (status != 0) fail($sformatf("%s: ERR_STATUS 0x%08h with no error", what, status));
    end else begin
      if (64'(errors_rest - errors_before) < fails)
        fail($sformatf("%s: ERR_COUNT rose by %0d for %0d failed fetches", what,
                       errors_rest - errors_before, fails));
      fetch_err_log(what);
    end

    // quiet window
    reads = fetch_desc_reads;
    quiesce_hold(what, reached, FetchQuiet);
    csr_read(SVR_ERR_COUNT, errors_after);
    if (fetch_desc_reads != reads)
      fail($sformatf("%s: %0d reads of 0x%09h at rest", what, fetch_desc_reads - reads,
                     FetchFailAddr));
    if (errors_after != errors_rest)
      fail($sformatf("%s: ERR_COUNT went from %0d to %0d at rest", what, errors_rest,
                     errors_after));
  endtask

  task automatic test_quiesce_fetch_fail();
    int          classes[64];
    int unsigned value;

    watchdog = 3000000;
    fetch_fail_setup();
    foreach (classes[line]) classes[line] = 8;
    for (int page = 0; page < FetchTierPages; page++)
      write_page(FetchTierRgn, page, QuiescePart, classes, rng);
    host_idle();
    quiesce_rest("incompressible pages", cycle);
    expect_frames(QuiescePart, FetchTierPages, "incompressible pages at rest");

    // descriptors of entry 0 pushed out of the cache
    region_setup(FetchCipRgn, SvrModeCip, FetchCipPage, FetchCipPages, FetchCipFrame,
                 FetchCipDesc);
    for (int page = 0; page < FetchCipPages; page++)
      read_line(QuiescePart, host_addr(FetchCipRgn, page, 0));
    host_idle();
    quiesce();
    quiesce_rest("compress-in-place reads", cycle);
    csr_read(SVR_ERR_STATUS, value);
    if (value != 0) fail($sformatf("ERR_STATUS 0x%08h before any error was injected", value));

    // every fetch of page 3's descriptor fails
    u_ddr.inject_error(1'b0, longint'(FetchFailAddr), 32'h7fff_ffff);
    fetch_change("high watermark 3", SVR_PART_FRAME_HIGH, QuiesceHigh - 1, 1'b0);
    fetch_change("high watermark 4", SVR_PART_FRAME_HIGH, QuiesceHigh, 1'b0);

    // error lifted
    u_ddr.inject_error(1'b0, longint'(FetchFailAddr), 0);
    fetch_change("low watermark 1", SVR_PART_FRAME_LOW, QuiesceLow - 1, 1'b1);

    for (int page = 0; page < FetchTierPages; page++)
      read_page(FetchTierRgn, page, QuiescePart);
    quiesce();
    tier_final_walk();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_quiesce_incompressible", test_quiesce_incompressible())
  `SVR_TB_TEST("tb_quiesce_class2", test_quiesce_class2())
  `SVR_TB_TEST("tb_quiesce_ring_err", test_quiesce_ring_err())
  `SVR_TB_TEST("tb_quiesce_rearm", test_quiesce_rearm())
  `SVR_TB_TEST("tb_quiesce_fetch_fail", test_quiesce_fetch_fail())
