// ============================================================================
// tb_capfail_tests.svh : repacks aborted for capacity under random traffic
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // One tiered region of 48 pages for partition 0, which may hold 32 frames.
  // The chunk pool is kept small, so that demotions and repacks run out of
  // chunks and some repacks abort for capacity.
  localparam int              CfRgn        = 0;
  localparam longint unsigned CfPage       = 64'h100_0000;
  localparam int              CfPages      = 48;
  localparam int unsigned     CfDescFrame  = 24'h01_F000;
  localparam int unsigned     CfFrames     = 64;
  localparam int unsigned     CfChunks     = 192;
  localparam int unsigned     CfFrameQuota = 32;
  localparam int unsigned     CfChunkQuota = 2048;
  localparam int unsigned     CfRingSize   = 256;
  localparam int unsigned     CfHigh       = 4;
  localparam int unsigned     CfLow        = 2;
  localparam int              CfOpen       = 16;
  localparam int              CfSteps      = 3000;
  localparam int              CfClass      = 3;
  localparam int              CfHold       = 4000;
  localparam int              CfPollGap    = 16;

  // Stacks of the shared lists: frames, then the two chunk halves
  localparam int              CfStackFrame = SharedList;
  localparam int              CfStackLow   = 17 + 2 * SharedList;
  localparam int              CfStackHigh  = 17 + 2 * SharedList + 1;

  // Bound on the rest after the traffic, in cycles (sections 12.4 and 12.6).
  // Every page has at most one ring entry, held by its ring bit, so a lap
  // counts at most CfPages entries, each a look-up of at most A cycles plus
  // 6 and a demotion of at most one move M. A page of hotness 15 is kept for
  // 15 laps, one lap may free and the lap after it rests. Up to 64 repacks
  // left in the request store run before that, one move each. A (256) and
  // M (4,000) follow from the issue and latency bounds of sections 3, 6.4
  // and 12.5, as in the tests of failing descriptor fetches.
  localparam longint unsigned CfLookup     = 256;
  localparam longint unsigned CfMove       = 4000;
  localparam int              CfLaps       = 18;
  localparam int              CfStore      = 64;
  localparam longint unsigned CfSlack      = 512;
  localparam longint unsigned CfRestBound  =
      64'(CfLaps) * 64'(CfPages) * (CfLookup + 6 + CfMove) + 64'(CfStore) * CfMove + CfSlack;

  // Slack between a refused write's B and the report of its code, and
  // between a stack's failed response and the report of code 10
  localparam longint unsigned CfLogSlack   = 64;

  // ==========================================================================
  // Stack error
  // ==========================================================================
  // The seed modulo 4 picks the stack whose access is answered SLVERR: none
  // (0), the shared frame stack (1) or half 0 or 1 of the shared chunk
  // stack (2, 3). The access is the first to that stack after zero to three
  // others, and its error count is set between clock edges while it waits
  // for its handshake, so that exactly that access fails.
  int              cf_stack = -1;
  int              cf_stack_skip = 0;
  int              cf_stack_seen = 0;
  bit              cf_on = 1'b0;
  bit              cf_armed = 1'b0;
  bit              cf_injected = 1'b0;
  bit              cf_inj_write = 1'b0;
  longint unsigned cf_inj_addr = 0;
  longint unsigned cf_inj_at = 0;
  int              cf_stack_errs = 0;

  function automatic int cf_stack_of(longint unsigned addr);
    longint unsigned first = 64'(StackFrame) << 12;
    if (addr < first || addr >= first + (64'(NumStacks) << (StackShift + 2))) return -1;
    return int'((addr - first) >> (StackShift + 2));
  endfunction

  always @(posedge clk) begin
    if (cf_on && rst_n) begin
      if (m_arvalid && m_arready && cf_stack >= 0 && cf_stack_of(64'(m_araddr)) == cf_stack)
        cf_stack_seen++;
      if (m_awvalid && m_awready && cf_stack >= 0 && cf_stack_of(64'(m_awaddr)) == cf_stack)
        cf_stack_seen++;
      if (m_rvalid && m_rready && m_rresp == RespSlverr && cf_stack_of(u_ddr.r_addr_q) >= 0) begin
        cf_stack_errs++;
        cf_inj_at = cycle;
      end
      if (m_bvalid && m_bready && m_bresp == RespSlverr && cf_stack_of(u_ddr.b_addr_q) >= 0) begin
        cf_stack_errs++;
        cf_inj_at = cycle;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && cf_armed && cf_stack_seen >= cf_stack_skip) begin
      if (m_arvalid && cf_stack_of(64'(m_araddr)) == cf_stack) begin
        cf_inj_write = 1'b0;
        cf_inj_addr  = 64'(m_araddr);
      end else if (m_awvalid && cf_stack_of(64'(m_awaddr)) == cf_stack) begin
        cf_inj_write = 1'b1;
        cf_inj_addr  = 64'(m_awaddr);
      end
      if ((m_arvalid && cf_stack_of(64'(m_araddr)) == cf_stack)
          || (m_awvalid && cf_stack_of(64'(m_awaddr)) == cf_stack)) begin
        u_ddr.inject_error(cf_inj_write, longint'(cf_inj_addr), 1);
        cf_armed    = 1'b0;
        cf_injected = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Host responses
  // ==========================================================================
  // A write is known to find storage when an earlier write to its page was
  // answered OKAY before its AW handshake, because the data is never all
  // zero and no page is cleared. Such a write answered SLVERR was refused
  // after its page's repack aborted for capacity (section 12.4); a refused
  // write to a page without storage found no frame (section 12.3).
  typedef struct {
    longint unsigned accepted;
    longint unsigned addr;
    int              len;
    bit              stored;
  } cf_write_t;

  cf_write_t       cf_aw_open[256][$];
  bit              cf_stored[CfPages];
  int              cf_writes_okay = 0;
  int              cf_refused_first = 0;
  int              cf_refused_grown = 0;
  int              cf_refused_lines_min = 0;
  int              cf_refused_lines_max = 0;
  longint unsigned cf_refused_lines[$];
  longint unsigned cf_first_refused_aw = 64'hffff_ffff_ffff_ffff;
  longint unsigned cf_first_refused_b = 64'hffff_ffff_ffff_ffff;
  int              cf_read_errors = 0;

  function automatic int cf_page_of(longint unsigned addr);
    return int'((addr >> 12) - CfPage);
  endfunction

  always @(posedge clk) begin
    cf_write_t write;
    if (!rst_n) begin
      for (int id = 0; id < 256; id++) cf_aw_open[id].delete();
    end else if (cf_on) begin
      if (s_awvalid && s_awready) begin
        write.accepted = cycle;
        write.addr     = 64'(s_awaddr);
        write.len      = int'(s_awlen);
        write.stored   = cf_stored[cf_page_of(64'(s_awaddr))];
        cf_aw_open[s_awid].push_back(write);
      end
      if (s_bvalid && s_bready && cf_aw_open[s_bid].size() > 0) begin
        write = cf_aw_open[s_bid].pop_front();
        if (s_bresp == RespOkay) begin
          cf_writes_okay++;
          cf_stored[cf_page_of(write.addr)] = 1'b1;
        end else if (s_bresp == RespSlverr) begin
          if (write.stored) cf_refused_grown++;
          else cf_refused_first++;
          cf_refused_lines_min++;
          cf_refused_lines_max += write.len + 1;
          for (int beat = 0; beat <= write.len; beat++)
            cf_refused_lines.push_back(((64'(cf_page_of(write.addr)) << 12)
                                        | (write.addr & 64'hfc0)) + 64 * 64'(beat));
          if (write.accepted < cf_first_refused_aw) cf_first_refused_aw = write.accepted;
          if (cycle < cf_first_refused_b) cf_first_refused_b = cycle;
        end else begin
          fail($sformatf("write id %0d at 0x%0h answered DECERR", s_bid, write.addr));
        end
      end
      if (s_rvalid && s_rready && s_rresp != RespOkay) cf_read_errors++;
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Written lines are of class 3, and three in ten grow to class 5 or 8
  function automatic int cf_class(ref longint unsigned state);
    case (next(state) % 10)
      0, 1:    return 5;
      2:       return 8;
      default: return CfClass;
    endcase
  endfunction

  task automatic cf_write(int id, longint unsigned page, int line, int len,
                          ref longint unsigned state);
    logic [511:0] data[$];
    logic [63:0]  strb[$];
    for (int beat = 0; beat <= len; beat++) begin
      data.push_back(checked_line(cf_class(state), state));
      strb.push_back('1);
    end
    write_burst(id, host_addr(CfRgn, page, line), len, 6, 1, 0, data, strb);
  endtask

  // Nine in ten accesses are one line, the others four lines of one page;
  // three in five are writes
  task automatic cf_traffic(int steps);
    longint unsigned state = seed_of(int'(seed) * 613 + 29);
    for (int step = 0; step < steps; step++) begin
      longint unsigned page     = next(state) % CfPages;
      int              line     = int'(next(state) % PageLines);
      bit              is_write = next(state) % 5 < 3;
      int              id       = int'(next(state) % 256);
      int              len      = next(state) % 10 == 0 ? 3 : 0;
      if (len > 0) line = line & ~3;
      if (is_write) cf_write(id, page, line, len, state);
      else read_burst(id, host_addr(CfRgn, page, line), len, 6, 1, 0);
      if (next(state) % 16 == 0) clocks(int'(next(state) % 100));
    end
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================
  // Pools on the shared lists, partition 0 with its ring written before its
  // quota, the region on zeroed descriptors, and a cleared error log
  task automatic cf_setup();
    tier_init(CfFrames, CfChunks);
    csr_write(svr_part_addr(0, SVR_PART_RING_BASE), RingFrame);
    csr_write(svr_part_addr(0, SVR_PART_RING_SIZE), CfRingSize);
    csr_write(svr_part_addr(0, SVR_PART_FRAME_QUOTA), CfFrameQuota);
    csr_write(svr_part_addr(0, SVR_PART_CHUNK_QUOTA), CfChunkQuota);
    csr_write(svr_part_addr(0, SVR_PART_FRAME_LOW), CfLow);
    csr_write(svr_part_addr(0, SVR_PART_FRAME_HIGH), CfHigh);
    tier_fq[0] = CfFrameQuota;
    tier_cq[0] = CfChunkQuota;
    svr_sb_tier_ring_set(0, int'(RingFrame), int'(CfRingSize));
    svr_sb_tier_quota_set(0, int'(CfFrameQuota), 0, int'(CfChunkQuota), 0);
    tier_region(CfRgn, CfPage, CfPages, CfDescFrame);
    csr_write(SVR_ERR_STATUS, SVR_ERR_STATUS_MASK);
    csr_write(SVR_ERR_COUNT, 0);
    csr_write(SVR_ERR_LOG, SVR_ERR_LOG_VALID_MASK);
  endtask

  task automatic cf_arm(ref longint unsigned state);
    case (seed % 4)
      1:       cf_stack = CfStackFrame;
      2:       cf_stack = CfStackLow;
      3:       cf_stack = CfStackHigh;
      default: cf_stack = -1;
    endcase
    cf_stack_skip = int'(next(state) % 4);
    cf_stack_seen = 0;
    cf_armed      = cf_stack >= 0;
    $display("MEASURE tb_capfail_random: stack error %s",
             cf_stack < 0 ? "none" : $sformatf("armed on stack %0d after %0d accesses", cf_stack,
                                               cf_stack_skip));
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // IDLE 0xF and TIER_IDLE all ones within `bound` cycles of `start`, held
  // for CfHold cycles of polling with no memory-port request (quiesce_hold)
  task automatic cf_rest(longint unsigned start, longint unsigned bound);
    int unsigned     status;
    int unsigned     sweeps;
    int unsigned     frames;
    longint unsigned reached;
    forever begin
      csr_read(SVR_IDLE, status);
      csr_read(SVR_TIER_IDLE, sweeps);
      if (at_rest(status, sweeps)) break;
      if (cycle - start > bound) begin
        cnt_frames(0, frames);
        fail($sformatf("no rest within %0d cycles of the last response, IDLE 0x%08h TIER_IDLE 0x%08h, CNT_0_FRAMES %0d",
                       bound, status, sweeps, frames));
        return;
      end
      clocks(CfPollGap);
    end
    reached = cycle;
    $display("MEASURE tb_capfail_random: rest %0d cycles after the last response, bound %0d",
             reached - start, bound);
    quiesce_hold("tb_capfail_random", reached, CfHold);
  endtask

  // The one stack error is reported once (code 10) and loses entries of
  // that stack alone, and its response is the only SLVERR on the memory port
  task automatic cf_check_stacks();
    int unsigned count;
    int unsigned lost;
    if (cf_stack_errs != int'(cf_injected))
      fail($sformatf("%0d stack accesses answered SLVERR, %0d injected", cf_stack_errs,
                     int'(cf_injected)));
    if (u_ddr.errors_returned() != longint'(cf_injected))
      fail($sformatf("%0d memory-port responses SLVERR, %0d injected", u_ddr.errors_returned(),
                     int'(cf_injected)));
    for (int stack = 0; stack < NumStacks; stack++) begin
      stack_status(stack, count, lost);
      if (cf_injected && stack == cf_stack_of(cf_inj_addr)) begin
        $display("MEASURE tb_capfail_random: stack %0d %s at 0x%09h failed at cycle %0d, %0d free, %0d lost",
                 stack, cf_inj_write ? "write" : "read", cf_inj_addr, cf_inj_at, count, lost);
        if (lost == 0) fail($sformatf("stack %0d stopped and lost no entry", stack));
      end else if (lost != 0) begin
        fail($sformatf("stack %0d lost %0d entries with no error of its own", stack, lost));
      end
    end
  endtask

  // ERR_STATUS holds code 13 where a write was refused and code 10 where the
  // stack failed, ERR_COUNT one per refused line and one for the stack
  // (section 11.4), and ERR_LOG the first of them with its address
  task automatic cf_check_log();
    int unsigned     status;
    int unsigned     count;
    int unsigned     log;
    int unsigned     addr_lo;
    int unsigned     addr_hi;
    int unsigned     expected;
    int unsigned     code;
    longint unsigned addr;
    bit              refused = cf_refused_lines_min > 0;
    bit              may_stack;
    bit              may_space;
    bit              found = 1'b0;

    expected = (refused ? 32'd1 << SVR_ERR_CODE_SPACE : 0)
               | (cf_injected ? 32'd1 << SVR_ERR_CODE_STACK : 0);
    csr_read(SVR_ERR_STATUS, status);
    if (status != expected)
      fail($sformatf("ERR_STATUS 0x%08h, expected 0x%08h (%0d refused writes, stack error %0d)",
                     status, expected, cf_refused_first + cf_refused_grown, int'(cf_injected)));

    csr_read(SVR_ERR_COUNT, count);
    $display("MEASURE tb_capfail_random: ERR_COUNT %0d, refused lines %0d to %0d, stack errors %0d",
             count, cf_refused_lines_min, cf_refused_lines_max, int'(cf_injected));
    if (count < 32'(cf_refused_lines_min + int'(cf_injected))
        || count > 32'(cf_refused_lines_max + int'(cf_injected)))
      fail($sformatf("ERR_COUNT %0d, expected %0d to %0d refused lines plus %0d stack errors",
                     count, cf_refused_lines_min, cf_refused_lines_max, int'(cf_injected)));

    // The log holds whichever error came first. A refusal is reported by its
    // B, and a stack error after its response.
    may_stack = cf_injected && !(refused && cf_first_refused_b + CfLogSlack < cf_inj_at);
    may_space = refused && !(cf_injected && cf_inj_at + CfLogSlack < cf_first_refused_aw);
    csr_read(SVR_ERR_LOG, log);
    csr_read(SVR_ERR_ADDR_LO, addr_lo);
    csr_read(SVR_ERR_ADDR_HI, addr_hi);
    addr = {32'(addr_hi), addr_lo};
    code = (log & SVR_ERR_LOG_CODE_MASK) >> SVR_ERR_LOG_CODE_SHIFT;
    $display("MEASURE tb_capfail_random: ERR_LOG 0x%08h ERR_ADDR 0x%012h", log, addr);
    if (!refused && !cf_injected) begin
      if ((log & SVR_ERR_LOG_VALID_MASK) != 0) fail($sformatf("ERR_LOG 0x%08h with no error", log));
      return;
    end
    if ((log & SVR_ERR_LOG_VALID_MASK) == 0) begin
      fail("ERR_LOG empty after an error");
      return;
    end
    if (code == SVR_ERR_CODE_STACK && may_stack) begin
      if (addr != cf_inj_addr)
        fail($sformatf("ERR_ADDR 0x%012h for code 10, the failed stack line is 0x%09h", addr,
                       cf_inj_addr));
    end else if (code == SVR_ERR_CODE_SPACE && may_space) begin
      foreach (cf_refused_lines[k]) if (cf_refused_lines[k] == addr) found = 1'b1;
      if (!found)
        fail($sformatf("ERR_ADDR 0x%012h for code 13 is no line of a refused write", addr));
      if ((log & SVR_ERR_LOG_PART_MASK) != 0
          || (log & SVR_ERR_LOG_REGION_MASK) != 32'(CfRgn) << SVR_ERR_LOG_REGION_SHIFT)
        fail($sformatf("ERR_LOG 0x%08h for code 13, expected partition 0 and region %0d", log,
                       CfRgn));
    end else begin
      fail($sformatf({"ERR_LOG 0x%08h holds code %0d; first refused write accepted at cycle %0d ",
                      "and answered at %0d, stack error %0d at cycle %0d"}, log, code,
                     cf_first_refused_aw, cf_first_refused_b, int'(cf_injected), cf_inj_at));
    end
  endtask

  // ==========================================================================
  // Random traffic with repacks aborted for capacity
  // ==========================================================================
  // Partition 0 writes more pages than its frame quota holds, with lines
  // that grow, so that the sweep demotes, repacks run and the small chunk
  // pool makes some of them abort for capacity. One stack access may be
  // answered SLVERR. Every read is checked against the scoreboard, every
  // burst against the completion bound, and every refused write must leave
  // its line unchanged. The block must then rest, the error registers must
  // count what the ports saw, and the final walk must close the accounting.
  task automatic test_capfail_random();
    longint unsigned state = seed_of(int'(seed) * 977 + 3);
    longint unsigned start;
    int unsigned     frames;
    int unsigned     chunks;

    watchdog = 20000000;
    bound_exact   = 1'b1;
    part_limit[0] = CfOpen;
    cf_on         = 1'b1;
    cf_setup();
    void'(svr_sb_option(SvrSbOptTierSpace, 1));
    cf_arm(state);

    cf_traffic(CfSteps);
    host_idle();
    cf_armed = 1'b0;
    void'(svr_sb_option(SvrSbOptTierSpace, 0));
    start = cycle;
    cnt_frames(0, frames);
    cnt_chunks(0, chunks);
    $display("MEASURE tb_capfail_random: traffic ended at cycle %0d, %0d writes OKAY, %0d refused without a frame, %0d refused after a repack aborted for capacity, CNT_0_FRAMES %0d CNT_0_CHUNKS %0d",
             cycle, cf_writes_okay, cf_refused_first, cf_refused_grown, frames, chunks);
    done_report("tb_capfail_random");
    eng_writes_check("after the traffic");

    cf_rest(start, CfRestBound);
    cf_check_log();
    cf_check_stacks();
    if (cf_read_errors > 0) fail($sformatf("%0d read beats answered with an error", cf_read_errors));

    for (int page = 0; page < CfPages; page++) read_page(CfRgn, 64'(page), 0);
    host_idle();
    tier_final_walk();
    if (cf_refused_grown == 0)
      fail("no write was refused after a repack aborted for capacity, the case was not reached");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_capfail_random", test_capfail_random())
