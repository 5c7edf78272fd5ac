// ============================================================================
// tb_mshr_tests.svh : MSHR limits rewritten under compress-in-place traffic
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // 2,048 pages span 16 descriptor lines per cache set, twice the ways, so
  // that random pages miss often and keep the MSHRs busy
  localparam int              MshrRgn      = 0;
  localparam longint unsigned MshrPage     = 64'h2_0000;
  localparam longint unsigned MshrPages    = 2048;
  localparam int unsigned     MshrFrame    = 24'h04_0000;
  localparam int unsigned     MshrDesc     = 24'h06_0000;
  localparam int              MshrParts    = 2;
  localparam int              MshrSteps    = 3000;
  localparam int              MshrOpen     = 64;
  localparam int              MshrIds      = 64;
  localparam int              MshrRecent   = 256;
  localparam int unsigned     MshrLimitMin = 1;
  localparam int unsigned     MshrLimitMax = 4;

  // Memory-port answer times, in cycles
  localparam int unsigned     MshrReadMin  = 60;
  localparam int unsigned     MshrReadMax  = 200;
  localparam int unsigned     MshrWriteMin = 20;
  localparam int unsigned     MshrWriteMax = 100;

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit              mshr_on = 1'b0;
  longint unsigned mshr_lat_state;
  int unsigned     mshr_issued = 0;
  longint unsigned mshr_rd_lines[MshrParts];
  longint unsigned mshr_wr_lines[MshrParts];
  longint unsigned mshr_ar = 0;
  longint unsigned mshr_aw = 0;
  longint unsigned mshr_r_last = 0;
  longint unsigned mshr_b = 0;
  longint unsigned mshr_not_okay = 0;
  longint unsigned mshr_data_beats = 0;
  longint unsigned mshr_first_at = 0;

  // Memory-port answer times seen, from the address handshake to R or B
  longint unsigned mshr_m_ar_at[256][$];
  longint unsigned mshr_m_aw_at[256][$];
  longint unsigned mshr_rd_fast = '1;
  longint unsigned mshr_rd_slow = 0;
  longint unsigned mshr_wr_fast = '1;
  longint unsigned mshr_wr_slow = 0;

  // The DRAM model gives a request the latency set when its address is
  // taken, so the latency is drawn between clock edges for the handshake
  // about to happen. A read and a write taken at one edge share a value
  // from the overlap of both ranges. The bank conflict delay is off.
  always @(negedge clk) begin
    bit read;
    bit write;
    if (mshr_on && rst_n) begin
      read  = m_arvalid && m_arready;
      write = m_awvalid && m_awready;
      if (read && write) u_ddr.set_latency(range(mshr_lat_state, MshrReadMin, MshrWriteMax));
      else if (read) u_ddr.set_latency(range(mshr_lat_state, MshrReadMin, MshrReadMax));
      else if (write) u_ddr.set_latency(range(mshr_lat_state, MshrWriteMin, MshrWriteMax));
    end
  end

  always @(posedge clk) begin
    longint unsigned taken;
    if (mshr_on && rst_n) begin
      // host port
      if (s_arvalid && s_arready && int'(s_aruser) < MshrParts) begin
        mshr_rd_lines[s_aruser] += 64'(s_arlen) + 1;
        mshr_ar++;
        mshr_issued++;
        if (mshr_first_at == 0) mshr_first_at = cycle;
      end
      if (s_awvalid && s_awready && int'(s_awuser) < MshrParts) begin
        mshr_wr_lines[s_awuser] += 64'(s_awlen) + 1;
        mshr_aw++;
        mshr_issued++;
        if (mshr_first_at == 0) mshr_first_at = cycle;
      end
      if (s_rvalid && s_rready) begin
        if (s_rresp != RespOkay) mshr_not_okay++;
        if (s_rdata != '0) mshr_data_beats++;
        if (s_rlast) mshr_r_last++;
      end
      if (s_bvalid && s_bready) begin
        if (s_bresp != RespOkay) mshr_not_okay++;
        mshr_b++;
      end

      // memory port
      if (m_arvalid && m_arready) mshr_m_ar_at[int'(m_arid)].push_back(cycle);
      if (m_awvalid && m_awready) mshr_m_aw_at[int'(m_awid)].push_back(cycle);
      if (m_rvalid && m_rready && mshr_m_ar_at[int'(m_rid)].size() > 0) begin
        taken = cycle - mshr_m_ar_at[int'(m_rid)].pop_front();
        if (taken < mshr_rd_fast) mshr_rd_fast = taken;
        if (taken > mshr_rd_slow) mshr_rd_slow = taken;
      end
      if (m_bvalid && m_bready && mshr_m_aw_at[int'(m_bid)].size() > 0) begin
        taken = cycle - mshr_m_aw_at[int'(m_bid)].pop_front();
        if (taken < mshr_wr_fast) mshr_wr_fast = taken;
        if (taken > mshr_wr_slow) mshr_wr_slow = taken;
      end
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================
  bit              mshr_finished[MshrParts];
  longint unsigned mshr_written[$];
  int unsigned     mshr_limit[MshrParts];
  int              mshr_rewrites = 0;

  function automatic longint unsigned mshr_line(ref longint unsigned state);
    return host_addr(MshrRgn, next(state) % MshrPages, int'(next(state) % PageLines));
  endfunction

  // Half of the reads go to a recently written line, so that the scoreboard
  // compares written data and not only the zeros of a fresh page
  function automatic longint unsigned mshr_read_line(ref longint unsigned state);
    if (mshr_written.size() > 0 && next(state) % 2 == 0)
      return mshr_written[next(state) % mshr_written.size()];
    return mshr_line(state);
  endfunction

  function automatic void mshr_note_write(longint unsigned addr);
    mshr_written.push_back(addr);
    if (mshr_written.size() > MshrRecent) void'(mshr_written.pop_front());
  endfunction

  // Nine in ten requests are one line, the rest INCR bursts of 2 to 8 lines
  // inside one page. About one write beat in eight has partial strobes.
  task automatic mshr_traffic(int part, int count);
    longint unsigned state = seed_of(int'(seed) * 131 + part + 17);
    for (int step = 0; step < count; step++) begin
      longint unsigned addr;
      int              id  = int'(next(state) % MshrIds);
      int              len = 0;
      bit              is_write = next(state) % 2 == 0;
      if (next(state) % 10 == 9) begin
        len  = 1 + int'(next(state) % 7);
        addr = mshr_line(state) & ~64'hfff;
        addr += 64 * (next(state) % (PageLines - len));
      end else if (is_write) begin
        addr = mshr_line(state);
      end else begin
        addr = mshr_read_line(state);
      end
      if (is_write) begin
        for (int beat = 0; beat <= len; beat++) mshr_note_write(addr + 64 * beat);
        random_write(part, addr, len, 6, 1, KindMixed, 12, state, id);
      end else begin
        read_burst(id, addr, len, 6, 1, part);
      end
      if (next(state) % 16 == 0) clocks(int'(next(state) % 30));
    end
    mshr_finished[part] = 1'b1;
  endtask

  // One PART_MSHR write for every two requests taken on the host port,
  // back to back on the APB, until the traffic has ended and every owed
  // write is made
  task automatic mshr_rewrite(ref longint unsigned state);
    forever begin
      if (mshr_rewrites < int'(mshr_issued / 2)) begin
        int          part  = int'(next(state) % MshrParts);
        int unsigned limit = range(state, MshrLimitMin, MshrLimitMax);
        csr_write(svr_part_addr(part, SVR_PART_MSHR), limit);
        mshr_limit[part] = limit;
        mshr_rewrites++;
      end else if (mshr_finished[0] && mshr_finished[1] && u_host.queued() == 0
                   && !s_arvalid && !s_awvalid) begin
        break;
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic mshr_expect_counts();
    int unsigned value;
    for (int part = 0; part < MshrParts; part++) begin
      csr_read(svr_cnt_addr(part, SVR_CNT_RD_LINES), value);
      if (64'(value) != mshr_rd_lines[part])
        fail($sformatf("CNT_%0d_RD_LINES %0d, %0d read lines taken on the host port", part,
                       value, mshr_rd_lines[part]));
      csr_read(svr_cnt_addr(part, SVR_CNT_WR_LINES), value);
      if (64'(value) != mshr_wr_lines[part])
        fail($sformatf("CNT_%0d_WR_LINES %0d, %0d write lines taken on the host port", part,
                       value, mshr_wr_lines[part]));
      csr_read(svr_part_addr(part, SVR_PART_MSHR), value);
      if (value != mshr_limit[part])
        fail($sformatf("PART_MSHR of partition %0d reads %0d, %0d written last", part, value,
                       mshr_limit[part]));
    end
    csr_read(SVR_ERR_STATUS, value);
    if (value != 0) fail($sformatf("ERR_STATUS 0x%08h after traffic with no error", value));
  endtask

  // ==========================================================================
  // PART_MSHR rewritten under random traffic
  // ==========================================================================
  // Region 0 is compress in place over 2,048 zeroed pages. Partitions 0 and
  // 1 send random reads and writes with up to 64 lines open each on IDs 0 to
  // 63, while PART_MSHR of one of them is set to 1 to 4 after every two
  // requests taken. Reads answer in 60 to 200 cycles and writes in 20 to 100.
  // Every read must return the last data written, every response must be
  // OKAY and every request must complete within the bound. The MSHRs a
  // partition holds are not visible at the ports or in any register, so the
  // bound checkers carry that rule. The line counters, the last limits
  // written and the error status are read back at the end.
  task automatic test_mshr_rewrite();
    longint unsigned state = seed_of(int'(seed) * 977 + 41);
    longint unsigned start;
    watchdog = 3000000;

    region_setup(MshrRgn, SvrModeCip, MshrPage, MshrPages, MshrFrame, MshrDesc);
    for (int part = 0; part < MshrParts; part++) begin
      part_limit[part]    = MshrOpen;
      mshr_limit[part]    = SVR_PART_MSHR_RESET;
      mshr_rd_lines[part] = 0;
      mshr_wr_lines[part] = 0;
      mshr_finished[part] = 1'b0;
    end
    csr_write(SVR_CNT_CLEAR, SVR_CNT_CLEAR_GO_MASK);
    u_ddr.set_bank(int'(u_ddr.bank_lsb), int'(u_ddr.row_lsb), int'(u_ddr.row_bits), 0);
    mshr_lat_state = seed_of(int'(seed) * 613 + 5);
    bound_exact    = 1'b1;
    mshr_on        = 1'b1;
    clocks(1);

    start = cycle;
    fork
      mshr_traffic(0, MshrSteps);
      mshr_traffic(1, MshrSteps);
      mshr_rewrite(state);
    join
    quiesce();
    $display("MEASURE tb_mshr_rewrite: %0d requests from cycle %0d, %0d PART_MSHR writes, traffic over after %0d cycles",
             mshr_ar + mshr_aw, mshr_first_at, mshr_rewrites, cycle - start);
    $display("MEASURE tb_mshr_rewrite: memory-port reads answered after %0d to %0d cycles, writes after %0d to %0d",
             mshr_rd_fast, mshr_rd_slow, mshr_wr_fast, mshr_wr_slow);
    $display("MEASURE tb_mshr_rewrite: %0d read beats carried written data", mshr_data_beats);
    done_report("tb_mshr_rewrite");

    if (mshr_r_last != mshr_ar || mshr_b != mshr_aw)
      fail($sformatf("%0d of %0d reads and %0d of %0d writes completed", mshr_r_last, mshr_ar,
                     mshr_b, mshr_aw));
    if (mshr_not_okay != 0) fail($sformatf("%0d responses not OKAY", mshr_not_okay));
    if (mshr_rewrites < int'(mshr_issued / 2))
      fail($sformatf("%0d PART_MSHR writes for %0d requests", mshr_rewrites, mshr_issued));
    if (mshr_data_beats < longint'(MshrSteps / 4))
      fail($sformatf("only %0d read beats carried written data", mshr_data_beats));
    mshr_expect_counts();
    mshr_on = 1'b0;
    final_walk();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_mshr_rewrite", test_mshr_rewrite())
