// ============================================================================
// refmodel_dpi_tb.sv : DPI glue check of the reference model
// ============================================================================

module refmodel_dpi_tb;

  `include "svr_model_dpi.svh"

  int         errors;
  bit [511:0] line;
  bit [511:0] payload;
  bit [511:0] back;
  bit [511:0] expected;
  bit [511:0] desc;
  int         cls;
  int         status;

  task automatic check(input string what, input bit ok);
    if (!ok) begin
      errors++;
      $display("  mismatch: %s", what);
    end
  endtask

  initial begin
    #1000;
    $fatal(1, "TEST FAILED: refmodel_dpi: watchdog");
  end

  initial begin
    errors = 0;

    // Base 4 delta 1: elements 0x12345678 + i, byte i of the vector at 8i+7:8i
    for (int j = 0; j < 16; j++) line[32*j+:32] = 32'h1234_5678 + j;
    cls = svr_dpi_encode(line, payload);
    check("b4d1 class", cls == 3);
    check("b4d1 header", svr_dpi_header(line) == 32'h04);
    expected = '0;
    expected[7:0] = 8'h04;
    expected[39:8] = 32'h1234_5678;
    for (int j = 1; j < 16; j++) expected[40+8*(j-1)+:8] = 8'(j);
    check("b4d1 payload", payload == expected);
    status = svr_dpi_decode(cls, payload, back);
    check("b4d1 decode", status == 0 && back == line);

    // Decode error and stored form refusal
    check("reserved header", svr_dpi_decode(4, 512'h07, back) == 1);
    check("too short", svr_dpi_stored_form(2, line, back) == -1);
    status = svr_dpi_stored_form(8, line, back);
    check("raw layout", status == 0 && back == line);

    // Zero line at a headed layout class
    status = svr_dpi_stored_form(5, '0, back);
    check("zero stored", status == 0 && back == 512'h08);

    // Descriptor fields
    desc   = '0;
    status = svr_dpi_desc_set(desc, SvrDfPart, 0, 9);
    status = svr_dpi_desc_set(desc, SvrDfCls, 63, 5);
    status = svr_dpi_desc_set(desc, SvrDfChunk, 7, 32'h0400_0001);
    check("desc part bits", desc[262:259] == 4'd9);
    check("desc cls bits", desc[255:252] == 4'd5);
    check("desc chunk bits", desc[510:484] == 27'h400_0001);
    check("desc get", svr_dpi_desc_get(desc, SvrDfChunk, 7) == 32'h0400_0001);
    $display("  %s", svr_dpi_desc_str(desc));

    // Scoreboard glue: partial write, read back, a wrong read, walk
    svr_sb_reset();
    status = svr_sb_region(0, 1, SvrModeCip, 64'h100, 64'h1ff, 32'h1000, 32'h800);
    status = svr_sb_aw(1, 3, 64'h10_0040, 0, 6, 1, 0);
    status = svr_sb_w(2, {64{8'h5a}}, 64'h8000_0000_0000_0001, 1);
    status = svr_sb_b(4, 3, 0);
    expected = '0;
    expected[7:0] = 8'h5a;
    expected[511:504] = 8'h5a;
    status = svr_sb_ar(5, 7, 64'h10_0040, 0, 6, 1, 0);
    check("sb read ok", svr_sb_r(9, 7, expected, 0, 1) == 0);
    status = svr_sb_ar(10, 7, 64'h10_0040, 0, 6, 1, 0);
    check("sb read wrong", svr_sb_r(12, 7, '0, 0, 1) == 1);
    check("sb message", svr_sb_message() != "");
    check("sb message drained", svr_sb_message() == "");
    check("sb walk count", svr_sb_walk_begin() == 65);
    check("sb walk desc addr", svr_sb_walk_addr(0) == 64'h80_0000);
    check("sb walk home addr", svr_sb_walk_addr(2) == 64'h100_0040);
    for (int i = 0; i < 65; i++) begin
      back = '0;
      if (i == 0) status = svr_dpi_desc_set(back, SvrDfCls, 1, 8);
      if (i == 2) back = expected;
      svr_sb_walk_put(i, back);
    end
    check("sb walk clean", svr_sb_walk_end() == 0);
    check("sb total", svr_sb_errors() == 1);
    check("sb final", svr_sb_final() == 1);
    check("sb count", svr_sb_count(0) == 2 && svr_sb_count(6) == 64);

    // Line written and folded, then exposed by a switch to bypass
    svr_sb_reset();
    status = svr_sb_region(0, 1, SvrModeCip, 64'h100, 64'h1ff, 32'h1000, 32'h800);
    desc   = '0;
    status = svr_dpi_desc_set(desc, SvrDfCls, 3, 8);
    svr_sb_preload(64'h80_0000, desc);
    svr_sb_preload(64'h100_00c0, {64{8'hbf}});
    status = svr_sb_aw(1, 3, 64'h10_00c0, 0, 6, 1, 0);
    status = svr_sb_w(2, line, -1, 1);
    status = svr_sb_b(4, 3, 0);
    status = svr_sb_region(0, 1, SvrModeBypass, 64'h100, 64'h1ff, 32'h1000, 32'h0);
    cls = svr_dpi_encode(line, payload);
    payload[511:256] = {32{8'hbf}};
    status = svr_sb_ar(2000, 7, 64'h10_00c0, 0, 6, 1, 0);
    check("sb remap written", svr_sb_r(2004, 7, payload, 0, 1) == 0);
    check("sb remap final", svr_sb_final() == 0);

    // Tiered glue: a two-chunk layout with one slot, read through the
    // scoreboard after its preload, then the two-round walk
    svr_sb_reset();
    status = svr_sb_region(2, 1, SvrModeTiered, 64'h400, 64'h400, 32'h0, 32'h900);
    svr_sb_tier_pool_set(32'h4000, 32'h40ff, 32'h8_0000, 32'h8_03ff, 32'h8000, 10, 13);
    svr_dpi_tier_build_reset();
    for (int i = 0; i < 64; i++) svr_dpi_tier_build_line(i, {8{64'(i + 1)}}, -1);
    svr_dpi_tier_build_line(5, line, 1);
    svr_dpi_tier_build_slot(0, 5);
    svr_dpi_tier_build_chunk(0, 32'h8_0000);
    svr_dpi_tier_build_chunk(1, 32'h8_0010);
    check("tier build", svr_dpi_tier_build(2, 4, desc) == 0);
    check("tier packed end", svr_dpi_tier_packed_end(desc) == 512);
    check("tier class", svr_dpi_class({8{64'd3}}) == 1);
    for (int i = 0; i < 16; i++) begin
      svr_dpi_tier_storage(i, back);
      svr_sb_preload(64'h1000_0000 + 64'(i % 8) * 64 + 64'(i / 8) * 64'h2000, back);
    end
    svr_sb_preload(64'h90_0000, desc);
    status = svr_sb_ar(10, 1, 64'h40_0140, 0, 6, 1, 4);
    check("tier slot line", svr_sb_r(12, 1, line, 0, 1) == 0);
    status = svr_sb_ar(14, 1, 64'h40_0180, 0, 6, 1, 4);
    check("tier packed line", svr_sb_r(16, 1, {8{64'd7}}, 0, 1) == 0);
    check("tier walk descriptors", svr_sb_walk_begin() == 1);
    svr_sb_walk_put(0, desc);
    check("tier walk storage", svr_sb_walk_more() == 65);
    for (int i = 1; i < 65; i++) begin
      back = '0;
      if (i <= 16) svr_dpi_tier_storage(i - 1, back);
      svr_sb_walk_put(i, back);
    end
    check("tier walk clean", svr_sb_walk_end() == 0);

    if (errors != 0) $fatal(1, "TEST FAILED: refmodel_dpi: %0d mismatches", errors);
    $display("TEST PASSED: refmodel_dpi");
    $finish;
  end

endmodule
