// ============================================================================
// tb_qos_tests.svh : regulator test sequences
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic set_tok(int p, int hr, int hd, int br, int bd);
    cfg_tok[p].host_rate  = 16'(hr);
    cfg_tok[p].host_depth = 16'(hd);
    cfg_tok[p].bg_rate    = 16'(br);
    cfg_tok[p].bg_depth   = 16'(bd);
  endtask

  task automatic clear_counts();
    for (int p = 0; p < NumPart; p++) begin
      grants[p] = 0;
      grants_share[p] = 0;
      starts[p] = 0;
    end
  endtask

  // configuration and demand change between clock edges
  task automatic run(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic random_config(int p);
    case (rnd(0, 5))
      0: set_tok(p, 0, 0, 0, 0);
      1: set_tok(p, rnd(1, 2048), rnd(0, 64), rnd(0, 4000), rnd(0, 800));
      2: set_tok(p, rnd(1, 200), 0, rnd(1, 200), 0);
      3: set_tok(p, 0, rnd(1, 40), 0, rnd(1, 400));
      4: set_tok(p, rnd(1024, 65535), rnd(1, 65535), rnd(1024, 65535), rnd(160, 65535));
      default: set_tok(p, rnd(1, 512), rnd(1, 16), rnd(1, 4000), rnd(160, 640));
    endcase
    cfg_part[p].hard = rnd(0, 1);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Random configurations, changed under traffic, against the model
  task automatic test_bucket();
    p_start = 20;
    p_same = 30;
    for (int phase = 0; phase < 40; phase++) begin
      int n = rnd(1, NumPart);
      for (int k = 0; k < n; k++) random_config(rnd(0, NumPart - 1));
      for (int p = 0; p < NumPart; p++) pending[p] += rnd(0, 2000);
      run(rnd(50, 3000));
    end
  endtask

  // A hard partition alone never passes its rate plus its depth
  task automatic test_hard_cap();
    int rate = 128;
    int depth = 16;
    longint t = 40960;
    longint g0;
    longint win;
    cfg_part[0].hard = 1'b1;
    set_tok(0, rate, depth, 0, 0);
    pending[0] = 1000000;
    run(3000);
    clear_counts();
    g0 = 0;
    for (int w = 0; w < t / 1024; w++) begin
      win = grants[0];
      run(1024);
      if (grants[0] - win > rate + depth + 1)
        fail($sformatf("hard partition took %0d grants in 1,024 cycles, cap %0d", grants[0] - win, rate + depth + 1));
    end
    if (grants[0] > rate * t / 1024 + depth + 1 || grants[0] < rate * t / 1024 - 2)
      fail($sformatf("hard partition took %0d grants in %0d cycles at rate %0d", grants[0], t, rate));
    // off again: free running
    set_tok(0, 0, 0, 0, 0);
    run(2);
    clear_counts();
    run(1000);
    if (grants[0] < 999) fail("unregulated partition held");
    $display("MEASURE %s: %0d grants in %0d cycles at 128 per 1,024, depth 16", test_name, rate * t / 1024, t);
  endtask

  // Work-conserving partitions borrow idle slots and keep their minimum
  task automatic test_borrow();
    longint t = 20480;
    real frac1;
    // partition 1 alone, low rate: takes every slot
    set_tok(1, 64, 8, 0, 0);
    cfg_part[1].hard = 1'b0;
    pending[1] = 1000000;
    run(2000);
    clear_counts();
    run(int'(t));
    if (grants[1] < t - 1) fail($sformatf("lone work-conserving partition got %0d of %0d slots", grants[1], t));
    // partition 2 at 512 and partition 3 hard at 256 join, all saturating
    set_tok(2, 512, 8, 0, 0);
    set_tok(3, 256, 8, 0, 0);
    cfg_part[2].hard = 1'b0;
    cfg_part[3].hard = 1'b1;
    pending[2] = 1000000;
    pending[3] = 1000000;
    run(2000);
    clear_counts();
    run(int'(t));
    if (grants[1] + grants[2] + grants[3] < t - 1) fail("slots left idle with work-conserving demand");
    if (grants[1] < 64 * t / 1024 - 10) fail($sformatf("partition 1 got %0d, minimum %0d", grants[1], 64 * t / 1024));
    if (grants[2] < 512 * t / 1024 - 10) fail($sformatf("partition 2 got %0d, minimum %0d", grants[2], 512 * t / 1024));
    if (grants[3] > 256 * t / 1024 + 9) fail($sformatf("hard partition 3 got %0d, cap %0d", grants[3], 256 * t / 1024 + 9));
    if (grants[3] < 256 * t / 1024 - 10) fail($sformatf("hard partition 3 got %0d, minimum %0d", grants[3], 256 * t / 1024));
    // in-share grants never exceed what the rates paid for
    if (grants_share[1] > 64 * t / 1024 + 9 || grants_share[2] > 512 * t / 1024 + 9)
      fail("in-share grants above the rate");
    frac1 = real'(grants[1]) / real'(t);
    $display("MEASURE %s: shares p1 %0.3f (min 0.0625) p2 %0.3f (min 0.5) p3 %0.3f (cap 0.25)", test_name,
             frac1, real'(grants[2]) / real'(t), real'(grants[3]) / real'(t));
    // a fourth in-share partition at 128 (rates now sum to 960 per 1,024):
    // excess slots shrink, minimums stay
    set_tok(4, 128, 4, 0, 0);
    pending[4] = 1000000;
    run(2000);
    clear_counts();
    run(int'(t));
    if (grants[1] < 64 * t / 1024 - 10 || grants[2] < 512 * t / 1024 - 10 || grants[4] < 128 * t / 1024 - 10)
      fail("a minimum was missed with four partitions");
    $display("MEASURE %s: four partitions p1 %0d p2 %0d p3 %0d p4 %0d of %0d", test_name,
             grants[1], grants[2], grants[3], grants[4], t);
  endtask

  // Rate, depth and mode changed under traffic
  task automatic test_change();
    longint g;
    set_tok(5, 512, 32, 0, 0);
    cfg_part[5].hard = 1'b0;
    set_tok(6, 256, 32, 0, 0);
    cfg_part[6].hard = 1'b0;
    pending[5] = 1000000;
    pending[6] = 1000000;
    run(3000);
    for (int k = 0; k < 60; k++) begin
      case (k % 5)
        0: cfg_part[5].hard = !cfg_part[5].hard;
        1: set_tok(5, rnd(0, 1024), rnd(0, 40), 0, 0);
        2: set_tok(6, rnd(1, 1024), rnd(0, 4), 0, 0);
        3: cfg_part[6].hard = !cfg_part[6].hard;
        default: set_tok(5, 0, 0, 0, 0);
      endcase
      run(rnd(1, 600));
    end
    // hard with an empty bucket: no grant from the next cycle on
    set_tok(5, 1, 1, 0, 0);
    run(400);
    cfg_part[5].hard = 1'b1;
    run(1);
    g = grants[5];
    run(200);
    if (grants[5] > g + 1) fail("hard partition granted after its bucket ran dry");
  endtask

  // Background starts pay MoveCost; two engines may meet on one partition
  task automatic test_bg();
    longint t = 40960;
    p_start = 50;
    p_same = 60;
    for (int p = 0; p < NumPart; p++) set_tok(p, 0, 0, (p + 1) * 40, 160 * (1 + p % 3));
    set_tok(15, 0, 0, 0, 0);
    run(5000);
    clear_counts();
    run(int'(t));
    for (int p = 0; p < NumPart - 1; p++) begin
      longint cap = ((p + 1) * 40 * t / 1024 + 160 * (1 + p % 3)) / 160 + 2;
      if (starts[p] > cap) fail($sformatf("partition %0d started %0d moves, cap %0d", p, starts[p], cap));
      // a full bucket loses refill until an engine comes by, hence 90%
      if (starts[p] * 10 < (p + 1) * 40 * t / 1024 / 160 * 9 - 20) fail($sformatf("partition %0d started only %0d moves", p, starts[p]));
    end
    if (starts[15] < 100) fail("unregulated background starts held");
    $display("MEASURE %s: moves started p0 %0d p7 %0d p14 %0d p15 %0d in %0d cycles", test_name,
             starts[0], starts[7], starts[14], starts[15], t);
  endtask

  // Reset in mid-traffic, then a grant and a start in the first cycle
  task automatic test_reset();
    p_start = 30;
    for (int k = 0; k < 4; k++) begin
      for (int p = 0; p < NumPart; p++) begin
        random_config(p);
        pending[p] += rnd(0, 500);
      end
      run(rnd(100, 2000));
      rst_n = 1'b0;
      run(rnd(1, 4));
      rst_n = 1'b1;
      run(rnd(100, 2000));
    end
  endtask

  task automatic test_random();
    p_start = 25;
    p_same = 40;
    for (int phase = 0; phase < 30; phase++) begin
      for (int p = 0; p < NumPart; p++) begin
        if (rnd(0, 3) == 0) random_config(p);
        if (rnd(0, 1) == 0) pending[p] += rnd(0, 3000);
      end
      run(rnd(500, 4000));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "qos_bucket";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_part = '0;
    cfg_tok = '0;
    for (int p = 0; p < NumPart; p++) begin
      pending[p] = 0;
      last_grant[p] = 0;
    end
    clear_counts();
    disp_valid = 1'b0;
    disp_op = LopRead;
    disp_part = '0;
    start_valid = '0;
    start_part = '0;
    // a falling reset edge at time 0, so every flop sees it
    rst_n = 1'b0;
    run(4);
    rst_n = 1'b1;
    run(2);
    case (test_name)
      "qos_bucket":   test_bucket();
      "qos_hard_cap": test_hard_cap();
      "qos_borrow":   test_borrow();
      "qos_change":   test_change();
      "qos_bg":       test_bg();
      "qos_reset":    test_reset();
      "qos_random":   test_random();
      default:        fail("unknown test");
    endcase
    $display("TEST PASSED: %s", test_name);
    $finish;
  end
