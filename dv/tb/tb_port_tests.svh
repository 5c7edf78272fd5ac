// ============================================================================
// tb_port_tests.svh : host-port admission, readiness and completion rules
// ============================================================================

  // ==========================================================================
  // Port monitors
  // ==========================================================================
  localparam logic [1:0] PortOkay   = 2'b00;
  localparam logic [1:0] PortSlverr = 2'b10;
  localparam logic [1:0] PortDecerr = 2'b11;

  typedef struct {
    longint unsigned addr;
    int              size;
    logic [1:0]      resp;
    longint unsigned cycle;
  } port_event_t;

  longint unsigned port_ar_count = 0;
  longint unsigned port_aw_count = 0;
  longint unsigned port_w_count  = 0;
  longint unsigned port_b_last   = 0;
  longint unsigned port_r_last   = 0;
  int              port_mem_reads_open = 0;
  int              port_mem_reads_peak = 0;
  longint unsigned port_mem_w_last = 0;
  port_event_t     port_mem_ar_log[$];
  port_event_t     port_mem_aw_log[$];
  port_event_t     port_mem_r_log[$];
  logic [1:0]      port_r_resp[256][$];
  bit              port_r_zero[256][$];
  logic [1:0]      port_b_resp[256][$];
  longint unsigned port_r_cycle[256][$];
  longint unsigned port_b_cycle[256][$];

  always @(posedge clk) begin
    port_event_t item;
    if (!rst_n) begin
      port_mem_reads_open = 0;
    end else begin
      if (s_arvalid && s_arready) port_ar_count++;
      if (s_awvalid && s_awready) port_aw_count++;
      if (s_wvalid && s_wready) port_w_count++;
      if (s_bvalid && s_bready) begin
        port_b_last = cycle;
        port_b_resp[s_bid].push_back(s_bresp);
        port_b_cycle[s_bid].push_back(cycle);
      end
      if (s_rvalid && s_rready) begin
        port_r_last = cycle;
        port_r_resp[s_rid].push_back(s_rresp);
        port_r_zero[s_rid].push_back(s_rdata == '0);
        port_r_cycle[s_rid].push_back(cycle);
      end

      if (m_arvalid && m_arready) begin
        item.addr  = 64'(m_araddr);
        item.size  = int'(m_arsize);
        item.resp  = PortOkay;
        item.cycle = cycle;
        port_mem_ar_log.push_back(item);
        port_mem_reads_open++;
      end
      if (m_rvalid && m_rready) begin
        item.addr  = u_ddr.r_addr_q;
        item.size  = 6;
        item.resp  = m_rresp;
        item.cycle = cycle;
        port_mem_r_log.push_back(item);
        port_mem_reads_open--;
      end
      if (port_mem_reads_open > port_mem_reads_peak) port_mem_reads_peak = port_mem_reads_open;
      if (m_awvalid && m_awready) begin
        item.addr  = 64'(m_awaddr);
        item.size  = int'(m_awsize);
        item.resp  = PortOkay;
        item.cycle = cycle;
        port_mem_aw_log.push_back(item);
      end
      if (m_wvalid && m_wready) port_mem_w_last = cycle;
    end
  end

  function automatic void port_clear_logs();
    port_mem_ar_log.delete();
    port_mem_aw_log.delete();
    port_mem_r_log.delete();
    for (int id = 0; id < 256; id++) begin
      port_r_resp[id].delete();
      port_r_zero[id].delete();
      port_b_resp[id].delete();
      port_r_cycle[id].delete();
      port_b_cycle[id].delete();
    end
  endfunction

  function automatic int port_mem_writes_to(longint unsigned addr);
    int count = 0;
    foreach (port_mem_aw_log[i]) if (port_mem_aw_log[i].addr == (addr & ~64'h3f)) count++;
    return count;
  endfunction

  function automatic int port_mem_reads_to(longint unsigned addr, longint unsigned after);
    int count = 0;
    foreach (port_mem_ar_log[i]) begin
      if (port_mem_ar_log[i].addr == (addr & ~64'h3f) && port_mem_ar_log[i].cycle > after) count++;
    end
    return count;
  endfunction

  task automatic port_wait_b(int id, int count, int limit, string what);
    int guard = 0;
    while (port_b_resp[id].size() < count) begin
      @(negedge clk);
      guard++;
      if (guard > limit) fail($sformatf("no B for %s (ID 0x%02h) within %0d cycles", what, id, limit));
    end
  endtask

  // Line of natural class low to high, drawn from the traffic kinds
  function automatic logic [511:0] port_line_in(int low, int high);
    bit [511:0] payload;
    logic [511:0] line;
    kind_e kinds[] = '{KindSmall, KindRepeat, KindPointer, KindRandom, KindMixed};
    for (int attempt = 0; attempt < 4000; attempt++) begin
      line = make_line(kinds[attempt % kinds.size()], rng);
      if (attempt % 7 == 6) line[511:256] = '0;
      if (svr_dpi_encode(line, payload) inside {[low : high]}) return line;
    end
    fail($sformatf("no line of class %0d to %0d drawn", low, high));
    return '0;
  endfunction

  function automatic int port_class(logic [511:0] line);
    bit [511:0] payload;
    return svr_dpi_encode(line, payload);
  endfunction

  // Scoreboard image of a compress-in-place page filled after its region was set up
  function automatic void port_preload_page(int index, longint unsigned page);
    bit [511:0] line;
    u_ddr.backdoor_read(longint'(desc_addr(index, page)), line);
    svr_sb_preload(longint'(desc_addr(index, page)), line);
    for (int index_line = 0; index_line < PageLines; index_line++) begin
      u_ddr.backdoor_read(longint'(data_addr(index, page, index_line)), line);
      svr_sb_preload(longint'(data_addr(index, page, index_line)), line);
    end
  endfunction

  // Fresh scoreboard with every used region mirrored as committed
  function automatic void port_sb_restart();
    scoreboard_restart();
    for (int index = 0; index < NumRegion; index++) begin
      if (regions[index].used)
        void'(svr_sb_region(index, 1, regions[index].mode, longint'(regions[index].base_page),
                            longint'(regions[index].base_page + regions[index].pages - 1),
                            int'(regions[index].frame_base), int'(regions[index].desc_base)));
    end
  endfunction

  // ==========================================================================
  // Address buffer ahead of admission
  // ==========================================================================
  localparam int PortTrkMax      = 4;
  localparam int PortBuffered    = 3;
  localparam int PortOffered     = 12;
  localparam int PortSlowLatency = 3000;
  localparam int PortHoldWindow  = 1500;

  task automatic test_port_admission();
    logic [511:0]    data[$];
    logic [63:0]     strb[$];
    longint unsigned ar_base;
    longint unsigned aw_base;
    longint unsigned w_base;
    int              mem_writes;

    region_setup(0, SvrModeBypass, BypassPage, 8, BypassFrame, 0);
    csr_write(svr_part_addr(1, SVR_PART_RD_TRK), PortTrkMax << SVR_PART_RD_TRK_MAX_SHIFT);
    csr_write(svr_part_addr(1, SVR_PART_WR_TRK), PortTrkMax << SVR_PART_WR_TRK_MAX_SHIFT);

    // reads held by slow answers
    quiesce();
    port_clear_logs();
    u_ddr.set_latency(PortSlowLatency);
    port_mem_reads_peak = 0;
    ar_base = port_ar_count;
    for (int k = 0; k < PortOffered; k++) u_host.read(16 + k, host_addr(0, k % 8, k), 0, 6, 1, 1);
    repeat (PortHoldWindow) begin
      @(negedge clk);
      if (port_ar_count - ar_base > PortTrkMax + PortBuffered)
        fail($sformatf("%0d AR handshakes of partition 1 at a read-tracker maximum of %0d",
                       port_ar_count - ar_base, PortTrkMax));
    end
    if (port_ar_count - ar_base != PortTrkMax + PortBuffered)
      fail($sformatf("%0d AR handshakes with %0d trackers held, expected %0d", port_ar_count - ar_base,
                     PortTrkMax, PortTrkMax + PortBuffered));
    if (!s_arvalid || s_arready) fail("AR not held behind the buffered requests");
    if (port_mem_ar_log.size() != PortTrkMax)
      fail($sformatf("%0d memory reads issued with a read-tracker maximum of %0d",
                     port_mem_ar_log.size(), PortTrkMax));
    u_ddr.set_latency(80);
    quiesce();
    if (port_mem_reads_peak > PortTrkMax)
      fail($sformatf("%0d memory reads open with a read-tracker maximum of %0d",
                     port_mem_reads_peak, PortTrkMax));
    for (int k = 0; k < PortOffered; k++) begin
      if (port_r_resp[16 + k].size() != 1 || port_r_resp[16 + k][0] != PortOkay)
        fail($sformatf("read ID 0x%02h not answered OKAY once", 16 + k));
    end

    // writes held by a host that does not take B
    port_clear_logs();
    u_ddr.set_latency(PortSlowLatency);
    u_host.set_resp_ready(100, 0);
    aw_base = port_aw_count;
    w_base  = port_w_count;
    for (int k = 0; k < PortOffered; k++) begin
      data.delete();
      strb.delete();
      data.push_back(make_line(KindRandom, rng));
      strb.push_back('1);
      u_host.write(48 + k, host_addr(0, k % 8, 32 + k), 0, 6, 1, 1, data, strb);
    end
    repeat (PortHoldWindow) begin
      @(negedge clk);
      if (port_aw_count - aw_base > PortTrkMax + PortBuffered)
        fail($sformatf("%0d AW handshakes of partition 1 at a write-tracker maximum of %0d",
                       port_aw_count - aw_base, PortTrkMax));
      if (port_w_count - w_base > PortTrkMax)
        fail($sformatf("%0d W beats taken with %0d write trackers", port_w_count - w_base,
                       PortTrkMax));
      if (port_mem_aw_log.size() > PortTrkMax)
        fail($sformatf("%0d memory writes issued with a write-tracker maximum of %0d",
                       port_mem_aw_log.size(), PortTrkMax));
    end
    if (port_aw_count - aw_base != PortTrkMax + PortBuffered)
      fail($sformatf("%0d AW handshakes with %0d trackers held, expected %0d", port_aw_count - aw_base,
                     PortTrkMax, PortTrkMax + PortBuffered));
    if (port_w_count - w_base != PortTrkMax)
      fail($sformatf("%0d W beats taken with %0d bursts admitted", port_w_count - w_base,
                     PortTrkMax));
    if (!s_awvalid || s_awready) fail("AW not held behind the buffered requests");
    mem_writes = port_mem_aw_log.size();
    $display("tb_port_admission: %0d memory writes issued while B was held", mem_writes);
    u_host.set_resp_ready(100, 100);
    u_ddr.set_latency(80);
    quiesce();
    for (int k = 0; k < PortOffered; k++) begin
      if (port_b_resp[48 + k].size() != 1 || port_b_resp[48 + k][0] != PortOkay)
        fail($sformatf("write ID 0x%02h not answered OKAY once", 48 + k));
    end
    for (int k = 0; k < PortOffered; k++) read_line(1, host_addr(0, k % 8, 32 + k));
    final_walk();
  endtask

  // ==========================================================================
  // Memory-port RREADY and BREADY around reset
  // ==========================================================================
  // Edges are counted as in the environment: the first two after rst_ni
  // rises still sample reset, and the third samples the first cycle after
  // the release.
  bit port_ready_watch = 1'b0;
  int port_ready_edges[3];
  int port_ready_busy = 0;

  always @(posedge clk) begin
    int phase;
    if (port_ready_watch) begin
      phase = (!rst_n || edges_since_rise < 2) ? 0 : (edges_since_rise == 2 ? 1 : 2);
      port_ready_edges[phase]++;
      if ($isunknown({m_rready, m_bready}))
        fail($sformatf("memory RREADY %b BREADY %b unknown", m_rready, m_bready));
      else if (phase == 0 && (m_rready || m_bready))
        fail($sformatf("memory RREADY %b BREADY %b in reset", m_rready, m_bready));
      else if (phase == 1 && (m_rready || m_bready))
        fail($sformatf("memory RREADY %b BREADY %b in the first cycle after the release",
                       m_rready, m_bready));
      else if (phase == 2 && !(m_rready && m_bready))
        fail($sformatf("memory RREADY %b BREADY %b after the first cycle out of reset",
                       m_rready, m_bready));
      if (phase == 2 && u_ddr.outstanding() > 0) port_ready_busy++;
    end
  end

  task automatic port_reset(int low_cycles);
    sb_enable = 1'b0;
    rst_n     = 1'b0;
    clocks(low_cycles);
    rst_n = 1'b1;
    scoreboard_restart();
    sb_enable = 1'b1;
  endtask

  task automatic test_port_ready_reset();
    int busy_at_reset;
    port_ready_watch = 1'b1;
    port_reset(4);
    clocks(10);
    region_setup(0, SvrModeBypass, BypassPage, 8, BypassFrame, 0);
    region_setup(1, SvrModeCip, CipPage, 8, CipFrame, CipDesc);
    u_ddr.set_ready(60, 60, 60);
    u_ddr.set_latency(150);

    for (int round = 0; round < 2; round++) begin
      stop_traffic = 1'b0;
      fork
        region_traffic(100000, 0, 1);
        begin
          clocks(700 + 211 * round);
          stop_traffic = 1'b1;
        end
      join
      stop_traffic = 1'b0;

      // reset with requests open on both ports
      busy_at_reset = u_ddr.outstanding();
      if (busy_at_reset == 0) fail("no memory-port request open at the reset under traffic");
      port_reset(2 + round);
      u_host.read(1, host_addr(0, 0, 0), 0, 6, 1, 0);
      quiesce();
      region_commit(0, 1'b1, SvrModeBypass, BypassPage, BypassPage + 7, BypassFrame, 0);
      region_commit(1, 1'b1, SvrModeCip, CipPage, CipPage + 7, CipFrame, CipDesc);
      region_traffic(400, 0, 1);
      quiesce();
    end
    u_ddr.set_ready(100, 100, 100);
    u_ddr.set_latency(80);
    final_walk();
    port_ready_watch = 1'b0;
    $display("tb_port_ready_reset: %0d edges in reset, %0d first cycles, %0d edges after, %0d with DRAM busy",
             port_ready_edges[0], port_ready_edges[1], port_ready_edges[2], port_ready_busy);
    if (port_ready_edges[1] != 3)
      fail($sformatf("%0d first cycles after a release sampled, expected 3", port_ready_edges[1]));
    if (port_ready_busy < 1000) fail("memory port barely busy out of reset");
  endtask

  // ==========================================================================
  // Write merges in compress in place
  // ==========================================================================
  // The memory AW channel is refused while both writes arrive, with a bypass
  // write issued ahead of them, so that the first write of the line is still
  // queued when the second is answered.
  task automatic port_merge_case(int line_index, int first_low, int first_high, int second_low,
                                 int second_high, int partial_pct, ref int merged);
    longint unsigned addr = host_addr(1, 0, line_index);
    longint unsigned slot = data_addr(1, 0, line_index);
    logic [511:0]    first;
    logic [511:0]    second;
    logic [511:0]    result;
    logic [63:0]     strb;
    int              first_class;
    int              result_class;
    int              expected_size;
    int              count;
    int              first_id  = 8'h80 + 2 * line_index;
    int              second_id = first_id + 1;
    bit              presented;

    first  = port_line_in(first_low, first_high);
    second = port_line_in(second_low, second_high);
    strb   = partial_pct == 0 ? '1 : make_strb(rng, partial_pct);
    if (strb == '0) strb = 64'h0000_0000_ffff_0000;
    for (int lane = 0; lane < 64; lane++) result[8*lane+:8] = strb[lane] ? second[8*lane+:8]
                                                                         : first[8*lane+:8];
    first_class  = port_class(first);
    result_class = port_class(result);
    expected_size = (first_class >= 5 || result_class >= 5) ? 6 : 5;

    quiesce();
    port_clear_logs();
    u_ddr.set_ready(0, 100, 100);
    write_line(0, host_addr(0, 0, line_index), make_line(KindRandom, rng), '1, 8'h70);
    clocks(40);
    write_line(1, addr, first, '1, first_id);
    port_wait_b(first_id, 1, 5000, "first write of the line");
    write_line(1, addr, second, strb, second_id);
    port_wait_b(second_id, 1, 5000, "second write of the line");
    presented = m_awvalid && (64'(m_awaddr) & ~64'h3f) == slot;
    clocks(20);
    u_ddr.set_ready(100, 100, 100);
    quiesce();

    count = port_mem_writes_to(slot);
    if (presented) begin
      fail($sformatf("line %0d: first write was presented on the memory port before the second arrived",
                     line_index));
    end else if (count == 1) begin
      merged++;
      foreach (port_mem_aw_log[i]) begin
        if (port_mem_aw_log[i].addr == slot && port_mem_aw_log[i].size != expected_size)
          fail($sformatf({"line %0d: classes %0d then %0d (merged %0d) left as one transfer of ",
                          "AWSIZE %0d, expected %0d"}, line_index, first_class,
                         port_class(second), result_class, port_mem_aw_log[i].size, expected_size));
      end
    end else begin
      fail($sformatf("line %0d: classes %0d then %0d left as %0d memory writes, expected one merged",
                     line_index, first_class, result_class, count));
    end
    $display("tb_port_merge: line %0d classes %0d then %0d (result %0d), %0d memory writes",
             line_index, first_class, port_class(second), result_class, count);
    if (port_b_resp[first_id][0] != PortOkay || port_b_resp[second_id][0] != PortOkay)
      fail($sformatf("line %0d: writes answered %0d and %0d", line_index, port_b_resp[first_id][0],
                     port_b_resp[second_id][0]));
    read_line(1, addr);
  endtask

  task automatic test_port_merge();
    int merged = 0;
    region_setup(0, SvrModeBypass, BypassPage, 4, BypassFrame, 0);
    region_setup(1, SvrModeCip, CipPage, 4, CipFrame, CipDesc);
    port_merge_case(1, 1, 4, 1, 4, 0, merged);
    port_merge_case(2, 1, 4, 5, 8, 0, merged);
    port_merge_case(3, 5, 8, 1, 4, 0, merged);
    port_merge_case(4, 5, 8, 5, 8, 0, merged);
    port_merge_case(5, 1, 4, 1, 8, 50, merged);
    port_merge_case(6, 5, 8, 1, 4, 50, merged);
    quiesce();
    for (int line = 1; line <= 6; line++) read_line(1, host_addr(1, 0, line));
    final_walk();
    $display("tb_port_merge: %0d of 6 pairs merged", merged);
  endtask

  // ==========================================================================
  // Failed descriptor fetch
  // ==========================================================================
  // Partition 1 may hold one MSHR, so a miss on another page while the
  // failing fetch is open is refused and must be retried on its release.
  localparam longint unsigned PortFailPage  = 40;
  localparam longint unsigned PortOtherPage = 41;
  localparam int              PortRetryMax  = 256;

  function automatic longint unsigned port_error_cycle(longint unsigned addr);
    foreach (port_mem_r_log[i]) begin
      if (port_mem_r_log[i].addr == addr && port_mem_r_log[i].resp == PortSlverr)
        return port_mem_r_log[i].cycle;
    end
    return 0;
  endfunction

  function automatic longint unsigned port_first_read(longint unsigned addr);
    foreach (port_mem_ar_log[i]) if (port_mem_ar_log[i].addr == addr) return port_mem_ar_log[i].cycle;
    return 0;
  endfunction

  task automatic port_expect_read(int id, int beats, logic [1:0] resp, string what);
    if (port_r_resp[id].size() != beats)
      fail($sformatf("%s: %0d R beats, expected %0d", what, port_r_resp[id].size(), beats));
    foreach (port_r_resp[id][beat]) begin
      if (port_r_resp[id][beat] != resp)
        fail($sformatf("%s: beat %0d answered %0d, expected %0d", what, beat,
                       port_r_resp[id][beat], resp));
      if (resp != PortOkay && !port_r_zero[id][beat])
        fail($sformatf("%s: error beat %0d carries data", what, beat));
    end
  endtask

  task automatic port_expect_write(int id, logic [1:0] resp, string what);
    if (port_b_resp[id].size() != 1 || port_b_resp[id][0] != resp)
      fail($sformatf("%s: %0d B responses, first %0d, expected one of %0d", what,
                     port_b_resp[id].size(), port_b_resp[id].size() > 0 ? port_b_resp[id][0] : 0,
                     resp));
  endtask

  // A line of the failing page is either queued on the fetch and answered
  // SLVERR, or was refused and may be answered OKAY after a new fetch
  function automatic bit port_refetched(longint unsigned desc, longint unsigned failed_at,
                                        longint unsigned answered);
    foreach (port_mem_ar_log[i]) begin
      if (port_mem_ar_log[i].addr == desc && port_mem_ar_log[i].cycle > failed_at
          && port_mem_ar_log[i].cycle < answered)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic port_expect_failed(int id, bit is_write, int lines, longint unsigned desc,
                                    longint unsigned failed_at, ref int queued);
    int answers = is_write ? port_b_resp[id].size() : port_r_resp[id].size();
    if (answers != (is_write ? 1 : lines))
      fail($sformatf("ID 0x%02h on the failing page: %0d answers", id, answers));
    for (int beat = 0; beat < answers; beat++) begin
      logic [1:0]      resp     = is_write ? port_b_resp[id][beat] : port_r_resp[id][beat];
      longint unsigned answered = is_write ? port_b_cycle[id][beat] : port_r_cycle[id][beat];
      if (resp == PortSlverr) begin
        queued += is_write ? lines : 1;
        if (!is_write && !port_r_zero[id][beat])
          fail($sformatf("ID 0x%02h beat %0d: SLVERR with data", id, beat));
      end else if (resp != PortOkay) begin
        fail($sformatf("ID 0x%02h beat %0d on the failing page answered %0d", id, beat, resp));
      end else if (!port_refetched(desc, failed_at, answered)) begin
        fail($sformatf("ID 0x%02h beat %0d answered OKAY at cycle %0d with no fetch after the failure at %0d",
                       id, beat, answered, failed_at));
      end
    end
  endtask

  task automatic test_port_fetch_fail();
    longint unsigned fail_desc;
    longint unsigned other_desc;
    longint unsigned failed_at;
    longint unsigned other_at;
    longint unsigned state = rng;
    int              queued = 0;
    bit              refetched;

    region_setup(1, SvrModeCip, CipPage, 64, CipFrame, CipDesc);
    fail_desc  = desc_addr(1, PortFailPage);
    other_desc = desc_addr(1, PortOtherPage);
    cip_fill_page(1, PortFailPage, KindMixed, state);
    cip_fill_page(1, PortOtherPage, KindMixed, state);
    port_preload_page(1, PortFailPage);
    port_preload_page(1, PortOtherPage);
    csr_write(svr_part_addr(1, SVR_PART_MSHR), 1);
    quiesce();
    port_clear_logs();

    // requests queued on the fetch, and misses refused behind it
    u_ddr.set_latency(300);
    u_ddr.inject_error(0, longint'(fail_desc), 1);
    read_burst(8'h10, host_addr(1, PortFailPage, 0), 0, 6, 1, 1);
    write_line(1, host_addr(1, PortFailPage, 1), make_line(KindSmall, rng), '1, 8'h11);
    read_burst(8'h12, host_addr(1, PortFailPage, 2), 1, 6, 1, 1);
    read_burst(8'h13, host_addr(1, PortOtherPage, 0), 0, 6, 1, 1);
    write_line(1, host_addr(1, PortOtherPage, 1), make_line(KindSmall, rng), '1, 8'h14);
    read_burst(8'h15, host_addr(1, PortFailPage, 4), 0, 6, 1, 2);
    read_burst(8'h16, host_addr(1, PortOtherPage, 2), 1, 6, 1, 1);
    quiesce();
    u_ddr.set_latency(80);

    failed_at = port_error_cycle(fail_desc);
    other_at  = port_first_read(other_desc);
    if (failed_at == 0) fail("descriptor fetch of the failing page returned no SLVERR");
    if (port_mem_reads_to(fail_desc, 0) - port_mem_reads_to(fail_desc, failed_at) != 1)
      fail($sformatf("%0d fetches of the failing descriptor before it failed",
                     port_mem_reads_to(fail_desc, 0) - port_mem_reads_to(fail_desc, failed_at)));
    if (other_at == 0) fail("refused miss never fetched its descriptor");
    else if (other_at < failed_at)
      fail($sformatf("second fetch at cycle %0d, before the only MSHR of partition 1 was freed at %0d",
                     other_at, failed_at));
    else if (other_at - failed_at > PortRetryMax)
      fail($sformatf("refused miss fetched %0d cycles after the MSHR was freed", other_at - failed_at));
    $display("tb_port_fetch_fail: fetch failed at cycle %0d, refused miss fetched at %0d",
             failed_at, other_at);

    port_expect_failed(8'h10, 1'b0, 1, fail_desc, failed_at, queued);
    port_expect_failed(8'h11, 1'b1, 1, fail_desc, failed_at, queued);
    port_expect_failed(8'h12, 1'b0, 2, fail_desc, failed_at, queued);
    port_expect_failed(8'h15, 1'b0, 1, fail_desc, failed_at, queued);
    $display("tb_port_fetch_fail: %0d of 5 lines of the failing page answered SLVERR", queued);
    if (queued == 0) fail("no request of the failing page was queued on its fetch");
    port_expect_read(8'h13, 1, PortOkay, "refused read");
    port_expect_write(8'h14, PortOkay, "refused write");
    port_expect_read(8'h16, 2, PortOkay, "refused burst");
    expect_err_bit(SVR_ERR_CODE_DESC_FILL);

    // the failed page fetches again and is served, unless a refused line
    // already installed its descriptor
    refetched = port_mem_reads_to(fail_desc, failed_at) > 0;
    failed_at = cycle;
    read_burst(8'h20, host_addr(1, PortFailPage, 0), 3, 6, 1, 1);
    write_line(1, host_addr(1, PortFailPage, 1), make_line(KindSmall, rng), '1, 8'h21);
    quiesce();
    if (port_mem_reads_to(fail_desc, failed_at) != (refetched ? 0 : 1))
      fail($sformatf("%0d fetches of the failed descriptor on its next access",
                     port_mem_reads_to(fail_desc, failed_at)));
    port_expect_read(8'h20, 4, PortOkay, "read after the failed fetch");
    port_expect_write(8'h21, PortOkay, "write after the failed fetch");
    read_line(1, host_addr(1, PortFailPage, 1));
    final_walk();
  endtask

  // ==========================================================================
  // Write burst split by a region hold
  // ==========================================================================
  // The scoreboard takes a burst's response from its region at AW time, so
  // it is off while the commit splits the burst, and each line is checked
  // against DRAM here.
  localparam int PortSplitRegion = 2;
  localparam int PortSplitAfter  = 16;

  // DRAM address of a line of the split page under the new entry, or the
  // same address under the old one when the page leaves the region
  function automatic longint unsigned port_moved_addr(bit kept, longint unsigned new_base,
                                                      int unsigned new_frame, int page, int line);
    if (!kept) return data_addr(PortSplitRegion, page, line);
    return ((64'(new_frame) + regions[PortSplitRegion].base_page + 64'(page) - new_base) << 12)
           + 64 * longint'(line);
  endfunction

  task automatic port_split_case(bit kept, longint unsigned new_base, int unsigned new_frame);
    logic [511:0]    data[$];
    logic [63:0]     strb[$];
    bit [511:0]      old_line[64];
    bit [511:0]      moved_line[64];
    bit [511:0]      line;
    longint unsigned w_base;
    int              sent = 0;
    int              held = 0;
    int              id   = kept ? 8'h31 : 8'h30;
    int              page = kept ? 1 : 0;

    quiesce();
    sb_enable = 1'b0;
    port_clear_logs();
    for (int k = 0; k < 64; k++) begin
      u_ddr.backdoor_read(longint'(data_addr(PortSplitRegion, page, k)), old_line[k]);
      u_ddr.backdoor_read(longint'(port_moved_addr(kept, new_base, new_frame, page, k)),
                          moved_line[k]);
      data.push_back(make_line(KindRandom, rng));
      strb.push_back('1);
    end

    // new entry staged, commit written once part of the burst is in
    csr_write(SVR_RGN_BASE_LO, new_base[31:0]);
    csr_write(SVR_RGN_BASE_HI, 32'(new_base >> 32) & SVR_RGN_HI_MASK);
    csr_write(SVR_RGN_LIMIT_LO, 32'(new_base + 3));
    csr_write(SVR_RGN_LIMIT_HI, 32'((new_base + 3) >> 32) & SVR_RGN_HI_MASK);
    csr_write(SVR_RGN_FRAME, new_frame & SVR_RGN_FRAME_MASK);
    csr_write(SVR_RGN_DESC, 0);
    csr_write(SVR_RGN_MODE, (32'(1) << SVR_RGN_MODE_EN_SHIFT)
                            | (32'(SvrModeBypass) << SVR_RGN_MODE_MODE_SHIFT));
    u_host.set_valid_rate(8);
    w_base = port_w_count;
    u_host.write(id, host_addr(PortSplitRegion, page, 0), 63, 6, 1, 0, data, strb);
    while (port_w_count - w_base < PortSplitAfter) @(negedge clk);
    csr_write(SVR_RGN_COMMIT, SVR_RGN_COMMIT_GO_MASK | (32'(PortSplitRegion) << SVR_RGN_COMMIT_ENTRY_SHIFT));
    csr_poll_clear(SVR_STATUS, SVR_STATUS_COMMIT_MASK, 20000, "region commit under a burst");
    port_wait_b(id, 1, 40000, "burst split by the hold");
    u_host.set_valid_rate(100);
    quiesce();

    // every line performed once, under the old entry or, when its page is
    // inside the new one, under the new entry
    for (int k = 0; k < 64; k++) begin
      bit old_written;
      bit new_written;
      u_ddr.backdoor_read(longint'(data_addr(PortSplitRegion, page, k)), line);
      old_written = line == data[k];
      if (!old_written && line != old_line[k])
        fail($sformatf("line %0d of the split burst left other data under the old entry", k));
      u_ddr.backdoor_read(longint'(port_moved_addr(kept, new_base, new_frame, page, k)), line);
      new_written = kept && line == data[k];
      if (kept && !new_written && line != moved_line[k])
        fail($sformatf("line %0d of the split burst left other data under the new entry", k));
      if (old_written) sent++;
      else held++;
      if (kept && old_written == new_written)
        fail($sformatf("line %0d of the split burst performed %0d times", k,
                       int'(old_written) + int'(new_written)));
    end
    $display("tb_port_split_burst: page %0s the new entry, %0d lines under the old entry, %0d held",
             kept ? "inside" : "outside", sent, held);
    if (sent == 0 || held == 0)
      fail($sformatf("burst not split by the hold (%0d lines sent, %0d held)", sent, held));
    port_expect_write(id, kept ? PortOkay : PortDecerr, "burst split by the hold");

    regions[PortSplitRegion].base_page  = new_base;
    regions[PortSplitRegion].frame_base = new_frame;
    port_sb_restart();
    sb_enable = 1'b1;
  endtask

  task automatic test_port_split_burst();
    region_setup(0, SvrModeBypass, BypassPage, 4, BypassFrame, 0);
    region_setup(PortSplitRegion, SvrModeBypass, SparePage, 4, SpareFrame, 0);
    u_ddr.set_latency(120);
    port_split_case(1'b0, SparePage + 16, SpareFrame + 16);
    port_split_case(1'b1, SparePage + 16, SpareFrame + 64);
    region_traffic(300, 0, PortSplitRegion);
    final_walk();
  endtask

  // ==========================================================================
  // Write drain after the last BRESP
  // ==========================================================================
  localparam int PortDrainLimit = 50000;

  int port_drain_worst = 0;

  // A home slot holds a line once its stored bytes match: the raw line in
  // bypass, the natural encoding in compress in place
  function automatic bit port_slot_holds(int index, longint unsigned slot, logic [511:0] value);
    bit [511:0] stored;
    bit [511:0] payload;
    int         cls;
    u_ddr.backdoor_read(longint'(slot), stored);
    if (regions[index].mode == SvrModeBypass) return stored == value;
    cls = svr_dpi_encode(value, payload);
    for (int lane = 0; lane < 8 * cls; lane++) begin
      if (stored[8*lane+:8] != payload[8*lane+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each line of the pattern is written rounds times, with reads of pages
  // that the pattern does not write in between
  task automatic port_drain_pattern(string label, int index, int parts, int count, int rounds,
                                    int reads, int pages[], int bound);
    logic [511:0]    last_value[longint unsigned];
    longint unsigned last_issue = 0;
    longint unsigned quiet_from;
    int              drain;
    int              guard = 0;
    int              missing;

    quiesce();
    port_clear_logs();
    for (int round = 0; round < rounds; round++) begin
      for (int k = 0; k < count; k++) begin
        int           page = pages[k % pages.size()];
        int           line = (k / pages.size()) * 3 % PageLines;
        logic [511:0] value = port_line_in(1, 8);
        write_line(k % parts, host_addr(index, page, line), value, '1);
        last_value[data_addr(index, page, line)] = value;
        if (reads > 0 && k % ((count + reads - 1) / reads) == 0)
          read_line(k % parts, host_addr(index, 100 + k % 16, k % PageLines));
      end
    end
    while (u_host.total_outstanding() > 0) @(negedge clk);
    quiet_from = port_b_last > port_r_last ? port_b_last : port_r_last;

    // no host traffic from here on
    forever begin
      missing = 0;
      foreach (last_value[slot]) if (!port_slot_holds(index, slot, last_value[slot])) missing++;
      if (missing == 0 && !m_wvalid && !m_awvalid) break;
      @(negedge clk);
      guard++;
      if (guard > PortDrainLimit) begin
        fail($sformatf("%s: %0d of %0d lines not in DRAM %0d cycles after the last BRESP", label,
                       missing, last_value.num(), PortDrainLimit));
        break;
      end
    end
    foreach (port_mem_aw_log[i]) begin
      if (last_value.exists(port_mem_aw_log[i].addr) && port_mem_aw_log[i].cycle > last_issue)
        last_issue = port_mem_aw_log[i].cycle;
    end
    if (port_mem_w_last > last_issue) last_issue = port_mem_w_last;
    drain = last_issue > port_b_last ? int'(last_issue - port_b_last) : 0;
    if (drain > port_drain_worst) port_drain_worst = drain;
    $display("MEASURE tb_port_write_drain %s: %0d writes, last issued %0d cycles after the last BRESP, %0d after the last host response",
             label, count * rounds, drain, last_issue > quiet_from ? int'(last_issue - quiet_from) : 0);
    if (drain > bound)
      fail($sformatf("%s: last write issued %0d cycles after the last BRESP, bound %0d", label,
                     drain, bound));
  endtask

  task automatic test_port_write_drain();
    int bound        = 1500;
    int one_row[]    = '{0, 1};
    int one_page[]   = '{5};
    int many_rows[]  = '{0, 64, 128, 3, 67, 131, 6, 70};
    int many_banks[] = '{0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22};
    if ($value$plusargs("drain_bound=%d", bound))
      $display("tb_port_write_drain: bound set to %0d cycles by plusarg", bound);
    region_setup(0, SvrModeBypass, BypassPage, 132, BypassFrame, 0);
    region_setup(1, SvrModeCip, CipPage, 132, CipFrame, CipDesc);

    // memory port at full acceptance
    port_drain_pattern("bypass, one write", 0, 1, 1, 1, 0, one_row, bound);
    port_drain_pattern("bypass, one partition, one row, 4 lines", 0, 1, 4, 1, 0, one_row, bound);
    port_drain_pattern("bypass, one partition, one row, 24 lines", 0, 1, 24, 1, 0, one_row, bound);
    port_drain_pattern("bypass, one partition, many rows, 40 lines", 0, 1, 40, 1, 0, many_rows,
                       bound);
    port_drain_pattern("bypass, 8 partitions, many rows, 24 lines", 0, 8, 24, 1, 0, many_rows,
                       bound);
    port_drain_pattern("bypass, 16 partitions, many banks, 12 lines", 0, 16, 12, 1, 0, many_banks,
                       bound);
    port_drain_pattern("bypass, 4 partitions, many banks, 60 lines", 0, 4, 60, 1, 0, many_banks,
                       bound);
    port_drain_pattern("bypass, one line written 16 times", 0, 1, 1, 16, 0, one_page, bound);
    port_drain_pattern("bypass, 4 lines written 8 times with reads", 0, 2, 4, 8, 4, one_page,
                       bound);
    port_drain_pattern("bypass, 40 lines with 40 reads", 0, 4, 40, 1, 40, many_banks, bound);
    port_drain_pattern("compress in place, one write", 1, 1, 1, 1, 0, one_row, bound);
    port_drain_pattern("compress in place, one partition, one row, 8 lines", 1, 1, 8, 1, 0,
                       one_row, bound);
    port_drain_pattern("compress in place, 4 partitions, many rows, 30 lines", 1, 4, 30, 1, 0,
                       many_rows, bound);
    port_drain_pattern("compress in place, 16 partitions, many banks, 7 lines", 1, 16, 7, 1, 0,
                       many_banks, bound);
    port_drain_pattern("compress in place, one line written 16 times", 1, 1, 1, 16, 0, one_page,
                       bound);
    port_drain_pattern("compress in place, 40 lines with 40 reads", 1, 4, 40, 1, 40, many_banks,
                       bound);

    // memory port at the limits of the completion bound
    u_ddr.set_latency(200);
    u_ddr.set_ready(50, 50, 50);
    port_drain_pattern("slow memory, bypass, one partition, one row, 48 lines", 0, 1, 48, 1, 0,
                       one_row, bound);
    port_drain_pattern("slow memory, bypass, 8 partitions, many rows, 64 lines", 0, 8, 64, 1, 0,
                       many_rows, bound);
    port_drain_pattern("slow memory, bypass, one line written 16 times", 0, 1, 1, 16, 0, one_page,
                       bound);
    port_drain_pattern("slow memory, bypass, 40 lines with 40 reads", 0, 4, 40, 1, 40, many_banks,
                       bound);
    port_drain_pattern("slow memory, compress in place, 4 partitions, many rows, 48 lines", 1, 4,
                       48, 1, 0, many_rows, bound);
    port_drain_pattern("slow memory, compress in place, 8 lines written 8 times with reads", 1, 4,
                       8, 8, 16, many_banks, bound);
    u_ddr.set_latency(80);
    u_ddr.set_ready(100, 100, 100);
    $display("MEASURE tb_port_write_drain worst %0d cycles (bound %0d)", port_drain_worst, bound);
    final_walk();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `SVR_TB_TEST("tb_port_admission", test_port_admission())
  `SVR_TB_TEST("tb_port_ready_reset", test_port_ready_reset())
  `SVR_TB_TEST("tb_port_merge", test_port_merge())
  `SVR_TB_TEST("tb_port_fetch_fail", test_port_fetch_fail())
  `SVR_TB_TEST("tb_port_split_burst", test_port_split_burst())
  `SVR_TB_TEST("tb_port_write_drain", test_port_write_drain())
