// ============================================================================
// tb_fetchfail_tests.svh : rest and completion under failing descriptor fetches
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // The region is 17 cache sets deep, so that page p shares its descriptor
  // cache set with pages p + 128k. Reads of 16 such pages with no storage
  // push the descriptor of page p out of the cache without touching DRAM
  // data.
  localparam int              FfPages       = 17 * 128;
  localparam int              FfSetStride   = 128;
  localparam int              FfEvictPages  = 16;
  localparam int              FfForever     = 32'h3fff_ffff;
  localparam int              FfPollGap     = 16;
  localparam int              FfHold        = 4000;
  localparam int              FfClass       = 2;
  localparam int unsigned     FfFrameQuota  = 32;
  localparam int unsigned     FfChunkQuota  = 2048;

  // Tracked host requests use IDs from FfTrackId up, other traffic stays below
  localparam int              FfTrackId     = 8'hE0;

  // Bounds, in cycles
  // Look-up time A of section 12.6: a look-up that misses waits for its
  // fetch, behind at most 15 other fetches (section 6.4), after at most 25
  // issue slots (section 12.5), and the fetch is answered within the
  // 200-cycle downstream latency of section 6.4. 240 is rounded up to 256.
  localparam longint unsigned FfLookup      = 256;
  // Move time M: the 64 copy reads of a page pass issue within 1,600 slots
  // (section 12.5), the last is answered within 200 cycles, the destination
  // writes leave within the 1,500 cycles of section 3 and are answered within
  // 200, and the commit follows. 3,500 is rounded up to 4,000.
  localparam longint unsigned FfMove        = 4000;
  // Retry interval of a parked write (sections 6.4 and 12.3)
  localparam longint unsigned FfRetry       = 1024;
  // Polling, the one-cycle lag of IDLE and the register reads
  localparam longint unsigned FfSlack       = 512;

  // Duration of an unforced or forced lap over `entries` entries, `swept`
  // partitions at a time, with `moves` demotions (section 12.6)
  function automatic longint unsigned ff_lap(int swept, int entries, int moves);
    return 64'(swept) * 64'(entries) * (FfLookup + 6) + 64'(moves) * FfMove;
  endfunction

  // Cycles until a bucket at level 0 holds `lines` lines at `rate` lines per
  // 1,024 cycles (section 12.5)
  function automatic longint unsigned ff_bucket_wait(int lines, int rate);
    return (64'(lines) * 1024 + 64'(rate) - 1) / 64'(rate);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Fetches of watched descriptor lines, their SLVERR answers and every
  // memory-port request
  int              ff_fetches[longint unsigned];
  int              ff_failed[longint unsigned];
  longint unsigned ff_last_fetch = 0;
  longint unsigned ff_mem_requests = 0;

  // Host responses: SLVERR lines, and the times and answers of tracked IDs
  longint unsigned ff_slverr_lines = 0;
  longint unsigned ff_aw_at[256];
  longint unsigned ff_ar_at[256];
  longint unsigned ff_b_at[256];
  longint unsigned ff_r_at[256];
  logic [1:0]      ff_b_resp[256];
  logic [1:0]      ff_r_resp[256];

  // Copy-read trigger: the first read of one of the armed frames starts the
  // failing of that page's descriptor line
  bit              ff_arm = 1'b0;
  longint unsigned ff_arm_frame[int];
  int              ff_armed_page = -1;
  longint unsigned ff_armed_at = 0;

  // A descriptor line that fails on every second fetch, the first included
  bit              ff_alt = 1'b0;
  longint unsigned ff_alt_desc;

  always @(posedge clk) begin
    longint unsigned addr;
    if (rst_n) begin
      if ((m_arvalid && m_arready) || (m_awvalid && m_awready)) ff_mem_requests++;
      if (m_arvalid && m_arready) begin
        addr = 64'(m_araddr);
        if (ff_fetches.exists(addr)) begin
          ff_fetches[addr]++;
          ff_last_fetch = cycle;
        end
        if (ff_arm) begin
          foreach (ff_arm_frame[page]) begin
            if (ff_arm && addr >= ff_arm_frame[page] && addr < ff_arm_frame[page] + 4096) begin
              u_ddr.inject_error(1'b0, longint'(desc_addr(TierRgn, 64'(page))), FfForever);
              ff_arm        = 1'b0;
              ff_armed_page = page;
              ff_armed_at   = cycle;
            end
          end
        end
      end
      if (m_rvalid && m_rready && m_rresp == RespSlverr && ff_failed.exists(u_ddr.r_addr_q))
        ff_failed[u_ddr.r_addr_q]++;
      if (s_awvalid && s_awready) ff_aw_at[s_awid] = cycle;
      if (s_arvalid && s_arready) ff_ar_at[s_arid] = cycle;
      if (s_bvalid && s_bready) begin
        ff_b_at[s_bid]   = cycle;
        ff_b_resp[s_bid] = s_bresp;
        if (s_bresp == RespSlverr) ff_slverr_lines++;
      end
      if (s_rvalid && s_rready) begin
        if (s_rlast) begin
          ff_r_at[s_rid]   = cycle;
          ff_r_resp[s_rid] = s_rresp;
        end
        if (s_rresp == RespSlverr) ff_slverr_lines++;
      end
    end
  end

  // The count for the next fetch is set between clock edges, after the DRAM
  // model has taken the count of a fetch at this edge
  always @(negedge clk) begin
    if (ff_alt) u_ddr.inject_error(1'b0, longint'(ff_alt_desc), ff_fetches[ff_alt_desc] % 2 == 0);
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic ff_watch(int page);
    longint unsigned addr = desc_addr(TierRgn, 64'(page));
    ff_fetches[addr] = 0;
    ff_failed[addr]  = 0;
  endtask

  function automatic int ff_fetch_count(int page);
    return ff_fetches[desc_addr(TierRgn, 64'(page))];
  endfunction

  function automatic int ff_fail_count(int page);
    return ff_failed[desc_addr(TierRgn, 64'(page))];
  endfunction

  // Every later fetch of the page's descriptor is answered SLVERR
  task automatic ff_fail(int page);
    ff_watch(page);
    u_ddr.inject_error(1'b0, longint'(desc_addr(TierRgn, 64'(page))), FfForever);
  endtask

  task automatic ff_mend(int page);
    u_ddr.inject_error(1'b0, longint'(desc_addr(TierRgn, 64'(page))), 0);
  endtask

  // ID of an untracked request
  function automatic int ff_id();
    return int'(next(rng) % FfTrackId);
  endfunction

  // One line of class `cls` on an untracked ID
  task automatic ff_write(int part, longint unsigned addr, int cls);
    bit [511:0] line = checked_line(cls, rng);
    write_line(part, addr, line, '1, ff_id());
  endtask

  task automatic ff_clear_log();
    csr_write(SVR_ERR_STATUS, SVR_ERR_STATUS_MASK);
    csr_write(SVR_ERR_COUNT, 0);
    csr_write(SVR_ERR_LOG, SVR_ERR_LOG_VALID_MASK);
  endtask

  // Reads of the pages that share the cache set of `page`, twice round, so
  // that its descriptor leaves the cache
  task automatic ff_evict(int part, int page);
    for (int round = 0; round < 2; round++) begin
      for (int other = 1; other <= FfEvictPages; other++)
        read_line(part, host_addr(TierRgn, 64'(page + FfSetStride * other), round), ff_id());
    end
  endtask

  task automatic ff_write_pages(int part, int first, int count, int cls);
    int classes[64];
    foreach (classes[line]) classes[line] = cls;
    for (int page = first; page < first + count; page++)
      write_page(TierRgn, 64'(page), part, classes, rng);
  endtask

  task automatic ff_read_pages(int part, int first, int count);
    for (int page = first; page < first + count; page++) read_page(TierRgn, 64'(page), part);
    host_idle();
  endtask

  // Pools, the partitions' quotas with the sweep off, and the region
  task automatic ff_setup(int parts, int unsigned frame_quota = FfFrameQuota);
    tier_init(64, 4096);
    for (int part = 0; part < parts; part++)
      tier_part(part, frame_quota, 0, FfChunkQuota, 0);
    tier_region(TierRgn, TierPage, FfPages, TierDescFrame);
    bound_exact = 1'b1;
  endtask

  // Copy-engine states for a failure message; the gate-level build has none
  function automatic string ff_engines();
`ifndef SVR_GATE
    string text = $sformatf(", engine states %s", u_dut.u_tiering.u_tier.u_copy.state_q.name());
    for (int k = 0; k < NumRpkEng; k++) text = {text, " ", rpk_eng_state[k].name()};
    return text;
`else
    return "";
`endif
  endfunction

  function automatic bit ff_at_rest(int unsigned status, int unsigned sweeps);
    return status == SVR_IDLE_RESET && sweeps == SVR_TIER_IDLE_RESET;
  endfunction

  task automatic ff_expect_frames(int part, int unsigned expected, string what);
    int unsigned value;
    cnt_frames(part, value);
    if (value != expected)
      fail($sformatf("%s: CNT_%0d_FRAMES is %0d, expected %0d", what, part, value, expected));
  endtask

  // IDLE 0xF and TIER_IDLE all ones within `bound` cycles of `start`, held
  // for FfHold cycles of polling with no memory-port request
  task automatic ff_rest(string what, longint unsigned start, longint unsigned bound);
    int unsigned     status;
    int unsigned     sweeps;
    int unsigned     frames[2];
    longint unsigned reached;
    longint unsigned requests;
    forever begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      if (ff_at_rest(status, sweeps)) break;
      if (cycle - start > bound) begin
        cnt_frames(0, frames[0]);
        cnt_frames(1, frames[1]);
        fail($sformatf({"%s: no rest within %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h, ",
                        "CNT_0_FRAMES %0d CNT_1_FRAMES %0d, last watched fetch at cycle %0d%s"},
                       what, bound, status, sweeps, frames[0], frames[1], ff_last_fetch,
                       ff_engines()));
        return;
      end
      clocks(FfPollGap);
    end
    reached = cycle;
    $display("MEASURE %s: rest %0d cycles after its start, bound %0d", what, reached - start,
             bound);

    requests = ff_mem_requests;
    while (cycle - reached < FfHold) begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      if (!ff_at_rest(status, sweeps)) begin
        fail($sformatf("%s: rest left after %0d cycles, IDLE 0x%08h TIER_IDLE 0x%08h", what,
                       cycle - reached, status, sweeps));
        return;
      end
      clocks(FfPollGap);
    end
    if (ff_mem_requests != requests || u_ddr.outstanding() > 0)
      fail($sformatf("%s: %0d memory-port requests while at rest, %0d open", what,
                     ff_mem_requests - requests, u_ddr.outstanding()));
  endtask

  // Code 3 alone in ERR_STATUS, ERR_LOG holding code 3 at `page`'s
  // descriptor, and, with `count` set, ERR_COUNT of one per failed fetch and
  // one per line answered SLVERR (section 11.4)
  task automatic ff_expect_log(int page, longint unsigned fetches_failed, bit count);
    int unsigned value;
    int unsigned addr_lo;
    int unsigned addr_hi;
    longint unsigned desc = desc_addr(TierRgn, 64'(page));
    csr_read(SVR_ERR_STATUS, value);
    if (value != 32'd1 << SVR_ERR_CODE_DESC_FILL)
      fail($sformatf("ERR_STATUS 0x%08h after failed fetches, expected code 3 alone", value));
    csr_read(SVR_ERR_LOG, value);
    if ((value & SVR_ERR_LOG_VALID_MASK) == 0
        || ((value & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT) != SVR_ERR_CODE_DESC_FILL)
      fail($sformatf("ERR_LOG 0x%08h after failed fetches, expected code 3", value));
    csr_read(SVR_ERR_ADDR_LO, addr_lo);
    csr_read(SVR_ERR_ADDR_HI, addr_hi);
    if ({32'(addr_hi), addr_lo} != desc)
      fail($sformatf("ERR_ADDR 0x%04h_%08h, expected the descriptor at 0x%09h", addr_hi, addr_lo,
                     desc));
    if (count) begin
      csr_read(SVR_ERR_COUNT, value);
      if (64'(value) != fetches_failed + ff_slverr_lines)
        fail($sformatf("ERR_COUNT %0d, expected %0d failed fetches plus %0d SLVERR lines", value,
                       fetches_failed, ff_slverr_lines));
    end
  endtask

  // The tracked write or read on `id` completed within `bound` cycles of its
  // address handshake
  task automatic ff_expect_done(bit is_write, int id, longint unsigned bound, string what);
    longint unsigned start = is_write ? ff_aw_at[id] : ff_ar_at[id];
    longint unsigned done  = is_write ? ff_b_at[id] : ff_r_at[id];
    logic [1:0]      resp  = is_write ? ff_b_resp[id] : ff_r_resp[id];
    if (done < start) begin
      fail($sformatf("%s: no response %0d cycles after the address handshake", what,
                     cycle - start));
      return;
    end
    $display("MEASURE %s: %s after %0d cycles, bound %0d", what,
             resp == RespSlverr ? "SLVERR" : resp == RespOkay ? "OKAY" : "DECERR", done - start,
             bound);
    if (done - start > bound)
      fail($sformatf("%s: answered after %0d cycles, bound %0d", what, done - start, bound));
  endtask

  // ==========================================================================
  // Demotion whose descriptor starts failing during the copy
  // ==========================================================================
  // Six class-2 pages, PART_FRAME_HIGH 4 and PART_FRAME_LOW 2, no descriptor
  // cached. Every fetch of the descriptor of the page demoted first fails
  // from its first copy read on, while host reads and writes reach that page
  // and the pages of its cache set. Its demotion may commit or abort,
  // because the locked descriptor needs no fetch, and either way the others
  // are demoted down to PART_FRAME_LOW and the block rests. The page reads
  // its data, or SLVERR where its fetch failed.
  localparam int FfDemotePages = 6;

  task automatic test_fetchfail_demote();
    longint unsigned start;
    longint unsigned bound;
    int              page;

    watchdog = 3000000;
    ff_setup(1);
    ff_write_pages(0, 0, FfDemotePages, FfClass);
    host_idle();
    tier_uncache(TierRgn);
    ff_clear_log();
    for (int index = 0; index < FfDemotePages; index++) begin
      ff_arm_frame[index] = frame_addr(svr_dpi_desc_get(dram_desc(TierRgn, 64'(index)),
                                                        SvrDfChunk, 0));
      ff_watch(index);
    end
    ff_arm = 1'b1;

    // Two laps over six entries, the second for a page of hotness 1, and at
    // most five demotions
    start = cycle;
    bound = ff_lap(1, FfDemotePages, FfDemotePages - 1) + ff_lap(1, FfDemotePages, 0) + FfSlack;
    tier_sweep(0, 4, 2);
    while (ff_armed_at == 0) begin
      if (cycle - start > bound) begin
        fail("no page was copied");
        return;
      end
      clocks(1);
    end
    page = ff_armed_page;

    // traffic to the page under the move and to its cache set
    for (int count = 0; count < 8; count++) begin
      ff_write(0, host_addr(TierRgn, 64'(page), 8 * count), FfClass);
      read_line(0, host_addr(TierRgn, 64'(page), 8 * count + 1), ff_id());
    end
    ff_evict(0, page);
    host_idle();
    ff_rest("tb_fetchfail_demote sweep", start, bound);
    ff_expect_frames(0, 2, "sweep with a failing page under demotion");

    // the page once its descriptor has left the cache
    ff_evict(0, page);
    ff_read_pages(0, 0, FfDemotePages);
    $display("MEASURE tb_fetchfail_demote: page %0d failing from cycle %0d, %0d fetches, %0d failed",
             page, ff_armed_at, ff_fetch_count(page), ff_fail_count(page));
    if (ff_fail_count(page) == 0)
      fail($sformatf("no fetch of page %0d's descriptor failed, the case was not reached", page));
    ff_expect_log(page, 0, 1'b0);
    ff_rest("tb_fetchfail_demote after the reads", cycle, ff_lap(1, FfDemotePages, 0) + FfSlack);

    ff_mend(page);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Mixed ring: one page whose descriptor always fails
  // ==========================================================================
  // Eight class-2 pages with page 3 failing and no descriptor cached. With
  // PART_FRAME_HIGH 4 and PART_FRAME_LOW 2 the others are demoted down to two
  // frames. With both watermarks at 0 the last other page is demoted and the
  // sweep rests with page 3 alone. Once the fetch is mended, a watermark
  // change wakes the sweep and page 3 is demoted.
  localparam int FfMixedPages = 8;
  localparam int FfMixedFail  = 3;

  task automatic test_fetchfail_mixed();
    longint unsigned start;
    longint unsigned bound;
    int              fetches;

    watchdog = 3000000;
    ff_setup(1);
    ff_write_pages(0, 0, FfMixedPages, FfClass);
    host_idle();
    tier_uncache(TierRgn);
    ff_clear_log();
    ff_slverr_lines = 0;
    ff_fail(FfMixedFail);

    // Two laps, the second for a page of hotness 1, and six demotions
    start = cycle;
    bound = ff_lap(1, FfMixedPages, 6) + ff_lap(1, FfMixedPages, 0) + FfSlack;
    tier_sweep(0, 4, 2);
    wait_frames(0, 2, 1'b1, int'(bound), "mixed ring down to the low watermark");
    ff_rest("tb_fetchfail_mixed down to the low watermark", start, bound);
    ff_expect_frames(0, 2, "mixed ring at PART_FRAME_LOW 2");

    // A lap demoting the other page, then the lap that rests
    start = cycle;
    bound = ff_lap(1, 2, 1) + ff_lap(1, 2, 0) + ff_lap(1, 1, 0) + FfSlack;
    tier_sweep(0, 0, 0);
    wait_frames(0, 1, 1'b1, int'(bound), "mixed ring with the failing page alone");
    ff_rest("tb_fetchfail_mixed with the failing page alone", start, bound);
    ff_expect_frames(0, 1, "mixed ring with the failing page alone");
    if (ff_fail_count(FfMixedFail) == 0)
      fail("no fetch of page 3's descriptor failed, the case was not reached");
    $display("MEASURE tb_fetchfail_mixed: %0d fetches of page 3, %0d failed",
             ff_fetch_count(FfMixedFail), ff_fail_count(FfMixedFail));

    // host reads: one-line reads of page 3 fail, the others return their data
    for (int line = 0; line < 4; line++)
      read_line(0, host_addr(TierRgn, FfMixedFail, 16 * line), ff_id());
    ff_read_pages(0, 0, FfMixedFail);
    ff_read_pages(0, FfMixedFail + 1, FfMixedPages - FfMixedFail - 1);
    if (ff_slverr_lines == 0) fail("no read of page 3 was answered SLVERR");
    ff_expect_log(FfMixedFail, 64'(ff_fail_count(FfMixedFail)), 1'b1);
    ff_rest("tb_fetchfail_mixed after the reads", cycle, ff_lap(1, 1, 0) + FfSlack);

    // mended: a watermark change wakes the sweep
    ff_mend(FfMixedFail);
    fetches = ff_fetch_count(FfMixedFail);
    start   = cycle;
    bound   = ff_lap(1, 1, 1) + ff_lap(1, 1, 0) + FfSlack;
    tier_sweep(0, 0, 1);
    tier_sweep(0, 0, 0);
    wait_frames(0, 0, 1'b1, int'(bound), "mixed ring after the mend");
    ff_rest("tb_fetchfail_mixed after the mend", start, bound);
    ff_expect_frames(0, 0, "mixed ring after the mend");
    if (ff_fetch_count(FfMixedFail) == fetches) fail("page 3 not looked up again after the mend");
    ff_read_pages(0, 0, FfMixedPages);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Forced laps over pages whose descriptors fail
  // ==========================================================================
  // A frame quota of 6 less the headroom of 2 admits four pages. Their
  // descriptors all fail, so the forced lap of a parked first write frees
  // nothing, and the write must be answered SLVERR (code 13) within two lap
  // durations and a retry interval (section 12.3). Once mended, a parked
  // first write is answered OKAY. Partition 1 runs the same forced lap
  // first with nothing failing, as the control. An unforced sweep then
  // demotes every page partition 0 still holds, which its ring must still
  // name.
  //
  // A forced lap ends once a frame is free for the parked write, and only
  // the demotion that the one engine runs at that point still ends (section
  // 12.6). With no host traffic, the frame of a committed demotion is free
  // long before the next demotion has copied its page, so the lap demotes
  // one or two of the four pages and the write takes one frame: three or
  // four frames stay in use. Fewer mean the lap went on, or a second forced
  // lap started, while a frame was free.
  localparam int          FfForcedPages     = 4;
  localparam int          FfForcedControl   = 10;
  localparam int unsigned FfForcedFramesMin = FfForcedPages - 1;
  localparam int unsigned FfForcedFramesMax = FfForcedPages;

  task automatic test_fetchfail_forced();
    int unsigned     value;
    int unsigned     control_frames;
    int unsigned     forced_frames;
    longint unsigned bound;
    longint unsigned start;

    watchdog = 3000000;
    ff_setup(2, 6);
    ff_write_pages(0, 0, FfForcedPages, FfClass);
    ff_write_pages(1, FfForcedControl, FfForcedPages, FfClass);
    host_idle();
    ff_expect_frames(0, FfForcedPages, "pages within the quota");
    tier_uncache(TierRgn);

    // control: the lap of partition 1 demotes its four pages
    bound = ff_lap(1, FfForcedPages, FfForcedPages) + FfRetry + FfSlack;
    write_line(1, host_addr(TierRgn, FfForcedControl + FfForcedPages, 0),
               checked_line(FfClass, rng), '1, FfTrackId + 2);
    host_idle();
    ff_expect_done(1'b1, FfTrackId + 2, bound, "tb_fetchfail_forced control first write");
    if (ff_b_resp[FfTrackId + 2] != RespOkay) fail("control first write refused");
    ff_rest("tb_fetchfail_forced control", ff_b_at[FfTrackId + 2],
            ff_lap(1, FfForcedPages, FfForcedPages) + FfSlack);
    cnt_frames(1, control_frames);
    $display("MEASURE tb_fetchfail_forced control: CNT_1_FRAMES %0d after the forced lap, %0d to %0d expected",
             control_frames, FfForcedFramesMin, FfForcedFramesMax);

    ff_clear_log();
    for (int page = 0; page < FfForcedPages; page++) ff_fail(page);

    // refused: a lap that may be under way at the park, the lap that begins
    // after it, and one retry interval
    void'(svr_sb_option(SvrSbOptTierSpace, 1));
    bound = 2 * ff_lap(1, FfForcedPages, 0) + FfRetry + FfSlack;
    write_line(0, host_addr(TierRgn, FfForcedPages, 0), checked_line(FfClass, rng), '1, FfTrackId);
    host_idle();
    ff_expect_done(1'b1, FfTrackId, bound, "tb_fetchfail_forced first write, no frame");
    if (ff_b_resp[FfTrackId] != RespSlverr)
      fail("first write answered OKAY with no frame to free");
    csr_read(SVR_ERR_STATUS, value);
    if ((value & (32'd1 << SVR_ERR_CODE_SPACE)) == 0)
      fail($sformatf("code 13 not in ERR_STATUS 0x%08h after the refused first write", value));
    for (int page = 0; page < FfForcedPages; page++) begin
      if (ff_fail_count(page) == 0)
        fail($sformatf("no fetch of page %0d's descriptor failed, the case was not reached", page));
    end
    ff_rest("tb_fetchfail_forced after the refusal", ff_b_at[FfTrackId],
            ff_lap(1, FfForcedPages, 0) + FfSlack);
    ff_expect_frames(0, FfForcedPages, "after the refused first write");
    void'(svr_sb_option(SvrSbOptTierSpace, 0));

    // mended: the write takes the frame of the first demotion, and the lap
    // ends
    for (int page = 0; page < FfForcedPages; page++) ff_mend(page);
    bound = ff_lap(1, FfForcedPages, FfForcedPages) + FfRetry + FfSlack;
    write_line(0, host_addr(TierRgn, FfForcedPages, 0), checked_line(FfClass, rng), '1,
               FfTrackId + 1);
    host_idle();
    ff_expect_done(1'b1, FfTrackId + 1, bound, "tb_fetchfail_forced first write after the mend");
    if (ff_b_resp[FfTrackId + 1] != RespOkay) fail("first write refused after the mend");
    ff_rest("tb_fetchfail_forced after the mend", ff_b_at[FfTrackId + 1],
            ff_lap(1, FfForcedPages, FfForcedPages) + FfSlack);
    cnt_frames(0, forced_frames);
    $display("MEASURE tb_fetchfail_forced: CNT_0_FRAMES %0d after the forced lap, %0d to %0d expected",
             forced_frames, FfForcedFramesMin, FfForcedFramesMax);

    // every page left is still in the ring
    start = cycle;
    bound = 2 * ff_lap(1, FfForcedPages + 1, FfForcedPages + 1) + FfSlack;
    tier_sweep(0, 0, 0);
    wait_frames(0, 0, 1'b1, int'(bound), "unforced sweep after the forced laps");
    ff_rest("tb_fetchfail_forced unforced sweep", start, bound);
    ff_read_pages(0, 0, FfForcedPages + 1);
    ff_read_pages(1, FfForcedControl, FfForcedPages + 1);
    tier_final_walk();

    if (control_frames < FfForcedFramesMin || control_frames > FfForcedFramesMax)
      fail($sformatf("control forced lap left CNT_1_FRAMES at %0d, expected %0d to %0d",
                     control_frames, FfForcedFramesMin, FfForcedFramesMax));
    if (forced_frames < FfForcedFramesMin || forced_frames > FfForcedFramesMax)
      fail($sformatf("forced lap after failed fetches left CNT_0_FRAMES at %0d, expected %0d to %0d",
                     forced_frames, FfForcedFramesMin, FfForcedFramesMax));
  endtask

  // ==========================================================================
  // Repack of a page whose descriptor starts failing
  // ==========================================================================
  // Page 0 is laid out with two free slots, which two class-8 lines take. A
  // third one needs a repack. Partition 0's background bucket, 8 lines per
  // 1,024 cycles from level 0, holds the repack back for ceil(49·1,024 / 8)
  // cycles (three chunks of eight beats, twice, plus one). Meanwhile the
  // descriptor starts failing and leaves the cache. The parked write must be
  // answered at its next retry (SLVERR, code 3), and the repack must end, so
  // the block rests once the bucket has filled.
  localparam int FfBgRate  = 8;
  localparam int FfBgDepth = 256;

  task automatic test_fetchfail_repack();
    longint unsigned evicted;
    longint unsigned bound;
    int              fetches;

    watchdog = 3000000;
    ff_setup(1);
    build_slotted(TierRgn, 0, 1, 0, rng);
    ff_write(0, host_addr(TierRgn, 0, 10), 8);
    ff_write(0, host_addr(TierRgn, 0, 13), 8);
    host_idle();
    long_quiet(600, 1'b1);
    ff_clear_log();

    csr_write(svr_part_addr(0, SVR_PART_BG_TOKEN), (32'(FfBgDepth) << 16) | 32'(FfBgRate));
    write_line(0, host_addr(TierRgn, 0, 16), checked_line(8, rng), '1, FfTrackId);
    clocks(200);
    ff_fail(0);
    ff_evict(0, 0);
    while (u_host.outstanding_reads(0) > 0) clocks(1);
    evicted = cycle;

    // the parked write's next retry fetches and fails
    bound = FfRetry + FfLookup + FfSlack;
    host_idle();
    if (ff_b_at[FfTrackId] < ff_aw_at[FfTrackId]) fail("parked write never answered");
    else begin
      if (ff_b_at[FfTrackId] <= evicted)
        $display("MEASURE tb_fetchfail_repack parked write: %s during the eviction reads",
                 ff_b_resp[FfTrackId] == RespSlverr ? "SLVERR" : "OKAY");
      else
        $display("MEASURE tb_fetchfail_repack parked write: %s %0d cycles after the eviction, bound %0d",
                 ff_b_resp[FfTrackId] == RespSlverr ? "SLVERR" : "OKAY",
                 ff_b_at[FfTrackId] - evicted, bound);
      if (ff_b_at[FfTrackId] > evicted && ff_b_at[FfTrackId] - evicted > bound)
        fail($sformatf("parked write answered %0d cycles after its descriptor left the cache, bound %0d",
                       ff_b_at[FfTrackId] - evicted, bound));
    end
    ff_expect_done(1'b1, FfTrackId, CompletionBound, "tb_fetchfail_repack parked write");

    // the repack ends once the bucket holds its start charge
    ff_read_pages(0, 0, 1);
    fetches = ff_fetch_count(0);
    ff_rest("tb_fetchfail_repack", evicted,
            ff_bucket_wait(49, FfBgRate) + FfMove + 2 * FfRetry + FfSlack);
    if (ff_fail_count(0) == 0) fail("no fetch of page 0's descriptor failed, the case was not reached");
    $display("MEASURE tb_fetchfail_repack: %0d fetches of page 0, %0d failed, %0d after the host reads",
             ff_fetch_count(0), ff_fail_count(0), ff_fetch_count(0) - fetches);
    ff_expect_log(0, 0, 1'b0);

    ff_mend(0);
    csr_write(svr_part_addr(0, SVR_PART_BG_TOKEN), 0);
    ff_read_pages(0, 0, 1);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Promotion of a page whose descriptor starts failing
  // ==========================================================================
  // Pages 0 and 1 are demoted to three chunks each. With TIER_SAMPLE 0 and
  // TIER_PROMOTE 2, reads make page 1 hot, and its promotion waits for the
  // slow background bucket and then runs, as the control. Reads then make
  // page 0 hot, and while its promotion waits for the bucket, its
  // descriptor starts failing and leaves the cache. Reads of page 0 must be
  // answered within the completion bound (SLVERR, code 3), and the promotion
  // must end, so the block rests once the bucket has filled.
  //
  // A promotion is offered to the engine only while the bucket holds 129
  // lines or is full (section 12.5), although the start charge of a
  // three-chunk page is 49 lines. From level 0 at the bucket write, the
  // control therefore takes its frame no earlier than ceil(129·1,024 / 8)
  // cycles after that write and at most one move later. The control leaves
  // the level no lower than 129 lines less what it read and wrote, which is
  // at most 193 lines (two beats for each of 64 line reads, 64 line writes
  // and the descriptor), so page 0 waits for at most 193 lines.
  localparam int FfOfferLines      = 129;
  localparam int FfPromoteLinesMax = 2 * 64 + 64 + 1;

  task automatic test_fetchfail_promote();
    longint unsigned start;
    longint unsigned control;
    longint unsigned earliest;
    longint unsigned evicted;
    longint unsigned bound;
    int              fetches;

    watchdog = 3000000;
    ff_setup(1);
    ff_write_pages(0, 0, 2, FfClass);
    host_idle();
    sweep_down(0, 0);
    long_quiet(600, 1'b1);
    flush_descriptors();
    for (int page = 0; page < 2; page++) begin
      if (svr_dpi_desc_get(dram_desc(TierRgn, 64'(page)), SvrDfTier, 0) != 0)
        fail($sformatf("page %0d not demoted before the promotion", page));
    end
    ff_clear_log();

    // control: the bucket starts at level 0 at its write, and page 1 is
    // promoted once it holds 129 lines. The checks of the bounds come at the
    // end, so that the failing case still runs.
    start    = cycle;
    earliest = ff_bucket_wait(FfOfferLines, FfBgRate);
    bound    = earliest + FfMove + FfSlack;
    csr_write(svr_part_addr(0, SVR_PART_BG_TOKEN), (32'(FfBgDepth) << 16) | 32'(FfBgRate));
    csr_write(SVR_TIER_SAMPLE, 0);
    csr_write(SVR_TIER_PROMOTE, 2);
    for (int count = 0; count < 4; count++) read_line(0, host_addr(TierRgn, 1, count), ff_id());
    host_idle();
    wait_frames(0, 1, 1'b0, int'(bound + CompletionBound), "control promotion of page 1");
    control = cycle - start;
    $display("MEASURE tb_fetchfail_promote control: page 1 promoted within %0d cycles of the bucket write, %0d to %0d expected",
             control, earliest, bound);
    ff_rest("tb_fetchfail_promote control", cycle, FfMove + FfSlack);

    // page 0 hot, then failing while its promotion waits
    for (int count = 0; count < 4; count++) read_line(0, host_addr(TierRgn, 0, count), ff_id());
    host_idle();
    clocks(200);
    ff_fail(0);
    ff_evict(0, 0);
    host_idle();
    evicted = cycle;

    for (int count = 0; count < 4; count++)
      read_line(0, host_addr(TierRgn, 0, 20 + count), FfTrackId + count);
    host_idle();
    for (int count = 0; count < 4; count++)
      ff_expect_done(1'b0, FfTrackId + count, CompletionBound, "tb_fetchfail_promote read");
    fetches = ff_fetch_count(0);

    ff_rest("tb_fetchfail_promote", evicted,
            ff_bucket_wait(FfPromoteLinesMax, FfBgRate) + FfMove + FfSlack);
    if (ff_fail_count(0) == 0) fail("no fetch of page 0's descriptor failed, the case was not reached");
    $display("MEASURE tb_fetchfail_promote: %0d fetches of page 0, %0d failed, %0d after the host reads",
             ff_fetch_count(0), ff_fail_count(0), ff_fetch_count(0) - fetches);
    ff_expect_log(0, 0, 1'b0);

    ff_mend(0);
    csr_write(SVR_TIER_PROMOTE, 0);
    csr_write(svr_part_addr(0, SVR_PART_BG_TOKEN), 0);
    ff_read_pages(0, 0, 2);
    tier_final_walk();
    if (control < earliest)
      fail($sformatf("control promotion took its frame %0d cycles after the bucket write, before the bucket held %0d lines at %0d",
                     control, FfOfferLines, earliest));
    if (control > bound)
      fail($sformatf("control promotion took %0d cycles from level 0, bound %0d", control, bound));
  endtask

  // ==========================================================================
  // Two partitions, one with a failing page
  // ==========================================================================
  // Partition 0 has six class-2 pages and partition 1 four, page 9 of which
  // fails. Both sweep with watermarks 0 at once (W = 2). Partition 0 must
  // reach 0 frames within its laps, whatever partition 1 does, and
  // partition 1 must rest with page 9 alone.
  localparam int FfTwoFirst1 = 6;
  localparam int FfTwoCount1 = 4;
  localparam int FfTwoFail   = 9;

  task automatic test_fetchfail_two_part();
    longint unsigned start;
    longint unsigned bound;

    watchdog = 3000000;
    ff_setup(2);
    ff_write_pages(0, 0, FfTwoFirst1, FfClass);
    ff_write_pages(1, FfTwoFirst1, FfTwoCount1, FfClass);
    host_idle();
    tier_uncache(TierRgn);
    ff_clear_log();
    ff_fail(FfTwoFail);

    // Partition 0: two laps of six entries beside partition 1, and six
    // demotions on the one engine, which partition 1 shares for three
    start = cycle;
    bound = ff_lap(2, FfTwoFirst1, FfTwoFirst1 + FfTwoCount1 - 1) + ff_lap(2, FfTwoFirst1, 0)
            + FfSlack;
    tier_sweep(0, 0, 0);
    tier_sweep(1, 0, 0);
    wait_frames(0, 0, 1'b1, int'(bound), "partition 0 beside a failing partition 1");
    $display("MEASURE tb_fetchfail_two_part: partition 0 at 0 frames %0d cycles after the start, bound %0d",
             cycle - start, bound);
    ff_rest("tb_fetchfail_two_part", start, bound + ff_lap(2, FfTwoCount1, 0) + ff_lap(1, 1, 0));
    ff_expect_frames(0, 0, "partition 0 beside a failing partition 1");
    ff_expect_frames(1, 1, "partition 1 with a failing page");
    if (ff_fail_count(FfTwoFail) == 0)
      fail("no fetch of page 9's descriptor failed, the case was not reached");
    ff_expect_log(FfTwoFail, 0, 1'b0);

    ff_read_pages(0, 0, FfTwoFirst1);
    ff_read_pages(1, FfTwoFirst1, FfTwoCount1);
    ff_mend(FfTwoFail);
    tier_final_walk();
  endtask

  // ==========================================================================
  // A descriptor that fails on every second fetch
  // ==========================================================================
  // Eight class-2 pages, page 3 failing on alternate fetches, the sweep at
  // watermarks 0 while host reads and writes reach page 3 and its cache set,
  // so that the page is fetched many times. Each request is answered by its
  // own fetch's outcome, the block rests within two laps of the end of the
  // traffic plus the demotions, and the final walk passes once the failing
  // stops.
  localparam int FfAltPages  = 8;
  localparam int FfAltFail   = 3;
  localparam int FfAltRounds = 6;

  task automatic test_fetchfail_intermittent();
    longint unsigned start;
    int unsigned     frames;

    watchdog = 3000000;
    ff_setup(1);
    ff_write_pages(0, 0, FfAltPages, FfClass);
    host_idle();
    tier_uncache(TierRgn);
    ff_clear_log();
    ff_watch(FfAltFail);
    ff_alt_desc = desc_addr(TierRgn, FfAltFail);
    ff_alt      = 1'b1;

    tier_sweep(0, 0, 0);
    for (int round = 0; round < FfAltRounds; round++) begin
      for (int count = 0; count < 4; count++) begin
        ff_write(0, host_addr(TierRgn, FfAltFail, 16 * count + round), FfClass);
        read_line(0, host_addr(TierRgn, FfAltFail, 16 * count + round + 1), ff_id());
      end
      ff_evict(0, FfAltFail);
      clocks(300);
    end
    host_idle();

    // the traffic may keep page 3 out of the cache past the end of the
    // demotions, so the bound counts every page again
    start = cycle;
    ff_rest("tb_fetchfail_intermittent", start,
            ff_lap(1, FfAltPages, FfAltPages) + 2 * ff_lap(1, FfAltPages, 0) + FfSlack);
    cnt_frames(0, frames);
    $display("MEASURE tb_fetchfail_intermittent: %0d fetches of page 3, %0d failed, %0d frames left",
             ff_fetch_count(FfAltFail), ff_fail_count(FfAltFail), frames);
    if (ff_fail_count(FfAltFail) == 0 || ff_fail_count(FfAltFail) == ff_fetch_count(FfAltFail))
      fail("page 3's fetches did not both fail and succeed, the case was not reached");
    if (frames > 1) fail($sformatf("%0d frames left, at most page 3's expected", frames));

    ff_alt = 1'b0;
    clocks(1);
    ff_mend(FfAltFail);
    ff_read_pages(0, 0, FfAltPages);
    tier_final_walk();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_fetchfail_demote", test_fetchfail_demote())
  `SVR_TB_TEST("tb_fetchfail_mixed", test_fetchfail_mixed())
  `SVR_TB_TEST("tb_fetchfail_forced", test_fetchfail_forced())
  `SVR_TB_TEST("tb_fetchfail_repack", test_fetchfail_repack())
  `SVR_TB_TEST("tb_fetchfail_promote", test_fetchfail_promote())
  `SVR_TB_TEST("tb_fetchfail_two_part", test_fetchfail_two_part())
  `SVR_TB_TEST("tb_fetchfail_intermittent", test_fetchfail_intermittent())
