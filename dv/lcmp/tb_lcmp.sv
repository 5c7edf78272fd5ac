// ============================================================================
// tb_lcmp.sv : svr_lcmp unit testbench against the reference encoder
// ============================================================================

module tb_lcmp;

  import svr_pkg::*;

  `include "svr_model_dpi.svh"
  `include "svr_line_gen.svh"

  localparam int unsigned Watchdog = 200000;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Reset is asserted by an edge, as in the chip
  initial #1 rst_n = 1'b0;

  logic                    in_valid;
  logic                    in_ready;
  svr_lop_t                in_op;
  svr_wdata_t              in_wdata;
  logic                    out_valid;
  logic                    out_ready;
  svr_cop_t                out_op;
  logic                    store_valid;
  logic       [WrTrkW-1:0] store_trk;
  svr_store_t              store;

  svr_lcmp u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .hif_lcmp_valid_i       (in_valid),
      .hif_lcmp_ready_o       (in_ready),
      .hif_lcmp_op_i          (in_op),
      .hif_lcmp_wdata_i       (in_wdata),
      .lcmp_mdc_valid_o       (out_valid),
      .lcmp_mdc_ready_i       (out_ready),
      .lcmp_mdc_op_o          (out_op),
      .lcmp_ldec_store_valid_o(store_valid),
      .lcmp_ldec_store_trk_o  (store_trk),
      .lcmp_ldec_store_o      (store)
  );

  // ==========================================================================
  // Test control
  // ==========================================================================
  string       test_name;
  int unsigned cycle;
  int unsigned errors;
  int unsigned in_rate;  // percent of cycles with an offered operation
  int unsigned ready_rate;  // percent of cycles with downstream ready

  // Downstream ready patterns of the descriptor cache's issue stage
  typedef enum int unsigned {
    ReadyRandom,
    ReadyStall,
    ReadyToggle
  } ready_mode_e;

  localparam int unsigned StallMin = 20;
  localparam int unsigned StallMax = 300;
  localparam int unsigned RunMax = 40;
  localparam int unsigned PipeLatency = 3;

  ready_mode_e ready_mode;
  int unsigned ready_left;

  typedef struct {
    svr_lop_t    lop;
    svr_wdata_t  wdata;
    int unsigned accepted;
  } item_t;

  item_t       stimulus  [  $];
  item_t       expected  [  $];
  int unsigned checked;
  int unsigned resets;
  int unsigned class_seen[  9];
  int unsigned hdr_seen  [256];

  function automatic void fail(string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail($sformatf("watchdog at cycle %0d, %0d checked", cycle, checked));
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic svr_lop_t make_lop(svr_lop_e op, svr_mode_e mode);
    svr_lop_t lop;
    lop           = '0;
    lop.op        = op;
    lop.mode      = mode;
    lop.trk       = TrkW'($urandom_range(0, op == LopRead ? NumRdTrk - 1 : NumWrTrk - 1));
    lop.part      = PartW'($urandom());
    lop.prio      = svr_prio_e'($urandom_range(0, 2));
    lop.region    = RegionW'($urandom());
    lop.page      = PageIdxW'($urandom());
    lop.line      = LineIdxW'($urandom());
    lop.mem_line  = MemLineW'($urandom());
    lop.desc_line = MemLineW'($urandom());
    return lop;
  endfunction

  function automatic void add_write(bit [511:0] line);
    item_t item;
    item.lop        = make_lop(LopWrite, $urandom_range(0, 1) ? ModeCip : ModeTiered);
    item.wdata.data = line;
    item.wdata.strb = '1;
    stimulus.push_back(item);
  endfunction

  function automatic void add_other();
    item_t item;
    unique case ($urandom_range(
        0, 2
    ))
      0: item.lop = make_lop(LopRead, svr_mode_e'($urandom_range(0, 2)));
      1: item.lop = make_lop(LopMerge, $urandom_range(0, 1) ? ModeCip : ModeTiered);
      default: begin
        item.lop = make_lop(LopWrite, ModeBypass);
        item.lop.partial = 1'b1;
      end
    endcase
    item.wdata.data = {16{$urandom()}};
    item.wdata.strb = {2{$urandom()}};
    if (item.lop.op == LopWrite && $urandom_range(0, 1)) begin
      item.wdata.strb  = '1;
      item.lop.partial = 1'b0;
    end
    stimulus.push_back(item);
  endfunction

  // Every form at the signed limits of its delta, and one past them
  function automatic void add_boundaries();
    int         base_bytes [6] = '{8, 8, 8, 4, 4, 2};
    int         delta_bytes[6] = '{1, 2, 4, 1, 2, 1};
    bit [ 63:0] limit_pos;
    bit [ 63:0] limit_neg;
    bit [ 63:0] base;
    bit [511:0] line;
    int         k;
    int         d;
    int         n;
    for (int form = 0; form < 6; form++) begin
      k         = base_bytes[form];
      d         = delta_bytes[form];
      n         = 64 / k;
      limit_pos = (64'd1 << (8 * d - 1)) - 1;
      limit_neg = -(64'd1 << (8 * d - 1));
      for (int rep = 0; rep < 6; rep++) begin
        // bases at zero, mid and near the top of the element range
        unique case (rep % 3)
          0: base = 64'd0;
          1: base = rand64();
          default: base = ~64'd0 - 64'(rep);
        endcase
        for (int which = 0; which < 4; which++) begin
          int j;
          bit [63:0] value;
          j = $urandom_range(1, n - 1);
          unique case (which)
            0: value = base + limit_pos;
            1: value = base + limit_neg;
            2: value = base + limit_pos + 1;
            default: value = base + limit_neg - 1;
          endcase
          line = '0;
          for (int e = 0; e < n; e++) begin
            line = put_elem(line, k, e, base + (e == j ? value - base : rand_delta(d) >> 1));
          end
          line = put_elem(line, k, j, value);
          add_write(line);
          // all elements at the limit
          line = '0;
          for (int e = 0; e < n; e++) begin
            line = put_elem(line, k, e, e == 0 ? base : value);
          end
          add_write(line);
        end
      end
    end
  endfunction

  function automatic void add_random(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      if ($urandom_range(0, 9) < 7) begin
        add_write(gen_line(line_family_e'($urandom_range(0, FamCount - 1))));
      end else begin
        add_other();
      end
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  int unsigned offered;
  logic        hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      unique case (ready_mode)
        ReadyStall: begin
          // long stalls between short runs of ready
          if (ready_left == 0) begin
            out_ready <= !out_ready;
            if (out_ready) ready_left <= $urandom_range(StallMin, StallMax);
            else ready_left <= $urandom_range(1, RunMax);
          end else begin
            ready_left <= ready_left - 1;
          end
        end
        ReadyToggle: out_ready <= !out_ready;
        default: out_ready <= ($urandom_range(0, 99) < ready_rate);
      endcase
      if (in_valid && in_ready && expected.size() != 0) begin
        expected[expected.size()-1].accepted = cycle;
      end
      if (!in_valid || in_ready) begin
        if (offered < stimulus.size() && $urandom_range(0, 99) < in_rate) begin
          in_valid <= 1'b1;
          in_op    <= stimulus[offered].lop;
          in_wdata <= stimulus[offered].wdata;
          expected.push_back(stimulus[offered]);
          offered <= offered + 1;
        end else begin
          in_valid <= 1'b0;
          in_op    <= 'x;
          in_wdata <= 'x;
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  int unsigned out_cycles;
  int unsigned ready_cycles;
  int unsigned window_out;
  int unsigned bubble_cycles;
  logic        full_seen;
  logic        store_seen;
  logic        offer_fresh;

  // The store buffer write belongs to the oldest operation, on offer now
  task automatic check_store();
    item_t         item;
    bit    [511:0] payload;
    int            cls;
    if (!out_valid) fail("store buffer write with no operation offered");
    if (expected.size() == 0) fail("store buffer write with nothing outstanding");
    if (store_seen) fail($sformatf("second store buffer write for operation %0d", checked));
    item = expected[0];
    if (item.lop.op != LopWrite) fail("store buffer write for a read");
    if (store_trk !== item.lop.trk[WrTrkW-1:0]) fail("store buffer tracker");
    if (store.raw !== item.wdata.data) fail("store buffer raw line");
    if (store.strb !== item.wdata.strb) fail("store buffer strobes");
    if (item.lop.mode != ModeBypass) begin
      cls = svr_dpi_encode(item.wdata.data, payload);
      if (store.payload !== payload) begin
        fail($sformatf(
             "line %0d %h class %0d: payload %h, model %h",
             checked,
             item.wdata.data,
             cls,
             store.payload,
             payload
             ));
      end
    end
    store_seen = 1'b1;
  endtask

  task automatic check_output();
    item_t         item;
    bit    [511:0] payload;
    int            cls;
    bit    [  7:0] hdr;
    if (expected.size() == 0) fail("output with nothing outstanding");
    item = expected.pop_front();
    if (out_op.lop !== item.lop) begin
      fail(
          $sformatf(
          "operation %0d out of order or changed: got %p expected %p", checked, out_op.lop, item.lop
          ));
    end
    if (ready_mode == ReadyRandom && ready_rate == 100 && cycle - item.accepted != PipeLatency) begin
      fail($sformatf(
           "operation %0d left %0d cycles after it was accepted, expected %0d",
           checked,
           cycle - item.accepted,
           PipeLatency
           ));
    end
    if (item.lop.op == LopWrite) begin
      if (!store_seen) fail($sformatf("write %0d without a store buffer write", checked));
      store_seen = 1'b0;
      if (item.lop.mode != ModeBypass) begin
        cls = svr_dpi_encode(item.wdata.data, payload);
        hdr = 8'(svr_dpi_header(item.wdata.data));
        if (out_op.cmp.cls !== ClassW'(cls) || out_op.cmp.hdr !== hdr) begin
          fail($sformatf(
               "line %0d %h: class %0d header %h, model class %0d header %h",
               checked,
               item.wdata.data,
               out_op.cmp.cls,
               out_op.cmp.hdr,
               cls,
               hdr
               ));
        end
        class_seen[cls]++;
        hdr_seen[hdr]++;
      end else if (out_op.cmp.cls > ClassW'(ClassRaw)) begin
        fail("bypass write class out of range");
      end
    end else begin
      if (out_op.cmp !== '0) fail("read with a non-zero compressor result");
    end
    checked++;
  endtask

  always @(negedge clk) begin
    if (!rst_n && (in_ready || out_valid || store_valid)) fail("port active in reset");
    if (!rst_n) begin
      store_seen  = 1'b0;
      offer_fresh = 1'b1;
    end else begin
      if (out_valid && offer_fresh && out_op.lop.op == LopWrite && !store_valid) begin
        fail($sformatf("write %0d offered without its store buffer write", checked));
      end
      if (store_valid) check_store();
      offer_fresh = !out_valid || out_ready;
      if (out_valid && out_ready) begin
        check_output();
        out_cycles++;
      end
      // Count ready cycles with no output once the pipe has filled
      if (full_seen && offered < stimulus.size()) begin
        if (out_ready) ready_cycles++;
        if (out_ready && out_valid) window_out++;
        if (out_ready && !out_valid) bubble_cycles++;
      end
      if (offered >= 3) full_seen = 1'b1;
    end
  end

  // ==========================================================================
  // Test processes
  // ==========================================================================
  // Every test builds its stimulus from a process of its own, because the
  // tasks a process calls are inlined by Verilator and the C++ build of one
  // huge function takes far longer than that of several small ones. The start
  // is a level rather than an event, because it is raised at time zero.
  int unsigned seed_mix;
  bit          tests_go;
  bit          test_over;

`define SVR_LCMP_TEST(NAME, CALL) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      CALL; \
      test_over = 1'b1; \
    end \
  end

  // zero, repeat, every family, and every form boundary
  `SVR_LCMP_TEST("lcmp_directed", begin
      add_write('0);
      add_write({8{64'h0123_4567_89ab_cdef}});
      add_write({8{64'h0}} | 512'h1);
      add_boundaries();
      for (int f = 0; f < FamCount; f++) begin
        for (int i = 0; i < 50; i++) add_write(gen_line(line_family_e'(f)));
      end
      add_random(200);
    end)
  `SVR_LCMP_TEST("lcmp_random", begin
      void'($urandom(seed_mix ^ 32'h1c0));
      in_rate    = 70;
      ready_rate = 70;
      add_boundaries();
      add_random(20000);
    end)
  `SVR_LCMP_TEST("lcmp_reset", begin
      void'($urandom(seed_mix ^ 32'h3c5));
      in_rate    = 100;
      ready_rate = 80;
      add_random(3000);
    end)
  `SVR_LCMP_TEST("lcmp_backpressure", begin
      void'($urandom(seed_mix ^ 32'h2b7));
      in_rate    = 100;
      ready_rate = 60;
      add_random(20000);
    end)
  `SVR_LCMP_TEST("lcmp_stall", begin
      void'($urandom(seed_mix ^ 32'h4d1));
      in_rate    = 100;
      ready_mode = ReadyStall;
      add_random(6000);
    end)
  `SVR_LCMP_TEST("lcmp_toggle", begin
      void'($urandom(seed_mix ^ 32'h5e3));
      in_rate    = 100;
      ready_mode = ReadyToggle;
      add_random(6000);
    end)

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lcmp_directed";
    if (!$value$plusargs("seed=%d", seed_mix)) seed_mix = 0;
    cycle       = 0;
    errors      = 0;
    checked     = 0;
    resets      = 0;
    offered     = 0;
    full_seen   = 1'b0;
    store_seen  = 1'b0;
    offer_fresh = 1'b1;
    in_rate     = 100;
    ready_rate  = 100;
    ready_mode  = ReadyRandom;
    ready_left  = 0;

    tests_go    = 1'b1;

    repeat (3) @(posedge clk);
    if (!test_over) fail("unknown test");
    rst_n <= 1'b1;

    if (test_name == "lcmp_reset") begin
      for (int pulse = 0; pulse < 3; pulse++) begin
        repeat (300 + $urandom_range(0, 300)) @(posedge clk);
        // Reset in mid-traffic drops what is in flight
        #1 rst_n = 1'b0;
        repeat (2 + pulse) @(negedge clk);
        expected.delete();
        rst_n = 1'b1;
        resets++;
        @(posedge clk);
        #1;
        if (!in_valid) fail("no operation offered in the first cycle after reset");
      end
    end

    wait (offered == stimulus.size() && expected.size() == 0);
    repeat (5) @(posedge clk);

    for (int c = 0; c <= 8; c++) begin
      if (c != 4 && c != 6 && c != 7 && class_seen[c] == 0)
        fail($sformatf("class %0d never seen", c));
    end
    foreach (hdr_seen[h]) begin
      if (h >= 1 && h <= 6 && hdr_seen[h] == 0) fail($sformatf("header %0d never seen", h));
    end
    // With a line offered in every cycle, every ready cycle must carry one out
    if (in_rate == 100 && resets == 0) begin
      $display(
          "THROUGHPUT lcmp: %0d lines in %0d cycles, %0d ready cycles (%0.3f per cycle, %0.3f per ready cycle), %0d bubbles",
          out_cycles, cycle, ready_cycles, real'(out_cycles) / real'(cycle),
          real'(window_out) / real'(ready_cycles), bubble_cycles);
      if (bubble_cycles != 0) fail($sformatf("%0d ready cycles without output", bubble_cycles));
    end
    $display("TEST PASSED: %s (%0d operations checked, %0d resets)", test_name, checked, resets);
    $finish;
  end

endmodule
