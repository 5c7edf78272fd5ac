// ============================================================================
// tb_mdc.sv : svr_mdc unit testbench
// ============================================================================

module tb_mdc;

  import svr_pkg::*;

  localparam int unsigned Watchdog = 400000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic                        lcmp_valid;
  logic                        lcmp_ready;
  svr_cop_t                    lcmp_op;
  logic                        ldec_valid;
  logic                        ldec_ready;
  svr_mop_t                    ldec_op;
  logic                        nack_valid;
  svr_nack_t                   nack;
  logic                        wake;
  logic                        msch_valid;
  logic                        msch_ready;
  svr_dreq_t                   msch_req;
  svr_wdata_t                  msch_wdata;
  logic                        rd_valid;
  svr_drd_t                    rd;
  logic                        wr_valid;
  svr_dwr_t                    wr;
  svr_part_cfg_t [NumPart-1:0] part_cfg;
  logic                        walk_req;
  logic                        walk_inval;
  logic [MemLineW-1:0]         walk_lo;
  logic [MemLineW-1:0]         walk_hi;
  logic                        walk_done;
  logic                        clear_valid;
  logic                        clear_ready;
  logic [MemLineW-1:0]         clear_line;
  logic                        clear_done;
  logic                        err_valid;
  svr_err_t                    err;
  svr_mode_e                   clear_mode;
  logic                        clear_fail;

  // tiered-mode ports
  logic          [NumEng-1:0]                eng_valid;
  logic          [NumEng-1:0]                eng_ready;
  svr_eop_t      [NumEng-1:0]                eng_op;
  svr_desc_t     [NumEng-1:0]                eng_stage;
  logic                                      eng_rsp_valid;
  svr_ersp_t                                 eng_rsp;
  svr_pool_cfg_t                             pool_cfg;
  logic          [NumPart-1:0]               frame_valid;
  logic          [NumPart-1:0][ChunkPtrW-1:0] frame_ptr;
  logic                                      frame_take;
  logic          [PartW-1:0]                 frame_part;
  logic                                      free_valid;
  logic                                      free_ready;
  svr_free_t                                 free_data;
  logic                                      append_valid;
  svr_pgref_t                                append_pg;
  logic          [NumPart-1:0]               append_ok;
  logic                                      promote_valid;
  svr_pgref_t                                promote_pg;
  logic          [NumPart-1:0]               force_vec;
  logic          [NumPart-1:0]               park_vec;
  logic          [NumPart-1:0]               lapfail;
  logic                                      rpk_valid;
  svr_rpkreq_t                               rpk_req;
  logic          [NumPart-1:0]               capfail;
  svr_pgref_t    [NumPart-1:0]               capfail_pg;
  logic          [NumWrTrk-1:0]              frame_head;
  logic          [NumWrTrk-1:0]              frame_member;
  logic          [NumPart-1:0]               frame_wait;
  logic          [NumWrTrk-1:0]              frame_fail;
  logic          [NumPart-1:0]               promo_wait;
  logic          [EngEveryW-1:0]             eng_every;

  svr_mdc u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .lcmp_mdc_valid_i      (lcmp_valid),
    .lcmp_mdc_ready_o      (lcmp_ready),
    .lcmp_mdc_op_i         (lcmp_op),
    .mdc_ldec_valid_o      (ldec_valid),
    .mdc_ldec_ready_i      (ldec_ready),
    .mdc_ldec_op_o         (ldec_op),
    .mdc_hif_nack_valid_o  (nack_valid),
    .mdc_hif_nack_o        (nack),
    .mdc_hif_wake_o        (wake),
    .hif_mdc_frame_head_i  (frame_head),
    .hif_mdc_frame_member_i(frame_member),
    .hif_mdc_frame_wait_i  (frame_wait),
    .hif_mdc_frame_fail_i  (frame_fail),
    .hif_mdc_promo_fail_i  (lapfail),
    .mdc_hif_promo_wait_o  (promo_wait),
    .mdc_msch_valid_o      (msch_valid),
    .mdc_msch_ready_i      (msch_ready),
    .mdc_msch_req_o        (msch_req),
    .mdc_msch_wdata_o      (msch_wdata),
    .msch_rd_valid_i       (rd_valid),
    .msch_rd_i             (rd),
    .msch_wr_valid_i       (wr_valid),
    .msch_wr_i             (wr),
    .csr_mdc_part_i        (part_cfg),
    .csr_mdc_walk_req_i    (walk_req),
    .csr_mdc_walk_inval_i  (walk_inval),
    .csr_mdc_walk_lo_i     (walk_lo),
    .csr_mdc_walk_hi_i     (walk_hi),
    .mdc_csr_walk_done_o   (walk_done),
    .csr_mdc_clear_valid_i (clear_valid),
    .csr_mdc_clear_ready_o (clear_ready),
    .csr_mdc_clear_line_i  (clear_line),
    .csr_mdc_clear_mode_i  (clear_mode),
    .mdc_csr_clear_done_o  (clear_done),
    .mdc_csr_clear_fail_o  (clear_fail),
    .mdc_csr_err_valid_o   (err_valid),
    .mdc_csr_err_o         (err),
    .csr_mdc_eng_every_i   (eng_every),
    .eng_mdc_valid_i       (eng_valid),
    .eng_mdc_ready_o       (eng_ready),
    .eng_mdc_op_i          (eng_op),
    .eng_mdc_stage_i       (eng_stage),
    .mdc_eng_rsp_valid_o   (eng_rsp_valid),
    .mdc_eng_rsp_o         (eng_rsp),
    .csr_mdc_pool_i        (pool_cfg),
    .alloc_mdc_frame_valid_i(frame_valid),
    .alloc_mdc_frame_i     (frame_ptr),
    .mdc_alloc_frame_take_o(frame_take),
    .mdc_alloc_frame_part_o(frame_part),
    .mdc_alloc_free_valid_o(free_valid),
    .mdc_alloc_free_ready_i(free_ready),
    .mdc_alloc_free_o      (free_data),
    .mdc_tier_append_valid_o(append_valid),
    .mdc_tier_append_o     (append_pg),
    .tier_mdc_append_ok_i  (append_ok),
    .mdc_tier_promote_valid_o(promote_valid),
    .mdc_tier_promote_o    (promote_pg),
    .mdc_tier_force_o      (force_vec),
    .mdc_tier_park_o       (park_vec),
    .tier_mdc_lapfail_i    (lapfail),
    .mdc_rpk_req_valid_o   (rpk_valid),
    .mdc_rpk_req_o         (rpk_req),
    .rpk_mdc_capfail_i     (capfail),
    .rpk_mdc_capfail_pg_i  (capfail_pg)
  );
  // A failed lap of a partition fails the parked writes that the test
  // drives, which all belong to that partition
  assign frame_fail = lapfail != '0 ? frame_member : '0;

  // ==========================================================================
  // Test control
  // ==========================================================================
  string test_name;
  bit debug;
  int unsigned cycle;
  int unsigned seed;

  task automatic fail(input string why);
    $display("state: ops %0d drv %0d pend %0d nacked %0d outputs %0d fills %0d wbs %0d", ops.size(),
             drv_q.size(), pend_q.size(), nack_q.size(), outputs, fills_total, wbs_total);
    $display("TEST FAILED: %s: %s (cycle %0d)", test_name, why, cycle);
    $fatal(1, "%s", why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  // ==========================================================================
  // DRAM responder
  // ==========================================================================
  typedef struct {
    int unsigned due;
    logic        write;
    svr_tag_t    tag;
    logic [CtxW-1:0] ctx;
    logic [MemLineW-1:0] line;
  } pend_t;

  svr_desc_t          mem[logic [MemLineW-1:0]];
  bit                 fill_err_line[logic [MemLineW-1:0]];
  bit                 wb_err_line[logic [MemLineW-1:0]];
  bit                 wb_failed[logic [MemLineW-1:0]];
  int unsigned        fill_count[logic [MemLineW-1:0]];
  int unsigned        wb_count[logic [MemLineW-1:0]];
  pend_t              pend_q[$];
  pend_t              host_wr_q[$];
  int unsigned        lat_min = 20;
  int unsigned        lat_max = 60;
  int unsigned        msch_ready_pct = 80;
  int unsigned        rd_out;
  int unsigned        wr_out;
  int unsigned        fills_total;
  int unsigned        wbs_total;
  bit                 hold_wb_resp;

  function automatic svr_desc_t init_desc(input logic [MemLineW-1:0] line);
    svr_desc_t d;
    logic [31:0] h;
    d = '0;
    h = 32'h9e37_79b9 ^ 32'(line);
    for (int i = 0; i < PageLines; i++) begin
      h = h * 32'd1103515245 + 32'd12345;
      d.cls[i] = ClassW'((h >> 16) % 9);
    end
    h = h * 32'd1103515245 + 32'd12345;
    d.hotness = h[19:16];
    d.part    = h[23:20];
    d.tier    = h[24];
    for (int k = 0; k < ChunksPerPg; k++) begin
      h = h * 32'd1103515245 + 32'd12345;
      d.chunk[k] = ChunkPtrW'(h);
    end
    return d;
  endfunction

  function automatic svr_desc_t mem_get(input logic [MemLineW-1:0] line);
    if (!mem.exists(line)) begin
      mem[line] = init_desc(line);
    end
    return mem[line];
  endfunction

  always @(posedge clk) begin
    msch_ready <= $urandom_range(99) < msch_ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n && msch_valid && msch_ready) begin
      pend_t p;
      logic [MemLineW-1:0] line;
      line    = msch_req.addr[MemAddrW-1:LineOffW];
      p.due   = cycle + $urandom_range(lat_max, lat_min);
      p.write = msch_req.write;
      p.tag   = msch_req.tag;
      p.ctx   = msch_req.ctx;
      p.line  = line;
      if (debug) $display("%0d msch %s line %h idx %0d", cycle, msch_req.write ? "WB" : "FILL", line, msch_req.tag.idx);
      if (msch_req.addr[LineOffW-1:0] != '0 || msch_req.narrow) begin
        fail("descriptor request not a full aligned line");
      end
      if (msch_req.write) begin
        if (msch_req.tag.src != SrcMdcWb || msch_wdata.strb != '1) begin
          fail("write-back with wrong tag or strobes");
        end
        wr_out++;
        wbs_total++;
        if (wr_out > 8) fail("more than 8 write-backs outstanding");
        if (!wb_err_line.exists(line)) begin
          mem[line] = svr_desc_t'(msch_wdata.data);
        end
        wb_count[line] = wb_count.exists(line) ? wb_count[line] + 1 : 1;
      end else begin
        if (msch_req.tag.src != SrcMdcFill) fail("fill with wrong tag");
        if (wb_failed.exists(line)) fail($sformatf("line %h refetched after write-back error", line));
        rd_out++;
        fills_total++;
        if (rd_out > 16) fail("more than 16 fills outstanding");
        fill_count[line] = fill_count.exists(line) ? fill_count[line] + 1 : 1;
      end
      pend_q.push_back(p);
    end
  end

  // one read return and one write response per cycle, earliest due first
  always @(posedge clk) begin
    int rd_i;
    int wr_i;
    bit wr_valid_now;
    rd_valid <= 1'b0;
    wr_valid <= 1'b0;
    rd_i = -1;
    wr_i = -1;
    if (rst_n) begin
      foreach (pend_q[i]) begin
        if (pend_q[i].due <= cycle) begin
          if (!pend_q[i].write && rd_i < 0) rd_i = i;
          if (pend_q[i].write && wr_i < 0 && !hold_wb_resp) wr_i = i;
        end
      end
      if (rd_i >= 0) begin
        pend_t p;
        p = pend_q[rd_i];
        rd_valid  <= 1'b1;
        rd.tag    <= p.tag;
        rd.ctx    <= p.ctx;
        rd.resp   <= fill_err_line.exists(p.line) ? RespSlverr : RespOkay;
        rd.data   <= fill_err_line.exists(p.line) ? {16{32'hdead_beef}} : mem_get(p.line);
        rd_out--;
      end
      wr_valid_now = 1'b0;
      if (host_wr_q.size() > 0) begin
        pend_t p;
        p = host_wr_q.pop_front();
        wr_valid <= 1'b1;
        wr.tag   <= p.tag;
        wr.ctx   <= p.ctx;
        wr.resp  <= RespSlverr;
      end else if (wr_i >= 0) begin
        pend_t p;
        p = pend_q[wr_i];
        wr_valid <= 1'b1;
        wr.tag   <= p.tag;
        wr.ctx   <= p.ctx;
        wr.resp  <= wb_err_line.exists(p.line) ? RespSlverr : RespOkay;
        if (wb_err_line.exists(p.line)) wb_failed[p.line] = 1;
        else wb_failed.delete(p.line);
        wr_out--;
        wr_valid_now = 1'b1;
      end
      begin
        int wr_sent;
        wr_sent = (wr_valid_now) ? wr_i : -1;
        if (rd_i >= 0 && wr_sent >= 0) begin
          if (rd_i > wr_sent) begin
            pend_q.delete(rd_i);
            pend_q.delete(wr_sent);
          end else begin
            pend_q.delete(wr_sent);
            pend_q.delete(rd_i);
          end
        end else if (rd_i >= 0) begin
          pend_q.delete(rd_i);
        end else if (wr_sent >= 0) begin
          pend_q.delete(wr_sent);
        end
      end
    end
  end

  // ==========================================================================
  // Reference model and scoreboard
  // ==========================================================================
  svr_desc_t    model[logic [MemLineW-1:0]];
  svr_cop_t     ops[int];
  int unsigned  op_seq[int];
  int           dq[logic [MemLineW-1:0]][$];
  int           bq[$];
  int unsigned  issue_seq;
  int unsigned  outputs;
  int unsigned  nacks;
  int unsigned  wakes;
  int           nack_q[$];
  bit           allow_nack = 1'b0;
  int unsigned  err_count[svr_err_e];
  svr_err_t     err_log[$];
  int unsigned  out_cycle[int];
  bit           trk_busy[int];
  bit           poison_due[logic [MemLineW-1:0]];

  // results of tiered host ops and engine traffic, checked by the tests
  svr_mop_t     t_mop[int];
  svr_nack_t    t_nack[int];
  svr_mop_t     eng_mop_q[$];
  svr_ersp_t    eng_rsp_q[$];
  svr_free_t    free_q[$];
  svr_pgref_t   append_q[$];
  svr_pgref_t   promote_q[$];
  svr_rpkreq_t  rpk_q[$];
  int unsigned  take_count[int];
  int unsigned  force_count[int];
  int unsigned  park_count[int];
  int unsigned  clear_fail_count;
  int unsigned  clear_done_count;
  bit           undefined_line[logic [MemLineW-1:0]];

  function automatic bit managed(input svr_cop_t c);
    return c.lop.mode == ModeCip;
  endfunction

  function automatic svr_desc_t model_get(input logic [MemLineW-1:0] line);
    if (!model.exists(line)) begin
      model[line] = mem_get(line);
    end
    return model[line];
  endfunction

  task automatic sb_issue(input svr_cop_t c);
    int t;
    t = int'(c.lop.trk);
    if (ops.exists(t)) fail($sformatf("tracker %0d reused in flight", t));
    ops[t]    = c;
    op_seq[t] = issue_seq++;
    if (c.lop.mode == ModeTiered) begin
      // checked by the tiered runner
    end else if (managed(c)) begin
      void'(model_get(c.lop.desc_line));
      dq[c.lop.desc_line].push_back(t);
    end else begin
      bq.push_back(t);
    end
  endtask

  task automatic sb_output(input svr_mop_t m);
    int t;
    svr_cop_t c;
    svr_desc_t d;
    svr_place_e place;
    logic [ClassW-1:0] cls;
    svr_resp_e resp;
    svr_err_e code;
    if (m.lop.op == LopCopyRd || m.lop.op == LopCommit) begin
      eng_mop_q.push_back(m);
      return;
    end
    t = int'(m.lop.trk);
    if (!ops.exists(t)) fail($sformatf("output for tracker %0d not in flight", t));
    c = ops[t];
    if (c.lop.mode == ModeTiered) begin
      if (m.lop != c.lop) fail("operation fields changed in the cache");
      t_mop[t] = m;
      ops.delete(t);
      trk_busy.delete(t);
      outputs++;
      return;
    end
    if (m.lop != c.lop) fail("operation fields changed in the cache");
    // no later operation passes a bypass operation
    if (bq.size() > 0 && bq[0] != t && op_seq[bq[0]] < op_seq[t]) begin
      fail($sformatf("tracker %0d passed bypass tracker %0d", t, bq[0]));
    end
    if (!managed(c)) begin
      if (bq.size() == 0 || bq[0] != t) fail("bypass operation out of order");
      void'(bq.pop_front());
      if (m.place != PlaceBypass || m.cls != ClassW'(ClassRaw) || m.resp != RespOkay) begin
        fail("bypass placement");
      end
    end else begin
      if (dq[c.lop.desc_line].size() == 0 || dq[c.lop.desc_line][0] != t) begin
        fail($sformatf("tracker %0d out of order on descriptor %h", t, c.lop.desc_line));
      end
      void'(dq[c.lop.desc_line].pop_front());
      // a page cleared under its own traffic has no defined content
      if (undefined_line.exists(c.lop.desc_line)) begin
        ops.delete(t);
        trk_busy.delete(t);
        out_cycle[t] = cycle;
        outputs++;
        return;
      end
      d = model_get(c.lop.desc_line);
      // a queued poison takes effect at some point in the stream of its page
      if (m.err == ErrPoison && !d.poison && poison_due.exists(c.lop.desc_line)) begin
        d.poison = 1'b1;
        model[c.lop.desc_line] = d;
        poison_due.delete(c.lop.desc_line);
      end
      resp = RespOkay;
      code = ErrNone;
      if (fill_err_line.exists(c.lop.desc_line)) begin
        resp  = RespSlverr;
        code  = ErrDescFill;
        place = PlaceNone;
      end else if (d.poison) begin
        resp  = RespSlverr;
        code  = ErrPoison;
        place = PlaceNone;
      end else if (c.lop.op == LopWrite) begin
        d.cls[c.lop.line] = c.cmp.cls;
        model[c.lop.desc_line] = d;
        cls   = c.cmp.cls;
        place = cls == 0 ? PlaceNone : PlaceHome;
      end else begin
        cls   = d.cls[c.lop.line];
        place = cls == 0 ? PlaceNone : PlaceHome;
      end
      if (m.resp != resp || m.err != code || m.place != place) begin
        fail($sformatf("tracker %0d line %h: got place %0d resp %0d err %0d, expected %0d %0d %0d",
                       t, c.lop.desc_line, m.place, m.resp, m.err, place, resp, code));
      end
      if (resp == RespOkay && (m.cls != cls || m.desc != d)) begin
        fail($sformatf("tracker %0d line %h: class or descriptor differs", t, c.lop.desc_line));
      end
      if (code == ErrPoison && m.desc != d) fail("poisoned descriptor changed");
    end
    ops.delete(t);
    trk_busy.delete(t);
    out_cycle[t] = cycle;
    outputs++;
  endtask

  task automatic sb_nack(input svr_nack_t n);
    int t;
    svr_cop_t c;
    int pos;
    t = int'(n.trk);
    if (!ops.exists(t)) fail("NACK for a tracker not in flight");
    c = ops[t];
    if (c.lop.mode == ModeTiered) begin
      if (n.part != c.lop.part || n.op != c.lop.op) fail("NACK fields");
      t_nack[t] = n;
      ops.delete(t);
      trk_busy.delete(t);
      nacks++;
      return;
    end
    if (!allow_nack) fail($sformatf("unexpected NACK of tracker %0d", t));
    if (!managed(c) || n.part != c.lop.part || n.op != c.lop.op) fail("NACK fields");
    pos = -1;
    foreach (dq[c.lop.desc_line][i]) if (dq[c.lop.desc_line][i] == t) pos = i;
    if (pos < 0) fail("NACKed tracker not queued");
    dq[c.lop.desc_line].delete(pos);
    ops.delete(t);
    nack_q.push_back(t);
    nacks++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (ldec_valid && ldec_ready) sb_output(ldec_op);
      if (nack_valid) sb_nack(nack);
      if (wake) wakes++;
      if (eng_rsp_valid) eng_rsp_q.push_back(eng_rsp);
      if (free_valid && free_ready) free_q.push_back(free_data);
      if (debug && (free_valid || u_dut.free_push)) $display("%0d free valid %0d ready %0d push %0d data %p", cycle, free_valid, free_ready, u_dut.free_push, free_data);
      if (append_valid) append_q.push_back(append_pg);
      if (promote_valid) promote_q.push_back(promote_pg);
      if (rpk_valid) rpk_q.push_back(rpk_req);
      if (frame_take) take_count[int'(frame_part)] = take_count.exists(int'(frame_part)) ?
                                                     take_count[int'(frame_part)] + 1 : 1;
      for (int p = 0; p < NumPart; p++) begin
        if (force_vec[p]) force_count[p] = force_count.exists(p) ? force_count[p] + 1 : 1;
        if (park_vec[p]) park_count[p] = park_count.exists(p) ? park_count[p] + 1 : 1;
      end
      if (clear_fail) clear_fail_count++;
      if (clear_done) clear_done_count++;
      if (err_valid && debug) $display("%0d err %0d addr %h", cycle, err.code, err.addr);
      if (nack_valid && debug) $display("%0d nack trk %0d", cycle, nack.trk);
      if (err_valid) begin
        err_log.push_back(err);
        err_count[err.code] = err_count.exists(err.code) ? err_count[err.code] + 1 : 1;
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================
  svr_cop_t     drv_q[$];
  int unsigned  ldec_ready_pct = 100;
  int unsigned  gap_pct = 0;
  bit           drv_busy;
  svr_cop_t     retry_ops[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      lcmp_valid <= 1'b0;
    end else begin
      if (lcmp_valid && lcmp_ready) begin
        sb_issue(lcmp_op);
        void'(drv_q.pop_front());
      end
      if (drv_q.size() > 0 && ($urandom_range(99) >= gap_pct || (lcmp_valid && !lcmp_ready))) begin
        lcmp_valid <= 1'b1;
        lcmp_op    <= drv_q[0];
      end else begin
        lcmp_valid <= 1'b0;
      end
    end
  end

  // Engine operations, one queue per engine
  svr_eop_t eng_drv_q[NumEng][$];

  always @(posedge clk) begin
    for (int e = 0; e < NumEng; e++) begin
      if (!rst_n) begin
        eng_valid[e] <= 1'b0;
        eng_op[e]    <= '0;
      end else begin
        if (eng_valid[e] && eng_ready[e]) void'(eng_drv_q[e].pop_front());
        if (eng_drv_q[e].size() > 0) begin
          eng_valid[e] <= 1'b1;
          eng_op[e]    <= eng_drv_q[e][0];
        end else begin
          eng_valid[e] <= 1'b0;
        end
      end
    end
  end

  // ldec_hold forces svr_ldec not ready, for directed stalls
  bit           ldec_hold;

  always @(posedge clk) begin
    ldec_ready <= !ldec_hold && $urandom_range(99) < ldec_ready_pct;
  end

  int unsigned trk_next;

  function automatic svr_cop_t make_op(input svr_lop_e op, input logic [MemLineW-1:0] line,
                                       input int unsigned idx, input logic [ClassW-1:0] cls,
                                       input logic [PartW-1:0] part = '0,
                                       input svr_mode_e mode = ModeCip);
    svr_cop_t c;
    c = '0;
    c.lop.op        = op;
    c.lop.trk       = TrkW'(trk_next);
    c.lop.part      = part;
    c.lop.mode      = mode;
    c.lop.region    = RegionW'(line % 16);
    c.lop.page      = PageIdxW'(line);
    c.lop.line      = LineIdxW'(idx);
    c.lop.mem_line  = MemLineW'(line * 64 + idx);
    c.lop.desc_line = line;
    c.cmp.cls       = cls;
    c.cmp.hdr       = (cls >= 2 && cls <= 7) ? 8'h01 : 8'h00;
    trk_next = (trk_next + 1) % 128;
    return c;
  endfunction

  // Wait for a free tracker number, then queue the op
  task automatic send(input svr_cop_t c);
    while (ops.exists(int'(c.lop.trk)) || drv_q.size() > 64) @(posedge clk);
    trk_busy[int'(c.lop.trk)] = 1'b1;
    drv_q.push_back(c);
  endtask

  task automatic send_op(input svr_lop_e op, input logic [MemLineW-1:0] line,
                         input int unsigned idx, input logic [ClassW-1:0] cls,
                         input logic [PartW-1:0] part = '0, input svr_mode_e mode = ModeCip);
    svr_cop_t c;
    while (trk_busy.exists(int'(trk_next))) begin
      trk_next = (trk_next + 1) % 128;
      // every tracker may be held by refused ops, so send those again
      if (trk_next == 0) begin
        resend_nacked();
        @(posedge clk);
      end
    end
    c = make_op(op, line, idx, cls, part, mode);
    send(c);
  endtask

  function automatic bit nack_pending(input int unsigned t);
    foreach (nack_q[i]) if (nack_q[i] == int'(t)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic send_random(input logic [MemLineW-1:0] line, input logic [PartW-1:0] part = '0);
    int unsigned r;
    r = $urandom_range(99);
    if (r < 45) send_op(LopWrite, line, $urandom_range(63), ClassW'($urandom_range(8)), part);
    else if (r < 85) send_op(LopRead, line, $urandom_range(63), '0, part);
    else if (r < 93) send_op(LopMerge, line, $urandom_range(63), '0, part);
    else send_op(LopRead, line, $urandom_range(63), '0, part, ModeBypass);
  endtask

  // Resend NACKed ops with their own tracker numbers, as svr_hif would
  task automatic resend_nacked();
    while (nack_q.size() > 0) begin
      int t;
      svr_cop_t c;
      t = nack_q.pop_front();
      c = '0;
      // the scoreboard dropped the op, so rebuild it from the retry store
      c = retry_ops[t];
      send(c);
    end
  endtask

  always @(posedge clk) begin
    if (lcmp_valid && lcmp_ready) retry_ops[int'(lcmp_op.lop.trk)] = lcmp_op;
  end

  // Resend refused ops until every op has completed
  task automatic drain();
    while (nack_q.size() > 0 || ops.size() > 0 || drv_q.size() > 0) begin
      repeat (20) @(posedge clk);
      resend_nacked();
    end
    quiesce();
  endtask

  task automatic quiesce(input int unsigned extra = 20);
    int unsigned idle;
    idle = 0;
    while (idle < extra) begin
      @(posedge clk);
      if (drv_q.size() == 0 && ops.size() == 0 && pend_q.size() == 0 && !lcmp_valid &&
          host_wr_q.size() == 0) idle++;
      else idle = 0;
    end
  endtask

  // A flush forked under traffic may still run, and its done pulse must not
  // end a later flush
  bit flush_busy;

  task automatic flush(input bit inval = 1'b0,
                       input logic [MemLineW-1:0] lo = '0, input logic [MemLineW-1:0] hi = '1);
    while (flush_busy) @(posedge clk);
    flush_busy = 1'b1;
    walk_inval <= inval;
    walk_lo    <= lo;
    walk_hi    <= hi;
    walk_req   <= 1'b1;
    do @(posedge clk); while (!walk_done);
    walk_req <= 1'b0;
    @(posedge clk);
    flush_busy = 1'b0;
    quiesce();
  endtask

  // every descriptor in DRAM matches the model, except lines pinned by a
  // write-back error
  task automatic check_dram(input logic [MemLineW-1:0] lo = '0,
                            input logic [MemLineW-1:0] hi = '1);
    int unsigned n;
    n = 0;
    foreach (model[line]) begin
      if (line < lo || line > hi || wb_failed.exists(line)) continue;
      if (mem_get(line) != model[line]) fail($sformatf("DRAM descriptor %h differs from model", line));
      n++;
    end
    $display("checked %0d descriptors in DRAM", n);
  endtask

  // Clears forked under traffic take turns on the one request port
  bit clear_busy;

  task automatic clear_page(input logic [MemLineW-1:0] line);
    while (clear_busy) @(posedge clk);
    clear_busy = 1'b1;
    clear_valid <= 1'b1;
    clear_line  <= line;
    do @(posedge clk); while (!clear_ready);
    clear_valid <= 1'b0;
    do @(posedge clk); while (!clear_done);
    model[line] = '0;
    clear_busy = 1'b0;
  endtask

  // line is the descriptor line, page and line_idx the host line in its region
  task automatic host_write_error(input logic [MemLineW-1:0] line, input bit is_managed,
                                  input logic [PartW-1:0] part = '0,
                                  input logic [RegionW-1:0] region = '0,
                                  input logic [PageIdxW-1:0] page = '0,
                                  input logic [LineIdxW-1:0] line_idx = '0);
    pend_t p;
    svr_wrctx_t ctx;
    ctx = '0;
    ctx.managed = is_managed;
    ctx.part    = part;
    ctx.region  = region;
    ctx.page    = page;
    ctx.line    = line_idx;
    ctx.desc_line = line;
    p.tag.src = SrcHostWr;
    p.tag.idx = '0;
    p.ctx = CtxW'(ctx);
    host_wr_q.push_back(p);
  endtask

  function automatic logic [MemLineW-1:0] line_of(input int unsigned set, input int unsigned tag);
    return MemLineW'(tag * MdcSets + set);
  endfunction

  // Hit-stage and modify-slot trace of one descriptor, for debugging
  logic [MemLineW-1:0] trace_line;
  bit                  trace_on;

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (u_dut.s2_valid_q && u_dut.lop.desc_line == trace_line) begin
        $display("%0d S2 kind %0d op %0d trk %0d replay %0d hit %0d pend %0d way %0d victim %0d alloc %0d wbhit %0d/%0d walloc %0d nack %0d act %p",
                 cycle, u_dut.s2_req_q.kind, u_dut.lop.op, u_dut.lop.trk, u_dut.s2_req_q.replay,
                 u_dut.u_cache.hit, u_dut.u_cache.hit_pend, u_dut.u_cache.hit_way,
                 u_dut.u_cache.victim_way, u_dut.u_cache.tag_upd.alloc, u_dut.u_cache.wb_look_hit,
                 u_dut.u_cache.wb_look_idx, u_dut.u_cache.w_alloc, u_dut.u_cache.nack, u_dut.act);
      end
      if (u_dut.s2_valid_q && u_dut.u_cache.w_alloc && u_dut.u_cache.w_alloc_line == trace_line) begin
        $display("%0d S2 evicts the traced line to wb %0d", cycle, u_dut.u_cache.wb_free_idx);
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_mdc_tier.svh"
  `include "tb_mdc_tests.svh"

  // ==========================================================================
  // Run control
  // ==========================================================================
  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    walk_req    = 1'b0;
    walk_inval  = 1'b0;
    walk_lo     = '0;
    walk_hi     = '0;
    clear_valid = 1'b0;
    clear_line  = '0;
    hold_wb_resp = 1'b0;
    ldec_hold    = 1'b0;
    clear_mode   = ModeCip;
    eng_stage    = '0;
    pool_cfg     = '0;
    frame_valid  = '0;
    frame_ptr    = '0;
    free_ready   = 1'b1;
    append_ok    = '1;
    lapfail      = '0;
    capfail      = '0;
    capfail_pg   = '0;
    frame_head   = '0;
    frame_member = '0;
    frame_wait   = '0;
    eng_every    = EngEveryW'(8);
    for (int p = 0; p < NumPart; p++) begin
      part_cfg[p] = '0;
      part_cfg[p].mshr_max = 5'd16;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "mdc_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    trace_on = $value$plusargs("trace=%h", trace_line);
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    -> tests_go;
    @(posedge clk);
    if (!test_known) fail("unknown test");
    wait (test_over);
    $display("%0d cycles", cycle);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
