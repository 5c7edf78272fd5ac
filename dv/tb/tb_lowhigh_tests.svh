// ============================================================================
// tb_lowhigh_tests.svh : sweep rest with PART_FRAME_LOW above PART_FRAME_HIGH
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Partition 0 alone, with a ring of 4,096 entries in DRAM. The shared
  // list is numbered after the partitions' own lists (16 in the full
  // configuration, 2 in the layout one).
  localparam int              LhPart        = 0;
  localparam int              LhRgn         = 0;
  localparam longint unsigned LhPage        = 64'hA8_0000;
  localparam int unsigned     LhDescFrame   = 24'h01_9800;
  localparam int unsigned     LhFramePool   = 24'h04_0000;
  localparam int unsigned     LhChunkPool   = 27'h20_8000;
  localparam int unsigned     LhRingFrame   = RingFrame + 16;
  localparam int unsigned     LhRingSize    = 4096;
  localparam int              LhFrames      = 64;
  localparam int              LhChunks      = 4096;
  localparam int              LhShared      = NumPart;
  localparam int unsigned     LhFrameQuota  = 32;
  localparam int unsigned     LhChunkQuota  = 2048;
  localparam int unsigned     LhHigh        = 1;
  localparam int unsigned     LhLow         = 7;
  localparam int unsigned     LhWakeLow     = 3;
  localparam int              LhClass       = 2;

  // A class-2 page packs 64 lines of 16 bytes and two slots into three
  // chunks (section 12.1)
  localparam int unsigned     LhPageChunks  = 3;

  // Quiet window held after rest, in cycles
  localparam longint unsigned LhHold        = 20000;
  localparam int              LhPollGap     = 16;

`ifdef SVR_LAYOUT
  localparam int unsigned     LhTierIdleAll = 32'h0000_000F;
`else
  localparam int unsigned     LhTierIdleAll = SVR_TIER_IDLE_RESET;
`endif

  // Rest bound after the last change, with A, the move time and the slack
  // as the fetch-failure tests derive them (ff_lap, FfMove, FfSlack). The
  // lap under way at the change ends within one lap duration, and the lap
  // after it rests unless it freed a frame or kept a page. A page written
  // with TIER_SAMPLE 0 has hotness 15, so it is demoted at its 16th look-up
  // (section 12.6), which gives 16 laps that keep pages ahead of the lap
  // that rests.
  function automatic longint unsigned lh_rest_bound(int entries, int aging_laps, int moves);
    return 64'(2 + aging_laps) * ff_lap(1, entries, 0) + 64'(moves) * FfMove + FfSlack;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  longint unsigned lh_last_b = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_bvalid && s_bready) lh_last_b = cycle;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Pools on the shared lists, partition 0 with its ring sized before its
  // quota, every other register at reset, and region entry 0 tiered on
  // zeroed descriptors
  task automatic lh_setup(int pages, int unsigned high, int unsigned low);
    tier_frames = LhFrames;
    tier_chunks = LhChunks;
    tier_on     = 1'b1;
    csr_write(SVR_FRAME_POOL_BASE, LhFramePool);
    csr_write(SVR_FRAME_POOL_LIMIT, LhFramePool + LhFrames - 1);
    csr_write(SVR_CHUNK_POOL_BASE, LhChunkPool);
    csr_write(SVR_CHUNK_POOL_LIMIT, LhChunkPool + LhChunks - 1);
    csr_write(SVR_STACK_BASE, StackFrame);
    csr_write(SVR_STACK_SIZE, StackShift);
    svr_sb_tier_pool_set(int'(LhFramePool), int'(LhFramePool) + LhFrames - 1, int'(LhChunkPool),
                         int'(LhChunkPool) + LhChunks - 1, int'(StackFrame), int'(StackShift),
                         int'(BankLsb));
    free_push(LhShared, 1'b0, LhFramePool, LhFrames);
    free_push(LhShared, 1'b1, LhChunkPool, LhChunks);

    csr_write(svr_part_addr(LhPart, SVR_PART_RING_BASE), LhRingFrame);
    csr_write(svr_part_addr(LhPart, SVR_PART_RING_SIZE), LhRingSize);
    csr_write(svr_part_addr(LhPart, SVR_PART_FRAME_QUOTA), LhFrameQuota);
    csr_write(svr_part_addr(LhPart, SVR_PART_CHUNK_QUOTA), LhChunkQuota);
    csr_write(svr_part_addr(LhPart, SVR_PART_FRAME_HIGH), high);
    csr_write(svr_part_addr(LhPart, SVR_PART_FRAME_LOW), low);
    tier_fq[LhPart]   = LhFrameQuota;
    tier_frsv[LhPart] = 0;
    tier_cq[LhPart]   = LhChunkQuota;
    tier_crsv[LhPart] = 0;
    svr_sb_tier_ring_set(LhPart, int'(LhRingFrame), int'(LhRingSize));
    svr_sb_tier_quota_set(LhPart, int'(LhFrameQuota), 0, int'(LhChunkQuota), 0);

    tier_region(LhRgn, LhPage, 64'(pages), LhDescFrame);
    bound_exact = 1'b1;
  endtask

  task automatic lh_write_pages(int count);
    int classes[64];
    foreach (classes[line]) classes[line] = LhClass;
    for (int page = 0; page < count; page++)
      write_page(LhRgn, 64'(page), LhPart, classes, rng);
  endtask

  task automatic lh_read_pages(int count);
    for (int page = 0; page < count; page++) read_page(LhRgn, 64'(page), LhPart);
    host_idle();
  endtask

  function automatic bit lh_at_rest(int unsigned status, int unsigned sweeps);
    return status == SVR_IDLE_RESET && sweeps == LhTierIdleAll;
  endfunction

  // IDLE 0xF and TIER_IDLE all ones within `bound` cycles of `start`, then
  // held for LhHold cycles of polling with no memory-port request. The
  // frames in use are read at every poll and must never fall below `floor`.
  task automatic lh_rest(string what, longint unsigned start, longint unsigned bound,
                         int unsigned floor);
    int unsigned     status;
    int unsigned     sweeps;
    int unsigned     frames;
    int unsigned     lowest;
    longint unsigned reached;
    longint unsigned requests;

    lowest = 32'hFFFF_FFFF;
    forever begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      cnt_frames(LhPart, frames);
      if (frames < lowest) lowest = frames;
      if (lh_at_rest(status, sweeps)) break;
      if (cycle - start > bound) begin
        fail($sformatf({"%s: no rest within %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h, ",
                        "CNT_%0d_FRAMES %0d, %0d memory-port requests so far"}, what, bound,
                       status, sweeps, LhPart, frames, quiesce_mem_requests));
        return;
      end
      clocks(LhPollGap);
    end
    reached = cycle;
    $display("MEASURE %s: rest %0d cycles after its start, bound %0d, CNT_%0d_FRAMES %0d",
             what, reached - start, bound, LhPart, frames);

    requests = quiesce_mem_requests;
    while (cycle - reached < LhHold) begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      cnt_frames(LhPart, frames);
      if (frames < lowest) lowest = frames;
      if (!lh_at_rest(status, sweeps)) begin
        fail($sformatf("%s: rest left after %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h", what,
                       cycle - reached, status, sweeps));
        return;
      end
      clocks(LhPollGap);
    end
    if (quiesce_mem_requests != requests || u_ddr.outstanding() > 0)
      fail($sformatf("%s: %0d memory-port requests in %0d cycles at rest, %0d open", what,
                     quiesce_mem_requests - requests, LhHold, u_ddr.outstanding()));
    if (lowest < floor)
      fail($sformatf("%s: CNT_%0d_FRAMES fell to %0d, below PART_FRAME_LOW %0d", what, LhPart,
                     lowest, floor));
  endtask

  // ==========================================================================
  // Frames in use between the watermarks
  // ==========================================================================
  // Five class-2 pages with PART_FRAME_HIGH 1 and PART_FRAME_LOW 7. The
  // frames lie at or below the low watermark, so the sweep may free none of
  // them and must rest. No page is kept or demoted, so rest comes within two
  // laps of the last frame taken, which precedes the last B.
  localparam int LhRestPages = 5;

  task automatic test_sweep_low_above_high();
    longint unsigned start;

    watchdog = 2000000;
    lh_setup(LhRestPages, LhHigh, LhLow);
    lh_write_pages(LhRestPages);
    host_idle();
    start = lh_last_b;
    lh_rest("tb_sweep_low_above_high", start, lh_rest_bound(LhRestPages, 0, 0), LhRestPages);
    expect_frames(LhPart, LhRestPages, "frames between the watermarks");
    expect_chunks(LhPart, 0, "frames between the watermarks");

    lh_read_pages(LhRestPages);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Frames above both watermarks, then a lower PART_FRAME_LOW
  // ==========================================================================
  // Ten class-2 pages with PART_FRAME_HIGH 1 and PART_FRAME_LOW 7. The sweep
  // demotes three pages and rests with exactly seven frames in use. A write
  // of PART_FRAME_LOW 3 wakes it, and it rests again at three frames. A write
  // of PART_FRAME_LOW 7 then wakes it with the frames below the new low
  // watermark, so it frees nothing and rests.
  localparam int LhWakePages = 10;

  task automatic test_sweep_low_above_high_wake();
    longint unsigned start;
    longint unsigned bound;

    watchdog = 3000000;
    lh_setup(LhWakePages, LhHigh, LhLow);
    lh_write_pages(LhWakePages);
    host_idle();

    // down to the low watermark
    start = lh_last_b;
    bound = lh_rest_bound(LhWakePages, 16, LhWakePages - int'(LhLow));
    wait_frames(LhPart, LhLow, 1'b1, int'(bound), "sweep down to PART_FRAME_LOW 7");
    lh_rest("tb_sweep_low_above_high_wake at PART_FRAME_LOW 7", start, bound, LhLow);
    expect_frames(LhPart, LhLow, "sweep down to PART_FRAME_LOW 7");
    expect_chunks(LhPart, (LhWakePages - LhLow) * LhPageChunks, "sweep down to PART_FRAME_LOW 7");

    // a lower low watermark
    start = cycle;
    bound = lh_rest_bound(int'(LhLow), 16, int'(LhLow - LhWakeLow));
    csr_write(svr_part_addr(LhPart, SVR_PART_FRAME_LOW), LhWakeLow);
    wait_frames(LhPart, LhWakeLow, 1'b1, int'(bound), "sweep after PART_FRAME_LOW 3");
    lh_rest("tb_sweep_low_above_high_wake at PART_FRAME_LOW 3", start, bound, LhWakeLow);
    expect_frames(LhPart, LhWakeLow, "sweep after PART_FRAME_LOW 3");
    expect_chunks(LhPart, (LhWakePages - LhWakeLow) * LhPageChunks,
                  "sweep after PART_FRAME_LOW 3");

    // the low watermark back above the frames in use
    start = cycle;
    csr_write(svr_part_addr(LhPart, SVR_PART_FRAME_LOW), LhLow);
    lh_rest("tb_sweep_low_above_high_wake back at PART_FRAME_LOW 7", start,
            lh_rest_bound(int'(LhWakeLow), 0, 0), LhWakeLow);
    expect_frames(LhPart, LhWakeLow, "PART_FRAME_LOW raised above the frames in use");

    lh_read_pages(LhWakePages);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_sweep_low_above_high", test_sweep_low_above_high())
  `SVR_TB_TEST("tb_sweep_low_above_high_wake", test_sweep_low_above_high_wake())
