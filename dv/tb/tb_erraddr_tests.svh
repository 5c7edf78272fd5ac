// ============================================================================
// tb_erraddr_tests.svh : error log address and count of memory-port errors
// ============================================================================

  // ==========================================================================
  // Address map
  // ==========================================================================
  // Region 0 is bypass, region 1 compress in place and region 2 tiered. The
  // tiered descriptors sit at frame 0x4000, clear of the other two regions.
  localparam int              ErrBypassRgn   = 0;
  localparam int              ErrCipRgn      = 1;
  localparam int              ErrTierRgn     = 2;
  localparam longint unsigned ErrBypassPage  = 64'h9000;
  localparam longint unsigned ErrCipPage     = 64'h6000;
  localparam longint unsigned ErrTierPage    = 64'h40_0000;
  localparam int unsigned     ErrBypassFrame = 24'h3000;
  localparam int unsigned     ErrCipFrame    = 24'h1000;
  localparam int unsigned     ErrCipDesc     = 24'h2000;
  localparam int unsigned     ErrTierDesc    = 24'h4000;
  localparam int              ErrPages       = 8;
  localparam int              ErrTierPages   = 64;

  localparam int              ErrBypassPart  = 3;
  localparam int              ErrCipPart     = 5;
  localparam int              ErrTierPart    = 6;
  localparam int              ErrRingPart    = 8;
  localparam int              ErrCopyPart    = 9;

  localparam int              ErrLogWait     = 20000;
  localparam int              ErrMoveWait    = 400000;
  localparam int              ErrBadHeader   = 8'h07;

  // ==========================================================================
  // Memory-port errors seen
  // ==========================================================================
  // Every memory-port response answered SLVERR, in order, so that a check
  // can name the access that failed first
  longint unsigned erraddr_slverr[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_rvalid && m_rready && m_rresp == RespSlverr)
        erraddr_slverr.push_back(64'(u_ddr.r_addr_q));
      if (m_bvalid && m_bready && m_bresp == RespSlverr)
        erraddr_slverr.push_back(64'(u_ddr.b_addr_q));
    end
  end

  // ==========================================================================
  // Mismatches
  // ==========================================================================
  // A wrong log field is collected rather than fatal, so that one run shows
  // every code that is logged wrongly
  string erraddr_misses[$];

  function automatic void erraddr_miss(string text);
    $display("ERRLOG MISMATCH at cycle %0d: %s", cycle, text);
    erraddr_misses.push_back(text);
  endfunction

  function automatic void erraddr_finish();
    if (erraddr_misses.size() > 0)
      fail($sformatf("%0d error log mismatches, the first: %s", erraddr_misses.size(),
                     erraddr_misses[0]));
  endfunction

  // ==========================================================================
  // Log helpers
  // ==========================================================================
  task automatic erraddr_irq_on();
    csr_write(SVR_IRQ_ENABLE, SVR_IRQ_ERR_LOGGED_MASK | SVR_IRQ_ERR_LOST_MASK);
  endtask

  // Status, log, count and interrupt cleared, then checked empty
  task automatic erraddr_rearm();
    int unsigned value;
    csr_write(SVR_ERR_STATUS, SVR_ERR_STATUS_MASK);
    csr_write(SVR_ERR_LOG, SVR_ERR_LOG_VALID_MASK);
    csr_write(SVR_ERR_COUNT, 0);
    csr_write(SVR_IRQ_STATUS, SVR_IRQ_ERR_LOGGED_MASK | SVR_IRQ_ERR_LOST_MASK);
    erraddr_slverr.delete();
    clocks(2);
    csr_read(SVR_ERR_LOG, value);
    if ((value & SVR_ERR_LOG_VALID_MASK) != 0) fail($sformatf("ERR_LOG 0x%08h after re-arm", value));
    csr_read(SVR_ERR_COUNT, value);
    if (value != 0) fail($sformatf("ERR_COUNT %0d after its clear", value));
    if (irq) fail("interrupt high after the error causes were cleared");
  endtask

  task automatic erraddr_wait_log(string what, int limit = ErrLogWait);
    int unsigned     value;
    longint unsigned start = cycle;
    forever begin
      csr_read(SVR_ERR_LOG, value);
      if ((value & SVR_ERR_LOG_VALID_MASK) != 0) break;
      if (cycle - start > longint'(limit)) begin
        erraddr_miss($sformatf("%s: nothing logged within %0d cycles", what, limit));
        break;
      end
      clocks(16);
    end
  endtask

  // The stimulus itself must reach the memory port. A host write can wait in
  // the scheduler's write queue until the age limit, long after the host port
  // is quiet.
  task automatic erraddr_failed_access(string what, longint unsigned addr);
    longint unsigned start = cycle;
    forever begin
      foreach (erraddr_slverr[k]) if (erraddr_slverr[k] == addr) return;
      if (cycle - start > longint'(ErrLogWait))
        fail($sformatf("%s: no memory-port access to 0x%09h was answered SLVERR", what, addr));
      clocks(16);
    end
  endtask

  function automatic longint unsigned erraddr_first_failed(string what);
    if (erraddr_slverr.size() == 0) fail($sformatf("%s: no memory-port access answered SLVERR", what));
    return erraddr_slverr[0];
  endfunction

  // One captured error: its code, partition and region (a negative one is
  // not compared), its address (or the alternative, where one is given),
  // the status bit of its code alone, and the interrupt causes. ERR_LOST
  // must be set exactly when more than one error was counted.
  task automatic erraddr_expect(string what, int code, int part, int region,
                                longint unsigned addr, longint unsigned alt = '1);
    int unsigned     log;
    int unsigned     addr_lo;
    int unsigned     addr_hi;
    int unsigned     status;
    int unsigned     count;
    int unsigned     causes;
    longint unsigned seen;
    erraddr_wait_log(what);
    clocks(64);
    csr_read(SVR_ERR_LOG, log);
    csr_read(SVR_ERR_ADDR_LO, addr_lo);
    csr_read(SVR_ERR_ADDR_HI, addr_hi);
    csr_read(SVR_ERR_STATUS, status);
    csr_read(SVR_ERR_COUNT, count);
    csr_read(SVR_IRQ_STATUS, causes);
    seen = {32'(addr_hi & SVR_ERR_ADDR_HI_MASK), addr_lo};
    $display("%s: ERR_LOG 0x%08h ERR_ADDR 0x%012h ERR_STATUS 0x%08h ERR_COUNT %0d IRQ_STATUS 0x%08h",
             what, log, seen, status, count, causes);

    if ((log & SVR_ERR_LOG_VALID_MASK) == 0) return;
    if (((log & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT) != 32'(code))
      erraddr_miss($sformatf("%s: ERR_LOG code %0d, expected %0d", what,
                             (log & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT, code));
    if (part >= 0 && ((log & SVR_ERR_LOG_PART_MASK) >> SVR_ERR_LOG_PART_SHIFT) != 32'(part))
      erraddr_miss($sformatf("%s: ERR_LOG partition %0d, expected %0d", what,
                             (log & SVR_ERR_LOG_PART_MASK) >> SVR_ERR_LOG_PART_SHIFT, part));
    if (region >= 0 && ((log & SVR_ERR_LOG_REGION_MASK) >> SVR_ERR_LOG_REGION_SHIFT) != 32'(region))
      erraddr_miss($sformatf("%s: ERR_LOG region %0d, expected %0d", what,
                             (log & SVR_ERR_LOG_REGION_MASK) >> SVR_ERR_LOG_REGION_SHIFT, region));
    if (seen != addr && seen != alt) begin
      if (alt == '1) erraddr_miss($sformatf("%s: ERR_ADDR 0x%0h, expected 0x%0h", what, seen, addr));
      else
        erraddr_miss($sformatf("%s: ERR_ADDR 0x%0h, expected 0x%0h or 0x%0h", what, seen, addr,
                               alt));
    end
    if (status != 32'd1 << code)
      erraddr_miss($sformatf("%s: ERR_STATUS 0x%08h, expected bit %0d alone", what, status, code));
    if (count == 0) erraddr_miss($sformatf("%s: ERR_COUNT 0 with an error logged", what));
    if ((causes & SVR_IRQ_ERR_LOGGED_MASK) == 0)
      erraddr_miss($sformatf("%s: ERR_LOGGED clear in IRQ_STATUS 0x%08h", what, causes));
    if (((causes & SVR_IRQ_ERR_LOST_MASK) != 0) != (count > 1))
      erraddr_miss($sformatf("%s: ERR_LOST %0d with ERR_COUNT %0d", what,
                             (causes & SVR_IRQ_ERR_LOST_MASK) >> SVR_IRQ_ERR_LOST_SHIFT, count));
    if (!irq) erraddr_miss($sformatf("%s: interrupt low with ERR_LOGGED enabled", what));
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================
  task automatic erraddr_regions();
    erraddr_irq_on();
    region_setup(ErrBypassRgn, SvrModeBypass, ErrBypassPage, ErrPages, ErrBypassFrame, 0);
    region_setup(ErrCipRgn, SvrModeCip, ErrCipPage, ErrPages, ErrCipFrame, ErrCipDesc);
  endtask

  function automatic longint unsigned erraddr_rel(int page, int line);
    return 64'(page) * 4096 + 64 * longint'(line);
  endfunction

  // DRAM address of a line of an uncompressed tiered page, from its
  // descriptor in DRAM after a flush
  task automatic erraddr_tier_frame(int page, output longint unsigned frame);
    bit [511:0] desc;
    long_quiet();
    flush_descriptors();
    long_quiet();
    desc = dram_desc(ErrTierRgn, page);
    if (svr_dpi_desc_get(desc, SvrDfTier, 0) != 1)
      fail($sformatf("tiered page %0d holds no frame: %s", page, svr_dpi_desc_str(desc)));
    frame = frame_addr(svr_dpi_desc_get(desc, SvrDfChunk, 0));
  endtask

  // Compress-in-place lines at class 5 whose header byte is reserved, written
  // by backdoor into a page that the design has not touched
  task automatic erraddr_bad_lines(int page, int first, int count);
    bit [511:0] desc = '0;
    bit [511:0] stored = '0;
    bit [511:0] line;
    stored[7:0] = 8'(ErrBadHeader);
    if (svr_dpi_decode(5, stored, line) != 1) fail("header 0x07 at class 5 decodes without error");
    for (int index = first; index < first + count; index++) begin
      void'(svr_dpi_desc_set(desc, SvrDfCls, index, 5));
      u_ddr.backdoor_write(longint'(data_addr(ErrCipRgn, page, index)), stored);
      svr_sb_preload(longint'(data_addr(ErrCipRgn, page, index)), stored);
    end
    u_ddr.backdoor_write(longint'(desc_addr(ErrCipRgn, page)), desc);
    svr_sb_preload(longint'(desc_addr(ErrCipRgn, page)), desc);
  endtask

  // ==========================================================================
  // Host line writes answered SLVERR
  // ==========================================================================
  task automatic test_erraddr_host_write();
    longint unsigned frame;
    watchdog = 1500000;
    erraddr_regions();
    tier_init(8, 64);
    tier_part(ErrTierPart, 4, 0, 32, 0);
    tier_region(ErrTierRgn, ErrTierPage, ErrTierPages, ErrTierDesc);

    // bypass, page index 2 line 2
    erraddr_rearm();
    u_ddr.inject_error(1'b1, 64'h300_2080, 1);
    write_line(ErrBypassPart, 64'h900_2080, random_line(rng));
    quiesce();
    erraddr_failed_access("bypass write", 64'h300_2080);
    erraddr_expect("bypass write", SVR_ERR_CODE_HOST_WR, ErrBypassPart, ErrBypassRgn, 64'h2080);

    // compress in place, page index 5 line 3, incompressible so that the
    // home slot is written
    erraddr_rearm();
    u_ddr.inject_error(1'b1, 64'h100_50C0, 1);
    write_line(ErrCipPart, 64'h600_50C0, random_line(rng));
    quiesce();
    erraddr_failed_access("compress-in-place write", 64'h100_50C0);
    erraddr_expect("compress-in-place write", SVR_ERR_CODE_HOST_WR, ErrCipPart, ErrCipRgn,
                   64'h50C0);

    // tiered, page index 3 line 7 of an uncompressed page
    write_line(ErrTierPart, host_addr(ErrTierRgn, 3, 0), checked_line(2, rng));
    erraddr_tier_frame(3, frame);
    erraddr_rearm();
    u_ddr.inject_error(1'b1, longint'(frame + 7 * 64), 1);
    svr_sb_tier_may_poison(longint'(cycle), longint'(host_addr(ErrTierRgn, 3, 7)), 1);
    write_line(ErrTierPart, host_addr(ErrTierRgn, 3, 7), checked_line(2, rng));
    quiesce();
    erraddr_failed_access("tiered write", frame + 7 * 64);
    erraddr_expect("tiered write", SVR_ERR_CODE_HOST_WR, ErrTierPart, ErrTierRgn,
                   erraddr_rel(3, 7));

    tier_final_walk();
    erraddr_finish();
  endtask

  // ==========================================================================
  // Every other code logged from a memory-port response
  // ==========================================================================
  task automatic test_erraddr_codes();
    longint unsigned frame;
    longint unsigned ring_line;
    longint unsigned stack_line;
    longint unsigned first;
    int              cls[64];
    int              slverr_before;
    watchdog = 4000000;
    erraddr_regions();

    // Chunks 48 to 63 (all of the upper chunk half) are held back for the
    // stack error at the end
    tier_init(80, 64, 1'b0);
    free_push(SharedList, 1'b0, FramePoolBase, 80);
    free_push(SharedList, 1'b1, ChunkPoolBase, 48);
    tier_part(ErrTierPart, 8, 0, 32, 0);
    tier_part(ErrRingPart, 60, 0, 32, 0);
    tier_part(ErrCopyPart, 4, 0, 32, 0);
    tier_region(ErrTierRgn, ErrTierPage, ErrTierPages, ErrTierDesc);

    // ------------------------------------------------------------------------
    // Code 1, host line reads
    // ------------------------------------------------------------------------
    erraddr_rearm();
    u_ddr.inject_error(1'b0, longint'(data_addr(ErrBypassRgn, 1, 9)), 1);
    read_line(ErrBypassPart, host_addr(ErrBypassRgn, 1, 9));
    quiesce();
    erraddr_failed_access("bypass read", data_addr(ErrBypassRgn, 1, 9));
    erraddr_expect("bypass read", SVR_ERR_CODE_HOST_RD, ErrBypassPart, ErrBypassRgn,
                   erraddr_rel(1, 9));

    write_line(ErrCipPart, host_addr(ErrCipRgn, 2, 4), random_line(rng));
    long_quiet();
    erraddr_rearm();
    u_ddr.inject_error(1'b0, longint'(data_addr(ErrCipRgn, 2, 4)), 1);
    read_line(ErrCipPart, host_addr(ErrCipRgn, 2, 4));
    quiesce();
    erraddr_failed_access("compress-in-place read", data_addr(ErrCipRgn, 2, 4));
    erraddr_expect("compress-in-place read", SVR_ERR_CODE_HOST_RD, ErrCipPart, ErrCipRgn,
                   erraddr_rel(2, 4));

    write_line(ErrTierPart, host_addr(ErrTierRgn, 1, 9), checked_line(2, rng));
    erraddr_tier_frame(1, frame);
    erraddr_rearm();
    slverr_before = int'(u_host.resp_count[RespSlverr]);
    u_ddr.inject_error(1'b0, longint'(frame + 9 * 64), 1);
    svr_sb_tier_may_poison(longint'(cycle), longint'(host_addr(ErrTierRgn, 1, 9)), 0);
    read_line(ErrTierPart, host_addr(ErrTierRgn, 1, 9));
    quiesce();
    erraddr_failed_access("tiered read", frame + 9 * 64);
    if (int'(u_host.resp_count[RespSlverr]) != slverr_before + 1)
      erraddr_miss("tiered read: a line read answered SLVERR downstream is not SLVERR");
    erraddr_expect("tiered read", SVR_ERR_CODE_HOST_RD, ErrTierPart, ErrTierRgn,
                   erraddr_rel(1, 9));

    // ------------------------------------------------------------------------
    // Code 3, descriptor fetches of untouched pages
    // ------------------------------------------------------------------------
    erraddr_rearm();
    u_ddr.inject_error(1'b0, longint'(desc_addr(ErrCipRgn, 6)), 1);
    read_line(ErrCipPart, host_addr(ErrCipRgn, 6, 1));
    quiesce();
    erraddr_failed_access("compress-in-place fetch", desc_addr(ErrCipRgn, 6));
    erraddr_expect("compress-in-place fetch", SVR_ERR_CODE_DESC_FILL, ErrCipPart, ErrCipRgn,
                   desc_addr(ErrCipRgn, 6));

    erraddr_rearm();
    u_ddr.inject_error(1'b0, longint'(desc_addr(ErrTierRgn, 5)), 1);
    read_line(ErrTierPart, host_addr(ErrTierRgn, 5, 1));
    quiesce();
    erraddr_failed_access("tiered fetch", desc_addr(ErrTierRgn, 5));
    erraddr_expect("tiered fetch", SVR_ERR_CODE_DESC_FILL, ErrTierPart, ErrTierRgn,
                   desc_addr(ErrTierRgn, 5));

    // ------------------------------------------------------------------------
    // Code 4, descriptor write-backs of a flush
    // ------------------------------------------------------------------------
    flush_descriptors();
    write_line(ErrCipPart, host_addr(ErrCipRgn, 7, 0), random_line(rng));
    quiesce();
    erraddr_rearm();
    u_ddr.inject_error(1'b1, longint'(desc_addr(ErrCipRgn, 7)), 1);
    flush_descriptors();
    quiesce();
    erraddr_failed_access("compress-in-place write-back", desc_addr(ErrCipRgn, 7));
    erraddr_expect("compress-in-place write-back", SVR_ERR_CODE_DESC_WB, -1, -1,
                   desc_addr(ErrCipRgn, 7));

    write_line(ErrTierPart, host_addr(ErrTierRgn, 2, 4), checked_line(2, rng));
    quiesce();
    erraddr_rearm();
    u_ddr.inject_error(1'b1, longint'(desc_addr(ErrTierRgn, 2)), 1);
    flush_descriptors();
    quiesce();
    erraddr_failed_access("tiered write-back", desc_addr(ErrTierRgn, 2));
    erraddr_expect("tiered write-back", SVR_ERR_CODE_DESC_WB, -1, -1, desc_addr(ErrTierRgn, 2));

    // ------------------------------------------------------------------------
    // Code 6, stored lines that fail to decode
    // ------------------------------------------------------------------------
    erraddr_bad_lines(4, 10, 1);
    erraddr_rearm();
    read_line(ErrCipPart, host_addr(ErrCipRgn, 4, 10));
    quiesce();
    erraddr_expect("compress-in-place decode", SVR_ERR_CODE_DECODE, ErrCipPart, ErrCipRgn,
                   erraddr_rel(4, 10));

    // ------------------------------------------------------------------------
    // Code 12, copy read of a demotion
    // ------------------------------------------------------------------------
    // The sweep of the copy partition demotes its only page; line 5 of the
    // frame fails. Section 11.4 names no address for this code, so the log
    // may hold the page line or the failed DRAM line.
    classes_for_chunks(2, cls);
    write_page(ErrTierRgn, 6, ErrCopyPart, cls, rng);
    erraddr_tier_frame(6, frame);
    erraddr_rearm();
    u_ddr.inject_error(1'b0, longint'(frame + 5 * 64), 1);
    svr_sb_tier_may_poison(longint'(cycle), longint'(host_addr(ErrTierRgn, 6, 5)), 0);
    tier_sweep(ErrCopyPart, 0, 0);
    erraddr_wait_log("copy read", ErrMoveWait);
    tier_sweep(ErrCopyPart, TierNoSweep, TierNoSweep);
    long_quiet(600, 1'b1);
    erraddr_failed_access("copy read", frame + 5 * 64);
    erraddr_expect("copy read", SVR_ERR_CODE_COPY, -1, -1, erraddr_rel(6, 5), frame + 5 * 64);

    // ------------------------------------------------------------------------
    // Code 11, sweep ring writes
    // ------------------------------------------------------------------------
    // 56 first writes append 56 entries, so whatever the ring keeps on chip,
    // some of its first four lines are written
    void'(svr_sb_option(SvrSbOptTierRingLost, 1));
    ring_line = (64'(RingFrame) + ErrRingPart) * 4096;
    erraddr_rearm();
    for (int line = 0; line < 4; line++)
      u_ddr.inject_error(1'b1, longint'(ring_line + 64 * line), 1);
    for (int page = 8; page < 64; page++)
      write_line(ErrRingPart, host_addr(ErrTierRgn, page, 4), checked_line(2, rng));
    quiesce();
    long_quiet();
    first = erraddr_first_failed("ring write");
    if (first < ring_line || first >= ring_line + 256)
      fail($sformatf("ring write: first failed access 0x%09h is no ring line", first));
    erraddr_expect("ring write", SVR_ERR_CODE_RING, -1, -1, first);
    for (int line = 0; line < 4; line++)
      u_ddr.inject_error(1'b1, longint'(ring_line + 64 * line), 0);

    // ------------------------------------------------------------------------
    // Code 10, free-list stack write
    // ------------------------------------------------------------------------
    // The held-back chunks all go to the upper half of the shared chunk list
    // (stack 50), and the pool sync writes them out
    stack_line = (64'(StackFrame) << 12) + (64'(17 + 2 * SharedList + 1) << (StackShift + 2));
    erraddr_rearm();
    for (int line = 0; line < 8; line++)
      u_ddr.inject_error(1'b1, longint'(stack_line + 64 * line), 1);
    free_push(SharedList, 1'b1, ChunkPoolBase + 48, 16);
    pool_sync();
    quiesce();
    first = erraddr_first_failed("stack write");
    if (first < stack_line || first >= stack_line + 512)
      fail($sformatf("stack write: first failed access 0x%09h is no line of stack 50", first));
    erraddr_expect("stack write", SVR_ERR_CODE_STACK, -1, -1, first);
    for (int line = 0; line < 8; line++)
      u_ddr.inject_error(1'b1, longint'(stack_line + 64 * line), 0);

    tier_final_walk();
    void'(svr_sb_option(SvrSbOptTierRingLost, 0));
    erraddr_finish();
  endtask

  // ==========================================================================
  // ERR_COUNT per event
  // ==========================================================================
  // Codes 1, 2, 5 and 6 count once per line, codes 7 and 8 once per burst,
  // and code 3 once for the fetch and once per request answered SLVERR
  task automatic erraddr_count(string what, int code, int expected);
    int unsigned count;
    int unsigned status;
    erraddr_wait_log(what);
    quiesce();
    clocks(64);
    csr_read(SVR_ERR_COUNT, count);
    csr_read(SVR_ERR_STATUS, status);
    $display("MEASURE tb_erraddr_count %s: code %0d ERR_COUNT %0d, expected %0d, ERR_STATUS 0x%08h",
             what, code, count, expected, status);
    if (count != 32'(expected))
      erraddr_miss($sformatf("%s: ERR_COUNT %0d, expected %0d", what, count, expected));
    if (status != 32'd1 << code)
      erraddr_miss($sformatf("%s: ERR_STATUS 0x%08h, expected bit %0d alone", what, status, code));
  endtask

  task automatic test_erraddr_count();
    logic [511:0]    data[$];
    logic [63:0]     strb[$];
    bit [511:0]      desc;
    longint unsigned outside = (64'h50_0000 << 12) + 64 * 3;
    int              slverr_before;
    int              guard = 0;
    watchdog = 1500000;
    erraddr_regions();

    // code 1: a four-line read, every line answered SLVERR
    erraddr_rearm();
    for (int line = 0; line < 4; line++)
      u_ddr.inject_error(1'b0, longint'(data_addr(ErrBypassRgn, 1, line)), 1);
    read_burst(1, host_addr(ErrBypassRgn, 1, 0), 3, 6, 1, ErrBypassPart);
    erraddr_count("four-line read", SVR_ERR_CODE_HOST_RD, 4);

    // code 2: a four-line write, every line answered SLVERR
    erraddr_rearm();
    for (int line = 0; line < 4; line++) begin
      u_ddr.inject_error(1'b1, longint'(data_addr(ErrBypassRgn, 2, line)), 1);
      data.push_back(random_line(rng));
      strb.push_back('1);
    end
    write_burst(2, host_addr(ErrBypassRgn, 2, 0), 3, 6, 1, ErrBypassPart, data, strb);
    erraddr_count("four-line write", SVR_ERR_CODE_HOST_WR, 4);

    // code 5: a four-line read of a page poisoned by a write error
    u_ddr.inject_error(1'b1, longint'(data_addr(ErrCipRgn, 3, 0)), 1);
    write_line(ErrCipPart, host_addr(ErrCipRgn, 3, 0), random_line(rng));
    do begin
      quiesce();
      flush_descriptors();
      desc = dram_desc(ErrCipRgn, 3);
      guard++;
      if (guard > 10) fail($sformatf("page 3 not poisoned after its write error: %s",
                                     svr_dpi_desc_str(desc)));
    end while (svr_dpi_desc_get(desc, SvrDfPoison, 0) != 1);
    erraddr_rearm();
    read_burst(3, host_addr(ErrCipRgn, 3, 8), 3, 6, 1, ErrCipPart);
    erraddr_count("four-line read of a poisoned page", SVR_ERR_CODE_POISON, 4);
    erraddr_expect("poisoned page read", SVR_ERR_CODE_POISON, ErrCipPart, ErrCipRgn,
                   erraddr_rel(3, 8));

    // code 6: a three-line read, every line failing to decode
    erraddr_bad_lines(4, 10, 3);
    erraddr_rearm();
    read_burst(4, host_addr(ErrCipRgn, 4, 10), 2, 6, 1, ErrCipPart);
    erraddr_count("three-line read of undecodable lines", SVR_ERR_CODE_DECODE, 3);

    // code 7: four-line read and write bursts in no region
    erraddr_rearm();
    read_burst(5, outside, 3, 6, 1, ErrBypassPart);
    erraddr_count("four-line read in no region", SVR_ERR_CODE_DECERR, 1);
    erraddr_expect("read in no region", SVR_ERR_CODE_DECERR, ErrBypassPart, -1, outside);
    erraddr_rearm();
    data.delete();
    strb.delete();
    for (int line = 0; line < 4; line++) begin
      data.push_back(random_line(rng));
      strb.push_back('1);
    end
    write_burst(6, outside, 3, 6, 1, ErrBypassPart, data, strb);
    erraddr_count("four-line write in no region", SVR_ERR_CODE_DECERR, 1);

    // code 8: a four-beat read of the reserved burst type
    erraddr_rearm();
    read_burst(7, host_addr(ErrBypassRgn, 4, 0), 3, 6, 3, ErrBypassPart);
    erraddr_count("four-beat reserved burst", SVR_ERR_CODE_BURST, 1);
    erraddr_expect("reserved burst", SVR_ERR_CODE_BURST, ErrBypassPart, -1,
                   host_addr(ErrBypassRgn, 4, 0));

    // code 3: three one-line reads behind one failed fetch; those answered
    // SLVERR are counted from the host port
    erraddr_rearm();
    slverr_before = int'(u_host.resp_count[RespSlverr]);
    u_ddr.inject_error(1'b0, longint'(desc_addr(ErrCipRgn, 6)), 1);
    for (int line = 0; line < 3; line++)
      read_line(ErrCipPart, host_addr(ErrCipRgn, 6, line), 8 + line);
    quiesce();
    erraddr_failed_access("fetch", desc_addr(ErrCipRgn, 6));
    if (int'(u_host.resp_count[RespSlverr]) == slverr_before)
      fail("no read behind the failed fetch was answered SLVERR");
    erraddr_count($sformatf("fetch with %0d reads answered SLVERR",
                            int'(u_host.resp_count[RespSlverr]) - slverr_before),
                  SVR_ERR_CODE_DESC_FILL,
                  1 + int'(u_host.resp_count[RespSlverr]) - slverr_before);

    final_walk();
    erraddr_finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_erraddr_host_write", test_erraddr_host_write())
  `SVR_TB_TEST("tb_erraddr_codes", test_erraddr_codes())
  `SVR_TB_TEST("tb_erraddr_count", test_erraddr_count())
