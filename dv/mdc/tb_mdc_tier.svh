// ============================================================================
// tb_mdc_tier.svh : tiered placement model and page-move tests
// ============================================================================

  // ==========================================================================
  // Tiered placement model
  // ==========================================================================
  typedef struct {
    svr_place_e        place;
    logic [ClassW-1:0] cls;
    logic [1:0]        slot;
    svr_resp_e         resp;
    svr_err_e          err;
    bit                nack;
    svr_nack_e         cause;
    svr_desc_t         d;
    bit                take;
    bit                append;
    bit                force_frame;
    bit                park;
    bit                repack;
    bit                promote;
    bit                dirty;
  } t_exp_t;

  svr_desc_t   tm[logic [MemLineW-1:0]];          // expected descriptors
  bit          t_locked[logic [MemLineW-1:0]];
  bit          t_hold[logic [MemLineW-1:0]];
  logic [PageLines-1:0] t_dirty[NumEng];          // expected dirty vectors
  int          t_lock_eng[logic [MemLineW-1:0]];

  function automatic int t_chunks(input svr_desc_t d);
    int n;
    n = 0;
    for (int k = 0; k < ChunksPerPg; k++) if (d.chunk[k] != 0) n++;
    return n;
  endfunction

  function automatic int t_sum(input svr_desc_t d);
    int s;
    s = 0;
    for (int i = 0; i < PageLines; i++) s += int'(d.cls[i]);
    return s;
  endfunction

  // every access is sampled while TIER_SAMPLE is 0, which the tests use
  function automatic t_exp_t t_model(input svr_cop_t c, input svr_desc_t d, input bit locked,
                                     input bit hold);
    t_exp_t e;
    int     line;
    int     old_cls;
    int     new_cls;
    int     n;
    int     sum;
    int     own;
    int     free_k;
    int     p;
    bit     counted;
    bit     sample;
    bit     claim;
    bit     parked;
    line    = int'(c.lop.line);
    old_cls = int'(d.cls[line]);
    new_cls = int'(c.cmp.cls);
    p       = int'(c.lop.part);
    sample  = pool_cfg.sample == 0;
    // an older write of the partition parked for a frame claims the offer
    claim   = frame_wait[p] && !frame_head[WrTrkW'(c.lop.trk)];
    parked  = frame_member[WrTrkW'(c.lop.trk)];
    e       = '{place: PlaceNone, cls: '0, slot: '0, resp: RespOkay, err: ErrNone, nack: 0,
                cause: NackMshr, d: d, take: 0, append: 0, force_frame: 0, park: 0, repack: 0,
                promote: 0, dirty: 0};
    counted = 0;
    if (d.poison) begin
      e.resp = RespSlverr;
      e.err  = ErrPoison;
      return e;
    end
    n   = t_chunks(d);
    sum = t_sum(d);
    if (d.tier) begin
      counted = 1;
      if (c.lop.op != LopWrite) begin
        e.place = old_cls == 0 ? PlaceNone : PlaceFrame;
        e.cls   = old_cls == 0 ? 0 : ClassRaw;
      end else if (locked && hold) begin
        e.nack  = 1;
        e.cause = NackMove;
        counted = 0;
      end else begin
        e.place       = new_cls == 0 ? PlaceNone : PlaceFrame;
        e.cls         = new_cls == 0 ? 0 : ClassRaw;
        e.d.cls[line] = ClassW'(new_cls);
        e.dirty       = locked;
      end
    end else if (n == 0) begin
      if (c.lop.op != LopWrite || new_cls == 0) begin
        e.place = PlaceNone;
        e.dirty = c.lop.op == LopWrite && locked;
      end else if (locked) begin
        e.nack  = 1;
        e.cause = NackMove;
      end else if (frame_valid[p] && append_ok[p] && !claim) begin
        e.d            = '0;
        e.d.tier       = 1;
        e.d.part       = PartW'(p);
        e.d.ring       = 1;
        e.d.hotness    = (sample && d.hotness != 15) ? d.hotness + 1 : d.hotness;
        e.d.chunk[0]   = frame_ptr[p];
        e.d.cls[line]  = ClassW'(new_cls);
        e.place        = PlaceFrame;
        e.cls          = ClassRaw;
        e.take         = 1;
        e.append       = 1;
      end else if (lapfail[p] && parked) begin
        e.resp = RespSlverr;
        e.err  = ErrSpace;
      end else begin
        e.nack        = 1;
        e.cause       = frame_valid[p] && !claim ? NackRing : NackFrame;
        e.force_frame = !frame_valid[p];
        e.park        = !parked && e.cause == NackFrame;
      end
    end else begin
      counted = 1;
      own     = -1;
      free_k  = -1;
      for (int k = NumSlots - 1; k >= 0; k--) begin
        if (d.slot[k].valid && int'(d.slot[k].line) == line) own = k;
        if (!d.slot[k].valid && 512 * n - 64 * (k + 1) >= 8 * sum) free_k = k;
      end
      if (c.lop.op != LopWrite) begin
        if (own >= 0) begin
          e.place = PlaceSlot;
          e.cls   = ClassRaw;
          e.slot  = 2'(own);
        end else begin
          e.place = old_cls == 0 ? PlaceNone : PlacePacked;
          e.cls   = ClassW'(old_cls);
        end
      end else if (locked && hold) begin
        e.nack  = 1;
        e.cause = NackMove;
        counted = 0;
      end else if (new_cls <= old_cls) begin
        // the written line's own class travels on; the layout class is in
        // the descriptor, and svr_ldec stores the line in its form
        e.place = old_cls == 0 ? PlaceNone : PlacePacked;
        e.cls   = ClassW'(new_cls);
        if (own >= 0) e.d.slot[own].valid = 0;
        e.dirty = locked;
      end else if (own >= 0) begin
        e.place = PlaceSlot;
        e.cls   = ClassRaw;
        e.slot  = 2'(own);
        e.dirty = locked;
      end else if (free_k >= 0) begin
        e.place               = PlaceSlot;
        e.cls                 = ClassRaw;
        e.slot                = 2'(free_k);
        e.d.slot[free_k].valid = 1;
        e.d.slot[free_k].line  = LineIdxW'(line);
        e.dirty               = locked;
      end else if (locked) begin
        e.nack  = 1;
        e.cause = NackMove;
        counted = 0;
      end else if (capfail[int'(d.part)] && capfail_pg[int'(d.part)].region == c.lop.region &&
                   capfail_pg[int'(d.part)].page == c.lop.page) begin
        e.resp  = RespSlverr;
        e.err   = ErrSpace;
        counted = 0;
      end else begin
        e.nack   = 1;
        e.cause  = NackRepack;
        e.repack = 1;
        counted  = 0;
      end
      e.promote = counted && sample && pool_cfg.promote != 0 && !locked && !frame_wait[d.part] &&
                  (d.hotness == 15 ? 15 : d.hotness + 1) >= pool_cfg.promote;
    end
    if (counted && sample && e.d.hotness != 15) e.d.hotness = e.d.hotness + 1;
    if (e.nack || e.resp != RespOkay) e.d = d;
    return e;
  endfunction

  // ==========================================================================
  // Directed runners
  // ==========================================================================
  function automatic logic [MemLineW-1:0] t_line(input int unsigned n);
    return MemLineW'(32'h0100_0000 + n * 40);
  endfunction

  function automatic svr_pgref_t t_pg(input logic [MemLineW-1:0] line, input int unsigned part);
    svr_pgref_t pg;
    pg.part   = PartW'(part);
    pg.region = 4'd3;
    pg.page   = PageIdxW'(line - t_line(0));
    return pg;
  endfunction

  // place a descriptor in DRAM and in the model
  task automatic t_preset(input logic [MemLineW-1:0] line, input svr_desc_t d);
    mem[line] = d;
    tm[line]  = d;
  endtask

  function automatic svr_cop_t t_op(input svr_lop_e op, input logic [MemLineW-1:0] line,
                                    input int unsigned idx, input int unsigned cls,
                                    input int unsigned part);
    svr_cop_t c;
    c = make_op(op, line, idx, ClassW'(cls), PartW'(part), ModeTiered);
    c.lop.region = 4'd3;
    c.lop.page   = PageIdxW'(line - t_line(0));
    return c;
  endfunction

  task automatic t_expect_events(input t_exp_t e, input int unsigned takes0,
                                 input int unsigned apps0, input int unsigned forces0,
                                 input int unsigned parks0,
                                 input int unsigned rpks0, input int unsigned proms0,
                                 input svr_cop_t c, input string what);
    int p;
    p = int'(c.lop.part);
    if ((take_count.exists(p) ? take_count[p] : 0) != takes0 + e.take) fail({what, ": frame take"});
    if (append_q.size() != apps0 + e.append) fail({what, ": append"});
    if (e.append && (append_q[$].part != c.lop.part || append_q[$].page != c.lop.page ||
                     append_q[$].region != c.lop.region)) fail({what, ": append page"});
    if ((force_count.exists(p) ? force_count[p] : 0) != forces0 + e.force_frame) fail({what, ": force"});
    if ((park_count.exists(p) ? park_count[p] : 0) != parks0 + e.park) fail({what, ": parking"});
    if (rpk_q.size() != rpks0 + e.repack) fail({what, ": repack request"});
    if (e.repack && (rpk_q[$].pg.part != tm[c.lop.desc_line].part || rpk_q[$].pg.page != c.lop.page ||
                     rpk_q[$].line != c.lop.line))
      fail({what, ": repack request page or line"});
    if (promote_q.size() != proms0 + e.promote) fail({what, ": promotion request"});
  endtask

  // One host op to a tiered page, checked against the model
  task automatic t_host(input svr_lop_e op, input logic [MemLineW-1:0] line,
                        input int unsigned idx, input int unsigned cls,
                        input int unsigned part = 0, input string what = "host op");
    t_host_op(t_op(op, line, idx, cls, part), what);
  endtask

  task automatic t_host_op(input svr_cop_t c, input string what);
    logic [MemLineW-1:0] line;
    int unsigned idx;
    int unsigned part;
    t_exp_t      e;
    int          t;
    int unsigned takes0;
    int unsigned apps0;
    int unsigned forces0;
    int unsigned parks0;
    int unsigned rpks0;
    int unsigned proms0;
    int unsigned start;
    bit          locked;
    line    = c.lop.desc_line;
    idx     = int'(c.lop.line);
    part    = int'(c.lop.part);
    locked  = t_locked.exists(line);
    e       = t_model(c, tm[line], locked, locked && t_hold[line]);
    t       = int'(c.lop.trk);
    takes0  = take_count.exists(int'(part)) ? take_count[int'(part)] : 0;
    apps0   = append_q.size();
    forces0 = force_count.exists(int'(part)) ? force_count[int'(part)] : 0;
    parks0  = park_count.exists(int'(part)) ? park_count[int'(part)] : 0;
    rpks0   = rpk_q.size();
    proms0  = promote_q.size();
    send(c);
    start = cycle;
    while (!t_mop.exists(t) && !t_nack.exists(t)) begin
      @(posedge clk);
      if (cycle - start > 2000) fail({what, ": no answer"});
    end
    repeat (3) @(posedge clk);
    if (e.nack) begin
      if (!t_nack.exists(t)) fail($sformatf("%s: expected NACK cause %0d, got place %0d resp %0d",
                                            what, e.cause, t_mop[t].place, t_mop[t].resp));
      if (t_nack[t].cause != e.cause) fail($sformatf("%s: NACK cause %0d, expected %0d", what,
                                                     t_nack[t].cause, e.cause));
    end else begin
      svr_mop_t m;
      if (!t_mop.exists(t)) fail($sformatf("%s: unexpected NACK cause %0d", what, t_nack[t].cause));
      m = t_mop[t];
      if (m.place != e.place || m.resp != e.resp || m.err != e.err) begin
        fail($sformatf("%s: place %0d resp %0d err %0d, expected %0d %0d %0d", what, m.place,
                       m.resp, m.err, e.place, e.resp, e.err));
      end
      if (e.resp == RespOkay && m.cls != e.cls) fail($sformatf("%s: class %0d, expected %0d", what,
                                                               m.cls, e.cls));
      if (e.place == PlaceSlot && m.slot != e.slot) fail($sformatf("%s: slot %0d, expected %0d",
                                                                   what, m.slot, e.slot));
      if (e.resp == RespOkay && m.desc != e.d) fail({what, ": descriptor after the update"});
    end
    t_expect_events(e, takes0, apps0, forces0, parks0, rpks0, proms0, c, what);
    if (e.dirty && t_lock_eng.exists(line)) t_dirty[t_lock_eng[line]][idx] = 1'b1;
    tm[line] = e.d;
    t_mop.delete(t);
    t_nack.delete(t);
  endtask

  function automatic svr_eop_t t_eop(input svr_lop_e op, input int e,
                                     input logic [MemLineW-1:0] line, input int unsigned part,
                                     input int unsigned idx = 0);
    svr_eop_t o;
    o           = '0;
    o.op        = op;
    o.eng       = EngW'(e);
    o.part      = PartW'(part);
    o.region    = 4'd3;
    o.page      = PageIdxW'(line - t_line(0));
    o.line      = LineIdxW'(idx);
    o.slot      = CopySlotW'(idx % CopySlots);
    o.desc_line = line;
    return o;
  endfunction

  // One engine operation, answered on mdc_eng_rsp
  task automatic t_eng(input int e, input svr_eop_t o, output svr_ersp_t r);
    int unsigned start;
    eng_rsp_q.delete();
    eng_drv_q[e].push_back(o);
    start = cycle;
    while (eng_rsp_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail($sformatf("engine %0d op %0d: no response", e, o.op));
    end
    r = eng_rsp_q.pop_front();
    if (r.eng != EngW'(e) || r.op != o.op) fail("engine response fields");
  endtask

  task automatic t_expect_status(input svr_ersp_t r, input svr_eng_st_e st, input string what);
    if (r.status != st) fail($sformatf("%s: status %0d, expected %0d", what, r.status, st));
  endtask

  task automatic t_lock(input int e, input logic [MemLineW-1:0] line, input int unsigned part,
                        input bit hold = 0);
    svr_eop_t  o;
    svr_ersp_t r;
    o      = t_eop(LopLock, e, line, part);
    o.hold = hold;
    t_eng(e, o, r);
    t_expect_status(r, EngOk, "lock");
    if (r.desc != tm[line]) fail("lock: descriptor returned");
    t_locked[line]   = 1;
    t_hold[line]     = hold;
    t_lock_eng[line] = e;
    t_dirty[e]       = '0;
  endtask

  task automatic t_unlock(input logic [MemLineW-1:0] line);
    t_locked.delete(line);
    t_hold.delete(line);
    t_lock_eng.delete(line);
  endtask

  // A copy read: placed as a read of the current descriptor, and clears the
  // line's dirty bit
  task automatic t_copy(input int e, input logic [MemLineW-1:0] line, input int unsigned idx,
                        input int unsigned part);
    svr_eop_t    o;
    svr_cop_t    c;
    t_exp_t      x;
    svr_mop_t    m;
    svr_desc_t   d;
    int unsigned start;
    o = t_eop(LopCopyRd, e, line, part, idx);
    c = t_op(LopRead, line, idx, 0, part);
    // a copy read is placed as a read whatever the poison bit says
    d = tm[line];
    d.poison = 1'b0;
    x = t_model(c, d, 1, 0);
    eng_mop_q.delete();
    eng_drv_q[e].push_back(o);
    start = cycle;
    while (eng_mop_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("copy read: no mop");
    end
    m = eng_mop_q.pop_front();
    if (m.lop.op != LopCopyRd || m.lop.trk != TrkW'({EngW'(e), CopySlotW'(idx % CopySlots)}) ||
        m.lop.part != PartW'(part) || m.lop.prio != PrioBg || m.lop.line != LineIdxW'(idx) ||
        m.lop.desc_line != line) fail("copy read: operation fields");
    if (m.place != x.place || m.resp != x.resp) fail($sformatf("copy read: place %0d resp %0d, expected %0d %0d",
                                                               m.place, m.resp, x.place, x.resp));
    if (x.resp == RespOkay && (m.cls != x.cls || (x.place == PlaceSlot && m.slot != x.slot)))
      fail("copy read: class or slot");
    // copy reads are not host accesses: the descriptor keeps its hotness
    if (x.resp == RespOkay && m.desc != tm[line]) fail("copy read: descriptor changed");
    t_dirty[e][idx] = 1'b0;
  endtask

  // ==========================================================================
  // Descriptors for the tests
  // ==========================================================================
  function automatic svr_desc_t t_uncomp(input int unsigned part, input int unsigned frame);
    svr_desc_t d;
    d          = '0;
    d.tier     = 1;
    d.ring     = 1;
    d.part     = PartW'(part);
    d.chunk[0] = ChunkPtrW'(frame * 8);
    for (int i = 0; i < PageLines; i++) d.cls[i] = ClassW'(i % 9);
    d.hotness = 4'd3;
    return d;
  endfunction

  // compressed page of n chunks whose classes sum to sum (multiple of 8,
  // at most 512)
  function automatic svr_desc_t t_comp(input int unsigned part, input int unsigned n,
                                       input int unsigned sum);
    svr_desc_t d;
    int        left;
    d      = '0;
    d.part = PartW'(part);
    for (int k = 0; k < int'(n); k++) d.chunk[k] = ChunkPtrW'(1000 + 2 * k + part * 64);
    left = int'(sum);
    for (int i = 0; i < PageLines; i++) begin
      int c;
      c = left >= 8 ? (i % 3 == 0 ? 8 : (left >= 4 ? 4 : left)) : left;
      if (c > left) c = left;
      d.cls[i] = ClassW'(c);
      left -= c;
    end
    d.hotness = 4'd1;
    return d;
  endfunction

  task automatic t_setup();
    msch_ready_pct = 100;
    ldec_ready_pct = 100;
    gap_pct        = 0;
    lat_min        = 20;
    lat_max        = 20;
    pool_cfg       = '0;
    for (int p = 0; p < NumPart; p++) frame_ptr[p] = ChunkPtrW'(8 * (4000 + p));
  endtask

  // ==========================================================================
  // Every row of the placement table
  // ==========================================================================
  task automatic test_tier_place();
    logic [MemLineW-1:0] pz;
    logic [MemLineW-1:0] pu;
    logic [MemLineW-1:0] pn;
    logic [MemLineW-1:0] pc;
    logic [MemLineW-1:0] pf;
    svr_desc_t           d;
    svr_cop_t            c;
    int                  sum;
    t_setup();
    pz = t_line(1);
    pu = t_line(2);
    pn = t_line(3);
    pc = t_line(4);
    pf = t_line(5);

    // poisoned page: every host op answered SLVERR, no change
    d        = t_uncomp(2, 10);
    d.poison = 1;
    t_preset(pz, d);
    t_host(LopRead, pz, 1, 0, 2, "poisoned read");
    t_host(LopWrite, pz, 1, 5, 2, "poisoned write");
    t_host(LopMerge, pz, 2, 0, 2, "poisoned merge");

    // uncompressed: reads of class 0 and of stored lines, writes of zero
    // and non-zero lines
    t_preset(pu, t_uncomp(2, 11));
    t_host(LopRead, pu, 0, 0, 2, "uncompressed read, class 0");
    t_host(LopRead, pu, 5, 0, 2, "uncompressed read");
    t_host(LopMerge, pu, 8, 0, 2, "uncompressed merge");
    t_host(LopWrite, pu, 5, 0, 2, "uncompressed write of a zero line");
    t_host(LopRead, pu, 5, 0, 2, "uncompressed read after a zero write");
    t_host(LopWrite, pu, 0, 8, 2, "uncompressed write");
    t_host(LopWrite, pu, 9, 3, 2, "uncompressed write of a small line");

    // compressed with no storage: reads and zero writes change nothing,
    // the first non-zero write takes the offered frame
    t_preset(pn, '0);
    t_host(LopRead, pn, 4, 0, 6, "fresh page read");
    t_host(LopWrite, pn, 4, 0, 6, "fresh page zero write");
    frame_valid[6] = 1'b1;
    t_host(LopWrite, pn, 7, 6, 6, "fresh page first write");
    if (tm[pn].chunk[0] != frame_ptr[6] || !tm[pn].tier || !tm[pn].ring || tm[pn].part != 6)
      fail("first write: page not made uncompressed with the frame");
    t_host(LopRead, pn, 7, 0, 6, "read after the first write");
    t_host(LopRead, pn, 8, 0, 6, "read of another line after the first write");
    frame_valid[6] = 1'b0;

    // compressed with storage: 3 chunks, packed end at 1,408 bytes, so
    // slots 0 to 3 (1,472 to 1,280) are usable only down to 1,408
    sum = 176;
    d   = t_comp(5, 3, sum);
    t_preset(pc, d);
    if (t_sum(d) != sum) fail("setup: class sum");
    t_host(LopRead, pc, 0, 0, 5, "compressed read");
    t_host(LopRead, pc, 63, 0, 5, "compressed read, class 0");
    t_host(LopWrite, pc, 0, 2, 5, "compressed write that fits its class");
    t_host(LopWrite, pc, 63, 0, 5, "compressed zero write at class 0");
    t_host(LopWrite, pc, 1, 8, 5, "compressed write into a free slot");
    if (!tm[pc].slot[0].valid) fail("slot 0 not taken");
    t_host(LopRead, pc, 1, 0, 5, "compressed read from a slot");
    t_host(LopWrite, pc, 1, 8, 5, "compressed write to the line's own slot");
    t_host(LopWrite, pc, 2, 8, 5, "compressed write into the second slot");
    if (!tm[pc].slot[1].valid) fail("slot 1 not taken");
    // slot 2 lies below the packed end
    t_host(LopWrite, pc, 4, 8, 5, "compressed write with no usable slot");
    capfail[5]    = 1'b1;
    capfail_pg[5] = t_pg(pc, 5);
    t_host(LopWrite, pc, 4, 8, 5, "compressed write after a capacity abort");
    capfail[5]    = 1'b0;
    t_host(LopWrite, pc, 1, 1, 5, "compressed write that fits again frees the slot");
    if (tm[pc].slot[0].valid) fail("slot 0 not freed");
    t_host(LopWrite, pc, 4, 8, 5, "compressed write into the freed slot");

    // frame shortage, ring refusal and a failed lap
    t_preset(pf, '0);
    t_host(LopWrite, pf, 0, 8, 9, "write with no frame");
    frame_valid[9] = 1'b1;
    append_ok[9]   = 1'b0;
    t_host(LopWrite, pf, 0, 8, 9, "write with the ring full");
    append_ok[9]   = 1'b1;
    frame_valid[9] = 1'b0;
    lapfail[9]     = 1'b1;
    c              = t_op(LopWrite, pf, 0, 8, 9);
    t_host_op(c, "new write after a failed lap");
    frame_member[WrTrkW'(c.lop.trk)] = 1'b1;
    t_host_op(c, "parked write after a failed lap");
    frame_member   = '0;
    lapfail[9]     = 1'b0;
    frame_valid[9] = 1'b1;
    t_host(LopWrite, pf, 0, 8, 9, "write once a frame is offered");
    frame_valid[9] = 1'b0;
    if (force_count[9] != 2 || park_count[9] != 2) fail("force or parking not pulsed twice");

    // a page clear of each kind: the compressed one frees its chunks after
    // svr_alloc takes them, the uncompressed one keeps its frame
    t_clear_check(pc, 1);
    t_clear_check(pu, 0);
    t_host(LopRead, pu, 0, 0, 2, "read after the clear");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
    $display("tier_place: %0d outputs, %0d NACKs", outputs, nacks);
  endtask

  // ==========================================================================
  // Capacity refusal limited to the aborted page
  // ==========================================================================
  task automatic test_tier_capfail_page();
    logic [MemLineW-1:0] pa;
    logic [MemLineW-1:0] pb;
    svr_cop_t            c;
    t_setup();
    pa = t_line(6);
    pb = t_line(7);

    // two full pages of owner 5: slots 0 and 1 taken, slot 2 below the
    // packed end, so a third grown line needs a repack
    t_preset(pa, t_comp(5, 3, 176));
    t_preset(pb, t_comp(5, 3, 176));
    t_host(LopWrite, pa, 1, 8, 5, "page A, first slot");
    t_host(LopWrite, pa, 2, 8, 5, "page A, second slot");
    t_host(LopWrite, pb, 1, 8, 5, "page B, first slot");
    t_host(LopWrite, pb, 2, 8, 5, "page B, second slot");
    t_host(LopWrite, pa, 4, 8, 5, "page A, write needing a repack");
    if (rpk_q.size() != 1) fail("no repack asked for page A");

    // A's repack aborted for capacity: only A is refused
    capfail[5]    = 1'b1;
    capfail_pg[5] = t_pg(pa, 5);
    t_host(LopWrite, pa, 4, 8, 5, "page A after its capacity abort");
    t_host(LopWrite, pb, 4, 8, 5, "page B after page A's capacity abort");
    if (rpk_q.size() != 2 || rpk_q[$].pg != t_pg(pb, 5)) fail("page B asked no repack of its own");

    // same page index in another region, and A's index named by another
    // partition, are not the aborted page
    c            = t_op(LopWrite, pb, 5, 8, 5);
    c.lop.region = 4'd4;
    c.lop.page   = t_pg(pa, 5).page;
    t_host_op(c, "page A's index in another region");
    capfail[6]    = 1'b1;
    capfail_pg[6] = t_pg(pb, 6);
    t_host(LopWrite, pb, 7, 8, 5, "page B named by another partition");
    capfail[6] = 1'b0;

    // an abort of B replaces A, and a commit clears the state
    capfail_pg[5] = t_pg(pb, 5);
    t_host(LopWrite, pb, 4, 8, 5, "page B after its own capacity abort");
    t_host(LopWrite, pa, 4, 8, 5, "page A once page B replaced it");
    if (rpk_q[$].pg != t_pg(pa, 5)) fail("page A asked no repack after the replacement");
    capfail[5] = 1'b0;
    t_host(LopWrite, pb, 4, 8, 5, "page B after a commit of the partition");
    if (rpk_q[$].pg != t_pg(pb, 5)) fail("page B asked no repack after the commit");
    if (rpk_q.size() != 6) fail($sformatf("%0d repack requests, expected 6", rpk_q.size()));
    flush();
    $display("tier_capfail_page: %0d outputs, %0d NACKs", outputs, nacks);
  endtask

  // ==========================================================================
  // Capacity abort in the cycle of a write in the modify slot
  // ==========================================================================
  // The flags of svr_rpk reach the modify slot a cycle late. A write that
  // sits in the slot in the cycle its partition's flag or page changes is
  // placed by the state of the cycle before, which t_host_op models because
  // it takes its expectation before the change.
  task automatic t_capfail_in_slot(input svr_cop_t c, input logic flag, input svr_pgref_t pg,
                                   input string what);
    int unsigned part;
    int unsigned start;
    part  = int'(tm[c.lop.desc_line].part);
    start = cycle;
    fork
      begin
        do begin
          @(negedge clk);
          if (cycle - start > 2000) fail({what, ": write never in the modify slot"});
        end while (!t_in_slot(int'(c.lop.trk)));
        capfail[part]    = flag;
        capfail_pg[part] = pg;
      end
      t_host_op(c, what);
    join
  endtask

  task automatic test_tier_capfail_edge();
    logic [MemLineW-1:0] pa;
    logic [MemLineW-1:0] pb;
    int unsigned         rpks0;
    t_setup();
    pa = t_line(8);
    pb = t_line(9);

    // two full pages of owner 5, whose line 4 needs a repack to grow
    t_preset(pa, t_comp(5, 3, 176));
    t_preset(pb, t_comp(5, 3, 176));
    t_host(LopWrite, pa, 1, 8, 5, "page A, first slot");
    t_host(LopWrite, pa, 2, 8, 5, "page A, second slot");
    t_host(LopWrite, pb, 1, 8, 5, "page B, first slot");
    t_host(LopWrite, pb, 2, 8, 5, "page B, second slot");
    rpks0 = rpk_q.size();

    // the flag rises with A while A's write is in the slot: A asks a repack
    t_capfail_in_slot(t_op(LopWrite, pa, 4, 8, 5), 1'b1, t_pg(pa, 5),
                      "page A in the cycle its abort is reported");
    if (rpk_q.size() != rpks0 + 1 || rpk_q[$].pg != t_pg(pa, 5))
      fail("page A asked no repack in the cycle of its abort");
    t_host(LopWrite, pa, 4, 8, 5, "page A after its abort");

    // the page moves to B while B's write is in the slot: B asks a repack
    t_capfail_in_slot(t_op(LopWrite, pb, 4, 8, 5), 1'b1, t_pg(pb, 5),
                      "page B in the cycle its abort replaces A");
    if (rpk_q.size() != rpks0 + 2 || rpk_q[$].pg != t_pg(pb, 5))
      fail("page B asked no repack in the cycle of its abort");

    // the page moves back to A while B's write is in the slot: B is refused
    t_capfail_in_slot(t_op(LopWrite, pb, 4, 8, 5), 1'b1, t_pg(pa, 5),
                      "page B in the cycle A replaces it");

    // a commit clears the flag while A's write is in the slot: A is refused,
    // and its next write asks a repack
    t_capfail_in_slot(t_op(LopWrite, pa, 4, 8, 5), 1'b0, t_pg(pa, 5),
                      "page A in the cycle of the commit");
    t_host(LopWrite, pa, 4, 8, 5, "page A after the commit");
    if (rpk_q.size() != rpks0 + 3 || rpk_q[$].pg != t_pg(pa, 5))
      fail("page A asked no repack after the commit");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
    $display("tier_capfail_edge: %0d outputs, %0d NACKs, %0d repack requests", outputs, nacks,
             rpk_q.size());
  endtask

  // ==========================================================================
  // Frame claim of writes parked for a frame
  // ==========================================================================
  function automatic svr_cop_t t_op_trk(input logic [MemLineW-1:0] line, input int unsigned part,
                                        input int unsigned trk);
    svr_cop_t c;
    c         = t_op(LopWrite, line, 3, 8, part);
    c.lop.trk = TrkW'(trk);
    return c;
  endfunction

  function automatic bit t_in_slot(input int unsigned trk);
    return u_dut.m_valid_q && u_dut.m_req_q.cop.lop.trk == TrkW'(trk);
  endfunction

  // The test plays svr_hif, whose order shows a parked write two cycles
  // after the NACK that parked it.
  task automatic test_tier_frame_claim();
    logic [MemLineW-1:0] pages[5];
    logic [MemLineW-1:0] fresh[3];
    svr_cop_t            burst[3];
    int unsigned         takes0;
    int unsigned         start;
    t_setup();
    for (int i = 0; i < 5; i++) begin
      pages[i] = t_line(10 + i);
      t_preset(pages[i], '0);
    end

    // two writes park, the older one is the head
    t_host_op(t_op_trk(pages[0], 4, 40), "older write with no frame");
    frame_wait[4]    = 1'b1;
    frame_head[40]   = 1'b1;
    frame_member[40] = 1'b1;
    t_host_op(t_op_trk(pages[1], 4, 41), "second write with no frame");
    frame_member[41] = 1'b1;

    // with a frame offered, a new write and the second parked write are
    // refused, and another partition is not held back
    frame_valid[4] = 1'b1;
    frame_valid[7] = 1'b1;
    t_host_op(t_op_trk(pages[2], 4, 42), "new write behind parked writes");
    frame_member[42] = 1'b1;
    t_host_op(t_op_trk(pages[1], 4, 41), "second parked write with a frame offered");
    t_host_op(t_op_trk(pages[3], 7, 43), "write of another partition");
    frame_valid[7] = 1'b0;
    if (tm[pages[1]].chunk[0] != '0 || tm[pages[2]].chunk[0] != '0)
      fail("a younger write took the frame of the oldest parked write");

    // the head takes the frame, then the next head takes the next one
    t_host_op(t_op_trk(pages[0], 4, 40), "oldest parked write with a frame offered");
    if (tm[pages[0]].chunk[0] != frame_ptr[4]) fail("the oldest parked write got no frame");
    frame_head[40]   = 1'b0;
    frame_member[40] = 1'b0;
    frame_head[41]   = 1'b1;
    t_host_op(t_op_trk(pages[1], 4, 41), "next head with a frame offered");
    frame_member[41] = 1'b0;

    // after a failed lap with no frame, a new write parks, and the head and
    // the writes parked behind it are refused alike
    frame_head[41] = 1'b0;
    frame_head[42] = 1'b1;
    frame_valid[4] = 1'b0;
    lapfail[4]     = 1'b1;
    t_host_op(t_op_trk(pages[4], 4, 44), "new write after a failed lap");
    frame_member[44] = 1'b1;
    t_host_op(t_op_trk(pages[4], 4, 44), "write behind the head after a failed lap");
    t_host_op(t_op_trk(pages[2], 4, 42), "head after a failed lap");
    lapfail[4]     = 1'b0;
    frame_head     = '0;
    frame_member   = '0;
    frame_wait     = '0;

    // three first writes back to back: the frame appears in the cycle after
    // the first is refused, before svr_hif shows it
    for (int i = 0; i < 3; i++) begin
      fresh[i] = t_line(20 + i);
      t_preset(fresh[i], '0);
      t_host(LopRead, fresh[i], 0, 0, 4, "read that caches an empty page");
      burst[i] = t_op_trk(fresh[i], 4, 50 + i);
    end
    takes0 = take_count.exists(4) ? take_count[4] : 0;
    fork
      begin
        do @(negedge clk); while (!t_in_slot(50));
        @(negedge clk);
        if (!t_in_slot(51)) fail("setup: second write not in the cycle after the first");
        frame_valid[4] = 1'b1;
        @(negedge clk);
        if (!t_in_slot(52)) fail("setup: third write not two cycles after the first");
        frame_wait[4]  = 1'b1;
        frame_head[50] = 1'b1;
      end
      for (int i = 0; i < 3; i++) send(burst[i]);
    join
    start = cycle;
    for (int i = 0; i < 3; i++) begin
      while (!t_mop.exists(50 + i) && !t_nack.exists(50 + i)) begin
        @(posedge clk);
        if (cycle - start > 2000) fail("back-to-back writes: no answer");
      end
      if (!t_nack.exists(50 + i) || t_nack[50+i].cause != NackFrame)
        fail($sformatf("back-to-back write %0d not parked for a frame", i));
      t_nack.delete(50 + i);
    end
    if ((take_count.exists(4) ? take_count[4] : 0) != takes0)
      fail("a write took the frame ahead of the one refused before it");
    t_host_op(burst[0], "first of the back-to-back writes retried");
    if (tm[fresh[0]].chunk[0] != frame_ptr[4]) fail("the first back-to-back write got no frame");
    frame_valid[4] = 1'b0;
    frame_head     = '0;
    frame_member   = '0;
    frame_wait     = '0;
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
    $display("tier_frame_claim: %0d outputs, %0d NACKs", outputs, nacks);
  endtask

  // Two first writes back to back. svr_alloc still shows the frame of the
  // first take in the next cycle, so the second write ignores the offer of
  // the first one's partition and every offer of its frame, and takes an
  // offer of another frame.
  task automatic t_take_pair(input svr_cop_t first, input svr_cop_t second,
                             input bit second_takes, input string what);
    t_exp_t      e0;
    t_exp_t      e1;
    int unsigned p0;
    int unsigned p1;
    int unsigned takes0;
    int unsigned takes1;
    int unsigned forces1;
    int unsigned start;
    p0      = int'(first.lop.part);
    p1      = int'(second.lop.part);
    e0      = t_model(first, tm[first.lop.desc_line], 1'b0, 1'b0);
    e1      = t_model(second, tm[second.lop.desc_line], 1'b0, 1'b0);
    takes0  = take_count.exists(p0) ? take_count[p0] : 0;
    takes1  = take_count.exists(p1) ? take_count[p1] : 0;
    forces1 = force_count.exists(p1) ? force_count[p1] : 0;
    if (!e0.take || !e1.take) fail({what, ": setup, both writes would take a frame alone"});
    fork
      begin
        do @(negedge clk); while (!t_in_slot(int'(first.lop.trk)));
        @(negedge clk);
        if (!t_in_slot(int'(second.lop.trk))) fail({what, ": setup, writes not back to back"});
      end
      begin
        send(first);
        send(second);
      end
    join
    start = cycle;
    while (!(t_mop.exists(int'(first.lop.trk)) || t_nack.exists(int'(first.lop.trk))) ||
           !(t_mop.exists(int'(second.lop.trk)) || t_nack.exists(int'(second.lop.trk)))) begin
      @(posedge clk);
      if (cycle - start > 2000) fail({what, ": no answer"});
    end
    repeat (3) @(posedge clk);
    if (!t_mop.exists(int'(first.lop.trk)) || t_mop[int'(first.lop.trk)].desc != e0.d) begin
      fail({what, ": first write did not take its frame"});
    end
    tm[first.lop.desc_line] = e0.d;
    if (second_takes) begin
      if (!t_mop.exists(int'(second.lop.trk)) || t_mop[int'(second.lop.trk)].desc != e1.d) begin
        fail({what, ": second write did not take its frame"});
      end
      tm[second.lop.desc_line] = e1.d;
    end else begin
      if (!t_nack.exists(int'(second.lop.trk)) ||
          t_nack[int'(second.lop.trk)].cause != NackFrame) begin
        fail({what, ": second write not refused for a frame"});
      end
      if ((force_count.exists(p1) ? force_count[p1] : 0) != forces1 + 1) begin
        fail({what, ": no force for the refused write"});
      end
    end
    if (p0 != p1 && (take_count.exists(p0) ? take_count[p0] : 0) != takes0 + 1) begin
      fail({what, ": takes of the first partition"});
    end
    if ((take_count.exists(p1) ? take_count[p1] : 0) !=
        (p0 == p1 ? takes1 + 1 : takes1) + int'(second_takes)) begin
      fail({what, ": takes of the second partition"});
    end
    t_mop.delete(int'(first.lop.trk));
    t_nack.delete(int'(first.lop.trk));
    t_mop.delete(int'(second.lop.trk));
    t_nack.delete(int'(second.lop.trk));
  endtask

  task automatic test_tier_take_hide();
    logic [MemLineW-1:0] fresh[6];
    t_setup();
    for (int i = 0; i < 6; i++) begin
      fresh[i] = t_line(30 + i);
      t_preset(fresh[i], '0);
      t_host(LopRead, fresh[i], 0, 0, 4, "read that caches an empty page");
    end
    frame_valid[4] = 1'b1;
    frame_valid[7] = 1'b1;
    frame_valid[9] = 1'b1;
    frame_ptr[4]   = ChunkPtrW'('h1000);
    frame_ptr[7]   = ChunkPtrW'('h1000);
    frame_ptr[9]   = ChunkPtrW'('h2000);
    t_take_pair(t_op_trk(fresh[0], 4, 60), t_op_trk(fresh[1], 4, 61), 1'b0,
                "same partition");
    t_take_pair(t_op_trk(fresh[2], 4, 62), t_op_trk(fresh[3], 7, 63), 1'b0,
                "same frame offered to another partition");
    t_take_pair(t_op_trk(fresh[4], 4, 64), t_op_trk(fresh[5], 9, 65), 1'b1,
                "another partition and frame");
    frame_valid = '0;
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
    $display("tier_take_hide: %0d outputs, %0d NACKs", outputs, nacks);
  endtask

  // ==========================================================================
  // Ring appends under changing ring room
  // ==========================================================================
  // First writes of two partitions run back to back while the ring room of
  // both changes at random. Every append must follow a cycle with room in
  // its ring, never follow one to the same ring, and the appends must come
  // in the order of the writes that took frames, once each.
  task automatic test_tier_append_order();
    localparam int unsigned Pages = 32;
    logic [MemLineW-1:0] fresh[Pages];
    svr_pgref_t          taken[$];
    int unsigned         apps0;
    int unsigned         rounds;
    int unsigned         refused;
    int unsigned         start;
    bit                  running;
    bit                  pending;
    logic [NumPart-1:0]  ok_prev;
    bit                  app_prev;
    svr_pgref_t          pg_prev;
    t_setup();
    for (int i = 0; i < Pages; i++) begin
      fresh[i] = t_line(40 + i);
      t_preset(fresh[i], '0);
      t_host(LopRead, fresh[i], 0, 0, (i % 2 == 0) ? 4 : 7, "read that caches an empty page");
    end
    frame_valid[4] = 1'b1;
    frame_valid[7] = 1'b1;
    frame_ptr[4]   = ChunkPtrW'('h1000);
    frame_ptr[7]   = ChunkPtrW'('h2000);
    apps0          = append_q.size();
    refused        = 0;
    running        = 1'b1;
    fork
      // ring room of both partitions
      while (running) begin
        @(negedge clk);
        append_ok[4] = $urandom_range(0, 99) < 60;
        append_ok[7] = $urandom_range(0, 99) < 60;
      end
      // appends against the room of the cycle before
      begin
        ok_prev  = append_ok;
        app_prev = 1'b0;
        pg_prev  = '0;
        while (running) begin
          @(posedge clk);
          if (append_valid) begin
            if (!ok_prev[append_pg.part]) fail("append to a ring that showed no room");
            if (app_prev && pg_prev.part == append_pg.part) fail("two appends in a row to one ring");
          end
          ok_prev  = append_ok;
          app_prev = append_valid;
          pg_prev  = append_pg;
        end
      end
      // writes that took a frame, in output order
      while (running) begin
        @(posedge clk);
        if (ldec_valid && ldec_ready && ldec_op.lop.mode == ModeTiered &&
            ldec_op.place == PlaceFrame) begin
          svr_pgref_t pg;
          pg.part   = ldec_op.lop.part;
          pg.region = ldec_op.lop.region;
          pg.page   = ldec_op.lop.page;
          taken.push_back(pg);
        end
      end
      begin
        for (int i = 0; i < Pages; i++) send(t_op_trk(fresh[i], (i % 2 == 0) ? 4 : 7, 60 + i));
        rounds = 0;
        do begin
          start = cycle;
          do begin
            @(posedge clk);
            pending = 1'b0;
            for (int i = 0; i < Pages; i++) begin
              if (!t_mop.exists(60 + i) && !t_nack.exists(60 + i)) pending = 1'b1;
            end
            if (cycle - start > 4000) fail("append order: no answer");
          end while (pending);
          pending = 1'b0;
          for (int i = 0; i < Pages; i++) begin
            if (t_nack.exists(60 + i)) begin
              if (t_nack[60+i].cause != NackRing && t_nack[60+i].cause != NackFrame) begin
                fail($sformatf("append order: NACK cause %0d", t_nack[60+i].cause));
              end
              t_nack.delete(60 + i);
              refused++;
              pending = 1'b1;
              send(t_op_trk(fresh[i], (i % 2 == 0) ? 4 : 7, 60 + i));
            end
          end
          rounds++;
          if (rounds > 200) fail("append order: writes still refused after 200 rounds");
        end while (pending);
        repeat (8) @(posedge clk);
        running = 1'b0;
      end
    join
    append_ok = '1;
    if (taken.size() != Pages) fail($sformatf("append order: %0d frames taken, expected %0d",
                                             taken.size(), Pages));
    if (append_q.size() != apps0 + Pages) begin
      fail($sformatf("append order: %0d appends, expected %0d", append_q.size() - apps0, Pages));
    end
    foreach (taken[i]) begin
      if (append_q[apps0+i] != taken[i]) fail($sformatf("append order: append %0d out of order", i));
    end
    for (int i = 0; i < Pages; i++) t_mop.delete(60 + i);
    frame_valid = '0;
    flush();
    $display("tier_append_order: %0d appends, %0d writes refused for room", Pages, refused);
  endtask

  // Page clear of a tiered page; the free is held off for a while to check
  // that done waits for it
  task automatic t_clear_check(input logic [MemLineW-1:0] line, input bit frees);
    svr_desc_t   d;
    svr_desc_t   want;
    svr_free_t   f;
    int unsigned done0;
    d          = tm[line];
    done0      = clear_done_count;
    free_ready <= 1'b0;
    free_q.delete();
    clear_mode = ModeTiered;
    fork
      clear_page(line);
    join_none
    repeat (60) @(posedge clk);
    if (frees && clear_done_count != done0) fail("clear done before its free was taken");
    if (frees && !free_valid) fail("clear: no free offered");
    free_ready <= 1'b1;
    while (clear_busy) @(posedge clk);
    clear_mode = ModeCip;
    if (frees) begin
      if (free_q.size() != 1) fail("clear: free count");
      f = free_q.pop_front();
      if (f.part != d.part) fail("clear: free charged to the wrong partition");
      if (!f.chunk) fail("clear: chunks freed to the frame pool");
      for (int k = 0; k < ChunksPerPg; k++) begin
        if (f.mask[k] != (d.chunk[k] != 0) || (f.mask[k] && f.ptr[k] != d.chunk[k]))
          fail("clear: freed chunks");
      end
      want = '0;
    end else begin
      if (free_q.size() != 0) fail("clear of an uncompressed page freed storage");
      want       = '0;
      want.tier  = 1;
      want.ring  = d.ring;
      want.part  = d.part;
      want.chunk = d.chunk;
    end
    // clear_page zeroed the CIP model entry, the tiered one is checked here
    model.delete(line);
    tm[line] = want;
  endtask

  // ==========================================================================
  // Engine operations: lock, copy reads, dirty bits, failed commits, hold,
  // commit and abort
  // ==========================================================================
  task automatic test_tier_engine();
    logic [MemLineW-1:0] pa;
    logic [MemLineW-1:0] pb;
    logic [MemLineW-1:0] pp;
    svr_ersp_t           r;
    svr_desc_t           stage;
    int unsigned         wakes0;
    int unsigned         apps0;
    t_setup();
    pa = t_line(10);
    pb = t_line(11);
    pp = t_line(12);
    // 2 chunks filled to the end, so no slot is usable
    t_preset(pa, t_comp(4, 2, 128));
    t_preset(pb, t_uncomp(4, 20));
    tm[pb].ring = 0;
    mem[pb]     = tm[pb];
    t_preset(pp, t_uncomp(4, 21));
    tm[pp].poison = 1;
    mem[pp]       = tm[pp];

    // lock of a poisoned page, and of a page the other engine holds
    t_eng(0, t_eop(LopLock, 0, pp, 4), r);
    t_expect_status(r, EngPoison, "lock of a poisoned page");
    t_lock(1, pa, 4);
    t_eng(0, t_eop(LopLock, 0, pa, 4), r);
    t_expect_status(r, EngBusy, "lock of a page held by the other engine");
    t_eng(1, t_eop(LopAbort, 1, pa, 4), r);
    t_expect_status(r, EngOk, "abort");
    t_unlock(pa);

    // an abort after a copy error poisons the page in its old layout, and the
    // poison is seen by the next host read and by the next lock
    begin
      svr_eop_t            o;
      logic [MemLineW-1:0] px;
      px = t_line(13);
      t_preset(px, t_uncomp(4, 22));
      t_lock(1, px, 4);
      o        = t_eop(LopAbort, 1, px, 4);
      o.poison = 1'b1;
      t_eng(1, o, r);
      t_expect_status(r, EngOk, "poisoning abort");
      t_unlock(px);
      tm[px].poison = 1;
      t_host(LopRead, px, 2, 0, 4, "read of a page poisoned by an abort");
      t_eng(1, t_eop(LopLock, 1, px, 4), r);
      t_expect_status(r, EngPoison, "lock of a page poisoned by an abort");
    end

    // engine 0 moves page a: copy every line, a host write dirties line 3
    t_lock(0, pa, 4);
    for (int i = 0; i < 8; i++) t_copy(0, pa, i, 4);
    t_host(LopRead, pa, 3, 0, 4, "read of a locked page");
    t_host(LopWrite, pa, 3, 1, 4, "write placed in the old layout");
    t_host(LopWrite, pa, 5, 0, 4, "zero write that changes only the descriptor");
    if (t_dirty[0] != 64'h28) fail("setup: dirty lines");
    // no slot can take line 10 in the old layout: refused without a repack
    t_host(LopWrite, pa, 10, 8, 4, "unplaceable write to a locked page");
    if (rpk_q.size() != 0) fail("a locked page raised a repack request");

    // first failed commit returns the dirty lines
    stage = t_uncomp(4, 30);
    stage.ring = 0;
    eng_stage[0] = stage;
    t_eng(0, t_eop(LopCommit, 0, pa, 4), r);
    t_expect_status(r, EngDirty, "first commit");
    if (r.dirty != t_dirty[0]) fail("first commit: dirty vector");
    t_copy(0, pa, 3, 4);
    t_host(LopWrite, pa, 6, 2, 4, "write between the commits");
    // second failed commit holds the page: writes are refused, reads pass
    t_eng(0, t_eop(LopCommit, 0, pa, 4), r);
    t_expect_status(r, EngDirty, "second commit");
    if (r.dirty != t_dirty[0]) fail("second commit: dirty vector");
    t_hold[pa] = 1;
    t_host(LopWrite, pa, 7, 1, 4, "write to a held page");
    t_host(LopRead, pa, 7, 0, 4, "read of a held page");
    t_copy(0, pa, 5, 4);
    t_copy(0, pa, 6, 4);

    // the ring cannot take the append: the commit is refused and retried
    append_ok[4] = 1'b0;
    t_eng(0, t_eop(LopCommit, 0, pa, 4), r);
    t_expect_status(r, EngBusy, "commit with the ring full");
    append_ok[4] = 1'b1;
    wakes0 = wakes;
    apps0  = append_q.size();
    eng_mop_q.delete();
    t_eng(0, t_eop(LopCommit, 0, pa, 4), r);
    t_expect_status(r, EngOk, "commit");
    repeat (10) @(posedge clk);
    if (wakes == wakes0) fail("commit did not wake parked trackers");
    if (append_q.size() != apps0 + 1 || append_q[$].page != PageIdxW'(pa - t_line(0)) ||
        append_q[$].part != 4) fail("commit of an uncompressed page did not append it");
    if (eng_mop_q.size() != 1 || eng_mop_q[0].lop.op != LopCommit ||
        eng_mop_q[0].lop.trk != '0 || eng_mop_q[0].place != PlaceNone) fail("commit marker mop");
    t_unlock(pa);
    stage.ring = 1;
    tm[pa] = stage;
    if (eng_mop_q[0].desc != stage) fail("commit marker descriptor");
    t_host(LopWrite, pa, 7, 1, 4, "write after the commit");

    // abort keeps the old descriptor and wakes
    t_lock(1, pb, 4);
    t_host(LopWrite, pb, 2, 7, 4, "write during a move");
    wakes0 = wakes;
    t_eng(1, t_eop(LopAbort, 1, pb, 4), r);
    t_expect_status(r, EngOk, "abort");
    repeat (10) @(posedge clk);
    if (wakes == wakes0) fail("abort did not wake");
    t_unlock(pb);
    t_host(LopRead, pb, 2, 0, 4, "read after the abort");

    // a lock that starts held refuses writes from the start
    t_lock(1, pb, 4, 1);
    t_host(LopWrite, pb, 2, 3, 4, "write to a page locked with hold");
    t_eng(1, t_eop(LopAbort, 1, pb, 4), r);
    t_unlock(pb);

    // a commit without a lock is refused
    t_eng(1, t_eop(LopCommit, 1, pb, 4), r);
    t_expect_status(r, EngBusy, "commit without a lock");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
  endtask

  // ==========================================================================
  // A host write error during a move poisons the page and fails the commit
  // ==========================================================================
  task automatic test_tier_commit_poison();
    logic [MemLineW-1:0] pa;
    svr_ersp_t           r;
    t_setup();
    pa = t_line(20);
    t_preset(pa, t_uncomp(7, 40));
    t_lock(0, pa, 7);
    for (int i = 0; i < 6; i++) t_copy(0, pa, i, 7);
    t_host(LopWrite, pa, 5, 8, 7, "write during the move");
    t_copy(0, pa, 5, 7);
    // the write is answered SLVERR downstream
    host_write_error(pa, 1'b1, 4'd7, 4'd3, 25'd20, 6'd5);
    repeat (40) @(posedge clk);
    if (err_log.size() == 0 || err_log[$].code != ErrHostWr || err_log[$].part != 7 ||
        err_log[$].region != 3 || err_log[$].addr != region_addr(20, 5))
      fail("host write error log");
    tm[pa].poison = 1;
    t_copy(0, pa, 2, 7);
    eng_stage[0] = t_comp(7, 2, 64);
    t_eng(0, t_eop(LopCommit, 0, pa, 7), r);
    t_expect_status(r, EngPoison, "commit of a page poisoned during the move");
    t_eng(0, t_eop(LopAbort, 0, pa, 7), r);
    t_unlock(pa);
    t_host(LopRead, pa, 5, 0, 7, "read of the poisoned page");
    flush();
    if (mem_get(pa) != tm[pa]) fail("poisoned page not kept in its old layout");
  endtask

  // ==========================================================================
  // A page clear of a locked page waits for the abort
  // ==========================================================================
  task automatic test_tier_clear_locked();
    logic [MemLineW-1:0] pa;
    svr_ersp_t           r;
    int unsigned         done0;
    t_setup();
    pa = t_line(30);
    t_preset(pa, t_comp(3, 4, 200));
    t_lock(1, pa, 3);
    done0 = clear_done_count;
    clear_mode = ModeTiered;
    fork
      clear_page(pa);
    join_none
    repeat (300) @(posedge clk);
    if (clear_done_count != done0 || free_q.size() != 0) fail("clear of a locked page did not wait");
    t_host(LopRead, pa, 0, 0, 3, "read while the clear waits");
    t_eng(1, t_eop(LopAbort, 1, pa, 3), r);
    t_unlock(pa);
    while (clear_busy) @(posedge clk);
    clear_mode = ModeCip;
    if (free_q.size() != 1 || free_q[0].mask != 8'h0f || free_q[0].part != 3 ||
        !free_q[0].chunk) fail("clear free");
    model.delete(pa);
    tm[pa] = '0;
    t_host(LopRead, pa, 0, 0, 3, "read after the clear");
  endtask

  // ==========================================================================
  // Sweep look-ups
  // ==========================================================================
  task automatic test_tier_age();
    logic [MemLineW-1:0] pg[8];
    svr_ersp_t           r;
    svr_eop_t            o;
    svr_desc_t           d;
    t_setup();
    for (int i = 0; i < 8; i++) pg[i] = t_line(40 + i);
    // 0: another partition's uncompressed page with the ring bit: stale, and
    // its ring bit is left to that partition's ring entry
    t_preset(pg[0], t_uncomp(2, 50));
    // 1: compressed page with the ring bit: stale, ring bit cleared
    d = t_comp(1, 2, 40);
    d.ring = 1;
    t_preset(pg[1], d);
    // 2: own uncompressed page with the ring bit clear: stale, unchanged
    d = t_uncomp(1, 52);
    d.ring = 0;
    t_preset(pg[2], d);
    // 3: locked: keep
    t_preset(pg[3], t_uncomp(1, 53));
    // 4: every class 0: frame freed
    d = t_uncomp(1, 54);
    d.cls = '0;
    t_preset(pg[4], d);
    // 5: hotness 0: demote
    d = t_uncomp(1, 55);
    d.hotness = 0;
    t_preset(pg[5], d);
    // 6: hot page: keep with hotness aged
    t_preset(pg[6], t_uncomp(1, 56));
    // 7: hot page, forced: demote
    t_preset(pg[7], t_uncomp(1, 57));

    t_eng(0, t_eop(LopAge, 0, pg[0], 1), r);
    t_expect_status(r, EngStale, "age of another partition's page");
    if (r.desc != tm[pg[0]]) fail("age: descriptor returned");
    t_eng(0, t_eop(LopAge, 0, pg[1], 1), r);
    t_expect_status(r, EngStale, "age of a compressed page");
    tm[pg[1]].ring = 0;
    t_eng(0, t_eop(LopAge, 0, pg[2], 1), r);
    t_expect_status(r, EngStale, "age of a page not in the ring");
    t_lock(1, pg[3], 1);
    t_eng(0, t_eop(LopAge, 0, pg[3], 1), r);
    t_expect_status(r, EngKeep, "age of a locked page");
    t_eng(1, t_eop(LopAbort, 1, pg[3], 1), r);
    t_unlock(pg[3]);
    free_q.delete();
    t_eng(0, t_eop(LopAge, 0, pg[4], 1), r);
    t_expect_status(r, EngFreed, "age of an all-zero page");
    repeat (5) @(posedge clk);
    if (free_q.size() != 1 || free_q[0].mask != 8'h01 || free_q[0].ptr[0] != tm[pg[4]].chunk[0] ||
        free_q[0].part != 1 || free_q[0].chunk) fail("age: frame free");
    tm[pg[4]] = '0;
    t_eng(0, t_eop(LopAge, 0, pg[5], 1), r);
    t_expect_status(r, EngDemote, "age of a cold page");
    t_eng(0, t_eop(LopAge, 0, pg[6], 1), r);
    t_expect_status(r, EngKeep, "age of a hot page");
    tm[pg[6]].hotness = tm[pg[6]].hotness - 1;
    o = t_eop(LopAge, 0, pg[7], 1);
    o.force_age = 1;
    t_eng(0, o, r);
    t_expect_status(r, EngDemote, "forced age of a hot page");
    // the results show in later reads and in DRAM
    for (int i = 0; i < 8; i++) t_host(LopRead, pg[i], 9, 0, 1, "read after age");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
  endtask

  // ==========================================================================
  // Sweep look-ups whose descriptor fetch fails
  // ==========================================================================
  // Each failed look-up answers EngFetchErr, logs code 3 once at the
  // descriptor's address and changes nothing, whatever the answer of a clean
  // fetch would have been. The clean look-ups after it find the descriptors
  // as they were.
  task automatic test_tier_age_fetch_err();
    logic [MemLineW-1:0] pg[4];
    svr_ersp_t           r;
    svr_eop_t            o;
    svr_desc_t           d;
    int unsigned         errs0;
    int unsigned         fills0;
    t_setup();
    lat_min = 30;
    lat_max = 30;
    for (int i = 0; i < 4; i++) pg[i] = t_line(90 + i);
    // 0: hot page, would be aged
    t_preset(pg[0], t_uncomp(1, 90));
    // 1: hotness 0, would be demoted
    d = t_uncomp(1, 91);
    d.hotness = 0;
    t_preset(pg[1], d);
    // 2: every class 0, would be freed
    d = t_uncomp(1, 92);
    d.cls = '0;
    t_preset(pg[2], d);
    // 3: hot page under a forced age, would be demoted
    t_preset(pg[3], t_uncomp(1, 93));

    // failed fetches, the last one forced
    for (int i = 0; i < 4; i++) fill_err_line[pg[i]] = 1'b1;
    free_q.delete();
    append_q.delete();
    for (int i = 0; i < 4; i++) begin
      errs0  = err_log.size();
      fills0 = fill_count.exists(pg[i]) ? fill_count[pg[i]] : 0;
      o = t_eop(LopAge, 0, pg[i], 1);
      o.force_age = i == 3;
      t_eng(0, o, r);
      t_expect_status(r, EngFetchErr, $sformatf("age %0d with a failed fetch", i));
      repeat (5) @(posedge clk);
      if (fill_count[pg[i]] != fills0 + 1) fail($sformatf("age %0d: %0d fetches", i,
                                                           fill_count[pg[i]] - fills0));
      if (err_log.size() != errs0 + 1 || err_log[$].code != ErrDescFill ||
          err_log[$].addr != HostAddrW'(mem_line_addr(pg[i])))
        fail($sformatf("age %0d: fill error not logged once at the descriptor", i));
    end
    if (free_q.size() != 0) fail("frame freed by a failed look-up");
    if (append_q.size() != 0) fail("append raised by a failed look-up");
    flush();
    for (int i = 0; i < 4; i++) begin
      if (wb_count.exists(pg[i])) fail($sformatf("descriptor %0d written back after a failed look-up", i));
      if (mem_get(pg[i]) != tm[pg[i]]) fail($sformatf("descriptor %0d changed in DRAM", i));
    end

    // clean fetches find every descriptor unchanged
    for (int i = 0; i < 4; i++) fill_err_line.delete(pg[i]);
    t_eng(0, t_eop(LopAge, 0, pg[0], 1), r);
    t_expect_status(r, EngKeep, "clean age of the hot page");
    if (r.desc != tm[pg[0]]) fail("hot page: descriptor found after the failed look-up");
    tm[pg[0]].hotness = tm[pg[0]].hotness - 1;
    t_eng(0, t_eop(LopAge, 0, pg[1], 1), r);
    t_expect_status(r, EngDemote, "clean age of the cold page");
    if (r.desc != tm[pg[1]]) fail("cold page: descriptor found after the failed look-up");
    t_eng(0, t_eop(LopAge, 0, pg[2], 1), r);
    t_expect_status(r, EngFreed, "clean age of the all-zero page");
    repeat (5) @(posedge clk);
    if (free_q.size() != 1 || free_q[0].ptr[0] != tm[pg[2]].chunk[0] || free_q[0].part != 1)
      fail("all-zero page: frame free after the clean look-up");
    tm[pg[2]] = '0;
    o = t_eop(LopAge, 0, pg[3], 1);
    o.force_age = 1;
    t_eng(0, o, r);
    t_expect_status(r, EngDemote, "clean forced age of the hot page");
    if (r.desc != tm[pg[3]]) fail("forced page: descriptor found after the failed look-up");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
  endtask

  // ==========================================================================
  // Frees of all-zero pages against their answers
  // ==========================================================================
  // The sweep counts an all-zero page's frame itself from its answer until
  // svr_alloc reports the free, so svr_alloc must never take the free before
  // the answer. Sweep look-ups run back to back while svr_alloc takes frees
  // in one cycle in two, so frees both leave with their answer and queue
  // behind others.
  localparam int unsigned ZeroPages = 12;

  task automatic test_tier_zero_free();
    logic [MemLineW-1:0] pg[ZeroPages];
    int unsigned         answer_cycle[$];
    svr_desc_t           answer_desc[$];
    int unsigned         free_cycle[$];
    svr_free_t           frees[$];
    svr_desc_t           d;
    int unsigned         same_cycle;
    bit                  running;
    t_setup();
    for (int i = 0; i < ZeroPages; i++) begin
      pg[i] = t_line(80 + i);
      d = t_uncomp(1, 80 + i);
      d.cls = '0;
      t_preset(pg[i], d);
    end
    running = 1'b1;
    fork
      while (running) begin
        @(posedge clk);
        free_ready <= $urandom_range(1) == 1;
        if (eng_rsp_valid && eng_rsp.status == EngFreed) begin
          answer_cycle.push_back(cycle);
          answer_desc.push_back(eng_rsp.desc);
        end
        if (free_valid && free_ready) begin
          free_cycle.push_back(cycle);
          frees.push_back(free_data);
        end
      end
      begin
        // warm half of the descriptors so that hits and misses mix
        for (int i = 0; i < ZeroPages; i += 2) t_host(LopRead, pg[i], 0, 0, 1, "warm read");
        for (int i = 0; i < ZeroPages; i++) eng_drv_q[EngTier].push_back(t_eop(LopAge, EngTier, pg[i], 1));
        while (free_cycle.size() < ZeroPages || answer_cycle.size() < ZeroPages) begin
          @(posedge clk);
          if (cycle > 300000) fail("zero-page frees: no progress");
        end
        repeat (10) @(posedge clk);
        running = 1'b0;
      end
    join
    free_ready = 1'b1;
    if (answer_cycle.size() != ZeroPages || free_cycle.size() != ZeroPages) begin
      fail($sformatf("%0d answers EngFreed and %0d frees for %0d all-zero pages",
                     answer_cycle.size(), free_cycle.size(), ZeroPages));
    end
    // frees leave in the order of the answers
    same_cycle = 0;
    for (int i = 0; i < ZeroPages; i++) begin
      if (frees[i].ptr[0] != answer_desc[i].chunk[0] || frees[i].part != 1 || frees[i].chunk ||
          frees[i].mask != 8'h01) fail($sformatf("free %0d: frame or fields", i));
      if (free_cycle[i] < answer_cycle[i]) begin
        fail($sformatf("free %0d taken in cycle %0d, before its answer in cycle %0d", i,
                       free_cycle[i], answer_cycle[i]));
      end
      if (free_cycle[i] == answer_cycle[i]) same_cycle++;
    end
    for (int i = 0; i < ZeroPages; i++) tm[pg[i]] = '0;
    $display("MEASURE mdc_tier_zero_free: %0d all-zero pages, %0d frees taken in the cycle of their answer, none before",
             ZeroPages, same_cycle);
    if (same_cycle == 0) fail("no free was taken in the cycle of its answer");
    flush();
    foreach (tm[line]) if (mem_get(line) != tm[line]) fail($sformatf("DRAM descriptor %h", line));
  endtask

  // ==========================================================================
  // Promotion against the frame wait of its owner
  // ==========================================================================
  // The promotion request is decided in the modify slot with the owner's
  // frame wait of that cycle and leaves registered, so a change of the
  // frame wait in the cycle the request leaves does not reach it.
  task automatic t_promote_edge(input logic [MemLineW-1:0] pa, input int unsigned idx,
                                input bit wait_in_slot, input bit wait_after,
                                input string what);
    svr_cop_t c;
    int unsigned n0;
    bit in_slot;
    n0 = promote_q.size();
    c = t_op(LopRead, pa, idx, 0, 8);
    send(c);
    in_slot = 1'b0;
    while (!in_slot) begin
      @(negedge clk);
      in_slot = u_dut.m_valid_q && u_dut.m_req_q.kind == svr_mdc_pkg::KindHost &&
                u_dut.m_req_q.cop.lop.trk == c.lop.trk;
      frame_wait[8] = in_slot ? wait_in_slot : 1'b0;
    end
    @(negedge clk);
    frame_wait[8] = wait_after;
    @(negedge clk);
    frame_wait[8] = 1'b0;
    while (ops.exists(int'(c.lop.trk))) @(posedge clk);
    repeat (4) @(posedge clk);
    t_mop.delete(int'(c.lop.trk));
    if (promote_q.size() != n0 + (wait_in_slot ? 0 : 1)) begin
      fail($sformatf("%s: %0d promotion requests, expected %0d", what, promote_q.size() - n0,
                     wait_in_slot ? 0 : 1));
    end
  endtask

  task automatic test_tier_promote_edge();
    logic [MemLineW-1:0] pa;
    svr_desc_t           d;
    t_setup();
    pa = t_line(61);
    pool_cfg.promote = 4'd4;
    d = t_comp(8, 2, 80);
    d.hotness = 4'd6;
    t_preset(pa, d);
    t_host(LopRead, pa, 0, 0, 8, "warm read");
    if (promote_q.size() != 1) fail("warm read: promotion request");
    t_promote_edge(pa, 1, 1'b0, 1'b1, "frame wait raised as the request leaves");
    t_promote_edge(pa, 2, 1'b1, 1'b0, "frame wait dropped as the request leaves");
    t_promote_edge(pa, 3, 1'b0, 1'b0, "no frame wait");
  endtask

  // ==========================================================================
  // Hotness sampling and promotion requests
  // ==========================================================================
  task automatic test_tier_hot();
    logic [MemLineW-1:0] pa;
    int unsigned         hot0;
    t_setup();
    pa = t_line(60);
    pool_cfg.promote = 4'd4;
    t_preset(pa, t_comp(8, 2, 80));
    for (int i = 0; i < 5; i++) t_host(LopRead, pa, i, 0, 8, "hot read");
    if (promote_q.size() != 3 || promote_q[0].part != 8) fail("promotion requests");
    // no promotion while first writes of the owner are parked for a frame
    frame_wait[8] = 1'b1;
    t_host(LopRead, pa, 5, 0, 8, "hot read while the owner waits for a frame");
    frame_wait[8] = 1'b0;
    if (promote_q.size() != 3) fail("promotion request while the owner waits for a frame");
    // one access in 2^3 counts
    pool_cfg.sample = 4'd3;
    hot0 = tm[pa].hotness;
    for (int i = 0; i < 64; i++) send_op(LopRead, pa, i, '0, 8, ModeTiered);
    while (ops.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    flush();
    if (mem_get(pa).hotness != 4'(hot0 + 8)) fail($sformatf("sampled hotness %0d, expected %0d",
                                                              mem_get(pa).hotness, hot0 + 8));
  endtask

  // ==========================================================================
  // Counterexample 6.2 of the pipeline model
  // ==========================================================================
  // Two incompressible writes to two lines of a compressed page with one
  // usable slot, back to back, while svr_ldec stalls: the first takes the
  // slot, the second must see it taken.
  task automatic test_tier_pipe_stall();
    logic [MemLineW-1:0] pa;
    svr_cop_t            c0;
    svr_cop_t            c1;
    t_exp_t              e0;
    t_exp_t              e1;
    t_setup();
    pa = t_line(70);
    // 2 chunks, packed end 896 bytes: slot 0 (960) usable, slot 1 (896)
    // usable, slot 2 not; slot 1 is taken already
    t_preset(pa, t_comp(2, 2, 112));
    tm[pa].slot[1] = '{valid: 1'b1, line: 6'd40};
    mem[pa] = tm[pa];
    t_host(LopRead, pa, 0, 0, 2, "warm");
    for (int rep = 0; rep < 2; rep++) begin
      c0 = t_op(LopWrite, pa, 1 + rep * 3, 8, 2);
      e0 = t_model(c0, tm[pa], 0, 0);
      tm[pa] = e0.d;
      c1 = t_op(LopWrite, pa, 2 + rep * 3, 8, 2);
      e1 = t_model(c1, tm[pa], 0, 0);
      tm[pa] = e1.d;
      if (e0.place != PlaceSlot || !e1.nack || e1.cause != NackRepack) fail("setup: model");
      ldec_hold = 1'b1;
      send(c0);
      send(c1);
      repeat (12) @(posedge clk);
      ldec_hold = 1'b0;
      while (!t_mop.exists(int'(c0.lop.trk)) || !t_nack.exists(int'(c1.lop.trk))) begin
        @(posedge clk);
        if (ops.size() == 0 && !t_nack.exists(int'(c1.lop.trk))) fail("second write was not refused");
      end
      if (t_mop[int'(c0.lop.trk)].place != PlaceSlot || t_mop[int'(c0.lop.trk)].slot != e0.slot ||
          t_mop[int'(c0.lop.trk)].desc != e0.d) fail("first write did not take the slot");
      if (t_nack[int'(c1.lop.trk)].cause != NackRepack) fail("second write: NACK cause");
      repeat (3) @(posedge clk);
      if (rpk_q.size() != rep + 1) fail("no repack request");
      // free the slot again for the next round
      t_host(LopWrite, pa, 1 + rep * 3, 0, 2, "slot freed");
    end
    flush();
    if (mem_get(pa) != tm[pa]) fail("DRAM descriptor");
  endtask

  // ==========================================================================
  // Bounded retries of internal operations
  // ==========================================================================
  // A poison whose descriptor fetch fails every time is dropped after 15
  // fetches, logged, and no longer holds back the poison behind it.
  localparam int unsigned PoisonFetchesTb = 15;

  task automatic test_poison_fetch_fail();
    logic [MemLineW-1:0] bad;
    logic [MemLineW-1:0] good;
    int unsigned         start;
    lat_min        = 30;
    lat_max        = 30;
    msch_ready_pct = 100;
    bad  = line_of(9, 4);
    good = line_of(10, 4);
    fill_err_line[bad] = 1'b1;
    host_write_error(bad, 1'b1);
    host_write_error(good, 1'b1);
    start = cycle;
    while (!(err_count.exists(ErrHostWr) && err_count[ErrHostWr] == 2)) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the poison behind a failing fetch was never applied");
    end
    $display("poison_fetch_fail: both handled after %0d cycles, %0d fetches of the bad line",
             cycle - start, fill_count[bad]);
    if (fill_count[bad] != PoisonFetchesTb) fail($sformatf("%0d fetches of the failing line",
                                                              fill_count[bad]));
    repeat (200) @(posedge clk);
    if (fill_count[bad] != PoisonFetchesTb) fail("the dropped poison kept fetching");
    send_op(LopRead, good, 0, '0);
    poison_due[good] = 1'b1;
    quiesce();
    if (!model[good].poison) fail("second page not poisoned");
    fill_err_line.delete(bad);
  endtask

  // A page clear of a descriptor whose set is fully pinned by write-back
  // errors ends with a command error instead of being retried for ever.
  task automatic test_clear_pinned();
    int unsigned start;
    int unsigned cmd0;
    lat_min        = 20;
    lat_max        = 40;
    msch_ready_pct = 100;
    allow_nack     = 1'b1;
    for (int t = 0; t < 8; t++) wb_err_line[line_of(9, t)] = 1;
    for (int t = 0; t < 9; t++) begin
      send_op(LopWrite, line_of(9, t), t, 4'(t));
      drain();
    end
    repeat (300) @(posedge clk);
    if (err_count[ErrDescWb] != 8) fail("setup: set not fully pinned");
    cmd0  = err_count.exists(ErrCmd) ? err_count[ErrCmd] : 0;
    start = cycle;
    fork
      clear_page(line_of(9, 12));
    join_none
    while (clear_busy || cycle == start) begin
      @(posedge clk);
      if (cycle - start > 5000) fail("page clear of a fully pinned set never ended");
    end
    if (clear_fail_count != 1) fail("clear failure not reported");
    // svr_csr logs the failed clear as a command error at its go register
    if (err_count.exists(ErrCmd) && err_count[ErrCmd] != cmd0) fail("clear failure logged by svr_mdc");
    // a clear of a pinned page still works and frees a way
    wb_err_line.delete(line_of(9, 0));
    clear_page(line_of(9, 0));
    if (clear_fail_count != 1) fail("clear of a cached page failed");
    model.delete(line_of(9, 12));
    for (int t = 0; t < 9; t++) wb_err_line.delete(line_of(9, t));
    drain();
  endtask

  // Two write-back errors: the lower entry's set is fully pinned and keeps
  // being retried, and the higher entry must still be handled.
  task automatic test_wb_err_turns();
    logic [MemLineW-1:0] x;
    int unsigned         start;
    lat_min        = 20;
    lat_max        = 40;
    msch_ready_pct = 100;
    allow_nack     = 1'b1;
    // nine failing lines for eight ways: the ninth stays in its entry
    for (int t = 0; t < 9; t++) wb_err_line[line_of(9, t)] = 1;
    for (int t = 0; t < 9; t++) begin
      send_op(LopWrite, line_of(9, t), t, 4'(t));
      drain();
    end
    repeat (300) @(posedge clk);
    if (err_count[ErrDescWb] != 9) fail("setup: nine write-back errors");
    if (!u_dut.u_cache.u_wb.err_q[0]) fail("setup: the stuck entry is not the lowest");
    // a dirty line of another set fails its write-back into a higher entry
    x = line_of(20, 0);
    wb_err_line[x] = 1;
    send_op(LopWrite, x, 1, 4'd5);
    quiesce();
    fork
      flush(1'b0, x, x);
    join_none
    start = cycle;
    while (err_count[ErrDescWb] != 10) begin
      @(posedge clk);
      if (cycle - start > 3000) fail("the second write-back error was never handled");
    end
    repeat (200) @(posedge clk);
    if (u_dut.u_cache.u_wb.err_q != 8'h01) fail("the second write-back error was not taken");
    while (flush_busy) @(posedge clk);
    send_op(LopRead, x, 1, '0);
    quiesce();
    if (fill_count[x] != 1) fail("descriptor refetched after its write-back error");
    for (int t = 0; t < 9; t++) wb_err_line.delete(line_of(9, t));
    clear_page(line_of(9, 0));
    repeat (300) @(posedge clk);
  endtask

  // ==========================================================================
  // Copy reads behind a lock replayed from a full wait queue
  // ==========================================================================
  // The lock misses and replays ahead of host reads that keep the wait queue
  // of its descriptor full, so its pinned way is still pending when the copy
  // reads arrive. Every copy read must still be answered exactly once.
  bit          flood_on;
  int          flood_sent[$];
  int unsigned copy_pend_seen;
  int unsigned copy_full_seen;

  always @(posedge clk) begin
    if (flood_on && u_dut.s2_valid_q && u_dut.s2_req_q.kind == svr_mdc_pkg::KindEng &&
        !u_dut.s2_req_q.replay && u_dut.lop.op == LopCopyRd && u_dut.u_cache.hit && u_dut.u_cache.hit_pend) begin
      copy_pend_seen++;
      if (u_dut.u_cache.u_hit.queue_full) copy_full_seen++;
    end
  end

  task automatic test_tier_copy_pend();
    logic [MemLineW-1:0] pa;
    svr_ersp_t           r;
    svr_mop_t            m;
    t_exp_t              x;
    bit                  seen[int];
    int unsigned         start;
    int unsigned         answered;
    t_setup();
    lat_min        = 40;
    lat_max        = 40;
    copy_pend_seen = 0;
    copy_full_seen = 0;
    pa = t_line(90);
    t_preset(pa, t_uncomp(4, 40));
    eng_rsp_q.delete();
    eng_mop_q.delete();
    flood_sent.delete();

    // lock misses, then host reads queue up behind it
    eng_drv_q[0].push_back(t_eop(LopLock, 0, pa, 4));
    flood_on = 1'b1;
    fork
      for (int i = 0; i < 120 && flood_on; i++) begin
        svr_cop_t c;
        c = t_op(LopRead, t_line(90), i % PageLines, 0, 4);
        flood_sent.push_back(int'(c.lop.trk));
        send(c);
        @(posedge clk);
      end
    join_none

    start = cycle;
    while (eng_rsp_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("lock: no response");
    end
    r = eng_rsp_q.pop_front();
    t_expect_status(r, EngOk, "lock behind a full wait queue");

    // Copy reads go one at a time, each shifted a cycle further against the
    // replay rhythm, so that some find the queue refilled by a host read.
    // The engine takes every other slot here (ENG_EVERY 0), because at one
    // slot in eight the host reads drain the queue before a copy read comes.
    eng_every = EngEveryW'(0);
    for (int i = 0; i < 12; i++) begin
      eng_drv_q[0].push_back(t_eop(LopCopyRd, 0, pa, 4, i));
      do @(posedge clk); while (eng_drv_q[0].size() != 0 || u_dut.eng_want[0]);
      repeat (i % 3) @(posedge clk);
    end
    start = cycle;
    while (eng_mop_q.size() < 12) begin
      @(posedge clk);
      if (cycle - start > 3000) fail($sformatf("copy reads: %0d of 12 answered", eng_mop_q.size()));
    end
    repeat (50) @(posedge clk);
    if (eng_mop_q.size() != 12) fail("copy read answered twice");
    foreach (eng_mop_q[i]) begin
      m = eng_mop_q[i];
      if (m.lop.op != LopCopyRd || m.lop.desc_line != pa || seen.exists(int'(m.lop.line)))
        fail("copy read: operation fields");
      seen[int'(m.lop.line)] = 1'b1;
      x = t_model(t_op(LopRead, pa, m.lop.line, 0, 4), tm[pa], 1, 0);
      if (m.place != x.place || m.resp != x.resp || m.cls != x.cls) fail("copy read: placement");
    end
    flood_on = 1'b0;
    if (copy_full_seen == 0) fail("setup: no copy read met the pending way with its queue full");

    t_eng(0, t_eop(LopAbort, 0, pa, 4), r);
    t_expect_status(r, EngOk, "abort");

    // every host read is placed or refused for its full queue
    start = cycle;
    while (ops.size() > 0 || drv_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 3000) fail("host reads not answered");
    end
    answered = 0;
    foreach (flood_sent[i]) begin
      int t;
      t = flood_sent[i];
      if (t_mop.exists(t)) begin
        m = t_mop[t];
        x = t_model(t_op(LopRead, pa, m.lop.line, 0, 4), tm[pa], 0, 0);
        if (m.place != x.place || m.resp != x.resp || m.cls != x.cls) fail("host read: placement");
        answered++;
      end else if (t_nack.exists(t)) begin
        if (t_nack[t].cause != NackMshr) fail("host read: NACK cause");
      end else begin
        fail("host read neither placed nor refused");
      end
      t_mop.delete(t);
      t_nack.delete(t);
    end
    if (answered == 0) fail("no host read was placed");
    $display("copy reads met the pending way %0d times, %0d with the queue full", copy_pend_seen,
             copy_full_seen);
  endtask

  // ==========================================================================
  // Host-first issue
  // ==========================================================================
  // Every issue slot is logged with its owner and whether a host operation
  // waited in it
  typedef enum int {
    SlotHost,
    SlotEng,
    SlotOther
  } slot_e;

  slot_e       slot_owner[$];
  bit          slot_host_wait[$];
  bit          slot_log_on;
  bit          eng_feed_on;
  int unsigned eng_feed_line;

  always @(posedge clk) begin
    if (rst_n && slot_log_on && u_dut.issue) begin
      slot_owner.push_back(lcmp_valid && lcmp_ready ? SlotHost :
                           |u_dut.eng_take ? SlotEng : SlotOther);
      slot_host_wait.push_back(lcmp_valid);
    end
  end

  // keeps a few copy reads queued for each engine on its locked page
  task automatic i_feed(input logic [MemLineW-1:0] pg0, input logic [MemLineW-1:0] pg1);
    while (eng_feed_on) begin
      if (eng_drv_q[0].size() < 4) begin
        eng_drv_q[0].push_back(t_eop(LopCopyRd, 0, pg0, 4, eng_feed_line % PageLines));
      end
      if (eng_drv_q[1].size() < 4) begin
        eng_drv_q[1].push_back(t_eop(LopCopyRd, 1, pg1, 4, eng_feed_line % PageLines));
      end
      eng_feed_line++;
      @(posedge clk);
    end
  endtask

  // Host reads over 32 cached pages, queued in one go so that one waits at
  // issue in every cycle
  task automatic i_host_stream(input int unsigned n);
    for (int i = 0; i < int'(n); i++) begin
      drv_q.push_back(make_op(LopRead, line_of(32 + i % 32, 1), i % 64, '0));
    end
  endtask

  task automatic i_warm();
    allow_nack = 1'b1;
    for (int i = 0; i < 32; i++) send_op(LopRead, line_of(32 + i, 1), 0, '0);
    drain();
  endtask

  // Slot shares among the logged slots in which a host operation waited.
  // Every engine slot among them must follow at least every - 1 slots
  // without one.
  task automatic i_check_slots(input int unsigned every, output real host_share,
                               output real eng_share);
    int unsigned waited;
    int unsigned host;
    int unsigned eng;
    int          last_eng;
    waited   = 0;
    host     = 0;
    eng      = 0;
    last_eng = -100;
    foreach (slot_owner[i]) begin
      if (slot_owner[i] == SlotEng) begin
        if (slot_host_wait[i] && every > 1 && i - last_eng < int'(every)) begin
          fail($sformatf("ENG_EVERY %0d: engine slots %0d and %0d while a host operation waited",
                         every, last_eng, i));
        end
        last_eng = i;
      end
      if (!slot_host_wait[i]) continue;
      waited++;
      if (slot_owner[i] == SlotHost) host++;
      if (slot_owner[i] == SlotEng) eng++;
    end
    if (waited < 500) fail($sformatf("ENG_EVERY %0d: only %0d slots with a host operation waiting",
                                     every, waited));
    host_share = real'(host) / real'(waited);
    eng_share  = real'(eng) / real'(waited);
  endtask

  task automatic test_issue_host_first();
    logic [MemLineW-1:0] pg0;
    logic [MemLineW-1:0] pg1;
    int unsigned         everies[4] = '{8, 2, 15, 0};
    real                 host_share;
    real                 eng_share;
    real                 want;
    t_setup();
    lat_min = 10;
    lat_max = 10;
    pg0     = t_line(100);
    pg1     = t_line(101);
    t_preset(pg0, t_uncomp(4, 50));
    t_preset(pg1, t_uncomp(4, 51));
    t_lock(0, pg0, 4);
    t_lock(1, pg1, 4);
    i_warm();

    foreach (everies[k]) begin
      eng_every = EngEveryW'(everies[k]);
      slot_owner.delete();
      slot_host_wait.delete();
      eng_mop_q.delete();
      eng_feed_on = 1'b1;
      fork
        i_feed(pg0, pg1);
      join_none
      repeat (20) @(posedge clk);
      slot_log_on = 1'b1;
      i_host_stream(3000);
      while (drv_q.size() > 0) @(posedge clk);
      slot_log_on = 1'b0;
      eng_feed_on = 1'b0;
      while (eng_drv_q[0].size() > 0 || eng_drv_q[1].size() > 0) @(posedge clk);
      drain();
      i_check_slots(everies[k], host_share, eng_share);
      $display("MEASURE mdc_issue_host_first: ENG_EVERY %0d, host %0.3f and engines %0.3f of the slots in which a host operation waited",
               everies[k], host_share, eng_share);

      // Engines that always want get exactly one slot in every ENG_EVERY,
      // and at 0 every other slot, as internal operations do
      want = everies[k] > 1 ? 1.0 / real'(everies[k]) : 0.5;
      if (eng_share > want + 0.005) fail($sformatf("ENG_EVERY %0d: engine share %0.3f above %0.3f",
                                                   everies[k], eng_share, want));
      if (eng_share < want - 0.02) fail($sformatf("ENG_EVERY %0d: engine share %0.3f below %0.3f",
                                                  everies[k], eng_share, want));
      if (host_share + eng_share < 0.99) fail("slots taken by neither host nor engines");
    end

    // an engine alone on an idle host port takes every slot
    eng_every = EngEveryW'(8);
    eng_mop_q.delete();
    for (int i = 0; i < 64; i++) eng_drv_q[0].push_back(t_eop(LopCopyRd, 0, pg0, 4, i));
    begin
      int unsigned start;
      start = cycle;
      while (eng_mop_q.size() < 64) begin
        @(posedge clk);
        if (cycle - start > 400) fail("copy reads on an idle host port: no answer");
      end
      $display("MEASURE mdc_issue_host_first: 64 copy reads on an idle host port in %0d cycles",
               cycle - start);
      if (cycle - start > 64 + 40) fail("copy reads on an idle host port held back");
    end
  endtask

  // The copy reads of one page move under a saturated host port finish
  // within PageLines * ENG_EVERY slots of the first one, plus the pipeline
  task automatic test_issue_move_time();
    logic [MemLineW-1:0] pg0;
    int unsigned         start;
    int unsigned         slots;
    int unsigned         bound;
    t_setup();
    lat_min = 10;
    lat_max = 10;
    pg0     = t_line(102);
    t_preset(pg0, t_uncomp(4, 52));
    t_lock(0, pg0, 4);
    i_warm();
    eng_every = EngEveryW'(8);
    eng_mop_q.delete();
    slot_owner.delete();
    slot_host_wait.delete();
    i_host_stream(2000);
    repeat (50) @(posedge clk);
    slot_log_on = 1'b1;
    for (int i = 0; i < PageLines; i++) eng_drv_q[0].push_back(t_eop(LopCopyRd, 0, pg0, 4, i));
    start = cycle;
    while (eng_mop_q.size() < PageLines) begin
      @(posedge clk);
      if (cycle - start > 4000) fail("copy reads under host traffic: no answer");
    end
    slot_log_on = 1'b0;
    slots = slot_owner.size();
    bound = PageLines * 8 + 16;
    $display("MEASURE mdc_issue_move_time: %0d copy reads under a saturated host port in %0d cycles, %0d slots, bound %0d",
             PageLines, cycle - start, slots, bound);
    if (drv_q.size() == 0) fail("the host stream ended before the copy reads");
    if (slots > bound) fail($sformatf("copy reads took %0d slots, bound %0d", slots, bound));
    foreach (slot_host_wait[i]) if (!slot_host_wait[i]) fail("a slot passed with no host operation waiting");
    while (drv_q.size() > 0) @(posedge clk);
    drain();
  endtask
