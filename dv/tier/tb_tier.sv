// ============================================================================
// tb_tier.sv : svr_tier unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_tier;
  import svr_pkg::*;
  import svr_tier_pkg::*;

  // ==========================================================================
  // Clock, reset, ports
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  svr_region_t    [NumRegion-1:0]                csr_region;
  logic           [NumRegion-1:0]                region_hold = '0;
  svr_pool_cfg_t                                 csr_pool;
  svr_part_pool_t [  NumPart-1:0]                csr_part;
  logic           [  NumPart-1:0][FrameCntW-1:0] used_frames;
  logic           [  NumPart-1:0][FrameCntW-1:0] held_frames;
  logic           [  NumPart-1:0]                mdc_freed;
  logic           [  NumPart-1:0]                tier_freed;
  logic           [  NumPart-1:0]                frame_valid;
  logic                                          append_valid;
  svr_pgref_t                                    append;
  logic           [  NumPart-1:0]                append_ok;
  logic                                          promote_valid;
  svr_pgref_t                                    promote;
  logic           [  NumPart-1:0]                force_pulse;
  logic           [  NumPart-1:0]                park_pulse;
  logic           [  NumPart-1:0]                frame_wait = '0;
  logic           [  NumPart-1:0]                lapfail;
  logic                                          mdc_valid;
  logic                                          mdc_ready;
  svr_eop_t                                      mdc_op;
  svr_desc_t                                     mdc_stage;
  logic                                          rsp_valid;
  svr_ersp_t                                     rsp;
  logic                                          alloc_req_valid;
  logic                                          alloc_req_ready;
  svr_areq_t                                     alloc_req;
  logic                                          alloc_rsp_valid;
  svr_arsp_t                                     alloc_rsp;
  logic                                          free_valid;
  logic                                          free_ready;
  svr_free_t                                     free;
  logic                                          fence_req;
  logic                                          fence_done;
  logic           [  NumPart-1:0]                bg_ok;
  logic           [  NumPart-1:0][   BgLvlW-1:0] bg_level;
  logic           [  NumPart-1:0]                bg_full;
  logic           [  NumPart-1:0]                lap_start;
  logic           [  NumPart-1:0]                lap_fail;
  logic                                          ring_charge_valid;
  svr_bgchg_t                                    ring_charge;
  logic           [  NumPart-1:0]                sweep_idle;
  logic           [  NumPart-1:0]                force_idle;
  logic                                          eng_idle;
  logic                                          eng_charge_valid;
  svr_bgchg_t                                    eng_charge;
  logic                                          msch_valid;
  logic                                          msch_ready;
  svr_dreq_t                                     msch_req;
  svr_wdata_t                                    msch_wdata;
  logic                                          rd_valid;
  svr_drd_t                                      rd;
  logic                                          wr_valid;
  svr_dwr_t                                      wr;
  logic                                          err_valid;
  svr_err_t                                      err;
  logic           [NumRegion-1:0]                busy;
  logic                                          ldec_rd_valid;
  svr_crd_t                                      ldec_rd;
  logic                                          mark_valid;
  logic           [     EngW-1:0]                mark;

  svr_tier dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .csr_tier_region_i       (csr_region),
      .csr_tier_region_hold_i  (region_hold),
      .csr_tier_pool_i         (csr_pool),
      .csr_tier_part_i         (csr_part),
      .alloc_used_frames_i     (used_frames),
      .alloc_tier_held_frames_i(held_frames),
      .alloc_tier_mdc_freed_i  (mdc_freed),
      .alloc_tier_freed_i      (tier_freed),
      .alloc_mdc_frame_valid_i (frame_valid),
      .mdc_tier_append_valid_i (append_valid),
      .mdc_tier_append_i       (append),
      .tier_mdc_append_ok_o    (append_ok),
      .mdc_tier_promote_valid_i(promote_valid),
      .mdc_tier_promote_i      (promote),
      .mdc_tier_force_i        (force_pulse),
      .mdc_tier_park_i         (park_pulse),
      .hif_tier_frame_wait_i   (frame_wait),
      .tier_mdc_lapfail_o      (lapfail),
      .tier_hif_lap_start_o    (lap_start),
      .tier_hif_lap_fail_o     (lap_fail),
      .tier_mdc_valid_o        (mdc_valid),
      .tier_mdc_ready_i        (mdc_ready),
      .tier_mdc_op_o           (mdc_op),
      .tier_mdc_stage_o        (mdc_stage),
      .mdc_eng_rsp_valid_i     (rsp_valid),
      .mdc_eng_rsp_i           (rsp),
      .ldec_eng_rd_valid_i     (ldec_rd_valid),
      .ldec_eng_rd_i           (ldec_rd),
      .ldec_eng_mark_valid_i   (mark_valid),
      .ldec_eng_mark_i         (mark),
      .tier_alloc_req_valid_o  (alloc_req_valid),
      .tier_alloc_req_ready_i  (alloc_req_ready),
      .tier_alloc_req_o        (alloc_req),
      .alloc_tier_rsp_valid_i  (alloc_rsp_valid),
      .alloc_tier_rsp_i        (alloc_rsp),
      .tier_alloc_free_valid_o (free_valid),
      .tier_alloc_free_ready_i (free_ready),
      .tier_alloc_free_o       (free),
      .tier_hif_fence_req_o    (fence_req),
      .hif_tier_fence_done_i   (fence_done),
      .qos_tier_bg_level_i     (bg_level),
      .qos_tier_bg_full_i      (bg_full),
      .tier_bg_charge_valid_o  (eng_charge_valid),
      .tier_bg_charge_o        (eng_charge),
      .tier_qos_ring_charge_valid_o(ring_charge_valid),
      .tier_qos_ring_charge_o  (ring_charge),
      .tier_msch_valid_o       (msch_valid),
      .tier_msch_ready_i       (msch_ready),
      .tier_msch_req_o         (msch_req),
      .tier_msch_wdata_o       (msch_wdata),
      .msch_rd_valid_i         (rd_valid),
      .msch_rd_i               (rd),
      .msch_wr_valid_i         (wr_valid),
      .msch_wr_i               (wr),
      .tier_csr_err_valid_o    (err_valid),
      .tier_csr_err_o          (err),
      .tier_csr_busy_o         (busy),
      .tier_csr_sweep_idle_o   (sweep_idle),
      .tier_csr_force_idle_o   (force_idle),
      .tier_csr_eng_idle_o     (eng_idle)
  );

  // ==========================================================================
  // Test control
  // ==========================================================================
  string test_name;
  string shown_name;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 400000;
  int unsigned seed = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s: %s (cycle %0d)", shown_name, msg, cycle);
    $finish;
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic int unsigned rnd(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic logic [MemFrameW-1:0] desc_base(input int r);
    return MemFrameW'('h1000 * (r + 1));
  endfunction

  function automatic logic [MemFrameW-1:0] ring_base(input int p);
    return MemFrameW'('h20000 + 'h100 * p);
  endfunction

  task automatic set_ring(input int p, input int size);
    csr_part[p].ring_size = MemFrameW'(size);
  endtask

  task automatic set_marks(input int p, input int high, input int low);
    csr_part[p].frame_high = MemFrameW'(high);
    csr_part[p].frame_low  = MemFrameW'(low);
  endtask

  initial begin
    csr_pool = '0;
    for (int r = 0; r < NumRegion; r++) begin
      csr_region[r]           = '0;
      csr_region[r].en        = r < 4;
      csr_region[r].mode      = r < 4 ? ModeTiered : ModeBypass;
      csr_region[r].base      = HostPageW'(r * 'h100000);
      csr_region[r].limit     = HostPageW'(r * 'h100000 + 'hfffff);
      csr_region[r].desc_base = desc_base(r);
    end
    for (int p = 0; p < NumPart; p++) begin
      csr_part[p]             = '0;
      csr_part[p].frame_quota = 24'd4096;
      csr_part[p].ring_base   = ring_base(p);
      csr_part[p].ring_size   = 24'd1024;
      csr_part[p].frame_high  = 24'hffffff;
      csr_part[p].frame_low   = 24'd0;
    end
  end

  // ==========================================================================
  // Descriptor model (the LopAge side of svr_mdc and the engine ops)
  // ==========================================================================
  typedef enum int {
    AgeModel,
    AgeKeep,
    AgeStale
  } age_mode_e;

  age_mode_e age_mode = AgeModel;
  svr_desc_t desc_m[longint];
  bit locked_m[longint];
  bit fetch_err_m[longint];
  longint fail_commit_key = -1;
  int unsigned mdc_ready_pct = 70;

  int used[NumPart];
  int frames_left[NumPart];
  int chunk_budget = 1 << 20;

  function automatic longint key(input logic [RegionW-1:0] r, input logic [PageIdxW-1:0] pg);
    return (longint'(r) << PageIdxW) | longint'(pg);
  endfunction

  function automatic svr_desc_t get_desc(input longint k);
    return desc_m.exists(k) ? desc_m[k] : '0;
  endfunction

  function automatic bit all_zero(input svr_desc_t d);
    return d.cls == '0;
  endfunction

  function automatic bit has_storage(input svr_desc_t d);
    return d.chunk != '0;
  endfunction

  // ==========================================================================
  // Append path of svr_mdc: one append a cycle, decided while the ring is
  // ok and shown from a register in the next cycle, never to the ring of the
  // append shown in the deciding cycle
  // ==========================================================================
  svr_pgref_t app_q[$];
  logic       app_next_valid;
  svr_pgref_t app_next;

  initial begin
    append_valid = 1'b0;
    append = '0;
    app_next_valid = 1'b0;
    app_next = '0;
    forever begin
      @(posedge clk);
      #1;
      append_valid = rst_n && app_next_valid;
      append = app_next;
      app_next_valid = 1'b0;
      if (rst_n && app_q.size() != 0 && append_ok[app_q[0].part] &&
          !(append_valid && append.part == app_q[0].part)) begin
        app_next_valid = 1'b1;
        app_next = app_q.pop_front();
      end
    end
  end

  // ==========================================================================
  // Frame accounting of svr_alloc
  // ==========================================================================
  // tier_freed is the allocator's level of free growth frames: high while a
  // test holds frame_free_tb, and for one cycle after a frame is freed.
  // A freed frame stays in use for free_lag cycles, as behind a stack
  // spill, and is left out of the held count meanwhile.
  int freed_q[$];
  logic [NumPart-1:0] frame_valid_tb;
  logic [NumPart-1:0] frame_free_tb = '0;
  int free_lag = 0;
  int in_flight[NumPart];

  typedef struct {
    longint unsigned due;
    int              part;
  } land_t;

  land_t land_q[$];

  // As in svr_alloc, the held count follows a free one cycle after the use
  // would, that is two cycles after the handshake
  always_comb begin
    for (int p = 0; p < NumPart; p++) used_frames[p] = FrameCntW'(used[p] < 0 ? 0 : used[p]);
  end

  always @(posedge clk) begin
    for (int p = 0; p < NumPart; p++)
      held_frames[p] <= FrameCntW'(used[p] - in_flight[p] < 0 ? 0 : used[p] - in_flight[p]);
  end
  assign frame_valid = frame_valid_tb;

  function automatic void land_frame(input int p);
    used[p]--;
    if (used[p] < 0) begin
      $display("TEST FAILED: %s: frame use of partition %0d below zero", shown_name, p);
      $finish;
    end
    freed_q.push_back(p);
  endfunction

  function automatic void free_frame(input int p);
    if (free_lag == 0) begin
      land_frame(p);
    end else begin
      in_flight[p]++;
      land_q.push_back('{due: cycle + longint'(free_lag), part: p});
    end
  endfunction

  initial begin
    tier_freed = '0;
    forever begin
      @(posedge clk);
      #1;
      while (land_q.size() != 0 && land_q[0].due <= cycle) begin
        in_flight[land_q[0].part]--;
        land_frame(land_q.pop_front().part);
      end
      tier_freed = frame_free_tb;
      if (freed_q.size() != 0 && $urandom % 2 == 0) tier_freed[freed_q.pop_front()] = 1'b1;
    end
  end

  // An all-zero page's frame is freed by svr_mdc when it answers. svr_alloc
  // takes the free one to four cycles after the answer is seen and pulses
  // the partition in the next cycle, when the use here already shows it.
  typedef struct {
    longint unsigned due;
    int              part;
  } zero_t;

  zero_t zero_q[$];

  initial begin
    mdc_freed = '0;
    forever begin
      @(posedge clk);
      #1;
      mdc_freed = '0;
      if (zero_q.size() != 0 && zero_q[0].due <= cycle) begin
        free_frame(zero_q[0].part);
        mdc_freed[zero_q.pop_front().part] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Background buckets of svr_qos
  // ==========================================================================
  // bg_ok says whether a test gives p's bucket the largest move, either as a
  // level or as a full shallow bucket. Level and full are drawn again in
  // every cycle within that choice.
  initial begin
    bg_level = '0;
    bg_full  = '0;
    forever begin
      @(posedge clk);
      #1;
      for (int p = 0; p < NumPart; p++) begin
        if (bg_ok[p] && $urandom % 4 == 0) begin
          bg_full[p]  = 1'b1;
          bg_level[p] = BgLvlW'(rnd(0, MoveLinesMax - 1));
        end else if (bg_ok[p]) begin
          bg_full[p]  = 1'($urandom % 2);
          bg_level[p] = BgLvlW'(rnd(MoveLinesMax, 4000));
        end else begin
          bg_full[p]  = 1'b0;
          bg_level[p] = BgLvlW'(int'(rnd(0, 2 * MoveLinesMax - 1)) - int'(MoveLinesMax));
        end
      end
    end
  end

  // Ring lines charged and ring requests taken, per partition
  int unsigned ring_charged[NumPart];
  int unsigned ring_taken[NumPart];

  always @(posedge clk) begin
    if (rst_n && ring_charge_valid) begin
      if (ring_charge.lines != BgChgW'(1)) fail("ring charge of more than one line");
      ring_charged[ring_charge.part]++;
    end
  end

  // ==========================================================================
  // Reference rings
  // ==========================================================================
  typedef struct {
    longint unsigned seq;
    int unsigned     pos;
    svr_pgref_t      pg;
    bit              lost;
  } ref_ent_t;

  ref_ent_t ring_ref[NumPart][$];
  int ref_out[NumPart];  // popped from the ring, still in the reference
  longint unsigned app_seq[NumPart];
  int unsigned ring_max[NumPart];
  int unsigned ages[NumPart];
  int unsigned forced_ages[NumPart];
  int unsigned lost_entries = 0;

  function automatic void ref_append(input svr_pgref_t pg);
    ref_ent_t e;
    int unsigned size;
    size   = int'(csr_part[pg.part].ring_size);
    e.seq  = app_seq[pg.part];
    e.pos  = int'(app_seq[pg.part] % longint'(size));
    e.pg   = pg;
    e.lost = 1'b0;
    app_seq[pg.part]++;
    ring_ref[pg.part].push_back(e);
    if (ring_ref[pg.part].size() > ring_max[pg.part]) ring_max[pg.part] = ring_ref[pg.part].size();
    if (ref_held(pg.part) > size) begin
      $display("TEST FAILED: %s: ring %0d over its size", shown_name, pg.part);
      $finish;
    end
  endfunction

  // Entries the ring itself holds
  function automatic int ref_held(input int p);
    return ring_ref[p].size() - ref_out[p];
  endfunction

  function automatic int ref_live(input int p);
    int n = 0;
    foreach (ring_ref[p][i]) if (!ring_ref[p][i].lost) n++;
    return n;
  endfunction

  // Entries of a failed ring line are lost to the sweep
  function automatic void ref_lose(input int p, input logic [MemAddrW-1:0] addr,
                                   input logic [MemStrbW-1:0] strb);
    longint unsigned line;
    line = (addr - {ring_base(p), 12'd0}) >> 6;
    foreach (ring_ref[p][i]) begin
      if (!ring_ref[p][i].lost && ring_ref[p][i].pos / 16 == line &&
          strb[4*(ring_ref[p][i].pos%16)]) begin
        ring_ref[p][i].lost = 1'b1;
        lost_entries++;
      end
    end
  endfunction

  function automatic void ref_take(input svr_pgref_t pg);
    ref_ent_t e;
    int p = int'(pg.part);
    while (ring_ref[p].size() != 0 && ring_ref[p][0].lost) begin
      void'(ring_ref[p].pop_front());
      ref_out[p]--;
    end
    if (ring_ref[p].size() == 0) begin
      $display("TEST FAILED: %s: pop of ring %0d page %0d with the reference ring empty",
               shown_name, p, pg.page);
      $finish;
    end
    e = ring_ref[p].pop_front();
    ref_out[p]--;
    if (e.pg.region != pg.region || e.pg.page != pg.page) begin
      $display("TEST FAILED: %s: ring %0d popped region %0d page %0d, expected region %0d page %0d",
               shown_name, p, pg.region, pg.page, e.pg.region, e.pg.page);
      $finish;
    end
  endfunction

  function automatic void ref_pop(input svr_eop_t op);
    ref_take('{part: op.part, region: op.region, page: op.page});
    if (op.desc_line != {desc_base(op.region), 6'd0} + MemLineW'(op.page)) begin
      $display("TEST FAILED: %s: look-up descriptor line wrong", shown_name);
      $finish;
    end
  endfunction

  // ==========================================================================
  // Watermark reference: the sweep of p runs only while needed
  // ==========================================================================
  // At or below the low watermark p is never needed, also where the low
  // watermark is set above the high one
  bit need_ref[NumPart];
  longint unsigned need_seen[NumPart];
  bit forced_seen[NumPart];

  always @(posedge clk) begin
    for (int p = 0; p < NumPart; p++) begin
      if (used[p] <= int'(csr_part[p].frame_low)) need_ref[p] = 1'b0;
      else if (used[p] > int'(csr_part[p].frame_high)) need_ref[p] = 1'b1;
      if (need_ref[p]) need_seen[p] = cycle;
    end
  end

  // ==========================================================================
  // svr_mdc engine port
  // ==========================================================================
  typedef struct {
    longint unsigned due;
    svr_ersp_t       r;
  } rsp_item_t;

  rsp_item_t rsp_q[$];
  svr_eop_t ops_seen[$];

  // Copy reads return the line from svr_ldec, and a good commit sends the
  // write marker after it
  typedef struct {
    longint unsigned due;
    svr_crd_t        r;
  } crd_item_t;

  crd_item_t crd_q[$];
  longint unsigned mark_q[$];

  function automatic logic [HostDataW-1:0] line_data(input svr_desc_t d, input int i);
    logic [HostDataW-1:0] v;
    unique case (d.cls[i])
      4'd0: v = '0;
      4'd1: v = {8{64'h0123_4567_89ab_cdef}};
      default: for (int w = 0; w < HostDataW / 32; w++) v[32*w+:32] = $urandom;
    endcase
    return v;
  endfunction

  function automatic svr_ersp_t handle_op(input svr_eop_t op, input svr_desc_t stage);
    svr_ersp_t r;
    longint k;
    svr_desc_t d;
    k = key(op.region, op.page);
    d = get_desc(k);
    r = '0;
    r.op = op.op;
    r.eng = op.eng;
    r.desc = d;
    unique case (op.op)
      LopAge: begin
        if (age_mode == AgeStale) begin
          r.status = EngStale;
        end else if (age_mode == AgeKeep) begin
          r.status = EngKeep;
        end else if (fetch_err_m.exists(k)) begin
          // the descriptor fetch failed: nothing changes
          r.status = EngFetchErr;
        end else if (!(d.tier && d.part == op.part && d.ring)) begin
          if (d.ring && !(d.tier && d.part == op.part)) d.ring = 1'b0;
          r.status = EngStale;
        end else if (locked_m.exists(k) && locked_m[k]) begin
          r.status = EngKeep;
        end else if (all_zero(d)) begin
          d = '0;
          r.status = EngFreed;
        end else if (d.hotness == 0 || op.force_age) begin
          r.status = EngDemote;
        end else begin
          d.hotness--;
          r.status = EngKeep;
        end
        desc_m[k] = d;
      end
      LopLock: begin
        if (locked_m.exists(k) && locked_m[k]) r.status = EngBusy;
        else if (d.poison) r.status = EngPoison;
        else begin
          locked_m[k] = 1'b1;
          r.status = EngOk;
        end
      end
      LopCommit: begin
        if (k == fail_commit_key) begin
          r.status = EngPoison;
        end else if (stage.tier && !stage.ring && !append_ok[stage.part]) begin
          r.status = EngBusy;
        end else begin
          d = stage;
          if (d.tier && !d.ring) begin
            d.ring = 1'b1;
            app_q.push_back('{part: d.part, region: op.region, page: op.page});
          end
          desc_m[k] = d;
          locked_m[k] = 1'b0;
          r.status = EngOk;
          mark_q.push_back(cycle + rnd(2, 10));
        end
      end
      LopAbort: begin
        locked_m[k] = 1'b0;
        r.status = EngOk;
      end
      LopCopyRd: begin
        crd_item_t c;
        c.due = cycle + rnd(4, 30);
        if (crd_q.size() != 0 && c.due <= crd_q[$].due) c.due = crd_q[$].due + 1;
        c.r = '{eng: op.eng, slot: op.slot, resp: RespOkay, data: line_data(d, int'(op.line))};
        crd_q.push_back(c);
      end
      default: begin
        $display("TEST FAILED: %s: unexpected engine op %0d", shown_name, op.op);
        $finish;
      end
    endcase
    return r;
  endfunction

  initial begin
    mdc_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    ldec_rd_valid = 1'b0;
    ldec_rd = '0;
    mark_valid = 1'b0;
    mark = '0;
    forever begin
      @(posedge clk);
      // sampled before the edge's updates
      if (rst_n && mdc_valid && mdc_ready) begin
        rsp_item_t it;
        longint unsigned last;
        if (mdc_op.op == LopAge) begin
          ref_pop(mdc_op);
          ages[mdc_op.part]++;
          if (mdc_op.force_age) forced_ages[mdc_op.part]++;
          if (!forced_seen[mdc_op.part] && cycle - need_seen[mdc_op.part] > 16) begin
            $display("TEST FAILED: %s: sweep of partition %0d ran below its watermark", shown_name,
                     mdc_op.part);
            $finish;
          end
          if (!busy[mdc_op.region]) begin
            $display("TEST FAILED: %s: region %0d not busy under a look-up", shown_name,
                     mdc_op.region);
            $finish;
          end
        end
        ops_seen.push_back(mdc_op);
        it.r = handle_op(mdc_op, mdc_stage);
        if (mdc_op.op != LopCopyRd) begin
          last   = rsp_q.size() != 0 ? rsp_q[$].due : 0;
          it.due = cycle + rnd(1, 6);
          if (it.due <= last) it.due = last + 1;
          rsp_q.push_back(it);
        end
      end
      #1;
      ldec_rd_valid = 1'b0;
      if (crd_q.size() != 0 && crd_q[0].due <= cycle) begin
        ldec_rd_valid = 1'b1;
        ldec_rd = crd_q[0].r;
        void'(crd_q.pop_front());
      end
      mark_valid = 1'b0;
      if (mark_q.size() != 0 && mark_q[0] <= cycle) begin
        mark_valid = 1'b1;
        mark = EngW'(EngTier);
        void'(mark_q.pop_front());
      end
      rsp_valid = 1'b0;
      if (rsp_q.size() != 0 && rsp_q[0].due <= cycle) begin
        rsp_valid = 1'b1;
        rsp = rsp_q.pop_front().r;
        if (rsp.op == LopAge && rsp.status == EngFreed) begin
          longint unsigned due;
          due = cycle + longint'(rnd(1, 4));
          if (zero_q.size() != 0 && due <= zero_q[$].due) due = zero_q[$].due + 1;
          zero_q.push_back('{due: due, part: int'(rsp.desc.part)});
        end
      end
      mdc_ready = rst_n && ($urandom % 100 < mdc_ready_pct);
    end
  end

  // ==========================================================================
  // svr_alloc engine port and the read fence
  // ==========================================================================
  initial begin
    alloc_req_ready = 1'b0;
    alloc_rsp_valid = 1'b0;
    alloc_rsp = '0;
    free_ready = 1'b0;
    fence_done = 1'b0;
    forever begin
      logic take_req;
      logic take_free;
      logic take_fence;
      svr_areq_t req_s;
      svr_free_t free_s;
      @(posedge clk);
      take_req = rst_n && alloc_req_valid && alloc_req_ready;
      req_s = alloc_req;
      take_free = rst_n && free_valid && free_ready;
      free_s = free;
      take_fence = rst_n && fence_req;
      #1;
      alloc_rsp_valid = 1'b0;
      if (take_req) begin
        alloc_rsp_valid = 1'b1;
        alloc_rsp = '0;
        if (req_s.chunk) begin
          if (chunk_budget > 0) begin
            chunk_budget--;
            alloc_rsp = '{ok: 1'b1, ptr: ChunkPtrW'(rnd(1, 1 << 20))};
          end
        end else if (frames_left[req_s.part] > 0) begin
          frames_left[req_s.part]--;
          used[req_s.part]++;
          alloc_rsp = '{ok: 1'b1, ptr: ChunkPtrW'(rnd(1, 1 << 20) << 3)};
        end
      end
      if (take_free) begin
        for (int k = 0; k < ChunksPerPg; k++) begin
          if (free_s.mask[k]) begin
            if (free_s.chunk) chunk_budget++;
            else free_frame(int'(free_s.part));
          end
        end
      end
      fence_done = take_fence;
      alloc_req_ready = rst_n;
      free_ready = rst_n && ($urandom % 4 != 0);
    end
  end

  // ==========================================================================
  // DRAM on client lane 3
  // ==========================================================================
  typedef struct {
    longint unsigned     due;
    logic                read;
    svr_tag_t            tag;
    logic [CtxW-1:0]     ctx;
    svr_resp_e           resp;
    logic [MemDataW-1:0] data;
  } dram_item_t;

  logic [MemDataW-1:0] mem[longint];
  dram_item_t dram_rd_q[$];
  dram_item_t dram_wr_q[$];
  int unsigned lane_ready_pct = 80;
  int unsigned dram_lat_min = 8;
  int unsigned dram_lat_max = 40;
  int unsigned ring_fills = 0;
  int unsigned ring_spills = 0;
  int unsigned tier_writes = 0;
  int fail_fill_at = -1;
  int fail_spill_at = -1;

  // Read answers can be held back, so that they leave back to back once
  // released, and answers of other sources can be mixed in
  bit dram_rd_hold = 1'b0;
  int unsigned foreign_pct = 0;
  int unsigned foreign_answers = 0;

  typedef struct {
    logic                spill;
    int                  part;
    logic [MemAddrW-1:0] addr;
  } ring_err_t;

  ring_err_t ring_errs[$];
  svr_err_t  errs_seen[$];

  // Read answers of other clients on the same response bus
  svr_src_e foreign_src[4] = '{SrcMdcFill, SrcAlloc, SrcCopyRd, SrcHostRd};
  logic foreign;

  initial begin
    msch_ready = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    rd = '0;
    wr = '0;
    forever begin
      @(posedge clk);
      if (rst_n && err_valid) errs_seen.push_back(err);
      if (rst_n && msch_valid && msch_ready) begin
        dram_item_t it;
        longint line;
        int p;
        line = longint'(msch_req.addr >> 6);
        it.read = !msch_req.write;
        it.tag = msch_req.tag;
        it.ctx = msch_req.ctx;
        it.resp = RespOkay;
        it.data = '0;
        p = int'(msch_req.part);
        if (msch_req.tag.src == SrcRing) begin
          ring_taken[p]++;
          if (msch_req.addr < {ring_base(
                  p
              ), 12'd0} || msch_req.addr >= {ring_base(
                  p
              ), 12'd0} + 4 * longint'(csr_part[p].ring_size) || msch_req.prio != PrioBg ||
                  msch_req.addr[5:0] != 0) begin
            $display("TEST FAILED: %s: ring access outside ring %0d: %h", shown_name, p,
                     msch_req.addr);
            $finish;
          end
          if (msch_req.write) begin
            if (int'(ring_spills) == fail_spill_at) begin
              it.resp = RespSlverr;
              ref_lose(p, msch_req.addr, msch_wdata.strb);
              ring_errs.push_back('{spill: 1'b1, part: p, addr: msch_req.addr});
            end
            ring_spills++;
          end else begin
            if (int'(ring_fills) == fail_fill_at) begin
              it.resp = RespSlverr;
              ref_lose(p, msch_req.addr, '1);
              ring_errs.push_back('{spill: 1'b0, part: p, addr: msch_req.addr});
            end
            ring_fills++;
          end
        end else if (msch_req.tag.src == SrcTier && msch_req.write) begin
          tier_writes++;
        end else begin
          $display("TEST FAILED: %s: lane request with source %0d", shown_name, msch_req.tag.src);
          $finish;
        end
        if (msch_req.write) begin
          logic [MemDataW-1:0] d;
          d = mem.exists(line) ? mem[line] : {16{32'h81ff_ffff}};
          if (it.resp == RespOkay) begin
            for (int b = 0; b < MemStrbW; b++)
            if (msch_wdata.strb[b]) d[8*b+:8] = msch_wdata.data[8*b+:8];
            mem[line] = d;
          end
        end else begin
          it.data = mem.exists(line) ? mem[line] : {16{32'h81ff_ffff}};
        end
        it.due = cycle + rnd(dram_lat_min, dram_lat_max);
        if (it.read) begin
          if (dram_rd_q.size() != 0 && it.due <= dram_rd_q[$].due) it.due = dram_rd_q[$].due + 1;
          dram_rd_q.push_back(it);
        end else begin
          if (dram_wr_q.size() != 0 && it.due <= dram_wr_q[$].due) it.due = dram_wr_q[$].due + 1;
          dram_wr_q.push_back(it);
        end
      end
      #1;
      rd_valid = 1'b0;
      wr_valid = 1'b0;
      foreign = 1'b0;
      if (foreign_pct != 0) foreign = $urandom % 100 < foreign_pct;
      if (foreign) begin
        rd_valid = 1'b1;
        rd.tag.src = foreign_src[$urandom%$size(foreign_src)];
        rd.tag.idx = TrkW'($urandom);
        rd.ctx = CtxW'({$urandom, $urandom, $urandom});
        rd.resp = $urandom % 2 == 0 ? RespOkay : RespSlverr;
        for (int w = 0; w < MemDataW / 32; w++) rd.data[32*w+:32] = $urandom;
        foreign_answers++;
      end else if (!dram_rd_hold && dram_rd_q.size() != 0 && dram_rd_q[0].due <= cycle) begin
        rd_valid = 1'b1;
        rd = '{
            tag: dram_rd_q[0].tag,
            ctx: dram_rd_q[0].ctx,
            resp: dram_rd_q[0].resp,
            data: dram_rd_q[0].data
        };
        void'(dram_rd_q.pop_front());
      end
      if (dram_wr_q.size() != 0 && dram_wr_q[0].due <= cycle) begin
        wr_valid = 1'b1;
        wr = '{tag: dram_wr_q[0].tag, ctx: dram_wr_q[0].ctx, resp: dram_wr_q[0].resp};
        void'(dram_wr_q.pop_front());
      end
      msch_ready = rst_n && ($urandom % 100 < lane_ready_pct);
    end
  end

  // Fill answers as the ring takes them, a cycle after they arrive: back to
  // back, in the cycle in which their ring pops or its head is empty, next
  // to an answer of another source, and followed at once by the next fill
  int unsigned fill_back_to_back = 0;
  int unsigned fill_at_pop = 0;
  int unsigned fill_to_empty_head = 0;
  int unsigned fill_by_foreign = 0;
  int unsigned fill_then_refill = 0;
  logic fill_past = 1'b0;
  logic [PartW-1:0] fill_part_past = '0;
  logic foreign_past = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_ring.ret_fire) begin
        if (fill_past) fill_back_to_back++;
        if (dut.u_ring.pop_valid_i && dut.u_ring.pop_part_i == dut.u_ring.ret_part) fill_at_pop++;
        if (dut.u_ring.head_cnt_q[dut.u_ring.ret_part] == '0) fill_to_empty_head++;
        if (rd_valid && rd.tag.src != SrcRing) fill_by_foreign++;
      end
      if (rd_valid && rd.tag.src == SrcRing && foreign_past) fill_by_foreign++;
      if (dut.u_ring.fill_fire && fill_past && dut.u_ring.fill_part == fill_part_past)
        fill_then_refill++;
    end
    fill_past      <= dut.u_ring.ret_fire;
    fill_part_past <= dut.u_ring.ret_part;
    foreign_past   <= rd_valid && rd.tag.src != SrcRing;
  end

  // ==========================================================================
  // Ring appends seen at the ring: svr_mdc and the sweep's own
  // ==========================================================================
  svr_mvcmd_t cmds_seen[$];
  svr_mvdone_t dones_seen[$];
  bit dones_short[$];
  int unsigned lapfails = 0;
  int unsigned sweep_drops = 0;
  int unsigned drops_expected = 0;
  int unsigned force_promote_meets = 0;
  logic append_late_valid = 1'b0;
  svr_pgref_t append_late;
  logic [NumPart-1:0] lapfail_q = '0;

  // Lap reference: lapfail of p may rise only after the forced look-ups since
  // the force cover every entry the ring held at the force, with no frame
  // freed to p meanwhile. A new parking moves the reference to itself, and a
  // retry under lapfail starts none.
  bit lap_ref_active[NumPart];
  int lap_ref_need[NumPart];
  int lap_ref_base[NumPart];

  // Lap pulses: every lap_fail closes a lap that lap_start opened, after
  // the forced look-ups of every entry its ring held, with no look-up
  // answered EngFreed and no demotion of p committed since the start.
  bit pulse_lap_open[NumPart];
  int pulse_lap_need[NumPart];
  int pulse_lap_base[NumPart];
  longint unsigned pulse_lap_cycle[NumPart];
  longint unsigned last_free_cycle[NumPart];
  int unsigned lap_starts[NumPart];
  int unsigned lap_fails[NumPart];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid && rsp.op == LopAge && rsp.status == EngFreed)
        last_free_cycle[dut.u_sweep.part_q] = cycle;
      if (dut.done_valid && dut.done.kind == MoveDemote && dut.done.status == MvCommitted)
        last_free_cycle[dut.done.pg.part] = cycle;
      for (int p = 0; p < NumPart; p++) begin
        if (lap_start[p] && lap_fail[p]) fail($sformatf("lap of %0d starts and fails at once", p));
        if (lap_fail[p]) begin
          lap_fails[p]++;
          if (!pulse_lap_open[p]) fail($sformatf("lap_fail of %0d with no lap open", p));
          if (int'(forced_ages[p]) - pulse_lap_base[p] + 2 < pulse_lap_need[p])
            fail($sformatf("lap_fail of %0d after %0d of %0d forced look-ups", p,
                           int'(forced_ages[p]) - pulse_lap_base[p], pulse_lap_need[p]));
          if (last_free_cycle[p] >= pulse_lap_cycle[p])
            fail($sformatf("lap_fail of %0d after a frame was freed in the lap", p));
          pulse_lap_open[p] = 1'b0;
        end
        if (lap_start[p]) begin
          lap_starts[p]++;
          pulse_lap_open[p]  = 1'b1;
          pulse_lap_need[p]  = ref_live(p);
          pulse_lap_base[p]  = int'(forced_ages[p]);
          pulse_lap_cycle[p] = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    lapfail_q <= lapfail;
    for (int p = 0; p < NumPart; p++) begin
      if (lapfail[p] && !lapfail_q[p]) begin
        lapfails++;
        if (!lap_ref_active[p]) begin
          $display("TEST FAILED: %s: lapfail of %0d without a forced lap", shown_name, p);
          $finish;
        end
        if (int'(forced_ages[p]) - lap_ref_base[p] + 2 < lap_ref_need[p]) begin
          $display("TEST FAILED: %s: lapfail of %0d after %0d of %0d forced look-ups", shown_name,
                   p, int'(forced_ages[p]) - lap_ref_base[p], lap_ref_need[p]);
          $finish;
        end
        lap_ref_active[p] = 1'b0;
      end
      if (tier_freed[p]) lap_ref_active[p] = 1'b0;
      if ((force_pulse[p] && park_pulse[p] && !tier_freed[p]) ||
          (force_pulse[p] && !lap_ref_active[p] && !lapfail[p])) begin
        lap_ref_active[p] = 1'b1;
        lap_ref_need[p]   = ref_live(p);
        lap_ref_base[p]   = int'(forced_ages[p]);
      end
    end
  end

  // ==========================================================================
  // Idle status
  // ==========================================================================
  // Work of p in the sweep, a running sweep of p or a forced lap in one cycle
  // reads as not idle in the next. So do a move, a command and a queued
  // promotion for the engine.
  logic [NumPart-1:0] sweep_busy_ref;
  logic [NumPart-1:0] force_busy_ref;
  logic               eng_busy_ref;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPart; p++) begin
        if (sweep_busy_ref[p] && sweep_idle[p]) fail($sformatf("sweep of %0d idle while busy", p));
        if (force_busy_ref[p] && force_idle[p]) fail($sformatf("forced lap of %0d shown idle", p));
      end
      if (eng_busy_ref && eng_idle) fail("engine idle with a move, a command or a promotion");
    end
    for (int p = 0; p < NumPart; p++) begin
      sweep_busy_ref[p] = (dut.u_sweep.state_q != SweepIdle && dut.u_sweep.part_q == PartW'(p)) ||
                          (dut.u_sweep.dem_q != DemIdle && dut.u_sweep.dem_pg_q.part == PartW'(p)) ||
                          (dut.u_sweep.keep_valid_q && dut.u_sweep.keep_q.part == PartW'(p)) ||
                          dut.u_sweep.force_q[p] ||
                          (dut.u_sweep.above_q[p] && !dut.u_sweep.rest_q[p]);
      force_busy_ref[p] = dut.u_sweep.force_q[p] || dut.u_sweep.lap_active_q[p];
    end
    eng_busy_ref = dut.run_valid_q || dut.cmd_valid_q || dut.u_promo.valid_q != '0;
  end

  // ==========================================================================
  // Region hold
  // ==========================================================================
  // An entry of a held region is popped and goes back to the ring with no
  // look-up, so the reference takes it at the pop and the sweep's append
  // brings it back. No command of a held region may reach the engine, and a
  // held region is never busy without a look-up or a move in flight.
  int unsigned held_passes = 0;
  int unsigned held_cancels = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sweep.state_q == SweepLook && dut.u_sweep.ent_q.valid &&
          region_hold[dut.u_sweep.ent_q.region]) begin
        ref_take('{part: dut.u_sweep.part_q, region: dut.u_sweep.ent_q.region,
                   page: dut.u_sweep.ent_q.page});
        held_passes++;
      end
      if (dut.cmd_valid_q && region_hold[dut.cmd_q.pg.region]) held_cancels++;
      if (dut.u_copy.cmd_valid_i && dut.u_copy.cmd_ready_o &&
          region_hold[dut.u_copy.cmd_i.pg.region])
        fail($sformatf("move of held region %0d started", dut.u_copy.cmd_i.pg.region));
    end
  end

  // Commit drain, as svr_csr sees it: from the second cycle of a hold, the
  // first cycle in which the region reads not busy ends the drain. From then
  // on, while the hold stays, no look-up or engine op may name the region,
  // no move of it may start and it may not read busy again.
  logic [NumRegion-1:0] hold_past_tb = '0;
  logic [NumRegion-1:0] drained = '0;
  int unsigned drains = 0;
  int unsigned drain_waits = 0;
  int unsigned hold_at_busy_fall = 0;
  int unsigned hold_at_look = 0;
  int unsigned hold_at_move = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumRegion; r++) begin
        if (!region_hold[r]) begin
          drained[r] = 1'b0;
        end else if (drained[r]) begin
          if (busy[r]) fail($sformatf("region %0d busy again after its drain", r));
        end else if (hold_past_tb[r]) begin
          if (busy[r]) begin
            drain_waits++;
          end else begin
            drained[r] = 1'b1;
            drains++;
          end
        end else begin
          if (busy[r] && !dut.busy[r]) hold_at_busy_fall++;
          if (dut.u_sweep.state_q == SweepAge && dut.u_sweep.ent_q.region == RegionW'(r))
            hold_at_look++;
          if (dut.run_valid_q && dut.run_pg_q.region == RegionW'(r)) hold_at_move++;
        end
      end
      if (mdc_valid && drained[mdc_op.region])
        fail($sformatf("op %0d on region %0d after its drain", mdc_op.op, mdc_op.region));
      if (dut.cmd_go && drained[dut.cmd_q.pg.region])
        fail($sformatf("move of region %0d started after its drain", dut.cmd_q.pg.region));
    end
    hold_past_tb <= region_hold;
  end

  // An append of svr_mdc is written to the ring one cycle after it is shown
  always @(posedge clk) begin
    if (!rst_n) begin
      append_late_valid = 1'b0;
    end else begin
      if (append_late_valid) ref_append(append_late);
      if (dut.u_ring.sweep_append_valid_i && dut.u_ring.sweep_append_ready_o) begin
        if (ref_held(dut.u_ring.sweep_append_i.part) ==
            int'(csr_part[dut.u_ring.sweep_append_i.part].ring_size))
          sweep_drops++;
        else ref_append(dut.u_ring.sweep_append_i);
      end
      // a pop counts after the appends of its cycle, which see the ring before it
      if (dut.u_ring.pop_valid_i && dut.u_ring.pop_ready_o[dut.u_ring.pop_part_i])
        ref_out[dut.u_ring.pop_part_i]++;
      if (force_pulse != '0 && promote_valid) force_promote_meets++;
      if (dut.cmd_go) cmds_seen.push_back(dut.cmd_q);
      if (dut.done_valid) begin
        dones_seen.push_back(dut.done);
        dones_short.push_back(dut.eng_short);
      end
      append_late_valid = append_valid;
      append_late = append;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  // An uncompressed page of partition p that holds a frame and sits in its
  // ring; kind 0 all zero, 1 compressible, 2 incompressible
  task automatic add_page(input int p, input int r, input int pg, input int hot, input int kind);
    svr_desc_t d;
    d = '0;
    d.tier = 1'b1;
    d.part = PartW'(p);
    d.ring = 1'b1;
    d.hotness = 4'(hot);
    d.chunk[0] = ChunkPtrW'((pg + 1) << 3);
    for (int i = 0; i < PageLines; i++) d.cls[i] = (kind == 0) ? 4'd0 : (kind == 1) ? 4'd1 : 4'd8;
    desc_m[key(RegionW'(r), PageIdxW'(pg))] = d;
    used[p]++;
    app_q.push_back('{part: PartW'(p), region: RegionW'(r), page: PageIdxW'(pg)});
  endtask

  // A compressed page with storage, a promotion candidate
  task automatic add_packed(input int p, input int r, input int pg);
    svr_desc_t d;
    d = '0;
    d.part = PartW'(p);
    d.hotness = 4'd15;
    d.chunk[0] = ChunkPtrW'(pg + 7);
    for (int i = 0; i < PageLines; i++) d.cls[i] = 4'd1;
    desc_m[key(RegionW'(r), PageIdxW'(pg))] = d;
  endtask

  task automatic pulse_promote(input int p, input int r, input int pg);
    promote_valid = 1'b1;
    promote = '{part: PartW'(p), region: RegionW'(r), page: PageIdxW'(pg)};
    step();
    promote_valid = 1'b0;
  endtask

  // A write that was not parked yet parks and forces the sweep
  task automatic pulse_force(input int p);
    forced_seen[p] = 1'b1;
    force_pulse[p] = 1'b1;
    park_pulse[p]  = 1'b1;
    step();
    force_pulse[p] = 1'b0;
    park_pulse[p]  = 1'b0;
  endtask

  // A retry of a parked write forces the sweep again
  task automatic pulse_retry(input int p);
    forced_seen[p] = 1'b1;
    force_pulse[p] = 1'b1;
    step();
    force_pulse[p] = 1'b0;
  endtask

  task automatic wait_apps();
    int n = 0;
    while (app_q.size() != 0 || app_next_valid || append_valid || append_late_valid) begin
      step();
      if (++n > 20000) fail("appends never taken");
    end
  endtask

  // Pop every ring to the end and compare with the reference
  task automatic drain();
    int n;
    region_hold = '0;
    age_mode = AgeStale;
    for (int p = 0; p < NumPart; p++) begin
      forced_seen[p] = 1'b1;
      set_marks(p, 0, 0);
      if (used[p] <= 0) used[p] = 1;
    end
    wait_apps();
    n = 0;
    forever begin
      bit empty = 1'b1;
      for (int p = 0; p < NumPart; p++)
      if (ref_live(p) != 0 || dut.u_ring.count_o[p] != '0) empty = 1'b0;
      if (empty && app_q.size() == 0 && !app_next_valid && !append_valid && !append_late_valid &&
          dut.u_sweep.state_q == SweepIdle && !dut.run_valid_q && !dut.cmd_valid_q)
        break;
      step();
      if (++n > 100000) begin
        for (int p = 0; p < NumPart; p++)
        if (ref_live(p) != 0 || dut.u_ring.count_o[p] != '0)
          $display("ring %0d: reference %0d, design %0d", p, ref_live(p), dut.u_ring.count_o[p]);
        fail("rings did not drain");
      end
    end
    step(200);
    for (int p = 0; p < NumPart; p++) begin
      if (ref_live(p) != 0 || dut.u_ring.count_o[p] != '0) fail($sformatf("ring %0d not empty", p));
    end
    if (sweep_drops != drops_expected)
      fail($sformatf("%0d entries dropped at a full ring", sweep_drops));
    for (int p = 0; p < NumPart; p++) begin
      if (ring_charged[p] != ring_taken[p])
        fail($sformatf("ring %0d: %0d lines charged for %0d accesses", p, ring_charged[p],
                       ring_taken[p]));
    end
  endtask

  // ==========================================================================
  // Reset and test dispatch
  // ==========================================================================
  `include "tb_tier_tests.svh"

  initial begin
    promote_valid = 1'b0;
    promote = '0;
    force_pulse = '0;
    park_pulse = '0;
    bg_ok = '1;
    frame_valid_tb = '0;
    for (int p = 0; p < NumPart; p++) begin
      used[p] = 0;
      frames_left[p] = 0;
      app_seq[p] = 0;
      ring_max[p] = 0;
      ages[p] = 0;
      forced_ages[p] = 0;
      need_seen[p] = 0;
      need_ref[p] = 1'b0;
      forced_seen[p] = 1'b0;
      lap_ref_active[p] = 1'b0;
      ref_out[p] = 0;
      ring_charged[p] = 0;
      ring_taken[p] = 0;
      pulse_lap_open[p] = 1'b0;
      pulse_lap_need[p] = 0;
      pulse_lap_base[p] = 0;
      pulse_lap_cycle[p] = 0;
      last_free_cycle[p] = 0;
      lap_starts[p] = 0;
      lap_fails[p] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "tier_ring_basic";
    void'($value$plusargs("seed=%d", seed));
    // the run with the engine of rtl/move reports under its own name
    shown_name = $test$plusargs("engine") ?
        {"tier_engine_", test_name.substr(5, test_name.len() - 1)} : test_name;
    void'($value$plusargs("name=%s", shown_name));
    void'($urandom(seed));
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    step(5);
    rst_n = 1'b1;
    step(2);
    -> tests_go;
    step();
    if (!test_known) fail("unknown test");
    wait (test_over);
    $display("TEST PASSED: %s", shown_name);
    $finish;
  end

endmodule
