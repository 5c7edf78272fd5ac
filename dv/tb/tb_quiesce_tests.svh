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
    longint unsigned requests;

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

    // hold at rest
    requests = quiesce_mem_requests;
    while (cycle - reached < longint'(QuiesceHold)) begin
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
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_quiesce_incompressible", test_quiesce_incompressible())
  `SVR_TB_TEST("tb_quiesce_class2", test_quiesce_class2())
  `SVR_TB_TEST("tb_quiesce_ring_err", test_quiesce_ring_err())
  `SVR_TB_TEST("tb_quiesce_rearm", test_quiesce_rearm())
