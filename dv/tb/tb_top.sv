// ============================================================================
// tb_top.sv : Svir-IMC top-level testbench
// ============================================================================

module tb_top;
  import svr_pkg::*;
  import svr_traffic_pkg::*;

`include "svr_model_dpi.svh"
`include "svr_regs.svh"

  // ==========================================================================
  // Clock, reset, run control
  // ==========================================================================
  localparam int unsigned CompletionBound = 20000;
  localparam int unsigned DefaultWatchdog = 400000;

  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog;
  string           test_name;
  longint unsigned seed;
  longint unsigned rng;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // The state dump runs in its own process, because a function body is
  // copied into every caller and fail has many callers.
  string fail_text;
  int    fail_count = 0;

  function automatic void fail(string reason);
    if (fail_count == 0) fail_text = reason;
    fail_count++;
  endfunction

  always @(fail_count) begin
    if (fail_count > 0) begin
      dump_state();
      $fatal(1, "TEST FAILED: %s: %s", test_name, fail_text);
    end
  end

  function automatic void dump_state();
    $display("state at cycle %0d: host queued AR+AW %0d W %0d, lines out %0d, DRAM out %0d",
             cycle, u_host.queued(), u_host.w_q.size(), u_host.total_outstanding(),
             u_ddr.outstanding());
    for (int part = 0; part < 16; part++) begin
      if (u_host.part_rd_lines[part] + u_host.part_wr_lines[part] != 0)
        $display("  partition %0d: %0d read lines, %0d write lines", part,
                 u_host.part_rd_lines[part], u_host.part_wr_lines[part]);
    end
    $display("  host port: AW %b/%b W %b/%b AR %b/%b R %b/%b B %b/%b", s_awvalid, s_awready,
             s_wvalid, s_wready, s_arvalid, s_arready, s_rvalid, s_rready, s_bvalid, s_bready);
    $display("  memory port: AW %b/%b W %b/%b AR %b/%b R %b/%b B %b/%b", m_awvalid, m_awready,
             m_wvalid, m_wready, m_arvalid, m_arready, m_rvalid, m_rready, m_bvalid, m_bready);
  endfunction

  // handshake trace, +trace
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (s_awvalid && s_awready)
        $display("%0d AW id %02h addr %h len %0d size %0d burst %0d part %0d", cycle, s_awid,
                 s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser);
      if (s_wvalid && s_wready) $display("%0d W strb %h last %b", cycle, s_wstrb, s_wlast);
      if (s_arvalid && s_arready)
        $display("%0d AR id %02h addr %h len %0d size %0d burst %0d part %0d", cycle, s_arid,
                 s_araddr, s_arlen, s_arsize, s_arburst, s_aruser);
      if (s_rvalid && s_rready)
        $display("%0d R id %02h resp %0d last %b data %h", cycle, s_rid, s_rresp, s_rlast,
                 s_rdata[63:0]);
      if (s_bvalid && s_bready) $display("%0d B id %02h resp %0d", cycle, s_bid, s_bresp);
      if (m_arvalid && m_arready)
        $display("%0d   mAR id %0d addr %h size %0d", cycle, m_arid, m_araddr, m_arsize);
      if (m_awvalid && m_awready)
        $display("%0d   mAW id %0d addr %h size %0d", cycle, m_awid, m_awaddr, m_awsize);
      if (m_rvalid && m_rready) $display("%0d   mR id %0d resp %0d", cycle, m_rid, m_rresp);
      if (m_bvalid && m_bready) $display("%0d   mB id %0d resp %0d", cycle, m_bid, m_bresp);
      if (apb_psel && apb_penable && apb_pready)
        $display("%0d APB %s 0x%04h data 0x%08h", cycle, apb_pwrite ? "write" : "read", apb_paddr,
                 apb_pwrite ? apb_pwdata : apb_prdata);
    end
  end

  // Allocation trace, +trace_alloc: every frame take, engine allocation and
  // free with the partition's use before it, and the end of every move. The
  // gate-level build has no such nets.
`ifndef SVR_GATE
  bit trace_alloc = 1'b0;

  initial trace_alloc = $test$plusargs("trace_alloc");

  for (genvar pool = 0; pool < 2; pool++) begin : g_trace_pool
    logic                                 take;
    logic [PartW-1:0]                     take_part;
    logic                                 eng_pop;
    logic [$clog2(NumEng)-1:0]            eng_idx;
    svr_alloc_pkg::alloc_preq_t [NumEng-1:0] req;
    logic                                 free;
    logic [PartW-1:0]                     free_part;
    logic                                 free_own;
    logic [NumPart-1:0][PoolCntW-1:0]     used;

    if (pool == 0) begin : g_frame
      assign take      = u_dut.u_tiering.u_alloc.u_frame.take_go;
      assign take_part = u_dut.u_tiering.u_alloc.u_frame.take_part_i;
      assign eng_pop   = u_dut.u_tiering.u_alloc.u_frame.eng_pop;
      assign eng_idx   = u_dut.u_tiering.u_alloc.u_frame.eng_idx;
      assign req       = u_dut.u_tiering.u_alloc.u_frame.req_i;
      assign free      = u_dut.u_tiering.u_alloc.u_frame.free_go;
      assign free_part = u_dut.u_tiering.u_alloc.u_frame.free_part_i;
      assign free_own  = u_dut.u_tiering.u_alloc.u_frame.free_to_own;
      assign used      = u_dut.u_tiering.u_alloc.u_frame.used_o;
    end else begin : g_chunk
      assign take      = 1'b0;
      assign take_part = '0;
      assign eng_pop   = u_dut.u_tiering.u_alloc.u_chunk.eng_pop;
      assign eng_idx   = u_dut.u_tiering.u_alloc.u_chunk.eng_idx;
      assign req       = u_dut.u_tiering.u_alloc.u_chunk.req_i;
      assign free      = u_dut.u_tiering.u_alloc.u_chunk.free_go;
      assign free_part = u_dut.u_tiering.u_alloc.u_chunk.free_part_i;
      assign free_own  = u_dut.u_tiering.u_alloc.u_chunk.free_to_own;
      assign used      = u_dut.u_tiering.u_alloc.u_chunk.used_o;
    end

    always @(posedge clk) begin
      if (trace_alloc && rst_n) begin
        if (take)
          $display("%0d ALLOC %s take part %0d used %0d", cycle, pool ? "chunk" : "frame",
                   take_part, used[take_part]);
        if (eng_pop)
          $display("%0d ALLOC %s engine %0d part %0d grow %0d used %0d", cycle,
                   pool ? "chunk" : "frame", eng_idx, req[eng_idx].part, req[eng_idx].grow,
                   used[req[eng_idx].part]);
        if (free)
          $display("%0d ALLOC %s free part %0d own %0d used %0d", cycle, pool ? "chunk" : "frame",
                   free_part, free_own, used[free_part]);
      end
    end
  end

  for (genvar e = 0; e < NumEng; e++) begin : g_trace_move
    logic        done;
    svr_mvdone_t result;

    if (e == EngTier) begin : g_tier
      assign done   = u_dut.u_tiering.u_tier.u_copy.done_valid_o;
      assign result = u_dut.u_tiering.u_tier.u_copy.done_o;
    end else begin : g_rpk
      assign done   = u_dut.u_tiering.u_rpk.g_eng[e-EngRpk].u_copy.done_valid_o;
      assign result = u_dut.u_tiering.u_rpk.g_eng[e-EngRpk].u_copy.done_o;
    end

    always @(posedge clk) begin
      if (trace_alloc && rst_n && done)
        $display("%0d MOVE engine %0d %s status %0d part %0d page %0d", cycle, e, result.kind.name(),
                 result.status, result.pg.part, result.pg.page);
    end
  end
`endif

  task automatic clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  // ==========================================================================
  // Design and models
  // ==========================================================================
  `include "svr_imc_dut.svh"

  svr_axi_host #(
    .IdW     (HostIdW),
    .AddrW   (HostAddrW),
    .DataW   (HostDataW),
    .UserW   (HostUserW),
    .NumPart (NumPart)
  ) u_host (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .s_awvalid_o (s_awvalid),
    .s_awready_i (s_awready),
    .s_awid_o    (s_awid),
    .s_awaddr_o  (s_awaddr),
    .s_awlen_o   (s_awlen),
    .s_awsize_o  (s_awsize),
    .s_awburst_o (s_awburst),
    .s_awlock_o  (s_awlock),
    .s_awcache_o (s_awcache),
    .s_awprot_o  (s_awprot),
    .s_awqos_o   (s_awqos),
    .s_awuser_o  (s_awuser),
    .s_wvalid_o  (s_wvalid),
    .s_wready_i  (s_wready),
    .s_wdata_o   (s_wdata),
    .s_wstrb_o   (s_wstrb),
    .s_wlast_o   (s_wlast),
    .s_bvalid_i  (s_bvalid),
    .s_bready_o  (s_bready),
    .s_bid_i     (s_bid),
    .s_bresp_i   (s_bresp),
    .s_arvalid_o (s_arvalid),
    .s_arready_i (s_arready),
    .s_arid_o    (s_arid),
    .s_araddr_o  (s_araddr),
    .s_arlen_o   (s_arlen),
    .s_arsize_o  (s_arsize),
    .s_arburst_o (s_arburst),
    .s_arlock_o  (s_arlock),
    .s_arcache_o (s_arcache),
    .s_arprot_o  (s_arprot),
    .s_arqos_o   (s_arqos),
    .s_aruser_o  (s_aruser),
    .s_rvalid_i  (s_rvalid),
    .s_rready_o  (s_rready),
    .s_rid_i     (s_rid),
    .s_rdata_i   (s_rdata),
    .s_rresp_i   (s_rresp),
    .s_rlast_i   (s_rlast)
  );

  svr_ddr_model #(
    .AddrW (MemAddrW),
    .DataW (MemDataW),
    .RidW  (MemRidW),
    .WidW  (MemWidW)
  ) u_ddr (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .m_awvalid_i (m_awvalid),
    .m_awready_o (m_awready),
    .m_awid_i    (m_awid),
    .m_awaddr_i  (m_awaddr),
    .m_awlen_i   (m_awlen),
    .m_awsize_i  (m_awsize),
    .m_awburst_i (m_awburst),
    .m_wvalid_i  (m_wvalid),
    .m_wready_o  (m_wready),
    .m_wdata_i   (m_wdata),
    .m_wstrb_i   (m_wstrb),
    .m_wlast_i   (m_wlast),
    .m_bvalid_o  (m_bvalid),
    .m_bready_i  (m_bready),
    .m_bid_o     (m_bid),
    .m_bresp_o   (m_bresp),
    .m_arvalid_i (m_arvalid),
    .m_arready_o (m_arready),
    .m_arid_i    (m_arid),
    .m_araddr_i  (m_araddr),
    .m_arlen_i   (m_arlen),
    .m_arsize_i  (m_arsize),
    .m_arburst_i (m_arburst),
    .m_rvalid_o  (m_rvalid),
    .m_rready_i  (m_rready),
    .m_rid_o     (m_rid),
    .m_rdata_o   (m_rdata),
    .m_rresp_o   (m_rresp),
    .m_rlast_o   (m_rlast)
  );

  svr_apb_drv #(
    .AddrW (ApbAddrW),
    .DataW (ApbDataW)
  ) u_apb (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .apb_psel_o    (apb_psel),
    .apb_penable_o (apb_penable),
    .apb_pwrite_o  (apb_pwrite),
    .apb_paddr_o   (apb_paddr),
    .apb_pwdata_o  (apb_pwdata),
    .apb_pstrb_o   (apb_pstrb),
    .apb_pprot_o   (apb_pprot),
    .apb_pready_i  (apb_pready),
    .apb_prdata_i  (apb_prdata),
    .apb_pslverr_i (apb_pslverr)
  );

`include "tb_env.svh"
`include "tb_tests.svh"
`include "tb_tier_tests.svh"
`include "tb_qos_tests.svh"
`include "tb_review_tests.svh"
`include "tb_gap_tests.svh"
`include "tb_bound_tests.svh"
`include "tb_r4_tests.svh"
`include "tb_frame_trace.svh"
`include "tb_slow_tests.svh"
`include "tb_cov_tests.svh"
`include "tb_corner_tests.svh"
`include "tb_stress_tests.svh"
`include "tb_quiesce_tests.svh"
`include "tb_erraddr_tests.svh"
`include "tb_port_tests.svh"
`include "tb_fetchfail_tests.svh"
`include "tb_mshr_tests.svh"
`include "tb_capfail_tests.svh"
`include "tb_lowhigh_tests.svh"

endmodule
