// ============================================================================
// tb_tier_tests.svh : svr_tier directed and random tests
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
function automatic bit tier_idle();
  return dut.u_sweep.state_q == SweepIdle && dut.u_sweep.dem_q == DemIdle &&
           !dut.u_sweep.keep_valid_q && !dut.cmd_valid_q && !dut.run_valid_q &&
           app_q.size() == 0 && !app_next_valid && !append_valid && !append_late_valid;
endfunction

// Until the engine and the sweep have nothing in hand
task automatic wait_quiet(input int limit);
  int n = 0;
  step(10);
  while (!tier_idle()) begin
    step();
    if (++n > limit) fail("tier did not become idle");
  end
  step(50);
endtask

task automatic wait_idle_ring(input int p, input int limit);
  int n = 0;
  while (!(ref_live(
      p
  ) == 0 && dut.u_ring.count_o[p] == '0 && tier_idle())) begin
    step();
    if (++n > limit)
      fail($sformatf(
           "ring %0d did not empty (reference %0d, design %0d)",
           p,
           ref_live(
               p
           ),
           dut.u_ring.count_o[p]
           ));
  end
endtask

function automatic int count_ages(input int r, input int pg);
  int n = 0;
  foreach (ops_seen[i])
  if (ops_seen[i].op == LopAge && ops_seen[i].region == r && ops_seen[i].page == pg) n++;
  return n;
endfunction

function automatic int count_dones(input int p);
  int n = 0;
  foreach (dones_seen[i]) if (dones_seen[i].pg.part == p) n++;
  return n;
endfunction

function automatic int count_cmds(input int p, input int pg);
  int n = 0;
  foreach (cmds_seen[i])
  if (cmds_seen[i].pg.part == p && (pg < 0 || cmds_seen[i].pg.page == pg)) n++;
  return n;
endfunction

// ==========================================================================
// Appends and pops across fill and spill, no sweep until all are in
// ==========================================================================
task automatic t_ring_basic();
  age_mode = AgeStale;
  for (int i = 0; i < 100; i++)
    for (int p = 0; p < 4; p++)
      app_q.push_back('{part: PartW'(p), region: RegionW'(p), page: PageIdxW'(i * 4 + p)});
  wait_apps();
  step(400);
  for (int p = 0; p < 4; p++)
    if (dut.u_ring.count_o[p] != 100)
      fail($sformatf("ring %0d holds %0d", p, dut.u_ring.count_o[p]));
  if (ring_spills < 4 * 4) fail($sformatf("only %0d spills", ring_spills));
  for (int p = 0; p < 4; p++) begin
    set_marks(p, 0, 0);
    used[p] = 1;
  end
  for (int p = 0; p < 4; p++) wait_idle_ring(p, 60000);
  for (int p = 0; p < 4; p++)
    if (ages[p] != 100) fail($sformatf("ring %0d: %0d look-ups", p, ages[p]));
  drain();
endtask

// A small ring stays on chip: no DRAM access at all
task automatic t_ring_onchip();
  age_mode = AgeKeep;
  set_ring(9, 24);
  for (int i = 0; i < 20; i++) app_q.push_back('{part: 4'd9, region: 2'd1, page: PageIdxW'(i)});
  wait_apps();
  set_marks(9, 0, 0);
  used[9] = 1;
  while (ages[9] < 400) step();
  if (ring_fills != 0 || ring_spills != 0)
    fail($sformatf("on-chip ring used DRAM: %0d fills, %0d spills", ring_fills, ring_spills));
  drain();
endtask

// ==========================================================================
// An entry appended again to a full ring is dropped, the sweep goes on
// ==========================================================================
bit toggle_bg;

// One free place in the ring, or in the tail buffer, keeps the offer to
// svr_mdc up in every cycle, so that a retry at any period finds it
task automatic check_offer_level(input int p, input bit expect_ok, input string what);
  for (int c = 0; c < 100; c++) begin
    if (append_ok[p] != expect_ok)
      fail($sformatf("offer of ring %0d is %0d in cycle %0d with %s", p, append_ok[p], c, what));
    step();
  end
endtask

task automatic t_ring_full();
  int n;
  set_ring(11, 8);
  for (int i = 0; i < 7; i++) app_q.push_back('{part: 4'd11, region: 2'd1, page: PageIdxW'(740 + i)});
  for (int i = 0; i < 31; i++) app_q.push_back('{part: 4'd12, region: 2'd1, page: PageIdxW'(760 + i)});
  wait_apps();
  step(20);
  check_offer_level(11, 1'b1, "one free place in the ring");
  check_offer_level(12, 1'b1, "one free place in the tail buffer");
  app_q.push_back('{part: 4'd11, region: 2'd1, page: PageIdxW'(747)});
  wait_apps();
  check_offer_level(11, 1'b0, "a full ring");

  age_mode = AgeKeep;
  set_ring(10, 4);
  for (int i = 0; i < 4; i++)
    app_q.push_back('{part: 4'd10, region: 2'd0, page: PageIdxW'(700 + i)});
  wait_apps();
  set_marks(10, 0, 0);
  used[10] = 1;
  n = 0;
  while (ages[10] == 0) begin
    step();
    if (++n > 2000) fail("ring 10 not swept");
  end
  // svr_mdc appends a page whose entry is still in the ring
  app_q.push_back('{part: 4'd10, region: 2'd0, page: PageIdxW'(710)});
  n = 0;
  while (ages[10] < 40) begin
    step();
    if (++n > 20000) fail("sweep stopped at a full ring");
  end
  if (sweep_drops != 1) fail($sformatf("%0d entries dropped", sweep_drops));

  // More appends from svr_mdc at random offsets from the sweep's appends:
  // each one is taken, and one entry appended again is dropped for it. The
  // background bucket flickers, so that the sweep also appends again in
  // cycles without a pop.
  toggle_bg = 1'b1;
  fork
    while (toggle_bg) begin
      bg_ok[10] = rnd(0, 1);
      step();
    end
  join_none
  for (int i = 0; i < 200; i++) begin
    step(rnd(0, 12));
    app_q.push_back('{part: 4'd10, region: 2'd0, page: PageIdxW'(720 + i)});
    wait_apps();
    n = 0;
    while (sweep_drops != 2 + i) begin
      step();
      if (++n > 5000) fail($sformatf("%0d entries dropped after %0d appends", sweep_drops, i + 2));
    end
    if (dut.u_ring.count_o[10] > 4) fail("ring 10 over its size");
  end
  toggle_bg = 1'b0;
  step(2);
  bg_ok[10] = 1'b1;
  drops_expected = 201;
  drain();
endtask

// ==========================================================================
// Laps of recirculating entries over rings that wrap at odd sizes
// ==========================================================================
task automatic t_ring_wrap();
  int sizes[4] = '{77, 50, 16, 33};
  int fill[4] = '{60, 45, 10, 30};
  int next_page = 1000;
  int total;
  age_mode = AgeKeep;
  dram_lat_max = 80;
  lane_ready_pct = 60;
  for (int k = 0; k < 4; k++) begin
    set_ring(k + 1, sizes[k]);
    for (int i = 0; i < fill[k]; i++)
    app_q.push_back('{part: PartW'(k + 1), region: RegionW'(i % 4), page: PageIdxW'(next_page++)
                    });
  end
  for (int k = 0; k < 4; k++) begin
    set_marks(k + 1, 0, 0);
    used[k+1] = 1;
  end
  total = 0;
  while (total < 2500) begin
    step();
    total = 0;
    for (int k = 1; k <= 4; k++) total += int'(ages[k]);
    // more appends while the sweep runs, below the ring size
    if ($urandom % 40 == 0) begin
      int k = rnd(0, 3);
      if (ring_ref[k+1].size() + 4 < sizes[k] && app_q.size() == 0)
        app_q.push_back('{part: PartW'(k + 1), region: 2'd0, page: PageIdxW'(next_page++)});
    end
  end
  if (ring_fills < 20 || ring_spills < 20) fail("too little ring traffic");
  drain();
endtask

// ==========================================================================
// Sweep above the high watermark until the low one
// ==========================================================================
task automatic t_sweep_watermark();
  int a;
  int c;
  set_marks(0, 20, 10);
  for (int i = 0; i < 30; i++) add_page(0, 0, i, 0, 1);
  wait_apps();
  begin
    int n = 0;
    while (need_ref[0] || !tier_idle()) begin
      step();
      if (++n > 100000) fail("sweep did not reach the low watermark");
    end
  end
  step(50);
  if (used[0] != 10) fail($sformatf("sweep stopped at %0d frames", used[0]));
  a = ages[0];
  c = cmds_seen.size();
  step(3000);
  if (ages[0] != a || cmds_seen.size() != c) fail("sweep ran below the high watermark");
  // above the high watermark again
  for (int i = 30; i < 45; i++) add_page(0, 0, i, 0, 1);
  wait_apps();
  step(10);
  begin
    int n = 0;
    while (need_ref[0] || !tier_idle()) begin
      step();
      if (++n > 100000) fail("second sweep did not reach the low watermark");
    end
  end
  step(50);
  if (ages[0] == a) fail("sweep did not restart");
  if (used[0] != 10) fail($sformatf("second sweep stopped at %0d frames", used[0]));
  drain();
endtask

// ==========================================================================
// Low watermark held while frees are still on their way
// ==========================================================================
// Frames freed by demotions and by all-zero pages stay in use for 300
// cycles, so the allocator's count lags the sweep by several pages. The
// sweep must still end at exactly the low watermark.
task automatic wait_sweep_rest(input int p, input string what);
  int n = 0;
  while (need_ref[p] || !tier_idle() || land_q.size() != 0 || zero_q.size() != 0) begin
    step();
    if (++n > 200000) fail($sformatf("%s did not come to rest", what));
  end
  step(50);
endtask

task automatic t_sweep_low();
  free_lag = 300;
  set_marks(0, 20, 10);
  for (int i = 0; i < 30; i++) add_page(0, 0, i, 0, i % 4 == 0 ? 0 : 1);
  wait_apps();
  wait_sweep_rest(0, "first sweep");
  if (used[0] != 10) fail($sformatf("first sweep stopped at %0d frames, expected 10", used[0]));

  for (int i = 30; i < 45; i++) add_page(0, 0, i, 0, i % 3 == 0 ? 0 : 1);
  wait_apps();
  step(10);
  wait_sweep_rest(0, "second sweep");
  if (used[0] != 10) fail($sformatf("second sweep stopped at %0d frames, expected 10", used[0]));
  free_lag = 0;
  drain();
endtask

// ==========================================================================
// Hotness aged on every lap, then demotion
// ==========================================================================
task automatic t_age_demote();
  set_marks(2, 0, 0);
  for (int i = 0; i < 8; i++) add_page(2, 1, 40 + i, i % 4, 1);
  wait_apps();
  begin
    int n = 0;
    while (used[2] != 0 || !tier_idle()) begin
      step();
      if (++n > 100000) fail("pages not demoted");
    end
  end
  for (int i = 0; i < 8; i++) begin
    svr_desc_t d = get_desc(key(2'd1, PageIdxW'(40 + i)));
    if (count_ages(1, 40 + i) != i % 4 + 1)
      fail($sformatf("page %0d looked up %0d times", 40 + i, count_ages(1, 40 + i)));
    if (d.tier || d.ring) fail($sformatf("page %0d not demoted", 40 + i));
  end
  if (count_cmds(2, -1) != 8) fail("wrong number of demotions");
  foreach (cmds_seen[i]) begin
    if (cmds_seen[i].kind != MoveDemote || cmds_seen[i].hold ||
          cmds_seen[i].desc_line != {desc_base(
            1
        ), 6'd0} + MemLineW'(cmds_seen[i].pg.page))
      fail("demotion command wrong");
  end
  foreach (dones_seen[i]) if (dones_seen[i].status != MvCommitted) fail("demotion not committed");
  if (ref_live(2) != 0) fail("ring not empty");
  drain();
endtask

// ==========================================================================
// Stale entries dropped, their ring bits cleared
// ==========================================================================
task automatic t_stale();
  for (int i = 0; i < 10; i++) add_page(3, 2, 60 + i, 1, 1);
  wait_apps();
  for (int i = 0; i < 5; i++) begin
    longint k = key(2'd2, PageIdxW'(60 + i));
    svr_desc_t d = desc_m[k];
    if (i < 2) d.tier = 1'b0;
    else if (i < 4) d.part = 4'd9;
    else d.ring = 1'b0;
    desc_m[k] = d;
  end
  set_marks(3, 0, 0);
  wait_idle_ring(3, 60000);
  for (int i = 0; i < 10; i++) begin
    int n = count_ages(2, 60 + i);
    if (i < 5 && n != 1) fail($sformatf("stale page %0d looked up %0d times", 60 + i, n));
    if (i >= 5 && n != 2) fail($sformatf("page %0d looked up %0d times", 60 + i, n));
    if (i < 5 && get_desc(key(2'd2, PageIdxW'(60 + i))).ring) fail("ring bit of a stale page kept");
  end
  if (count_cmds(3, -1) != 5) fail("stale page demoted");
  used[3] = 0;
  drain();
endtask

// ==========================================================================
// All-zero pages freed; clear and rewrite never grow the ring (R3-3)
// ==========================================================================
task automatic t_zero_free();
  int freed = 0;
  set_ring(4, 8);
  for (int i = 0; i < 6; i++) add_page(4, 3, i, 15, 1);
  wait_apps();
  set_marks(4, 0, 0);
  for (int it = 0; it < 400; it++) begin
    int pg = rnd(0, 5);
    longint k = key(2'd3, PageIdxW'(pg));
    svr_desc_t d = get_desc(k);
    int ringed = 0;
    if (!(locked_m.exists(k) && locked_m[k])) begin
      // page clear
      if (d.tier) begin
        d.cls = '0;
        d.hotness = '0;
        d.poison = 1'b0;
      end else begin
        d = '0;
      end
      desc_m[k] = d;
    end
    step(rnd(0, 40));
    d = get_desc(k);
    if (!(locked_m.exists(k) && locked_m[k])) begin
      // rewrite
      if (!has_storage(d) && !d.tier) begin
        d = '0;
        d.tier = 1'b1;
        d.part = 4'd4;
        d.chunk[0] = ChunkPtrW'((pg + 1) << 3);
        used[4]++;
        if (!d.ring) begin
          d.ring = 1'b1;
          app_q.push_back('{part: 4'd4, region: 2'd3, page: PageIdxW'(pg)});
        end
      end
      if (d.tier) begin
        for (int i = 0; i < PageLines; i++) d.cls[i] = 4'd1;
        d.hotness = 4'd15;
      end
      desc_m[k] = d;
    end
    step(rnd(0, 40));
    for (int i = 0; i < 6; i++) if (get_desc(key(2'd3, PageIdxW'(i))).ring) ringed++;
    if (ref_live(4) > ringed)
      fail($sformatf("ring holds %0d entries for %0d ringed pages", ref_live(4), ringed));
  end
  foreach (ops_seen[i]) if (ops_seen[i].op == LopAge && ops_seen[i].part == 4) freed++;
  if (ring_max[4] > 6) fail($sformatf("ring grew to %0d", ring_max[4]));
  if (freed < 20) fail("too few look-ups");
  drain();
endtask

// ==========================================================================
// Forced sweep and the lap rule (R2-2)
// ==========================================================================
task automatic t_force_lap();
  int a0;
  int d0;
  int n;
  // partition 5: nothing can be demoted, the lap fails
  for (int i = 0; i < 12; i++) add_page(5, 0, 100 + i, 5, 2);
  wait_apps();
  step(20);
  a0 = forced_ages[5];
  d0 = count_dones(5);
  pulse_force(5);
  n = 0;
  while (!lapfail[5]) begin
    step();
    if (++n > 60000) fail("lap never failed");
  end
  if (forced_ages[5] - a0 != 12)
    fail($sformatf("lapfail after %0d forced look-ups", forced_ages[5] - a0));
  if (count_dones(5) - d0 != 12) fail("lapfail before the lap's demotions ended");
  foreach (dones_seen[i])
    if (dones_seen[i].pg.part == 5 && dones_seen[i].status != MvSkipped)
      fail("demotion of an incompressible page not skipped");
  a0 = ages[5];
  step(2000);
  if (!lapfail[5]) fail("lapfail dropped without a freed frame");
  if (ages[5] != a0) fail("forced sweep went on after its lap");
  freed_q.push_back(5);
  while (freed_q.size() != 0) step();
  step(2);
  if (lapfail[5]) fail("lapfail not cleared by a freed frame");

  // partition 6: one page demotes, a frame is freed, no lapfail
  for (int i = 0; i < 12; i++) add_page(6, 1, 120 + i, 5, i == 7 ? 1 : 2);
  wait_apps();
  step(20);
  pulse_force(6);
  n = 0;
  while (used[6] == 12 || !tier_idle()) begin
    step();
    if (lapfail[6]) fail("lapfail although a demotion freed a frame");
    if (++n > 60000) fail("forced demotion did not commit");
  end
  step(3000);
  if (lapfail[6]) fail("lapfail although a demotion freed a frame");

  // partition 7: a growth frame is offered at the lap end, no lapfail
  for (int i = 0; i < 6; i++) add_page(7, 2, 140 + i, 5, 2);
  wait_apps();
  step(20);
  frame_valid_tb[7] = 1'b1;
  a0 = forced_ages[7];
  pulse_force(7);
  n = 0;
  while (forced_ages[7] - a0 < 6 || !tier_idle()) begin
    step();
    if (++n > 60000) fail("forced lap of partition 7 did not run");
  end
  step(200);
  frame_valid_tb[7] = 1'b0;
  step(200);
  if (lapfail[7]) fail("lapfail set while a frame was offered");

  // partition 8: a frame freed to it in the middle of the lap ends the force
  for (int i = 0; i < 12; i++) add_page(8, 3, 160 + i, 5, 2);
  wait_apps();
  step(20);
  a0 = forced_ages[8];
  pulse_force(8);
  n = 0;
  while (forced_ages[8] - a0 < 4) begin
    step();
    if (++n > 60000) fail("forced lap of partition 8 did not run");
  end
  freed_q.push_back(8);
  while (freed_q.size() != 0) step();
  wait_quiet(20000);
  a0 = forced_ages[8];
  step(3000);
  if (forced_ages[8] != a0) fail("forced sweep went on after a freed frame");
  if (lapfail[8] || lapfails != 1) fail("lapfail after a freed frame");

  // partition 9: a growth frame is free but not offered, as while the
  // allocator refreshes a top entry; forces start no lap and nothing is refused
  for (int i = 0; i < 6; i++) add_page(9, 0, 180 + i, 5, 2);
  wait_apps();
  step(20);
  frame_free_tb[9] = 1'b1;
  step(2);
  a0 = forced_ages[9];
  for (int k = 0; k < 8; k++) begin
    pulse_force(9);
    step(rnd(1, 60));
    if (lapfail[9]) fail("lapfail while a growth frame was free");
  end
  step(2000);
  if (forced_ages[9] != a0) fail("forced look-ups while a growth frame was free");
  if (lapfail[9]) fail("lapfail while a growth frame was free");

  // the frame is taken: a force runs a lap that fails, and a frame that
  // becomes free masks the refusal at once
  frame_free_tb[9] = 1'b0;
  step(2);
  pulse_force(9);
  n = 0;
  while (!lapfail[9]) begin
    step();
    if (++n > 60000) fail("lap of partition 9 never failed");
  end
  if (forced_ages[9] - a0 != 6)
    fail($sformatf("lapfail of partition 9 after %0d forced look-ups", forced_ages[9] - a0));
  frame_free_tb[9] = 1'b1;
  @(posedge clk);
  #2;
  if (lapfail[9]) fail("lapfail not masked in the cycle a growth frame became free");
  step(20);
  frame_free_tb[9] = 1'b0;
  step(20);
  if (lapfail[9]) fail("lapfail back after a growth frame was free");
  drain();
endtask

// ==========================================================================
// Lap count: ring entries plus the partition's entries in the sweep
// ==========================================================================
// Every look-up answers EngKeep, so each page of a partition is either in
// its ring or in the sweep, and a forced lap looks up each page exactly once
// whatever the sweep holds when it begins.
task automatic t_lap_count();
  int pages[NumPart];
  int own_keep = 0;
  int other_keep = 0;
  age_mode = AgeKeep;
  pages[3] = 9;
  pages[4] = 7;
  for (int i = 0; i < pages[3]; i++) add_page(3, 0, 600 + i, 5, 2);
  for (int i = 0; i < pages[4]; i++) add_page(4, 1, 700 + i, 5, 2);
  wait_apps();
  set_marks(3, 0, 0);
  set_marks(4, 0, 0);

  for (int trial = 0; trial < 120; trial++) begin
    int p = (trial % 2 == 0) ? 3 : 4;
    int a0;
    int n;
    step(rnd(1, 29));
    a0 = forced_ages[p];
    pulse_force(p);

    // lap start cycle: what the sweep holds for appending again
    if (dut.u_sweep.keep_valid_q) begin
      if (dut.u_sweep.keep_q.part == PartW'(p)) own_keep++;
      else other_keep++;
    end

    n = 0;
    while (!lapfail[p]) begin
      step();
      if (++n > 20000) fail($sformatf("lap of partition %0d never ended", p));
    end
    if (forced_ages[p] - a0 != pages[p])
      fail($sformatf(
           "lap of partition %0d made %0d forced look-ups of %0d pages",
           p,
           forced_ages[p] - a0,
           pages[p]
           ));
    step(300);
    if (forced_ages[p] - a0 != pages[p]) fail("forced look-ups after the lap ended");

    freed_q.push_back(p);
    while (freed_q.size() != 0) step();
    step(2);
    if (lapfail[p]) fail("lapfail not cleared by a freed frame");
  end

  $display("lap count: %0d lap starts with an own entry to append again, %0d with another",
           own_keep, other_keep);
  if (own_keep == 0 || other_keep == 0)
    fail($sformatf(
         "lap starts with an entry to append again: %0d own, %0d other", own_keep, other_keep));
  drain();
endtask

// ==========================================================================
// Promotion queue: order, duplicates, full, no space
// ==========================================================================
task automatic t_promo_dup();
  int n;
  int pages[8] = '{200, 200, 201, 200, 202, 203, 204, 205};
  for (int i = 200; i < 206; i++) add_packed(6, 1, i);
  frames_left[6] = 100;
  bg_ok[6] = 1'b0;
  // the bucket level is registered at the unit's input
  step(3);
  foreach (pages[i]) pulse_promote(6, 1, pages[i]);
  step(20);
  if (count_cmds(6, -1) != 0) fail("promotion started without background tokens");
  bg_ok[6] = 1'b1;
  n = 0;
  while (count_dones(
      6
  ) < 4 || !tier_idle()) begin
    step();
    if (++n > 20000) fail("promotions did not run");
  end
  step(200);
  if (cmds_seen.size() != 4) fail($sformatf("%0d promotions instead of 4", cmds_seen.size()));
  for (int i = 0; i < 4; i++) begin
    if (cmds_seen[i].kind != MovePromote || cmds_seen[i].pg.page != 200 + i ||
          cmds_seen[i].desc_line != {desc_base(
            1
        ), 6'd0} + MemLineW'(200 + i))
      fail($sformatf("promotion %0d wrong", i));
    if (!get_desc(key(2'd1, PageIdxW'(200 + i))).tier) fail("page not promoted");
  end

  // duplicate of a promotion in flight
  pulse_promote(6, 1, 204);
  n = 0;
  while (count_cmds(
      6, 204
  ) == 0) begin
    step();
    if (++n > 2000) fail("promotion of 204 not started");
  end
  pulse_promote(6, 1, 204);
  n = 0;
  while (!tier_idle()) begin
    step();
    if (++n > 20000) fail("promotion of 204 did not end");
  end
  step(200);
  if (count_cmds(6, 204) != 1) fail("duplicate of a running promotion not dropped");

  // no frame: dropped, and the next attempt holds the page
  frames_left[6] = 0;
  pulse_promote(6, 1, 205);
  wait_quiet(20000);
  if (count_cmds(6, 205) != 1) fail("promotion without a frame retried or lost");
  if (dones_seen[$].status != MvNoSpace) fail("promotion without a frame not reported");
  frames_left[6] = 1;
  pulse_promote(6, 1, 205);
  wait_quiet(20000);
  if (count_cmds(6, 205) != 2 || !cmds_seen[$].hold) fail("retry after no space does not hold");
  if (dones_seen[$].status != MvCommitted) fail("retried promotion not committed");
  drain();
endtask

// ==========================================================================
// A promotion request in the cycle of a force
// ==========================================================================
task automatic pulse_force_promote(input int p, input int q, input int r, input int pg);
  forced_seen[p] = 1'b1;
  force_pulse[p] = 1'b1;
  promote_valid = 1'b1;
  promote = '{part: PartW'(q), region: RegionW'(r), page: PageIdxW'(pg)};
  step();
  force_pulse[p] = 1'b0;
  promote_valid = 1'b0;
endtask

// The lap of p ends in lapfail after exactly its ring's pages, untouched by
// the promotion that arrived with the force
task automatic check_forced_lap(input int p, input int a0, input int d0, input int pages);
  int n = 0;
  while (!lapfail[p]) begin
    step();
    if (++n > 60000) fail($sformatf("lap of partition %0d never failed", p));
  end
  if (forced_ages[p] - a0 != pages)
    fail($sformatf(
         "lapfail of %0d after %0d of %0d forced look-ups", p, forced_ages[p] - a0, pages));
  if (count_dones(p) - d0 < pages) fail("lapfail before the lap's demotions ended");
endtask

function automatic int cmd_index(input svr_mvcmd_t list[$], input int start, input int kind,
                                 input int p, input int pg);
  for (int i = start; i < list.size(); i++)
    if (int'(list[i].kind) == kind && list[i].pg.part == p && (pg < 0 || list[i].pg.page == pg))
      return i;
  return -1;
endfunction

task automatic t_force_promote();
  int a0;
  int d0;
  int c0;
  int n;
  int first_dem;
  int second_dem;
  int pro;
  int meets = 0;
  svr_mvdone_t last;

  // partition 12: eight incompressible pages, so its forced lap frees nothing
  for (int i = 0; i < 8; i++) add_page(12, 0, 900 + i, 5, 2);
  add_packed(14, 2, 920);
  add_packed(12, 2, 921);
  add_packed(12, 2, 922);
  add_packed(14, 2, 923);
  add_packed(12, 2, 924);
  add_packed(14, 2, 925);
  add_packed(12, 2, 926);
  frames_left[14] = 3;
  wait_apps();
  step(20);

  // another partition's promotion: queued and run in turn with the lap
  a0 = forced_ages[12];
  d0 = count_dones(12);
  c0 = cmds_seen.size();
  pulse_force_promote(12, 14, 2, 920);
  meets++;
  check_forced_lap(12, a0, d0, 8);
  wait_quiet(20000);
  pro = cmd_index(cmds_seen, c0, MovePromote, 14, 920);
  first_dem = cmd_index(cmds_seen, c0, MoveDemote, 12, -1);
  second_dem = first_dem < 0 ? -1 : cmd_index(cmds_seen, first_dem + 1, MoveDemote, 12, -1);
  if (pro < 0) fail("promotion that arrived with a force was lost");
  if (count_cmds(14, 920) != 1) fail("promotion that arrived with a force ran twice");
  if (second_dem >= 0 && pro > second_dem) fail("promotion did not take its turn with the lap");
  if (!get_desc(key(2'd2, PageIdxW'(920))).tier) fail("page 920 not promoted");
  foreach (dones_seen[i])
    if (dones_seen[i].pg.part == 14 && dones_seen[i].status != MvCommitted)
      fail("promotion of partition 14 not committed");
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);
  if (lapfail[12]) fail("lapfail not cleared by a freed frame");

  // The force says a write of partition 12 has just parked for a frame, so a
  // promotion of its own page is dropped, with the force and while the lap
  // runs, and the frame stays for the parked write
  frames_left[12] = 1;
  a0 = forced_ages[12];
  d0 = count_dones(12);
  pulse_force_promote(12, 12, 2, 921);
  meets++;
  step(20);
  if (!dut.u_sweep.force_q[12]) fail("lap of partition 12 ended before the second promotion");
  pulse_promote(12, 2, 922);
  check_forced_lap(12, a0, d0, 8);
  wait_quiet(20000);
  step(2000);
  if (count_cmds(12, 921) != 0) fail("promotion that arrived with its partition's force started");
  if (count_cmds(12, 922) != 0) fail("promotion of a forced partition started");
  if (get_desc(key(2'd2, PageIdxW'(921))).tier || get_desc(key(2'd2, PageIdxW'(922))).tier)
    fail("page of a forced partition promoted");
  if (frames_left[12] != 1) fail("frame of the forced partition taken");
  if (!lapfail[12]) fail("lapfail dropped without a freed frame");
  if (dut.u_promo.valid_q != '0) fail("promotion of a forced partition still queued");
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);

  // a promotion waiting in the command register behind a running move is
  // withdrawn when its partition is forced
  pulse_promote(14, 2, 923);
  pulse_promote(12, 2, 924);
  n = 0;
  while (!(dut.cmd_valid_q && dut.cmd_q.pg.page == 924 && dut.run_valid_q)) begin
    step();
    if (++n > 2000) fail("promotion of page 924 not waiting for the engine");
  end
  a0 = forced_ages[12];
  d0 = count_dones(12);
  pulse_force(12);
  if (dut.cmd_valid_q) fail("promotion of a forced partition kept in the command register");
  check_forced_lap(12, a0, d0, 8);
  wait_quiet(20000);
  if (count_cmds(12, 924) != 0) fail("withdrawn promotion started");
  if (count_cmds(14, 923) != 1 || !get_desc(key(2'd2, PageIdxW'(923))).tier)
    fail("promotion of partition 14 lost beside the withdrawal");
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);

  // a promotion requested with the force is not queued to run later: it
  // stays dropped when the queue moves on after the force has ended
  bg_ok[14] = 1'b0;
  pulse_promote(14, 2, 925);
  a0 = forced_ages[12];
  d0 = count_dones(12);
  pulse_force_promote(12, 12, 2, 926);
  meets++;
  check_forced_lap(12, a0, d0, 8);
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);
  bg_ok[14] = 1'b1;
  wait_quiet(20000);
  if (count_cmds(14, 925) != 1) fail("promotion of page 925 did not run");
  if (count_cmds(12, 926) != 0) fail("promotion requested with its partition's force ran later");

  // once the force has ended, the partition's promotions run again
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);
  if (lapfail[12] || dut.u_sweep.force_q[12])
    fail("force of partition 12 not ended by a freed frame");
  pulse_promote(12, 2, 921);
  wait_quiet(20000);
  if (count_cmds(12, 921) != 1) fail("promotion after the force did not run");
  last = '0;
  foreach (dones_seen[i]) if (dones_seen[i].pg.page == 921) last = dones_seen[i];
  if (last.kind != MovePromote || last.status != MvCommitted)
    fail("promotion after the force not committed");
  if (!get_desc(key(2'd2, PageIdxW'(921))).tier) fail("page 921 not promoted after the force");
  if (force_promote_meets != meets)
    fail($sformatf("%0d of %0d forces met a promotion", force_promote_meets, meets));
  drain();
endtask

// ==========================================================================
// Ring fill and spill errors
// ==========================================================================
task automatic t_ring_err();
  age_mode = AgeStale;
  set_ring(7, 300);
  fail_spill_at = 1;
  fail_fill_at  = 2;
  for (int i = 0; i < 120; i++)
    app_q.push_back('{part: 4'd7, region: 2'd0, page: PageIdxW'(500 + i)});
  wait_apps();
  step(500);
  set_marks(7, 0, 0);
  used[7] = 1;
  wait_idle_ring(7, 60000);
  if (ring_errs.size() != 2) fail("errors not injected");
  if (lost_entries == 0) fail("no entry lost");
  step(20);
  if (errs_seen.size() != 2) fail($sformatf("%0d errors logged", errs_seen.size()));
  foreach (errs_seen[i]) begin
    if (errs_seen[i].code != ErrRing || errs_seen[i].part != 7) fail("wrong error report");
    if (errs_seen[i].addr != HostAddrW'(ring_errs[0].addr) &&
          errs_seen[i].addr != HostAddrW'(ring_errs[1].addr))
      fail($sformatf("error address %h not a failed line", errs_seen[i].addr));
  end
  drain();
endtask

// ==========================================================================
// Region hold: entries kept, no look-up and no move on the held region
// ==========================================================================
function automatic int count_region_ages(input int r, input int p);
  int n = 0;
  foreach (ops_seen[i]) if (ops_seen[i].op == LopAge && ops_seen[i].region == r &&
                            ops_seen[i].part == p) n++;
  return n;
endfunction

function automatic int count_region_cmds(input int r);
  int n = 0;
  foreach (cmds_seen[i]) if (cmds_seen[i].pg.region == r) n++;
  return n;
endfunction

task automatic t_region_hold();
  int n;
  int pages_held = 0;
  int promotions = 0;
  int a0;
  // partition 11: pages of held region 1 between pages of region 2, all cold
  // and compressible, and packed pages of region 1 raised for promotion
  region_hold[1] = 1'b1;
  step(2);
  for (int i = 0; i < 12; i++) add_page(11, (i % 2 == 0) ? 1 : 2, 800 + i, 0, 1);
  for (int i = 0; i < 3; i++) add_packed(11, 1, 820 + i);
  frames_left[11] = 3;
  wait_apps();
  set_marks(11, 0, 0);
  for (int i = 0; i < 3; i++) pulse_promote(11, 1, 820 + i);
  n = 0;
  while (used[11] != 6 || count_dones(11) != 6 || held_passes < 60) begin
    step();
    if (busy[1]) fail("held region busy with no look-up or move on it");
    if (++n > 100000) fail("region 2 not demoted beside the held region");
  end
  if (count_region_ages(1, 11) != 0) fail("look-up of a held region");
  if (count_region_cmds(1) != 0) fail("move of a held region");
  if (dut.u_promo.valid_q != '0) fail("promotion of a held region still queued");

  // the sweep stops at the watermark with the held entries all in the ring
  set_marks(11, 100, 100);
  step(20);
  wait_quiet(20000);
  if (dut.u_ring.count_o[11] != 6 || ref_live(11) != 6)
    fail($sformatf("held ring holds %0d entries, reference %0d", dut.u_ring.count_o[11],
                   ref_live(11)));
  foreach (ring_ref[11][i]) if (!ring_ref[11][i].lost && ring_ref[11][i].pg.region == 1)
    pages_held++;
  if (pages_held != 6) fail($sformatf("%0d entries of the held region in the ring", pages_held));

  // partition 13: a forced lap over held entries ends with no lapfail and the
  // force stays on until the hold ends
  for (int i = 0; i < 6; i++) add_page(13, 1, 840 + i, 5, 2);
  wait_apps();
  step(20);
  a0 = held_passes;
  pulse_force(13);
  n = 0;
  while (held_passes - a0 < 30) begin
    step();
    if (lapfail[13]) fail("lapfail after a lap over a held region");
    if (++n > 60000) fail("forced lap over a held region did not run");
  end
  if (forced_ages[13] != 0) fail("forced look-up of a held region");

  // release: the held pages are looked up and demoted, the promotion runs
  region_hold[1] = 1'b0;
  set_marks(11, 0, 0);
  pulse_promote(11, 1, 820);
  n = 0;
  while (!lapfail[13]) begin
    step();
    if (++n > 60000) fail("lap of partition 13 never failed after the hold");
  end
  if (forced_ages[13] < 6)
    fail($sformatf("lapfail of partition 13 after %0d forced look-ups", forced_ages[13]));
  n = 0;
  while (used[11] != 0 || !tier_idle()) begin
    step();
    if (++n > 100000) fail("held pages not demoted after the hold");
  end
  for (int i = 0; i < 12; i += 2)
    if (count_ages(1, 800 + i) == 0) fail($sformatf("page %0d not looked up after the hold", 800 + i));
  foreach (cmds_seen[i]) if (cmds_seen[i].kind == MovePromote) promotions++;
  if (promotions != 1 || count_cmds(11, 820) == 0) fail("promotion after the hold missing");
  $display("region hold: %0d entries passed, %0d commands withdrawn", held_passes, held_cancels);
  drain();
endtask

// ==========================================================================
// Everything at once
// ==========================================================================
task automatic t_random();
  int next_page = 3000;
  int sizes[NumPart];
  int packed_pages[$];
  int hold_left = 0;
  lane_ready_pct = 50;
  for (int p = 0; p < NumPart; p++) begin
    sizes[p] = rnd(20, 200);
    set_ring(p, sizes[p]);
    frames_left[p] = rnd(0, 8);
  end
  for (int it = 0; it < 30000; it++) begin
    int p = rnd(0, NumPart - 1);
    int what = rnd(0, 99);
    if (what < 30) begin
      if (ring_ref[p].size() + 6 < sizes[p] && used[p] + 6 < sizes[p] && app_q.size() < 4)
        add_page(p, rnd(0, 3), next_page++, rnd(0, 4), rnd(0, 2));
    end else if (what < 36) begin
      int high = rnd(0, 40);
      set_marks(p, high, rnd(0, high));
    end else if (what < 37) begin
      if (rnd(0, 1) == 0) pulse_force(p);
      else pulse_retry(p);
    end else if (what < 40) begin
      int pg = next_page++;
      add_packed(p, 1, pg);
      pulse_promote(p, 1, pg);
      if (rnd(0, 1) == 0) pulse_promote(p, 1, pg);
    end else if (what < 41) begin
      bg_ok[p] = ~bg_ok[p];
    end else if (what < 42) begin
      frames_left[p] = rnd(0, 4);
      frame_valid_tb[p] = rnd(0, 3) == 0;
    end else if (what < 43) begin
      mdc_ready_pct  = rnd(20, 100);
      lane_ready_pct = rnd(20, 100);
    end else if (what < 44 && hold_left == 0 && rnd(0, 3) == 0) begin
      // a region commit holds one region for a while
      region_hold[rnd(0, 3)] = 1'b1;
      hold_left = rnd(20, 600);
    end
    if (hold_left != 0 && --hold_left == 0) region_hold = '0;
    step();
  end
  bg_ok = '1;
  frame_valid_tb = '0;
  mdc_ready_pct = 70;
  lane_ready_pct = 80;
  drain();
  begin
    int st[8] = '{default: 0};
    int forced = 0;
    int total = 0;
    foreach (dones_seen[i]) st[dones_seen[i].status]++;
    for (int p = 0; p < NumPart; p++) begin
      forced += forced_ages[p];
      total += ages[p];
    end
    $display("random: %0d look-ups (%0d forced), %0d lapfails, %0d fills, %0d spills", total,
             forced, lapfails, ring_fills, ring_spills);
    $display("random: moves committed %0d busy %0d skipped %0d nospace %0d aborted %0d",
             st[MvCommitted], st[MvBusy], st[MvSkipped], st[MvNoSpace], st[MvAborted]);
    $display("random: %0d held entries passed, %0d commands withdrawn for a hold", held_passes,
             held_cancels);
    if (lapfails == 0 || forced == 0 || st[MvCommitted] == 0 || st[MvSkipped] == 0 ||
        held_passes == 0)
      fail("random run missed a case");
  end
endtask

// ==========================================================================
// Refusal judged by a lap that began after the force
// ==========================================================================
// A failed lap leaves lapfail set. The pages then become compressible and a
// new force starts a lap that frees a frame. A write that parked with that
// force may be refused only by a lap that began after it parked.
task automatic t_lapfail_fresh();
  int a0;
  int n;
  for (int i = 0; i < 6; i++) add_page(10, 0, 220 + i, 5, 2);
  wait_apps();
  step(20);
  pulse_force(10);
  n = 0;
  while (!lapfail[10]) begin
    step();
    if (++n > 60000) fail("first lap never failed");
  end
  wait_quiet(20000);

  // host writes made every page compressible since the failed lap
  for (int i = 0; i < 6; i++) begin
    longint k = key(RegionW'(0), PageIdxW'(220 + i));
    svr_desc_t d = get_desc(k);
    for (int l = 0; l < PageLines; l++) d.cls[l] = 4'd1;
    desc_m[k] = d;
  end
  step(5000);

  a0 = forced_ages[10];
  pulse_force(10);
  step(3);
  n = 0;
  while (used[10] == 6) begin
    if (lapfail[10])
      fail($sformatf(
           "lapfail of an earlier lap shown %0d cycles into a new forced lap, after %0d look-ups",
           n + 3,
           forced_ages[10] - a0
           ));
    step();
    if (++n > 60000) fail("forced lap over compressible pages freed no frame");
  end
  drain();
endtask

// ==========================================================================
// One partition without tokens and the forced sweep of another
// ==========================================================================
// Partition 2 runs out of background tokens while its demotion waits for the
// engine. Partition 3 is forced and must still finish its lap.
task automatic t_dem_tokens();
  int a0;
  int n;
  for (int i = 0; i < 4; i++) add_page(2, 1, 240 + i, 0, 1);
  for (int i = 0; i < 6; i++) add_page(3, 2, 260 + i, 5, 2);
  wait_apps();
  step(20);
  set_marks(2, 0, 0);
  n = 0;
  while (!(dut.u_sweep.state_q == SweepWait && dut.u_sweep.part_q == PartW'(2))) begin
    step();
    if (++n > 20000) fail("no look-up of partition 2");
  end
  bg_ok[2] = 1'b0;
  n = 0;
  while (dut.u_sweep.dem_q != DemPend) begin
    step();
    if (++n > 20000) fail("partition 2 found nothing to demote");
  end

  a0 = forced_ages[3];
  pulse_force(3);
  n = 0;
  while (forced_ages[3] - a0 < 6 || !lapfail[3]) begin
    step();
    if (++n > 20000)
      fail($sformatf(
           "forced lap of partition 3 stalled after %0d of 6 look-ups behind partition 2",
           forced_ages[3] - a0
           ));
  end
  bg_ok[2] = 1'b1;
  drain();
endtask

// ==========================================================================
// Retries and new parkings during a forced lap
// ==========================================================================
// Retries of parked writes neither prolong a lap nor start one under
// lapfail. A write that parks during a lap is judged by the next lap.
task automatic t_lap_park();
  int a0;
  int n;
  for (int i = 0; i < 10; i++) add_page(11, 1, 280 + i, 5, 2);
  wait_apps();
  step(20);

  a0 = forced_ages[11];
  pulse_force(11);
  n = 0;
  while (!lapfail[11]) begin
    if (n % 50 == 25) pulse_retry(11);
    else step();
    if (++n > 60000) fail("lap with retries never failed");
  end
  if (forced_ages[11] - a0 != 10)
    fail($sformatf("lapfail after %0d of 10 forced look-ups with retries", forced_ages[11] - a0));

  a0 = forced_ages[11];
  for (int k = 0; k < 5; k++) begin
    pulse_retry(11);
    step(rnd(1, 200));
  end
  if (!lapfail[11]) fail("a retry cleared lapfail");
  if (forced_ages[11] != a0) fail("a retry under lapfail started a lap");

  pulse_force(11);
  n = 0;
  while (forced_ages[11] - a0 < 3) begin
    step();
    if (lapfail[11]) fail("lapfail shown in a lap begun by a new parking");
    if (++n > 60000) fail("no lap after a new parking under lapfail");
  end
  pulse_force(11);
  n = 0;
  while (!lapfail[11]) begin
    step();
    if (++n > 60000) fail("laps after a parking in the middle of a lap never failed");
  end
  if (forced_ages[11] - a0 != 20)
    fail($sformatf(
         "lapfail after %0d forced look-ups, a parking in the middle of a lap needs 20",
         forced_ages[11] - a0
         ));
  drain();
endtask

// ==========================================================================
// Lap pulses to svr_hif
// ==========================================================================
task automatic wait_lap_fail(input int p, input int limit, input string what);
  int n = 0;
  while (!lap_fail[p]) begin
    step();
    if (++n > limit) fail(what);
  end
endtask

task automatic t_lap_pulses();
  int a0;
  int s0;
  int f0;
  int n;

  // partition 5: nothing can be demoted, one lap starts and fails
  for (int i = 0; i < 12; i++) add_page(5, 0, 100 + i, 5, 2);
  wait_apps();
  step(20);
  s0 = lap_starts[5];
  f0 = lap_fails[5];
  a0 = forced_ages[5];
  pulse_force(5);
  wait_lap_fail(5, 60000, "lap of partition 5 never failed");
  if (lap_starts[5] - s0 != 1) fail($sformatf("%0d lap starts for one lap", lap_starts[5] - s0));
  if (forced_ages[5] - a0 != 12)
    fail($sformatf("lap_fail after %0d of 12 forced look-ups", forced_ages[5] - a0));
  if (!lapfail[5]) fail("lapfail not set with the lap_fail pulse");
  step(2000);
  if (lap_starts[5] - s0 != 1 || lap_fails[5] - f0 != 1) fail("lap pulses after the lap ended");
  freed_q.push_back(5);
  while (freed_q.size() != 0) step();
  step(2);

  // partition 6: a write parks in the middle of the lap. The lap still fails
  // for the writes parked before it, lapfail waits, and the next lap begins
  // at once and fails as well.
  for (int i = 0; i < 12; i++) add_page(6, 1, 120 + i, 5, 2);
  wait_apps();
  step(20);
  s0 = lap_starts[6];
  a0 = forced_ages[6];
  pulse_force(6);
  n = 0;
  while (forced_ages[6] - a0 < 5) begin
    step();
    if (++n > 60000) fail("lap of partition 6 did not run");
  end
  pulse_force(6);
  wait_lap_fail(6, 60000, "first lap of partition 6 never failed");
  if (lapfail[6]) fail("lapfail set by a lap during which a write parked");
  if (forced_ages[6] - a0 != 12) fail("first lap of partition 6 ended early");
  step(3);
  if (lap_starts[6] - s0 != 2) fail("no second lap after a parking in the middle of a lap");
  wait_lap_fail(6, 60000, "second lap of partition 6 never failed");
  if (forced_ages[6] - a0 != 24) fail("second lap of partition 6 ended early");
  step(2);
  if (!lapfail[6]) fail("lapfail not set by the second lap");
  freed_q.push_back(6);
  while (freed_q.size() != 0) step();
  step(2);

  // partition 7: one page demotes, so the lap frees a frame and does not fail
  for (int i = 0; i < 8; i++) add_page(7, 2, 140 + i, 5, i == 5 ? 1 : 2);
  wait_apps();
  step(20);
  s0 = lap_starts[7];
  f0 = lap_fails[7];
  pulse_force(7);
  n = 0;
  while (used[7] == 8 || !tier_idle()) begin
    step();
    if (++n > 60000) fail("forced demotion of partition 7 did not commit");
  end
  step(3000);
  if (lap_starts[7] - s0 != 1 || lap_fails[7] != f0) fail("lap that freed a frame failed");

  // partition 8: a lap over a held region proves nothing and another
  // follows; once the hold ends a lap fails
  region_hold[3] = 1'b1;
  for (int i = 0; i < 6; i++) add_page(8, 3, 160 + i, 5, 2);
  wait_apps();
  step(20);
  s0 = lap_starts[8];
  f0 = lap_fails[8];
  pulse_force(8);
  n = 0;
  while (lap_starts[8] - s0 < 4) begin
    step();
    if (++n > 60000) fail("laps over a held region did not repeat");
  end
  if (lap_fails[8] != f0) fail("lap_fail after a lap over a held region");
  region_hold[3] = 1'b0;
  wait_lap_fail(8, 60000, "lap of partition 8 never failed after the hold");
  freed_q.push_back(8);
  while (freed_q.size() != 0) step();
  step(2);
  drain();
endtask

// ==========================================================================
// A demotion waits for its owner's tokens, and gives way to another's
// ==========================================================================
// The bucket empties while a look-up of p is offered, two cycles or more
// before its answer can reach the demotion register
task automatic wait_dem_pend(input int p);
  int n = 0;
  while (!(dut.u_sweep.state_q == SweepAge && dut.u_sweep.part_q == PartW'(p))) begin
    step();
    if (++n > 20000) fail($sformatf("no look-up of partition %0d", p));
  end
  bg_ok[p] = 1'b0;
  n = 0;
  while (!(dut.u_sweep.dem_q == DemPend && dut.u_sweep.dem_pg_q.part == PartW'(p))) begin
    step();
    if (++n > 20000) fail($sformatf("partition %0d found nothing to demote", p));
  end
endtask

task automatic t_dem_wait();
  int n;
  int s0;
  int f0;
  int c0;
  int page;
  int gave_back = 0;

  // partition 2: a demotion waits 5,000 cycles for tokens, with a forced
  // lap of its own open, and then runs without being looked up again
  for (int i = 0; i < 4; i++) add_page(2, 1, 240 + i, 0, 1);
  wait_apps();
  step(20);
  set_marks(2, 0, 0);
  wait_dem_pend(2);
  page = int'(dut.u_sweep.dem_pg_q.page);
  c0 = count_cmds(2, -1);
  s0 = lap_starts[2];
  f0 = lap_fails[2];
  pulse_force(2);
  for (int c = 0; c < 5000; c++) begin
    step();
    if (dut.u_sweep.dem_q != DemPend || int'(dut.u_sweep.dem_pg_q.page) != page)
      fail("demotion without tokens did not wait");
  end
  if (count_cmds(2, -1) != c0) fail("demotion started without tokens");
  if (lap_starts[2] - s0 != 1 || lap_fails[2] != f0) fail("lap ended while its demotion waited");
  if (!dut.u_sweep.lap_active_q[2]) fail("lap of partition 2 not open while its demotion waits");
  bg_ok[2] = 1'b1;
  n = 0;
  while (get_desc(key(2'd1, PageIdxW'(page))).tier) begin
    step();
    if (++n > 20000) fail("waiting demotion did not run once tokens came");
  end
  if (count_ages(1, page) != 1) fail("waiting demotion was looked up again");
  n = 0;
  while (used[2] != 0 || !tier_idle()) begin
    step();
    if (++n > 60000) fail("pages of partition 2 not demoted");
  end
  if (lap_fails[2] != f0) fail("lap that demoted pages failed");

  // partition 2 waits again; the forced lap of partition 3 finds a page to
  // demote, and the waiting demotion goes back to the ring in the next cycle
  for (int i = 0; i < 4; i++) add_page(2, 1, 250 + i, 0, 1);
  for (int i = 0; i < 6; i++) add_page(3, 2, 260 + i, 5, 2);
  wait_apps();
  step(20);
  wait_dem_pend(2);
  page = int'(dut.u_sweep.dem_pg_q.page);
  f0 = lap_fails[3];
  pulse_force(3);
  n = 0;
  while (lap_fails[3] == f0) begin
    if (dut.u_sweep.state_q == SweepAct && dut.u_sweep.status_q == EngDemote &&
        dut.u_sweep.part_q == PartW'(3) && dut.u_sweep.dem_q == DemPend &&
        dut.u_sweep.dem_pg_q.part == PartW'(2)) begin
      step();
      if (dut.u_sweep.dem_q != DemBack) fail("waiting demotion did not give way");
      gave_back++;
    end else begin
      step();
    end
    if (++n > 60000) fail("forced lap of partition 3 did not fail beside the wait");
  end
  if (gave_back == 0) fail("no demotion of partition 3 met the waiting one");
  if (forced_ages[3] < 6) fail("lap of partition 3 ended early");
  bg_ok[2] = 1'b1;
  n = 0;
  while (get_desc(key(2'd1, PageIdxW'(page))).tier) begin
    step();
    if (++n > 60000) fail("demotion given back was not retried");
  end
  freed_q.push_back(3);
  while (freed_q.size() != 0) step();
  step(2);
  drain();
endtask

// ==========================================================================
// Duration of a forced lap
// ==========================================================================
// svr_mdc takes every LopAge at once and answers within AgeAnswerMax cycles,
// and no page is demoted, so a lap of C entries of W partitions swept
// together ends within W · C · (AgeAnswerMax + 6) cycles of its start.
localparam int AgeAnswerMax = 6;

task automatic time_lap(input int p, input int pages, input int width);
  longint unsigned t0;
  int a0;
  int n = 0;
  a0 = forced_ages[p];
  while (!lap_start[p]) begin
    step();
    if (++n > 100) fail($sformatf("lap of %0d did not start", p));
  end
  t0 = cycle;
  wait_lap_fail(p, 100000, $sformatf("lap of %0d never failed", p));
  if (forced_ages[p] - a0 != pages)
    fail($sformatf("lap of %0d made %0d of %0d look-ups", p, forced_ages[p] - a0, pages));
  $display("lap bound: partition %0d, %0d entries, %0d swept: %0d cycles, bound %0d", p, pages,
           width, cycle - t0, width * pages * (AgeAnswerMax + 6));
  if (cycle - t0 > longint'(width * pages * (AgeAnswerMax + 6)))
    fail($sformatf("lap of %0d took %0d cycles", p, cycle - t0));
endtask

task automatic t_lap_bound();
  age_mode = AgeKeep;
  mdc_ready_pct = 100;
  for (int i = 0; i < 20; i++) add_page(9, 0, 400 + i, 5, 2);
  for (int i = 0; i < 100; i++) add_page(10, 1, 500 + i, 5, 2);
  wait_apps();
  step(500);

  // one partition, its ring on chip and then in DRAM
  fork
    pulse_force(9);
    time_lap(9, 20, 1);
  join
  freed_q.push_back(9);
  while (freed_q.size() != 0) step();
  step(20);
  fork
    pulse_force(10);
    time_lap(10, 100, 1);
  join
  freed_q.push_back(10);
  while (freed_q.size() != 0) step();
  step(20);

  // two partitions forced together
  fork
    pulse_force(9);
    pulse_force(10);
    time_lap(9, 20, 2);
    time_lap(10, 100, 2);
  join
  freed_q.push_back(9);
  freed_q.push_back(10);
  while (freed_q.size() != 0) step();
  step(2);
  mdc_ready_pct = 70;
  drain();
endtask

// ==========================================================================
// A demotion that the engine hands back short of tokens waits again
// ==========================================================================
task automatic t_dem_short();
  int n;
  int page;
  int c0;
  int d0;
  int f0;
  int ring0;
  // one cold page among hot ones, so no other demotion meets the waiting one
  add_page(4, 1, 270, 0, 1);
  for (int i = 1; i < 4; i++) add_page(4, 1, 270 + i, 15, 1);
  wait_apps();
  step(20);
  set_marks(4, 0, 0);

  // the bucket drains between the command and the engine's check
  c0 = count_cmds(4, -1);
  n = 0;
  while (count_cmds(4, -1) == c0) begin
    step();
    if (++n > 20000) fail("no demotion of partition 4 started");
  end
  bg_ok[4] = 1'b0;
  page = int'(cmds_seen[$].pg.page);
  d0 = count_dones(4);
  f0 = lap_fails[4];
  pulse_force(4);
  n = 0;
  while (count_dones(4) == d0) begin
    step();
    if (++n > 20000) fail("engine did not end the demotion short of tokens");
  end
  if (dones_seen[$].status != MvBusy || !dones_short[$])
    fail($sformatf("demotion ended %s, short %0d, not handed back short of tokens",
                   dones_seen[$].status.name(), dones_short[$]));
  ring0 = int'(dut.u_ring.count_o[4]);
  step();
  if (dut.u_sweep.dem_q != DemPend || int'(dut.u_sweep.dem_pg_q.page) != page)
    fail($sformatf("demotion handed back short of tokens did not wait (%s, page %0d of %0d)",
                   dut.u_sweep.dem_q.name(), dut.u_sweep.dem_pg_q.page, page));

  // it waits with its lap open, is not appended again and runs once tokens
  // are back, with no second look-up
  for (int c = 0; c < 3000; c++) begin
    step();
    if (dut.u_sweep.dem_q != DemPend || int'(dut.u_sweep.dem_pg_q.page) != page)
      fail("demotion handed back short of tokens stopped waiting");
  end
  if (int'(dut.u_ring.count_o[4]) != ring0) fail("demotion handed back was appended again");
  if (!dut.u_sweep.lap_active_q[4]) fail("lap closed while its demotion waits");
  if (lap_fails[4] != f0) fail("lap failed while its demotion waits");
  bg_ok[4] = 1'b1;
  n = 0;
  while (get_desc(key(2'd1, PageIdxW'(page))).tier) begin
    step();
    if (++n > 20000) fail("demotion handed back did not run once tokens came");
  end
  if (count_ages(1, page) != 1) fail("demotion handed back was looked up again");
  if (count_cmds(4, page) != 2) fail("demotion handed back not issued exactly twice");
  wait_quiet(60000);
  if (lap_fails[4] != f0) fail("lap that demoted a page failed");
  drain();
endtask

// ==========================================================================
// Look-ups that a watermark sweep spends on each page
// ==========================================================================
// With no host traffic, a page of hotness 15 is aged in 15 laps and demoted
// at its 16th look-up, so the sweep reaches the low watermark with at most
// 16 look-ups of each page.
task automatic t_sweep_laps();
  localparam int Pages = 24;
  int n;
  int most = 0;
  set_marks(7, 16, 8);
  for (int i = 0; i < Pages; i++) add_page(7, 3, 700 + i, 15, 1);
  wait_apps();
  n = 0;
  while (need_ref[7] || !tier_idle()) begin
    step();
    if (++n > 400000) fail("sweep did not reach the low watermark");
  end
  step(50);
  if (used[7] > 8) fail($sformatf("sweep stopped at %0d frames", used[7]));
  for (int i = 0; i < Pages; i++) begin
    if (count_ages(3, 700 + i) > most) most = count_ages(3, 700 + i);
    if (count_ages(3, 700 + i) > 16)
      fail($sformatf("page %0d looked up %0d times", 700 + i, count_ages(3, 700 + i)));
    if (!get_desc(key(2'd3, PageIdxW'(700 + i))).tier && count_ages(3, 700 + i) != 16)
      fail($sformatf("page %0d demoted at look-up %0d", 700 + i, count_ages(3, 700 + i)));
  end
  $display("sweep laps: %0d frames left, at most %0d look-ups of a page", used[7], most);
  drain();
endtask

// ==========================================================================
// Laps over a held region, and the lap after the hold
// ==========================================================================
// Each lap over held entries is followed at once by another, within the lap
// bound, and the first lap that begins after the hold ends fails within two
// lap durations of the release.
task automatic t_hold_bound();
  localparam int Pages = 30;
  longint unsigned bound;
  longint unsigned t0;
  longint unsigned t_release;
  int n;
  int a0;
  age_mode = AgeKeep;
  mdc_ready_pct = 100;
  bound = longint'(Pages * (AgeAnswerMax + 6));
  region_hold[1] = 1'b1;
  step(2);
  for (int i = 0; i < Pages; i++) add_page(12, 1, 600 + i, 5, 2);
  wait_apps();
  step(500);

  fork
    pulse_force(12);
    begin
      for (int lap = 0; lap < 4; lap++) begin
        n = 0;
        while (!lap_start[12]) begin
          step();
          if (lap_fail[12]) fail("lap over a held region failed");
          if (++n > 100000) fail($sformatf("lap %0d over the held region did not start", lap));
        end
        if (lap > 0) begin
          $display("hold bound: lap over %0d held entries took %0d cycles, bound %0d", Pages,
                   cycle - t0, bound);
          if (cycle - t0 > bound) fail($sformatf("lap over held entries took %0d cycles",
                                                 cycle - t0));
        end
        t0 = cycle;
        step();
      end
    end
  join
  if (forced_ages[12] != 0) fail("forced look-up of a held region");

  // release in the middle of a lap
  step(rnd(1, Pages * 4));
  region_hold[1] = 1'b0;
  t_release = cycle;
  a0 = forced_ages[12];
  n = 0;
  while (!lap_fail[12]) begin
    if (lap_start[12]) a0 = forced_ages[12];
    step();
    if (++n > 100000) fail("lap after the hold never failed");
  end
  $display("hold bound: lap failed %0d cycles after the release, bound %0d", cycle - t_release,
           2 * bound);
  if (cycle - t_release > 2 * bound)
    fail($sformatf("lap failed %0d cycles after the release", cycle - t_release));
  if (forced_ages[12] - a0 != Pages)
    fail($sformatf("failed lap after the hold made %0d of %0d look-ups", forced_ages[12] - a0,
                   Pages));
  freed_q.push_back(12);
  while (freed_q.size() != 0) step();
  step(2);
  mdc_ready_pct = 70;
  drain();
endtask

// ==========================================================================
// A region commit discards the region's queued promotions (R4-3)
// ==========================================================================
task automatic t_promo_discard();
  int n;
  for (int i = 0; i < 3; i++) add_packed(6, 1, 300 + i);
  for (int i = 0; i < 2; i++) add_packed(6, 2, 310 + i);
  frames_left[6] = 10;
  bg_ok[6] = 1'b0;
  step(3);
  pulse_promote(6, 1, 300);
  pulse_promote(6, 2, 310);
  pulse_promote(6, 1, 301);
  pulse_promote(6, 2, 311);
  step(5);
  if (eng_idle) fail("engine idle with promotions queued");

  // the commit of region 1, and a promotion of region 1 during it
  region_hold[1] = 1'b1;
  step(4);
  pulse_promote(6, 1, 302);
  step(4);
  region_hold[1] = 1'b0;
  step(2);
  bg_ok[6] = 1'b1;
  wait_quiet(20000);
  if (count_cmds(6, 300) != 0 || count_cmds(6, 301) != 0 || count_cmds(6, 302) != 0)
    fail("promotion of a committed region started");
  if (count_cmds(6, 310) != 1 || count_cmds(6, 311) != 1)
    fail("promotion of another region lost to a commit");
  if (cmd_index(cmds_seen, 0, MovePromote, 6, 310) > cmd_index(cmds_seen, 0, MovePromote, 6, 311))
    fail("promotions out of order after a discard");
  n = 0;
  while (!eng_idle) begin
    step();
    if (++n > 100) fail("engine not idle after the promotions");
  end

  // the region takes promotions again after its commit
  pulse_promote(6, 1, 300);
  wait_quiet(20000);
  if (count_cmds(6, 300) != 1) fail("promotion after the commit did not run");
  drain();
endtask

// ==========================================================================
// Idle status
// ==========================================================================
task automatic t_idle();
  int n;
  step(10);
  if (sweep_idle != '1 || force_idle != '1 || !eng_idle) fail("status not idle at rest");

  // the sweep of partition 0 runs above its high watermark until the low one
  set_marks(0, 4, 2);
  for (int i = 0; i < 8; i++) add_page(0, 0, 20 + i, 0, 1);
  wait_apps();
  step(3);
  if (sweep_idle[0]) fail("sweep of partition 0 idle above its watermark");
  n = 0;
  while (used[0] > 2 || !tier_idle()) begin
    step();
    if (++n > 60000) fail("sweep of partition 0 did not reach its low watermark");
  end
  step(2);
  if (!sweep_idle[0]) fail("sweep of partition 0 not idle at its low watermark");

  // a promotion waiting for tokens keeps the engine busy (R4-5)
  add_packed(6, 1, 330);
  frames_left[6] = 1;
  bg_ok[6] = 1'b0;
  step(3);
  pulse_promote(6, 1, 330);
  for (int c = 0; c < 1000; c++) begin
    step();
    if (c > 2 && eng_idle) fail("engine idle while a promotion waits for tokens");
  end
  bg_ok[6] = 1'b1;
  n = 0;
  while (!eng_idle) begin
    step();
    if (++n > 20000) fail("engine not idle after the promotion");
  end
  if (count_cmds(6, 330) != 1) fail("promotion did not run");

  // a forced lap of partition 5 shows until it ends
  for (int i = 0; i < 6; i++) add_page(5, 2, 340 + i, 5, 2);
  wait_apps();
  step(20);
  pulse_force(5);
  step(2);
  if (force_idle[5] || sweep_idle[5]) fail("forced lap of partition 5 shown idle");
  wait_lap_fail(5, 60000, "lap of partition 5 never failed");
  step(3);
  if (!force_idle[5]) fail("force of partition 5 shown after its lap failed");
  freed_q.push_back(5);
  while (freed_q.size() != 0) step();
  step(2);
  drain();
endtask

// ==========================================================================
// Frame waiters on a partition's list hold its promotions back (R4-2)
// ==========================================================================
task automatic t_promo_waiter();
  int n;
  for (int i = 0; i < 4; i++) add_packed(9, 1, 400 + i);
  add_packed(10, 1, 410);
  add_packed(10, 1, 411);
  frames_left[9]  = 4;
  frames_left[10] = 4;
  step(3);

  // a promotion raised while the list has a waiter is dropped
  frame_wait[9] = 1'b1;
  step(2);
  pulse_promote(9, 1, 400);
  pulse_promote(10, 1, 410);
  wait_quiet(20000);
  if (count_cmds(9, 400) != 0) fail("promotion started with a frame waiter on its list");
  if (count_cmds(10, 410) != 1 || !get_desc(key(2'd1, PageIdxW'(410))).tier)
    fail("promotion of another partition held back by the waiter");
  if (frames_left[9] != 4) fail("frame of a partition with a waiter taken");

  // a queued promotion is dropped when a waiter appears
  frame_wait[9] = 1'b0;
  bg_ok[9] = 1'b0;
  step(3);
  pulse_promote(9, 1, 401);
  step(10);
  if (dut.u_promo.valid_q == '0) fail("promotion without tokens not queued");
  frame_wait[9] = 1'b1;
  step(3);
  bg_ok[9] = 1'b1;
  wait_quiet(20000);
  if (count_cmds(9, 401) != 0) fail("queued promotion started after a waiter appeared");
  if (dut.u_promo.valid_q != '0) fail("promotion of a partition with a waiter still queued");

  // a promotion in the command register behind a running move is withdrawn
  frame_wait[9] = 1'b0;
  step(2);
  pulse_promote(10, 1, 411);
  pulse_promote(9, 1, 402);
  n = 0;
  while (!(dut.cmd_valid_q && dut.cmd_q.pg.page == 402 && dut.run_valid_q)) begin
    step();
    if (++n > 2000) fail("promotion of page 402 not waiting for the engine");
  end
  frame_wait[9] = 1'b1;
  step();
  if (dut.cmd_valid_q) fail("promotion kept in the command register with a waiter");
  wait_quiet(20000);
  if (count_cmds(9, 402) != 0) fail("withdrawn promotion started");
  if (count_cmds(10, 411) != 1) fail("running promotion of partition 10 lost");
  if (frames_left[9] != 4) fail("frame of a partition with a waiter taken");

  // once the list has no waiter, promotions of the partition run again
  frame_wait[9] = 1'b0;
  step(2);
  pulse_promote(9, 1, 403);
  wait_quiet(20000);
  if (count_cmds(9, 403) != 1 || !get_desc(key(2'd1, PageIdxW'(403))).tier)
    fail("promotion after the waiter left did not run");
  if (frames_left[9] != 3) fail("promotion after the waiter left took no frame");
  drain();
endtask


// ==========================================================================
// Page clears during the last demotion above the low watermark
// ==========================================================================
// A page clear keeps the frame of an uncompressed page and zeroes its
// classes. Pages cleared while the demotion that takes partition 2 to its
// low watermark is in hand must keep their frames, so the sweep still ends
// at exactly the low watermark. The page under the demotion is locked and
// is not cleared.
task automatic clear_page(input int r, input int pg);
  longint k = key(RegionW'(r), PageIdxW'(pg));
  svr_desc_t d = get_desc(k);
  d.cls = '0;
  d.hotness = '0;
  d.poison = 1'b0;
  desc_m[k] = d;
endtask

task automatic t_clear_low();
  int n = 0;
  int cleared = 0;
  free_lag = 300;
  set_marks(2, 16, 8);
  for (int i = 0; i < 20; i++) add_page(2, 1, i, 0, 1);
  wait_apps();

  // last demotion in hand
  while (!(used[2] - in_flight[2] == 9 && dut.u_sweep.dem_q != DemIdle &&
           dut.u_sweep.dem_pg_q.part == 4'd2)) begin
    step();
    if (++n > 200000) fail("the last demotion was never in hand");
  end
  for (int i = 0; i < 20; i++) begin
    longint k = key(2'd1, PageIdxW'(i));
    if (get_desc(k).tier && !(locked_m.exists(k) && locked_m[k]) &&
        PageIdxW'(i) != dut.u_sweep.dem_pg_q.page) begin
      clear_page(1, i);
      cleared++;
    end
  end
  if (cleared == 0) fail("no page left to clear");

  wait_sweep_rest(2, "sweep after the clears");
  if (used[2] != 8)
    fail($sformatf("sweep stopped at %0d frames after %0d page clears, expected 8", used[2],
                   cleared));
  step(2000);
  if (used[2] != 8)
    fail($sformatf("%0d frames after the sweep came to rest, expected 8", used[2]));
  free_lag = 0;
  drain();
endtask

// ==========================================================================
// Unforced sweep at rest when nothing it finds can be freed
// ==========================================================================
// The sweep of p must come to rest within RestLimit cycles and then stay
// idle with no look-up and no command of p, until a change wakes it.
localparam int RestLimit = 30000;
localparam int RestWatch = 5000;

task automatic wait_rest(input int p, input string what);
  int n = 0;
  while (!(sweep_idle[p] && tier_idle())) begin
    step();
    if (++n > RestLimit) fail($sformatf("%s: sweep of %0d not at rest", what, p));
  end
endtask

task automatic check_rest(input int p, input string what);
  int a;
  int c;
  step(10);
  wait_rest(p, what);
  a = ages[p];
  c = count_cmds(p, -1);
  for (int i = 0; i < RestWatch; i++) begin
    step();
    if (!sweep_idle[p]) fail($sformatf("%s: sweep of %0d left its rest", what, p));
  end
  if (ages[p] != a || count_cmds(p, -1) != c)
    fail($sformatf("%s: %0d look-ups and %0d commands of %0d at rest", what, ages[p] - a,
                   count_cmds(p, -1) - c, p));
endtask

// A change of p must bring at least one look-up of p before it rests again
task automatic check_wake(input int p, input string what);
  int a = ages[p];
  int n = 0;
  while (ages[p] == a) begin
    step();
    if (++n > RestLimit) fail($sformatf("%s: sweep of %0d did not wake", what, p));
  end
  check_rest(p, what);
endtask

task automatic set_class(input int r, input int pg, input int cls);
  longint k = key(RegionW'(r), PageIdxW'(pg));
  svr_desc_t d = get_desc(k);
  for (int i = 0; i < PageLines; i++) d.cls[i] = 4'(cls);
  desc_m[k] = d;
endtask

task automatic t_sweep_rest();
  int a;
  int c;
  int n;

  // six incompressible pages above the high watermark
  set_marks(0, 4, 2);
  for (int i = 0; i < 6; i++) add_page(0, 0, 800 + i, 0, 2);
  wait_apps();
  check_rest(0, "incompressible pages");
  if (used[0] != 6) fail($sformatf("%0d frames of partition 0, expected 6", used[0]));

  // a forced lap runs while the sweep rests and leaves it resting
  a = forced_ages[0];
  pulse_force(0);
  n = 0;
  while (!lapfail[0]) begin
    step();
    if (++n > RestLimit) fail("forced lap of a resting sweep did not fail");
  end
  if (forced_ages[0] - a != 6)
    fail($sformatf("forced lap of a resting sweep made %0d look-ups, expected 6",
                   forced_ages[0] - a));
  check_rest(0, "after a forced lap");
  if (used[0] != 6) fail($sformatf("%0d frames of partition 0 after the forced lap", used[0]));

  // quota and watermark writes wake it
  csr_part[0].chunk_quota = 27'd4096;
  check_wake(0, "chunk quota raised");
  csr_part[0].frame_rsv = 24'd1;
  check_wake(0, "frame reservation raised");
  csr_part[0].frame_high = 24'd5;
  check_wake(0, "high watermark moved");

  // a new page takes a frame and is demoted, the others stay
  add_page(0, 0, 806, 0, 1);
  wait_apps();
  check_wake(0, "new page");
  if (count_cmds(0, 806) != 1 || get_desc(key(2'd0, PageIdxW'(806))).tier)
    fail("new page not demoted");
  if (used[0] != 6) fail($sformatf("%0d frames of partition 0 after the new page", used[0]));

  // a frame freed from the partition wakes it
  free_frame(0);
  check_wake(0, "frame freed");

  // eight class-2 pages, chunks for two demotions of three chunks each
  chunk_budget = 6;
  set_marks(1, 4, 2);
  for (int i = 0; i < 8; i++) begin
    add_page(1, 1, 820 + i, 0, 1);
    set_class(1, 820 + i, 2);
  end
  wait_apps();
  check_rest(1, "no chunks");
  c = 0;
  foreach (dones_seen[i])
  if (dones_seen[i].pg.part == 1 && dones_seen[i].status == MvCommitted) c++;
  if (c != 2 || used[1] != 6)
    fail($sformatf("%0d demotions of partition 1 committed, %0d frames", c, used[1]));

  // a raised chunk quota lets two more through
  chunk_budget = 6;
  csr_part[1].chunk_quota = 27'd40;
  check_wake(1, "chunk quota raised");
  if (used[1] != 4) fail($sformatf("%0d frames of partition 1 after the raise", used[1]));
  chunk_budget = 1 << 20;
  csr_part[1].chunk_rsv = 27'd8;
  check_wake(1, "chunk reservation raised");
  if (used[1] != 2) fail($sformatf("%0d frames of partition 1 after the second raise", used[1]));

  // frames that the ring no longer names, as after a lost ring line
  set_marks(2, 4, 2);
  used[2] = 6;
  check_rest(2, "frames with no ring entry");
  set_marks(2, 4, 1);
  check_rest(2, "low watermark moved");

  drain();
endtask

// ==========================================================================
// Rest over a page whose descriptor fetch always fails
// ==========================================================================
// The failed look-up appends the page again but is no progress, so the sweep
// rests with the page still in its ring and looks it up once per lap after
// a change, and once in a forced lap.
function automatic bit ring_names(input int p, input int r, input int pg);
  foreach (ring_ref[p][i])
  if (!ring_ref[p][i].lost && ring_ref[p][i].pg.region == r && ring_ref[p][i].pg.page == pg)
    return 1'b1;
  return 1'b0;
endfunction

task automatic check_ring_kept(input int p, input int r, input int pg, input int pages,
                               input string what);
  if (ref_live(p) != pages || int'(dut.u_ring.count_o[p]) != pages)
    fail($sformatf("%s: ring %0d holds %0d entries (reference %0d), expected %0d", what, p,
                   dut.u_ring.count_o[p], ref_live(p), pages));
  if (!ring_names(p, r, pg)) fail($sformatf("%s: entry of page %0d lost", what, pg));
endtask

task automatic t_sweep_rest_fetch_err();
  localparam int P = 3;
  localparam int R = 2;
  localparam int Bad = 905;
  longint k;
  svr_desc_t d0;
  int a;
  int f;
  int n;
  int fails;

  // five incompressible pages and one compressible page whose fetch fails
  set_marks(P, 4, 2);
  for (int i = 0; i < 5; i++) add_page(P, R, 900 + i, 0, 2);
  add_page(P, R, Bad, 0, 1);
  k = key(RegionW'(R), PageIdxW'(Bad));
  fetch_err_m[k] = 1'b1;
  d0 = get_desc(k);
  wait_apps();
  check_rest(P, "failed fetch");
  if (count_ages(R, Bad) == 0) fail("page with the failed fetch never looked up");
  if (count_cmds(P, Bad) != 0 || get_desc(k) != d0) fail("page with the failed fetch changed");
  if (used[P] != 6) fail($sformatf("%0d frames of partition %0d, expected 6", used[P], P));
  check_ring_kept(P, R, Bad, 6, "at rest");

  // a watermark write wakes it for exactly one lap
  a = ages[P];
  f = count_ages(R, Bad);
  csr_part[P].frame_high = 24'd5;
  check_wake(P, "high watermark moved");
  if (ages[P] - a != 6 || count_ages(R, Bad) - f != 1)
    fail($sformatf("wake lap made %0d look-ups, %0d of the failing page; expected 6 and 1",
                   ages[P] - a, count_ages(R, Bad) - f));
  check_ring_kept(P, R, Bad, 6, "after the wake");

  // a forced lap looks the page up once more and frees nothing, so it fails
  a = forced_ages[P];
  f = count_ages(R, Bad);
  fails = lap_fails[P];
  pulse_force(P);
  n = 0;
  while (!lapfail[P]) begin
    step();
    if (++n > RestLimit) fail("forced lap over the failing page did not fail");
  end
  if (forced_ages[P] - a != 6 || count_ages(R, Bad) - f != 1)
    fail($sformatf("forced lap made %0d look-ups, %0d of the failing page; expected 6 and 1",
                   forced_ages[P] - a, count_ages(R, Bad) - f));
  step(10);
  if (lap_fails[P] != fails + 1) fail("no lap_fail pulse for the forced lap");
  check_rest(P, "after a forced lap");
  if (used[P] != 6 || get_desc(k) != d0) fail("forced lap changed the failing page");
  check_ring_kept(P, R, Bad, 6, "after the forced lap");

  // once the fetch succeeds, the next change lets the page be demoted
  fetch_err_m.delete(k);
  a = count_cmds(P, Bad);
  csr_part[P].frame_low = 24'd1;
  check_wake(P, "low watermark moved");
  if (count_cmds(P, Bad) - a != 1 || get_desc(k).tier)
    fail("page not demoted after its fetch succeeded");
  if (used[P] != 5) fail($sformatf("%0d frames of partition %0d after the demotion", used[P], P));
  if (lapfail[P]) fail("lapfail kept after a frame was freed");

  drain();
endtask

// ==========================================================================
// Low watermark above the high one
// ==========================================================================
// Frames between the two watermarks are at or below the low one, so the
// sweep never runs for them. Frames above both are freed down to exactly the
// low watermark, and a lower low watermark starts the sweep again.
function automatic int count_commits(input int p);
  int n = 0;
  foreach (dones_seen[i])
  if (dones_seen[i].pg.part == p && dones_seen[i].status == MvCommitted) n++;
  return n;
endfunction

task automatic t_sweep_low_above_high();
  localparam int P = 6;
  localparam int R = 1;

  // five compressible pages between high 2 and low 7
  set_marks(P, 2, 7);
  for (int i = 0; i < 5; i++) add_page(P, R, 700 + i, 0, 1);
  wait_apps();
  check_rest(P, "frames between the watermarks");
  if (ages[P] != 0 || count_cmds(P, -1) != 0)
    fail($sformatf("%0d look-ups and %0d commands between the watermarks", ages[P],
                   count_cmds(P, -1)));
  if (used[P] != 5) fail($sformatf("%0d frames between the watermarks, expected 5", used[P]));
  if (int'(dut.u_ring.count_o[P]) != 5)
    fail($sformatf("ring %0d holds %0d entries, expected 5", P, dut.u_ring.count_o[P]));

  // four more pages, freed back to the low watermark while frees still lag
  free_lag = 300;
  for (int i = 5; i < 9; i++) add_page(P, R, 700 + i, 0, 1);
  wait_apps();
  step(10);
  wait_sweep_rest(P, "sweep above the low watermark");
  if (used[P] != 7) fail($sformatf("sweep stopped at %0d frames, expected 7", used[P]));
  if (count_commits(P) != 2)
    fail($sformatf("%0d demotions above the low watermark committed, expected 2",
                   count_commits(P)));
  check_rest(P, "at the low watermark");
  if (used[P] != 7) fail($sformatf("%0d frames at rest, expected 7", used[P]));

  // a lower low watermark wakes the sweep, which frees down to it
  csr_part[P].frame_low = 24'd4;
  check_wake(P, "low watermark lowered");
  wait_sweep_rest(P, "sweep to the lowered watermark");
  if (used[P] != 4) fail($sformatf("sweep stopped at %0d frames, expected 4", used[P]));
  check_rest(P, "at the lowered watermark");

  free_lag = 0;
  drain();
endtask

// ==========================================================================
// Fill answers back to back, beside other answers and at the pops
// ==========================================================================
// Three rings longer than their on-chip lines go round under the sweep. Read
// answers are held back and released in bursts, so that fills of several
// rings come back in successive cycles, and answers of other sources share
// the bus. Every pop is checked against the reference, and the run must
// reach each case at the ring's answer register.
bit fill_bursts;

task automatic show_fill_counts();
  $display("fill answers: %0d fills, %0d answers of other sources", ring_fills, foreign_answers);
  $display("fill answers: %0d back to back, %0d at a pop, %0d to an empty head",
           fill_back_to_back, fill_at_pop, fill_to_empty_head);
  $display("fill answers: %0d beside another source, %0d refilled at once", fill_by_foreign,
           fill_then_refill);
endtask

task automatic t_fill_answers();
  int sizes[3] = '{200, 131, 97};
  int next_page = 4000;
  int total;
  int n;
  age_mode = AgeKeep;
  mdc_ready_pct = 100;
  lane_ready_pct = 100;
  dram_lat_min = 2;
  dram_lat_max = 150;
  for (int k = 0; k < 3; k++) begin
    set_ring(k, sizes[k]);
    for (int i = 0; i < sizes[k] - 10; i++)
    app_q.push_back('{part: PartW'(k), region: RegionW'(i % 4), page: PageIdxW'(next_page++)});
  end
  wait_apps();
  step(200);

  foreign_pct = 20;
  fill_bursts = 1'b1;
  fork
    while (fill_bursts) begin
      dram_rd_hold = 1'b1;
      step(rnd(0, 40));
      dram_rd_hold = 1'b0;
      step(rnd(1, 30));
    end
  join_none
  for (int k = 0; k < 3; k++) begin
    set_marks(k, 0, 0);
    used[k] = 1;
  end
  n = 0;
  forever begin
    total = 0;
    for (int k = 0; k < 3; k++) total += int'(ages[k]);
    if (total >= 3000 && fill_back_to_back >= 20 && fill_at_pop >= 20 &&
        fill_to_empty_head >= 20 && fill_by_foreign >= 20 && fill_then_refill >= 20)
      break;
    step();
    if (++n > 200000) begin
      show_fill_counts();
      fail($sformatf("fill cases not reached in %0d look-ups", total));
    end
  end
  fill_bursts = 1'b0;
  step(2);
  dram_rd_hold = 1'b0;
  foreign_pct = 0;
  show_fill_counts();
  if (errs_seen.size() != 0) fail("ring error reported with every ring access answered OKAY");
  if (lost_entries != 0) fail("ring entries lost");
  drain();
endtask

// ==========================================================================
// Region holds at every phase of look-ups and moves
// ==========================================================================
// A hold of one region rises at random, in the first cycle of a look-up of
// the region or of a move of it, or while its move command waits. It falls
// after the drain of the commit model and a few cycles more. Meanwhile the
// sweep looks up, demotes and keeps pages of all four regions, and packed
// pages are promoted.
int hold_next_page = 5000;

task automatic hold_traffic();
  int p = rnd(0, 7);
  int what = rnd(0, 99);
  if (what < 20) begin
    if (ring_ref[p].size() < 100 && used[p] < 100 && app_q.size() < 4)
      add_page(p, rnd(0, 3), hold_next_page++, rnd(0, 2), rnd(1, 2));
  end else if (what < 21) begin
    int pg = hold_next_page++;
    add_packed(p, pg % 4, pg);
    pulse_promote(p, pg % 4, pg);
    return;
  end else if (what < 24) begin
    frames_left[p] = rnd(0, 6);
  end else if (what < 25) begin
    mdc_ready_pct = rnd(30, 100);
  end
  step();
endtask

task automatic t_hold_drain();
  int r;
  int how;
  int n;
  logic seen;
  logic run_past;
  sweep_st_e state_past;
  for (int p = 0; p < 8; p++) begin
    set_marks(p, 2, 0);
    frames_left[p] = 4;
  end
  for (int round = 0; round < 300; round++) begin
    r = rnd(0, 3);
    how = rnd(0, 3);
    n = 0;
    seen = 1'b0;
    state_past = dut.u_sweep.state_q;
    run_past = dut.run_valid_q;
    while (how != 0 && !seen && n < 300) begin
      hold_traffic();
      if (how == 1) begin
        seen = dut.u_sweep.state_q == SweepAge && state_past != SweepAge &&
               dut.u_sweep.ent_q.region == RegionW'(r);
      end else if (how == 2) begin
        seen = dut.run_valid_q && !run_past && dut.run_pg_q.region == RegionW'(r);
      end else begin
        seen = dut.cmd_valid_q && dut.cmd_q.pg.region == RegionW'(r);
      end
      state_past = dut.u_sweep.state_q;
      run_past = dut.run_valid_q;
      n++;
    end
    region_hold[r] = 1'b1;
    n = 0;
    while (!drained[r]) begin
      hold_traffic();
      if (++n > 20000) fail($sformatf("region %0d never drained", r));
    end
    repeat (rnd(0, 20)) hold_traffic();
    region_hold[r] = 1'b0;
    repeat (rnd(1, 30)) hold_traffic();
  end
  $display("hold drain: %0d drains, %0d cycles waited, %0d moves done", drains, drain_waits,
           dones_seen.size());
  $display("hold drain: holds raised under %0d look-ups, %0d moves, %0d falling busy",
           hold_at_look, hold_at_move, hold_at_busy_fall);
  if (drains < 300 || drain_waits == 0 || hold_at_look < 10 || hold_at_move < 10 ||
      hold_at_busy_fall == 0)
    fail("hold cases not reached");
  drain();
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

`define SVR_TIER_TEST(NAME, CALL) \
initial begin \
  @(tests_go); \
  if (test_name == NAME) begin \
    test_known = 1'b1; \
    CALL; \
    test_over = 1'b1; \
  end \
end

`SVR_TIER_TEST("tier_ring_basic",      t_ring_basic())
`SVR_TIER_TEST("tier_ring_onchip",     t_ring_onchip())
`SVR_TIER_TEST("tier_ring_full",       t_ring_full())
`SVR_TIER_TEST("tier_ring_wrap",       t_ring_wrap())
`SVR_TIER_TEST("tier_sweep_watermark", t_sweep_watermark())
`SVR_TIER_TEST("tier_age_demote",      t_age_demote())
`SVR_TIER_TEST("tier_stale",           t_stale())
`SVR_TIER_TEST("tier_zero_free",       t_zero_free())
`SVR_TIER_TEST("tier_force_lap",       t_force_lap())
`SVR_TIER_TEST("tier_promo_dup",       t_promo_dup())
`SVR_TIER_TEST("tier_force_promote",   t_force_promote())
`SVR_TIER_TEST("tier_ring_err",        t_ring_err())
`SVR_TIER_TEST("tier_lap_count",       t_lap_count())
`SVR_TIER_TEST("tier_region_hold",     t_region_hold())
`SVR_TIER_TEST("tier_random",          t_random())
`SVR_TIER_TEST("tier_lapfail_fresh",   t_lapfail_fresh())
`SVR_TIER_TEST("tier_dem_tokens",      t_dem_tokens())
`SVR_TIER_TEST("tier_lap_park",        t_lap_park())
`SVR_TIER_TEST("tier_lap_pulses",      t_lap_pulses())
`SVR_TIER_TEST("tier_dem_wait",        t_dem_wait())
`SVR_TIER_TEST("tier_lap_bound",       t_lap_bound())
`SVR_TIER_TEST("tier_promo_discard",   t_promo_discard())
`SVR_TIER_TEST("tier_idle",            t_idle())
`SVR_TIER_TEST("tier_promo_waiter",    t_promo_waiter())
`SVR_TIER_TEST("tier_hold_bound",      t_hold_bound())
`SVR_TIER_TEST("tier_dem_short",       t_dem_short())
`SVR_TIER_TEST("tier_sweep_laps",      t_sweep_laps())
`SVR_TIER_TEST("tier_sweep_low",       t_sweep_low())
`SVR_TIER_TEST("tier_clear_low",       t_clear_low())
`SVR_TIER_TEST("tier_sweep_rest",      t_sweep_rest())
`SVR_TIER_TEST("tier_sweep_rest_fetch_err", t_sweep_rest_fetch_err())
`SVR_TIER_TEST("tier_sweep_low_above_high", t_sweep_low_above_high())
`SVR_TIER_TEST("tier_fill_answers",    t_fill_answers())
`SVR_TIER_TEST("tier_hold_drain",      t_hold_drain())
