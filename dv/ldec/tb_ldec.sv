// ============================================================================
// tb_ldec.sv : svr_ldec unit testbench against the reference model
// ============================================================================

module tb_ldec;

  import svr_pkg::*;

  `include "svr_model_dpi.svh"
  `include "svr_line_gen.svh"

  localparam int unsigned Watchdog = 200000;
  // acceptance of a local host read to its completion with the queues empty
  localparam int unsigned HostLocalAhead = 8;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Reset is asserted by an edge, as in the chip
  initial #1 rst_n = 1'b0;

  logic                    mop_valid;
  logic                    mop_ready;
  svr_mop_t                mop;
  logic                    store_valid;
  logic       [WrTrkW-1:0] store_trk;
  svr_store_t              store;
  logic                    req_valid;
  logic                    req_ready;
  svr_dreq_t               req;
  svr_wdata_t              req_wdata;
  logic                    rtn_valid;
  svr_drd_t                rtn;
  logic                    hrd_valid;
  svr_hrd_t                hrd;
  logic                    hwr_valid;
  svr_hwr_t                hwr;
  logic                    err_valid;
  svr_err_t                err;
  logic                    crd_valid;
  svr_crd_t                crd;
  logic                    mark_valid;
  logic       [  EngW-1:0] mark;

  svr_ldec u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .mdc_ldec_valid_i       (mop_valid),
      .mdc_ldec_ready_o       (mop_ready),
      .mdc_ldec_op_i          (mop),
      .lcmp_ldec_store_valid_i(store_valid),
      .lcmp_ldec_store_trk_i  (store_trk),
      .lcmp_ldec_store_i      (store),
      .ldec_msch_valid_o      (req_valid),
      .ldec_msch_ready_i      (req_ready),
      .ldec_msch_req_o        (req),
      .ldec_msch_wdata_o      (req_wdata),
      .msch_rd_valid_i        (rtn_valid),
      .msch_rd_i              (rtn),
      .ldec_hif_rd_valid_o    (hrd_valid),
      .ldec_hif_rd_o          (hrd),
      .ldec_hif_wr_valid_o    (hwr_valid),
      .ldec_hif_wr_o          (hwr),
      .ldec_eng_rd_valid_o    (crd_valid),
      .ldec_eng_rd_o          (crd),
      .ldec_eng_mark_valid_o  (mark_valid),
      .ldec_eng_mark_o        (mark),
      .ldec_csr_err_valid_o   (err_valid),
      .ldec_csr_err_o         (err)
  );

  // ==========================================================================
  // Test control
  // ==========================================================================
  string       test_name;
  int unsigned cycle;
  int unsigned mop_rate;  // percent of cycles offering a queued operation
  int unsigned ready_rate;  // percent of cycles svr_msch accepts
  int unsigned rtn_err_rate;  // per mille of read beats returned with SLVERR
  int unsigned lat_min;
  int unsigned lat_max;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // ==========================================================================
  // DRAM image: what the DUT wrote, and what the test expects
  // ==========================================================================
  bit [511:0] dram[bit [29:0]];
  bit [511:0] expect_mem[bit [29:0]];



  // A preload puts the bytes in DRAM as well, before any traffic reaches them
  bit preload = 1'b0;


  // ==========================================================================
  // Pages
  // ==========================================================================
  typedef enum int {
    KindBypass,
    KindHome,
    KindFrame,
    KindPacked
  } page_kind_e;

  typedef struct {
    page_kind_e kind;
    svr_mode_e  mode;
    int         region;
    int         page;
    bit [29:0]  home_line;  // DRAM line of line 0 (bypass, home)
    bit [29:0]  desc_line;
    svr_desc_t  desc;
    int         chunks;     // non-null chunk pointers
  } page_t;

  localparam int unsigned MaxPages = 64;

  page_t         pages     [       $];
  bit    [511:0] image     [MaxPages]          [64];  // host view of every line











  // Distinct non-null chunk pointers, frame-aligned when asked
  bit    [ 26:0] used_chunk[bit        [26:0]];








  // ==========================================================================
  // Outstanding operations
  // ==========================================================================
  typedef struct {
    svr_lop_t   lop;
    bit         read;
    bit access;
    int         beats;
    int         beats_seen;
    bit         narrow;
    svr_resp_e  resp;
    bit [511:0] data;
    bit [1:0]   credit;
    bit         log;
    svr_err_e   code;
    bit [47:0]  addr;
    bit         rtn_error;
    int         seq;         // order of acceptance by the DUT
  } pend_t;


  pend_t rd_pend[int];  // by {merge, tracker}
  pend_t wr_pend[int];  // by write tracker
  pend_t cp_pend[int];  // by {engine, copy slot}
  bit rd_busy[NumRdTrk];
  bit wr_busy[NumWrTrk];
  bit cp_busy[NumEng*CopySlots];
  int err_expect[string];
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned errors_seen;
  int unsigned decode_errors;
  int unsigned local_reads;
  int unsigned two_beat_reads;
  int unsigned two_beat_writes;
  int unsigned chunk_crossings;
  int unsigned copies_done;
  int unsigned copy_local;
  int unsigned host_passed = 0;
  int unsigned host_late = 0;
  int unsigned cp_cycle[int];
  int unsigned mop_cycle[int];
  int unsigned copy_two_beat;
  int unsigned copy_errors;
  int unsigned marks_seen;
  int unsigned adjacent_beats;
  int unsigned store_offset[3];  // store read 0, 1, 2 or more cycles after its write
  int unsigned copy_places[8];  // copy reads by placement
  bit pair_seen[9][9];  // layout class, new class of in-place writes
  bit form_seen[256];  // headers of lines decoded without error





  // ==========================================================================
  // Operation queue toward the DUT
  // ==========================================================================
  typedef struct {
    svr_mop_t   mop;
    pend_t      pend;
    bit         store_valid;
    svr_store_t store;
    bit         silent;       // no tracker and no completion
    int         store_when;   // 0 at launch, 1 with the operation, 2 at its acceptance
  } gen_t;

  gen_t     gen_q[$];
  svr_mop_t mop_q[$];






  // ==========================================================================
  // Test environment: expectations and scenarios
  // ==========================================================================
  // Methods of a class are kept out of line, which keeps the build small
  class ldec_env;

    function automatic void touch(bit [29:0] line_addr);
      bit [511:0] fill;
      if (!dram.exists(line_addr)) begin
        fill                  = {16{$urandom()}};
        dram[line_addr]       = fill;
        expect_mem[line_addr] = fill;
      end
    endfunction

    function automatic bit [7:0] expect_byte(bit [35:0] addr);
      touch(addr[35:6]);
      return expect_mem[addr[35:6]][8*addr[5:0]+:8];
    endfunction

    function automatic void expect_put(bit [35:0] addr, bit [7:0] value);
      touch(addr[35:6]);
      expect_mem[addr[35:6]][8*addr[5:0]+:8] = value;
      if (preload) dram[addr[35:6]][8*addr[5:0]+:8] = value;
    endfunction

    // Byte offset of a packed line in the concatenation of the page's chunks
    function automatic int packed_offset(input page_t pg, input int line);
      int sum = 0;
      for (int j = 0; j < line; j++) sum += int'(pg.desc.cls[j]);
      return 8 * sum;
    endfunction

    function automatic bit [35:0] chunk_byte(input page_t pg, input int offset);
      return {pg.desc.chunk[offset/512], 9'b0} + 36'(offset % 512);
    endfunction

    function automatic int slot_offset(input page_t pg, input int slot);
      return 512 * pg.chunks - 64 * (slot + 1);
    endfunction

    function automatic bit [511:0] expect_bytes_packed(input page_t pg, input int offset,
                                                       int count);
      bit [511:0] bytes = '0;
      for (int b = 0; b < count; b++) bytes[8*b+:8] = expect_byte(chunk_byte(pg, offset + b));
      return bytes;
    endfunction

    function automatic void put_bytes_packed(input page_t pg, input int offset, int count,
                                             bit [511:0] bytes);
      for (int b = 0; b < count; b++) expect_put(chunk_byte(pg, offset + b), bytes[8*b+:8]);
    endfunction

    function automatic bit [35:0] home_byte(input page_t pg, input int line);
      return {pg.home_line + 30'(line), 6'b0};
    endfunction

    function automatic bit [35:0] frame_byte(input page_t pg, input int line);
      return {pg.desc.chunk[0], 9'b0} + 36'(64 * line);
    endfunction

    function automatic bit [511:0] expect_line_at(bit [35:0] addr);
      bit [511:0] bytes;
      for (int b = 0; b < 64; b++) bytes[8*b+:8] = expect_byte(addr + 36'(b));
      return bytes;
    endfunction

    function automatic void put_line_at(bit [35:0] addr, bit [511:0] bytes, bit [63:0] strb,
                                        int count);
      for (int b = 0; b < count; b++) begin
        if (strb[b]) expect_put(addr + 36'(b), bytes[8*b+:8]);
      end
    endfunction

    function automatic int slot_of(input page_t pg, input int line);
      for (int k = 0; k < NumSlots; k++) begin
        if (pg.desc.slot[k].valid && int'(pg.desc.slot[k].line) == line) return k;
      end
      return -1;
    endfunction

    function automatic bit [26:0] new_chunk(bit frame);
      bit [26:0] ptr;
      do begin
        ptr = 27'($urandom_range(1, 2 ** 20));
        if (frame) ptr[2:0] = 3'b000;
      end while (ptr == '0 || used_chunk.exists(
          ptr
      ) || used_chunk.exists(
          ptr | 27'd7
      ));
      for (int c = 0; c < (frame ? 8 : 1); c++) used_chunk[ptr|27'(c)] = 1'b1;
      return ptr;
    endfunction

    // A line of a given natural class, by the model
    function automatic bit [511:0] line_of_class(int cls);
      bit [511:0] line;
      bit [511:0] payload;
      int         got;
      for (int tries = 0; tries < 10000; tries++) begin
        unique case (cls)
          0: line = '0;
          1: line = {8{rand64() | 64'h1}};
          2: line = line_base_delta(8, 1, rand64());
          3:
          line = $urandom_range(0, 1) ? line_base_delta(8, 2, rand64()) :
              line_base_delta(4, 1, {32'h0, $urandom()});
          5: begin
            unique case ($urandom_range(
                0, 2
            ))
              0: line = line_base_delta(8, 4, rand64());
              1: line = line_base_delta(4, 2, {32'h0, $urandom()});
              default: line = line_base_delta(2, 1, {48'h0, 16'($urandom())});
            endcase
          end
          default: line = {16{$urandom()}};
        endcase
        got = svr_dpi_encode(line, payload);
        if (got == cls) return line;
      end
      fail($sformatf("no line of class %0d found", cls));
      return '0;
    endfunction

    function automatic int natural_class(bit [511:0] line);
      bit [511:0] payload;
      return svr_dpi_encode(line, payload);
    endfunction

    // Largest natural class not above a layout class
    function automatic int fit_class(int layout);
      int natural[6] = '{0, 1, 2, 3, 5, 8};
      int pick[$];
      foreach (natural[i]) if (natural[i] <= layout) pick.push_back(natural[i]);
      return pick[$urandom_range(0, pick.size()-1)];
    endfunction

    function automatic void fill_image_packed(input page_t pg, input int pg_idx);
      bit [511:0] stored;
      int         offset;
      preload = 1'b1;
      for (int line = 0; line < 64; line++) begin
        image[pg_idx][line] = line_of_class(fit_class(int'(pg.desc.cls[line])));
        if (svr_dpi_stored_form(int'(pg.desc.cls[line]), image[pg_idx][line], stored) != 0) begin
          fail("model refused a stored form that fits");
        end
        offset = packed_offset(pg, line);
        put_bytes_packed(pg, offset, 8 * int'(pg.desc.cls[line]), stored);
      end
      preload = 1'b0;
    endfunction

    // Compressed-tier page from a class pattern, with room for every slot
    function automatic int add_packed_page(int pattern);
      page_t pg;
      int    sum;
      int    need;
      pg.desc = '0;
      pg.home_line = '0;
      pg.kind = KindPacked;
      pg.mode = ModeTiered;
      pg.region = $urandom_range(0, NumRegion - 1);
      pg.page = $urandom_range(0, 2 ** 25 - 1);
      pg.desc_line = 30'($urandom());
      pg.desc.tier = 1'b0;
      pg.desc.part = 4'($urandom());
      for (int line = 0; line < 64; line++) begin
        unique case (pattern)
          0:       pg.desc.cls[line] = 4'd0;  // empty page
          1:       pg.desc.cls[line] = 4'd8;  // full page
          2:       pg.desc.cls[line] = 4'd7;  // beat and chunk crossings
          3:       pg.desc.cls[line] = (line % 2) ? 4'd5 : 4'd3;
          4:       pg.desc.cls[line] = 4'($urandom_range(0, 8));
          default: pg.desc.cls[line] = $urandom_range(0, 3) == 0 ? 4'($urandom_range(1, 8)) : 4'd0;
        endcase
      end
      sum = 0;
      for (int line = 0; line < 64; line++) sum += int'(pg.desc.cls[line]);
      need = (8 * sum + 64 * NumSlots + 511) / 512;
      if (need > 8) need = 8;
      if (need < 1) need = 1;
      pg.chunks = need;
      for (int c = 0; c < need; c++) pg.desc.chunk[c] = new_chunk(1'b0);
      fill_image_packed(pg, pages.size());
      pages.push_back(pg);
      return pages.size() - 1;
    endfunction

    function automatic int add_flat_page(page_kind_e kind);
      page_t pg;
      pg.desc      = '0;
      pg.chunks    = 0;
      pg.kind      = kind;
      pg.mode      = kind == KindBypass ? ModeBypass : kind == KindHome ? ModeCip : ModeTiered;
      pg.region    = $urandom_range(0, NumRegion - 1);
      pg.page      = $urandom_range(0, 2 ** 25 - 1);
      pg.desc_line = 30'($urandom());
      pg.home_line = {new_chunk(1'b1), 3'b000};
      pg.desc.part = 4'($urandom());
      if (kind == KindFrame) begin
        pg.desc.tier     = 1'b1;
        pg.desc.chunk[0] = new_chunk(1'b1);
        pg.chunks        = 1;
      end
      // Home lines start as zero lines of class 0, flat lines as their raw bytes
      for (int line = 0; line < 64; line++) begin
        if (kind == KindHome) begin
          image[pages.size()][line] = '0;
        end else if (kind == KindFrame) begin
          image[pages.size()][line] = expect_line_at(frame_byte(pg, line));
        end else begin
          image[pages.size()][line] = expect_line_at(home_byte(pg, line));
        end
      end
      pages.push_back(pg);
      return pages.size() - 1;
    endfunction

    function automatic pend_t pend_none();
      pend_t p;
      p.lop        = '0;
      p.read       = 1'b0;
      p.access     = 1'b0;
      p.beats      = 0;
      p.beats_seen = 0;
      p.narrow     = 1'b0;
      p.resp       = RespOkay;
      p.data       = '0;
      p.credit     = 1'b0;
      p.log        = 1'b0;
      p.code       = ErrNone;
      p.addr       = '0;
      p.rtn_error  = 1'b0;
      p.seq        = -1;
      return p;
    endfunction

    function automatic int rd_key(bit merge, int trk);
      return merge ? 256 + trk : trk;
    endfunction

    function automatic string err_key(svr_err_e code, int part, int region, bit [47:0] addr);
      return $sformatf("%0d/%0d/%0d/%h", code, part, region, addr);
    endfunction

    function automatic void expect_err(svr_err_e code, int part, int region, bit [47:0] addr);
      string key;
      key = err_key(code, part, region, addr);
      if (err_expect.exists(key)) err_expect[key]++;
      else err_expect[key] = 1;
    endfunction

    function automatic void unexpect_err(svr_err_e code, int part, int region, bit [47:0] addr);
      string key;
      key = err_key(code, part, region, addr);
      if (!err_expect.exists(key)) fail("withdrawn error was never expected");
      if (--err_expect[key] == 0) err_expect.delete(key);
    endfunction

    function automatic svr_lop_t page_lop(input page_t pg, input svr_lop_e op, input int trk,
                                          input int line);
      svr_lop_t lop;
      lop           = '0;
      lop.op        = op;
      lop.trk       = TrkW'(trk);
      lop.part      = PartW'($urandom());
      lop.prio      = svr_prio_e'($urandom_range(0, 2));
      lop.mode      = pg.mode;
      lop.region    = RegionW'(pg.region);
      lop.page      = PageIdxW'(pg.page);
      lop.line      = LineIdxW'(line);
      lop.mem_line  = pg.home_line + 30'(line);
      lop.desc_line = pg.desc_line;
      return lop;
    endfunction

    // Expected result of reading stored bytes at a class
    function automatic void expect_decode(ref pend_t p, input int cls, input bit [511:0] stored);
      bit [511:0] line;
      int         bad;
      // bytes past the class are not part of the line
      for (int b = 8 * cls; b < 64; b++) stored[8*b+:8] = 8'h00;
      bad = svr_dpi_decode(cls, stored, line);
      if (bad != 0) begin
        p.resp = RespSlverr;
        p.data = '0;
        p.log  = 1'b1;
        p.code = ErrDecode;
        decode_errors++;
      end else begin
        p.resp = RespOkay;
        p.data = line;
        if (cls >= 2 && cls <= 7) form_seen[stored[7:0]] = 1'b1;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Read or merge of one line
    // ------------------------------------------------------------------------
    function automatic void issue_read(int pg_idx, int line, bit merge, bit fault = 1'b0,
                                       bit check_image = 1'b1, bit copy = 1'b0, int eng = 0);
      svr_mop_t m;
      pend_t    p;
      int       trk;
      int       layout;
      int       offset;
      int       slot;
      page_t    pg;
      trk    = 0;
      pg     = pages[pg_idx];
      m      = '0;
      m.lop  = page_lop(pg, copy ? LopCopyRd : merge ? LopMerge : LopRead, trk, line);
      m.desc = pg.desc;
      // a copy read names its engine, and the launch picks the slot
      if (copy) begin
        m.lop.trk  = TrkW'(eng << CopySlotW);
        m.lop.prio = PrioBg;
      end
      m.resp  = RespOkay;
      p       = pend_none();
      p.lop   = m.lop;
      p.read  = 1'b1;
      p.addr  = 48'({m.lop.page, m.lop.line, 6'b0});
      p.resp  = RespOkay;
      p.beats = 1;

      unique case (pg.kind)
        KindBypass: begin
          m.place  = PlaceBypass;
          m.cls    = 4'd8;
          p.access = 1'b1;
          expect_decode(p, 8, expect_line_at(home_byte(pg, line)));
        end
        KindHome: begin
          m.cls    = pg.desc.cls[line];
          m.place  = m.cls == 0 ? PlaceNone : PlaceHome;
          p.access = m.cls != 0 && m.cls <= 8;
          p.narrow = m.cls >= 1 && m.cls <= 4;
          // a reserved class is refused before any access, as a decode error
          if (m.cls != 0) expect_decode(p, int'(m.cls), expect_line_at(home_byte(pg, line)));
        end
        KindFrame: begin
          m.place  = PlaceFrame;
          m.cls    = pg.desc.cls[line];
          p.access = 1'b1;
          // class 0 of the uncompressed tier is a zero line with no access
          if (copy && pg.desc.cls[line] == 0) begin
            m.place  = PlaceNone;
            p.access = 1'b0;
            p.data   = '0;
          end else begin
            expect_decode(p, 8, expect_line_at(frame_byte(pg, line)));
          end
        end
        default: begin
          slot = slot_of(pg, line);
          if (slot >= 0) begin
            m.place  = PlaceSlot;
            m.slot   = 2'(slot);
            m.cls    = 4'd8;
            p.access = 1'b1;
            expect_decode(p, 8, expect_bytes_packed(pg, slot_offset(pg, slot), 64));
          end else begin
            layout   = int'(pg.desc.cls[line]);
            offset   = packed_offset(pg, line);
            m.place  = PlacePacked;
            m.cls    = 4'(layout);
            p.access = layout != 0;
            p.beats  = (offset % 64) + 8 * layout > 64 ? 2 : 1;
            if ((offset % 512) + 8 * layout > 512) chunk_crossings++;
            if (p.access) expect_decode(p, layout, expect_bytes_packed(pg, offset, 8 * layout));
          end
        end
      endcase

      if (fault) begin
        m.resp   = RespSlverr;
        m.err    = $urandom_range(0, 1) ? ErrPoison : ErrDescFill;
        m.place  = PlaceNone;
        p.access = 1'b0;
        p.resp   = RespSlverr;
        p.data   = '0;
        p.log    = 1'b1;
        p.code   = m.err;
        // a failed descriptor fetch is logged at the descriptor's DRAM address
        if (m.err == ErrDescFill) p.addr = 48'({m.lop.desc_line, 6'b0});
      end
      if (!p.access) p.beats = 0;
      if (p.resp == RespOkay && check_image && p.data !== image[pg_idx][line]) begin
        fail($sformatf(
             "test image of page %0d line %0d disagrees with the model decode", pg_idx, line));
      end
      // copy errors are the engine's to log
      if (copy) begin
        p.log = 1'b0;
        copy_places[m.place]++;
      end
      if (p.log) expect_err(p.code, int'(m.lop.part), pg.region, p.addr);
      gen_q.push_back('{mop: m, pend: p, store_valid: 1'b0, store: '0, silent: 1'b0,
                      store_when: 0});
    endfunction

    // ------------------------------------------------------------------------
    // Write of one line
    // ------------------------------------------------------------------------
    function automatic void issue_write(int pg_idx, int line, bit [511:0] data,
                                        bit [63:0] strb = '1, bit fault = 1'b0, int store_when = 0);
      svr_mop_t         m;
      pend_t            p;
      int               trk;
      int               cls;
      int               layout;
      int               offset;
      int               slot;
      bit       [511:0] payload;
      bit       [511:0] stored;
      trk           = 0;
      cls           = svr_dpi_encode(data, payload);
      m             = '0;
      m.lop         = page_lop(pages[pg_idx], LopWrite, trk, line);
      m.lop.partial = strb != '1;
      m.resp        = RespOkay;
      p             = pend_none();
      p.lop         = m.lop;
      p.resp        = RespOkay;
      p.beats       = 1;
      p.access      = 1'b1;
      p.addr        = 48'({m.lop.page, m.lop.line, 6'b0});

      if (!fault) begin
        unique case (pages[pg_idx].kind)
          KindBypass: begin
            m.place = PlaceBypass;
            m.cls   = 4'd8;
            put_line_at(home_byte(pages[pg_idx], line), data, strb, 64);
            for (int b = 0; b < 64; b++) begin
              if (strb[b]) image[pg_idx][line][8*b+:8] = data[8*b+:8];
            end
          end
          KindHome: begin
            m.cls = 4'(cls);
            pages[pg_idx].desc.cls[line] = 4'(cls);
            if (cls == 0) begin
              m.place  = PlaceNone;
              p.access = 1'b0;
            end else begin
              m.place  = PlaceHome;
              p.narrow = cls <= 4;
              put_line_at(home_byte(pages[pg_idx], line), payload, '1, p.narrow ? 32 : 64);
            end
            image[pg_idx][line] = data;
          end
          KindFrame: begin
            m.place = PlaceFrame;
            m.cls = 4'(cls);
            pages[pg_idx].desc.cls[line] = 4'(cls);
            put_line_at(frame_byte(pages[pg_idx], line), data, '1, 64);
            image[pg_idx][line] = data;
          end
          default: begin
            layout = int'(pages[pg_idx].desc.cls[line]);
            slot   = slot_of(pages[pg_idx], line);
            m.cls  = 4'(cls);
            if (cls <= layout) begin
              // in place, in the stored form of the layout class
              if (slot >= 0) pages[pg_idx].desc.slot[slot].valid = 1'b0;
              offset = packed_offset(pages[pg_idx], line);
              m.place = PlacePacked;
              pair_seen[layout][cls] = 1'b1;
              if (layout == 0) begin
                p.access = 1'b0;
              end else begin
                if (svr_dpi_stored_form(layout, data, stored) != 0) fail("stored form refused");
                if ((offset % 512) + 8 * layout > 512) chunk_crossings++;
                put_bytes_packed(pages[pg_idx], offset, 8 * layout, stored);
                p.beats = (offset % 64) + 8 * layout > 64 ? 2 : 1;
              end
            end else begin
              // grown past its layout: raw in a slot
              if (slot < 0) begin
                for (int k = 0; k < NumSlots; k++) begin
                  if (slot < 0 && !pages[pg_idx].desc.slot[k].valid) slot = k;
                end
              end
              if (slot < 0) fail("test ran out of slots");
              pages[pg_idx].desc.slot[slot].valid = 1'b1;
              pages[pg_idx].desc.slot[slot].line = 6'(line);
              m.place = PlaceSlot;
              m.slot = 2'(slot);
              put_bytes_packed(pages[pg_idx], slot_offset(pages[pg_idx], slot), 64, data);
            end
            image[pg_idx][line] = data;
          end
        endcase
      end else begin
        m.resp   = RespSlverr;
        m.err    = ErrPoison;
        m.place  = PlaceNone;
        p.access = 1'b0;
        p.resp   = RespSlverr;
        p.log    = 1'b1;
        p.code   = ErrPoison;
      end
      m.desc   = pages[pg_idx].desc;
      if (!p.access) p.beats = 0;
      // svr_hif holds two write credits for a tiered line and one otherwise,
      // and each beat takes one of them
      p.credit = 2'((m.lop.mode == ModeTiered ? 2 : 1) - p.beats);
      if (p.log) expect_err(p.code, int'(m.lop.part), pages[pg_idx].region, p.addr);

      // svr_lcmp's store buffer write goes ahead of the operation
      gen_q.push_back('{mop: m, pend: p, store_valid: 1'b1,
                      store: '{payload: payload, strb: strb, raw: data}, silent: 1'b0,
                      store_when: store_when});
    endfunction

    function automatic void read_page(int pg_idx);
      for (int line = 0; line < 64; line++) issue_read(pg_idx, line, $urandom_range(0, 3) == 0);
    endfunction

    // Home slots: every class written and read back
    function automatic void scenario_home();
      int pg;
      int classes[6] = '{0, 1, 2, 3, 5, 8};
      pg = add_flat_page(KindHome);
      read_page(pg);
      for (int round = 0; round < 4; round++) begin
        for (int line = 0; line < 64; line++) begin
          issue_write(pg, line, line_of_class(classes[(line+round)%6]));
        end
        read_page(pg);
      end
    endfunction

    // Home slots at every descriptor class, including classes 4, 6 and 7 that
    // no host write produces and the reserved classes, read from DRAM as found
    function automatic void scenario_home_classes();
      int         pg;
      int         layout;
      bit [511:0] line;
      bit [511:0] stored;
      pg = add_flat_page(KindHome);
      for (int idx = 0; idx < 64; idx++) begin
        layout = idx % 16;
        pages[pg].desc.cls[idx] = 4'(layout);
        if (layout >= 1 && layout <= 8) begin
          line = line_of_class(fit_class(layout));
          if (svr_dpi_stored_form(layout, line, stored) != 0) fail("stored form does not fit");
          preload = 1'b1;
          put_line_at(home_byte(pages[pg], idx), stored, '1, 8 * layout);
          preload = 1'b0;
          image[pg][idx] = line;
        end
      end
      read_page(pg);
      read_page(pg);
    endfunction

    // Compressed tier: every prefix-sum pattern, and every (layout, new class) pair
    function automatic void scenario_packed();
      int pg;
      int natural[6] = '{0, 1, 2, 3, 5, 8};
      for (int pattern = 0; pattern < 6; pattern++) begin
        pg = add_packed_page(pattern);
        read_page(pg);
      end
      for (int layout = 0; layout <= 8; layout++) begin
        pg = add_packed_page(4);
        foreach (natural[n]) begin
          if (natural[n] > layout) continue;
          for (int line = 0; line < 64; line++) begin
            pages[pg].desc.cls[line] = pages[pg].desc.cls[line];
          end
          // lines of this layout class get the new class
          for (int line = 0; line < 64; line++) begin
            if (int'(pages[pg].desc.cls[line]) == layout) begin
              issue_write(pg, line, line_of_class(natural[n]));
            end
          end
          read_page(pg);
        end
      end
    endfunction

    // Layout classes are fixed when the page is built, so the pair sweep uses
    // random-class pages; make sure every layout class appears in one.
    function automatic void scenario_pairs();
      int pg;
      int natural[6] = '{0, 1, 2, 3, 5, 8};
      pg = add_packed_page(4);
      for (int line = 0; line < 64; line++) begin
        int layout = int'(pages[pg].desc.cls[line]);
        foreach (natural[n]) begin
          if (natural[n] <= layout) begin
            issue_write(pg, line, line_of_class(natural[n]));
            issue_read(pg, line, 1'b0);
          end
        end
      end
    endfunction

    // Uncompressed tier, slots and bypass
    function automatic void scenario_flat();
      int frame_pg;
      int bypass_pg;
      int packed_pg;
      frame_pg  = add_flat_page(KindFrame);
      bypass_pg = add_flat_page(KindBypass);
      packed_pg = add_packed_page(5);
      read_page(frame_pg);
      read_page(bypass_pg);
      for (int i = 0; i < 200; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 3
        ))
          0: issue_write(frame_pg, line, gen_line(line_family_e'($urandom_range(0, FamCount - 1))));
          1: issue_write(bypass_pg, line, {16{$urandom()}}, {2{$urandom()}});
          2: issue_read($urandom_range(0, 1) ? frame_pg : bypass_pg, line, $urandom_range(0, 1));
          default: begin
            // grow a line into a slot, read it, and sometimes shrink it back
            int slot_lines[$];
            for (int k = 0; k < NumSlots; k++) begin
              if (pages[packed_pg].desc.slot[k].valid) begin
                slot_lines.push_back(int'(pages[packed_pg].desc.slot[k].line));
              end
            end
            if (slot_lines.size() < NumSlots && pages[packed_pg].desc.cls[line] < 8) begin
              issue_write(packed_pg, line, line_of_class(8));
            end else if (slot_lines.size() != 0) begin
              line = slot_lines[$urandom_range(0, slot_lines.size()-1)];
              issue_write(packed_pg, line, line_of_class(
                          fit_class(int'(pages[packed_pg].desc.cls[line]))));
            end
            issue_read(packed_pg, line, 1'b0);
          end
        endcase
      end
      read_page(frame_pg);
      read_page(bypass_pg);
      read_page(packed_pg);
    endfunction

    // Faulted operations, corrupted stored lines and return errors
    function automatic void scenario_errors();
      int pg;
      int home;
      int offset;
      bit [7:0] bad_hdr;
      pg   = add_packed_page(4);
      home = add_flat_page(KindHome);
      for (int line = 0; line < 64; line++) issue_write(home, line, line_of_class(5));
      // corrupt the header of some stored lines: reserved codes and forms too long
      for (int line = 0; line < 64; line += 3) begin
        int layout = int'(pages[pg].desc.cls[line]);
        if (layout >= 2 && layout <= 7) begin
          do bad_hdr = 8'($urandom()); while (bad_hdr inside {8'h01, 8'h02, 8'h04, 8'h08, 8'h09});
          offset  = packed_offset(pages[pg], line);
          preload = 1'b1;
          put_bytes_packed(pages[pg], offset, 1, 512'(bad_hdr));
          preload = 1'b0;
        end
      end
      for (int i = 0; i < 300; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 4
        ))
          0: issue_read(pg, line, $urandom_range(0, 1), 1'b1);
          1: begin
            issue_write(pg, line, '0, '1, 1'b1);
            issue_move(pg, line);
          end
          2: issue_read(home, line, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
          default: issue_read(pg, line, $urandom_range(0, 1), 1'b0, 1'b0);
        endcase
      end
    endfunction

    // A page-move answer, or an operation refused in placement, passes with
    // no completion and logs only its error
    function automatic void issue_move(int pg_idx, int line);
      svr_mop_t m;
      pend_t    p;
      svr_lop_e moves[3] = '{LopLock, LopCommit, LopAbort};
      svr_lop_e hosts[3] = '{LopRead, LopMerge, LopWrite};
      m       = '0;
      m.place = PlaceNone;
      if ($urandom_range(0, 1)) begin
        m.lop = page_lop(pages[pg_idx], moves[$urandom_range(0, 2)], 0, line);
      end else begin
        m.lop   = page_lop(pages[pg_idx], hosts[$urandom_range(0, 2)], 0, line);
        m.place = PlaceNack;
      end
      m.desc = pages[pg_idx].desc;
      m.resp = RespOkay;
      if ($urandom_range(0, 1)) begin
        m.resp = RespSlverr;
        m.err  = ErrCmd;
        expect_err(ErrCmd, int'(m.lop.part), pages[pg_idx].region, 48'({m.lop.page, m.lop.line, 6'b0
                   }));
      end
      p = pend_none();
      gen_q.push_back('{mop: m, pend: p, store_valid: 1'b0, store: '0, silent: 1'b1,
                      store_when: 0});
    endfunction

    // Commit marker of an engine: no access and no completion, only the marker
    function automatic void issue_marker(int eng);
      svr_mop_t m;
      m         = '0;
      m.lop.op  = LopCommit;
      m.lop.trk = TrkW'(eng);
      m.place   = PlaceNone;
      m.resp    = RespOkay;
      gen_q.push_back('{mop: m, pend: pend_none(), store_valid: 1'b0, store: '0, silent: 1'b1,
                      store_when: 0});
    endfunction

    // Uncompressed page at a high frame, with lines of every natural class
    // and zero lines of class 0
    function automatic int add_frame_page(bit [26:0] frame);
      int pg;
      pg = add_flat_page(KindFrame);
      used_chunk.delete(pages[pg].desc.chunk[0]);
      pages[pg].desc.chunk[0] = frame;
      for (int line = 0; line < 64; line++) begin
        bit [511:0] data;
        data = line_of_class(line % 9 == 0 ? 0 : $urandom_range(1, 8) == 8 ? 8 : 2);
        pages[pg].desc.cls[line] = 4'(natural_class(data));
        image[pg][line] = data;
        preload = 1'b1;
        if (data != '0) put_line_at(frame_byte(pages[pg], line), data, '1, 64);
        preload = 1'b0;
      end
      return pg;
    endfunction

    // Copy reads of every layout beside host traffic and commit markers
    function automatic void scenario_copy();
      int packed_pg;
      int cross_pg;
      int frame_pg;
      int slot_pg;
      int empty_pg;
      packed_pg = add_packed_page(4);
      cross_pg  = add_packed_page(2);
      frame_pg  = add_frame_page(27'h7FF_FFF8);
      slot_pg   = add_packed_page(3);
      empty_pg  = add_packed_page(0);
      // two lines of the slot page grown into slots
      issue_write(slot_pg, 5, line_of_class(8));
      issue_write(slot_pg, 40, line_of_class(8));
      for (int round = 0; round < 3; round++) begin
        for (int line = 0; line < 64; line++) begin
          int eng = $urandom_range(0, NumEng - 1);
          issue_read(packed_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, eng);
          issue_read(cross_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, eng);
          issue_read(frame_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, (eng + 1) % NumEng);
          issue_read(slot_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, eng);
          issue_read(empty_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, (eng + 1) % NumEng);
          if ($urandom_range(0, 7) == 0) issue_read(packed_pg, line, 1'b0, 1'b1, 1'b1, 1'b1, eng);
          unique case ($urandom_range(
              0, 3
          ))
            0: issue_read(packed_pg, $urandom_range(0, 63), $urandom_range(0, 1));
            1: issue_write(frame_pg, $urandom_range(0, 63), {16{$urandom()}});
            2: issue_marker($urandom_range(0, NumEng - 1));
            default: ;
          endcase
        end
      end
    endfunction

    // Zero-line copy reads of both engines among zero-line host reads, while
    // bypass reads keep the return stream busy
    function automatic void scenario_copy_host();
      int empty_pg;
      int host_pg;
      int bypass_pg;
      empty_pg  = add_packed_page(0);
      host_pg   = add_packed_page(0);
      bypass_pg = add_flat_page(KindBypass);
      for (int round = 0; round < 6; round++) begin
        for (int line = 0; line < 64; line++) begin
          issue_read(empty_pg, line, 1'b0, 1'b0, 1'b1, 1'b1, line % NumEng);
          if ($urandom_range(0, 1) == 0) issue_read(host_pg, $urandom_range(0, 63), 1'b0);
          issue_read(bypass_pg, $urandom_range(0, 63), 1'b0);
          if ($urandom_range(0, 2) == 0) issue_read(bypass_pg, $urandom_range(0, 63), 1'b0);
        end
      end
    endfunction

    // Commit markers between writes and reads under backpressure
    function automatic void scenario_mark();
      int pg;
      int home;
      pg   = add_packed_page(2);
      home = add_flat_page(KindHome);
      for (int i = 0; i < 1500; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 5
        ))
          0: issue_write(pg, line, line_of_class(fit_class(7)));
          1: issue_write(home, line, line_of_class(fit_class(8)));
          2: issue_read(pg, line, 1'b0);
          3: issue_read(pg, line, 1'b0, 1'b0, 1'b1, 1'b1, $urandom_range(0, NumEng - 1));
          default: issue_marker($urandom_range(0, NumEng - 1));
        endcase
      end
    endfunction

    // Store buffer writes timed at, one before and two or more before the
    // read of their entry, and packed reads whose beats return back to back
    function automatic void scenario_store();
      int home;
      int pg;
      int classes[6] = '{0, 1, 2, 3, 5, 8};
      home = add_flat_page(KindHome);
      pg   = add_packed_page(2);
      for (int i = 0; i < 600; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 3
        ))
          0, 1:
          issue_write(home, line, line_of_class(classes[$urandom_range(1, 5)]), '1, 1'b0,
                      $urandom_range(0, 2));
          2: issue_read(home, line, $urandom_range(0, 1));
          default: issue_read(pg, line, 1'b0);
        endcase
      end
      read_page(home);
    endfunction

    // Every class against every low header code, over random stored bytes
    function automatic void scenario_decode();
      bit [7:0] codes[16] = '{
          8'h00,
          8'h01,
          8'h02,
          8'h03,
          8'h04,
          8'h05,
          8'h06,
          8'h07,
          8'h08,
          8'h09,
          8'h0a,
          8'h0b,
          8'h0f,
          8'h10,
          8'h80,
          8'hff
      };
      for (int cls = 1; cls <= 15; cls++) begin
        int pg;
        pg = add_flat_page(KindHome);
        for (int line = 0; line < 64; line++) begin
          bit [511:0] stored;
          stored      = {16{$urandom()}};
          stored[7:0] = codes[line%16];
          // small deltas as well as random ones
          if (line >= 32) stored[511:72] = '0;
          preload = 1'b1;
          put_line_at(home_byte(pages[pg], line), stored, '1, 64);
          preload = 1'b0;
          pages[pg].desc.cls[line] = 4'(cls);
          issue_read(pg, line, $urandom_range(0, 1), 1'b0, 1'b0);
        end
      end
    endfunction

    // Reads only, so a reset in their midst leaves DRAM as it was
    function automatic void scenario_reads();
      int pg;
      int empty;
      pg    = add_packed_page(2);
      empty = add_packed_page(0);
      for (int i = 0; i < 1500; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 3
        ))
          0, 1: issue_read(pg, line, $urandom_range(0, 3) == 0);
          2: issue_read(empty, line, $urandom_range(0, 1));
          default: issue_read(pg, line, 1'b0, 1'b1);
        endcase
      end
    endfunction

    // Bursts of local completions timed to meet bursts of returns
    function automatic void scenario_burst();
      int full;
      int empty;
      full  = add_packed_page(1);
      empty = add_packed_page(0);
      for (int round = 0; round < 20; round++) begin
        for (int i = 0; i < 40; i++) issue_read(full, $urandom_range(0, 63), 1'b0);
        for (int i = 0; i < 40; i++) issue_read(empty, $urandom_range(0, 63), $urandom_range(0, 1));
      end
    endfunction

    // Local completions packed between streaming returns
    function automatic void scenario_mixed();
      int pg;
      int empty;
      pg    = add_packed_page(2);
      empty = add_packed_page(0);
      for (int i = 0; i < 3000; i++) begin
        int line = $urandom_range(0, 63);
        unique case ($urandom_range(
            0, 5
        ))
          0, 1: issue_read(pg, line, $urandom_range(0, 3) == 0);
          2: issue_read(empty, line, $urandom_range(0, 1));
          3: issue_read(pg, line, 1'b0, 1'b1);
          4: issue_write(pg, line, line_of_class(fit_class(7)));
          default: issue_write(empty, line, '0);
        endcase
      end
    endfunction

  endclass

  ldec_env env = new;

  // Operations take a free tracker in order, and a write's store buffer
  // entry is written before its operation is offered, or later when the test
  // times it against the operation
  function automatic bit launch_next(output bit has_store, output int trk, output svr_store_t entry,
                                     output int store_when);
    gen_t g;
    bit rd_pool;
    bit cp_pool;
    int eng;
    int free[$];
    has_store  = 1'b0;
    trk        = 0;
    entry      = '0;
    store_when = 0;
    if (gen_q.size() == 0) return 1'b0;
    g = gen_q[0];
    if (g.silent) begin
      mop_q.push_back(g.mop);
      void'(gen_q.pop_front());
      return 1'b1;
    end
    rd_pool = g.mop.lop.op == LopRead;
    cp_pool = g.mop.lop.op == LopCopyRd;
    eng     = int'(g.mop.lop.trk) >> CopySlotW;
    if (rd_pool) begin
      foreach (rd_busy[t]) if (!rd_busy[t]) free.push_back(t);
    end else if (cp_pool) begin
      for (int t = eng * CopySlots; t < (eng + 1) * CopySlots; t++) begin
        if (!cp_busy[t]) free.push_back(t);
      end
    end else begin
      foreach (wr_busy[t]) if (!wr_busy[t]) free.push_back(t);
    end
    if (free.size() == 0) return 1'b0;
    trk           = free[$urandom_range(0, free.size()-1)];
    g.mop.lop.trk = TrkW'(trk);
    g.pend.lop    = g.mop.lop;
    // acceptance marks of the tracker's last operation are dropped, because
    // the operation waits in the driver queue until it is accepted
    if (rd_pool) begin
      rd_busy[trk] = 1'b1;
      rd_pend[env.rd_key(1'b0, trk)] = g.pend;
      mop_cycle.delete(env.rd_key(1'b0, trk));
    end else if (cp_pool) begin
      cp_busy[trk] = 1'b1;
      cp_pend[trk] = g.pend;
      cp_cycle.delete(trk);
    end else begin
      wr_busy[trk] = 1'b1;
      if (g.mop.lop.op == LopMerge) begin
        rd_pend[env.rd_key(1'b1, trk)] = g.pend;
        mop_cycle.delete(env.rd_key(1'b1, trk));
      end else begin
        wr_pend[trk] = g.pend;
      end
    end
    has_store  = g.store_valid;
    entry      = g.store;
    store_when = g.store_when;
    mop_q.push_back(g.mop);
    void'(gen_q.pop_front());
    return 1'b1;
  endfunction

  // ==========================================================================
  // Operation and store buffer driver
  // ==========================================================================
  // One process drives both ports, so the timing of a store write against
  // its operation is exact: at launch the write leads the read of its entry
  // by two cycles or more, with the operation by one, and at the acceptance
  // of the operation by none. A launch waits while a timed write is pending,
  // so two store writes never meet.
  bit          late_pending;
  int          late_when;
  int          late_trk;
  svr_store_t  late_entry;
  int unsigned store_cycle  [NumWrTrk];

  task automatic store_write(input int trk, input svr_store_t entry);
    store_valid <= 1'b1;
    store_trk   <= WrTrkW'(trk);
    store       <= entry;
    store_cycle[trk] = cycle + 1;
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mop_valid   <= 1'b0;
      store_valid <= 1'b0;
      late_pending = 1'b0;
    end else begin
      bit         has_store;
      bit         stored;
      int         trk;
      int         when;
      svr_store_t entry;
      store_valid <= 1'b0;
      stored = 1'b0;

      // acceptance of a write whose store write waits for it
      if (mop_valid && mop_ready && late_pending && late_when == 2 && mop.lop.op == LopWrite
          && int'(mop.lop.trk) == late_trk) begin
        store_write(late_trk, late_entry);
        late_pending = 1'b0;
        stored       = 1'b1;
      end

      // operation
      if (!mop_valid || mop_ready) begin
        if (mop_valid) void'(mop_q.pop_front());
        if (mop_q.size() != 0 && $urandom_range(0, 99) < mop_rate) begin
          mop_valid <= 1'b1;
          mop       <= mop_q[0];
          if (late_pending && late_when == 1 && mop_q[0].lop.op == LopWrite
              && int'(mop_q[0].lop.trk) == late_trk) begin
            store_write(late_trk, late_entry);
            late_pending = 1'b0;
            stored       = 1'b1;
          end
        end else begin
          mop_valid <= 1'b0;
          mop       <= 'x;
        end
      end

      // launch
      if (!late_pending && !stored && launch_next(has_store, trk, entry, when) && has_store) begin
        if (when == 0) begin
          store_write(trk, entry);
        end else begin
          late_pending = 1'b1;
          late_when    = when;
          late_trk     = trk;
          late_entry   = entry;
        end
      end
    end
  end

  // ==========================================================================
  // svr_msch model
  // ==========================================================================
  typedef struct {
    svr_drd_t    rd;
    int unsigned due;
  } rtn_t;

  rtn_t        rtn_pool      [$];
  int unsigned rtn_count;
  int unsigned foreign_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= $urandom_range(0, 99) < ready_rate;
    end
  end

  task automatic accept_request();
    int                key;
    pend_t             p;
    rtn_t              r;
    bit         [29:0] line_addr;
    svr_wrctx_t        wctx;
    line_addr = req.addr[35:6];
    if (req.addr[5:0] != 0) fail("unaligned request");
    if (req.write) begin
      if (req.tag.src != SrcHostWr) fail("write with a wrong source");
      key = int'(req.tag.idx);
      if (!wr_pend.exists(key)) fail($sformatf("write for idle tracker %0d", key));
      p = wr_pend[key];
      if (!p.access) fail("write request for a local completion");
      wctx = svr_wrctx_t'(req.ctx);
      if (wctx.managed != (p.lop.mode != ModeBypass) || wctx.desc_line != p.lop.desc_line ||
          wctx.part != p.lop.part || wctx.region != p.lop.region ||
          wctx.page != p.lop.page || wctx.line != p.lop.line) begin
        fail("write context");
      end
      if (req.narrow != p.narrow) fail("write narrow flag");
      if (req.narrow && req_wdata.strb[63:32] != '0) fail("narrow write strobes above byte 31");
      env.touch(line_addr);
      for (int b = 0; b < 64; b++) begin
        if (req_wdata.strb[b]) dram[line_addr][8*b+:8] = req_wdata.data[8*b+:8];
      end
      p.beats_seen++;
      wr_pend[key] = p;
    end else begin
      if (!(req.tag.src inside {SrcHostRd, SrcMerge, SrcCopyRd})) fail("read with a wrong source");
      if (req.tag.src == SrcCopyRd) begin
        key = int'(req.tag.idx);
        if (!cp_pend.exists(key)) fail($sformatf("copy read for idle slot %0d", key));
        p = cp_pend[key];
      end else begin
        key = env.rd_key(req.tag.src == SrcMerge, int'(req.tag.idx));
        if (!rd_pend.exists(key)) fail($sformatf("read for idle tracker %0d", key));
        p = rd_pend[key];
      end
      if (!p.access) fail("read request for a local completion");
      if (req.narrow != p.narrow) fail("read narrow flag");
      env.touch(line_addr);
      r.rd.tag  = req.tag;
      r.rd.ctx  = req.ctx;
      r.rd.data = dram[line_addr];
      // A narrow read returns its 32 bytes in bytes 0..31 and junk above
      if (req.narrow) r.rd.data[511:256] = {8{$urandom()}};
      r.rd.resp = RespOkay;
      if ($urandom_range(0, 999) < rtn_err_rate) begin
        r.rd.resp = RespSlverr;
        if (!p.rtn_error) begin
          if (p.log) env.unexpect_err(p.code, int'(p.lop.part), int'(p.lop.region), p.addr);
          p.rtn_error = 1'b1;
          p.resp      = RespSlverr;
          p.data      = '0;
          if (req.tag.src != SrcCopyRd) begin
            p.log  = 1'b1;
            p.code = ErrHostRd;
            env.expect_err(p.code, int'(p.lop.part), int'(p.lop.region), p.addr);
          end
        end
      end
      r.due = cycle + $urandom_range(lat_min, lat_max);
      rtn_pool.push_back(r);
      p.beats_seen++;
      if (req.tag.src == SrcCopyRd) cp_pend[key] = p;
      else rd_pend[key] = p;
    end
    if (p.beats_seen > p.beats) fail("more beats than the line needs");
    if (req.prio != p.lop.prio || req.part != p.lop.part) fail("request priority or partition");
  endtask

  // One return per cycle, oldest due first among a random few, plus foreign sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_valid <= 1'b0;
    end else begin
      int pick;
      rtn_valid <= 1'b0;
      rtn       <= 'x;
      pick = -1;
      for (int i = 0; i < rtn_pool.size() && i < 8; i++) begin
        if (rtn_pool[i].due <= cycle && (pick < 0 || $urandom_range(0, 1))) pick = i;
      end
      if (pick >= 0) begin
        rtn_valid <= 1'b1;
        rtn       <= rtn_pool[pick].rd;
        rtn_pool.delete(pick);
        rtn_count++;
      end else if ($urandom_range(0, 19) == 0) begin
        rtn_valid   <= 1'b1;
        rtn.tag.src <= svr_src_e'($urandom_range(SrcHostWr, SrcRpk));
        rtn.tag.idx <= TrkW'($urandom());
        rtn.ctx     <= $urandom();
        rtn.resp    <= svr_resp_e'($urandom_range(0, 3));
        rtn.data    <= {16{$urandom()}};
        foreign_count++;
      end
    end
  end

  // ==========================================================================
  // Completion checks
  // ==========================================================================
  bit              trace = 1'b0;
  int unsigned     rtn_cycle             [int];
  int unsigned     decode_lat_min = '1;
  int unsigned     decode_lat_max = 0;
  int unsigned     local_lat_min = '1;
  int unsigned     local_lat_max = 0;
  longint unsigned local_lat_sum = 0;
  int unsigned     local_stalls = 0;
  int unsigned     queue_full_stalls = 0;
  int unsigned     resets = 0;

  typedef struct {
    int seq;
    int eng;
  } mark_t;

  int       mop_seq = 0;
  mark_t    mark_q                [$];
  logic     prev_rtn_valid = 1'b0;
  svr_drd_t prev_rtn;
  bit       prev_write_accepted = 1'b0;
  int       prev_write_idx = 0;

  always @(negedge clk) begin
    if (!rst_n && (mop_ready || req_valid || hrd_valid || hwr_valid || err_valid || crd_valid
                   || mark_valid)) begin
      fail("port active in reset");
    end
    if (!rst_n) prev_write_accepted = 1'b0;
    if (rst_n) begin
      int    key;
      pend_t p;
      bit    write_accepted;
      write_accepted = 1'b0;

      if (req_valid && req_ready) begin
        accept_request();
        write_accepted = req.write;
      end

      // Order of acceptance, and the commit markers expected in that order
      // (an operation refused in placement has no tracker of its own)
      if (mop_valid && mop_ready && mop.place != PlaceNack) begin
        key = int'(mop.lop.trk);
        unique case (mop.lop.op)
          LopRead:
          if (rd_pend.exists(env.rd_key(1'b0, key))) rd_pend[env.rd_key(1'b0, key)].seq = mop_seq;
          LopMerge:
          if (rd_pend.exists(env.rd_key(1'b1, key))) rd_pend[env.rd_key(1'b1, key)].seq = mop_seq;
          LopWrite: begin
            if (wr_pend.exists(key)) wr_pend[key].seq = mop_seq;
            // the store read of a write follows its acceptance by one cycle,
            // and a store write held for the acceptance comes with that read
            if (late_pending && late_when == 2 && late_trk == key) begin
              store_offset[0]++;
            end else if (cycle + 1 >= store_cycle[key]) begin
              store_offset[(cycle+1-store_cycle[key])>2?2 : (cycle+1-store_cycle[key])]++;
            end else begin
              fail("store write after the read of its entry");
            end
          end
          LopCopyRd: if (cp_pend.exists(key)) cp_pend[key].seq = mop_seq;
          LopCommit: mark_q.push_back('{seq: mop_seq, eng: key});
          default: ;
        endcase
        mop_seq++;
      end

      // A marker comes after every operation ahead of its commit has had
      // its last beat accepted
      if (mark_valid) begin
        mark_t want;
        if (mark_q.size() == 0) fail("commit marker with no commit");
        want = mark_q.pop_front();
        if (int'(mark) != want.eng)
          fail($sformatf("marker of engine %0d, expected %0d", mark, want.eng));
        foreach (rd_pend[k]) begin
          if (rd_pend[k].seq >= 0 && rd_pend[k].seq < want.seq && rd_pend[k].beats_seen != rd_pend[k].beats) begin
            fail($sformatf(
                 "marker %0d before read %0d (seq %0d, %0d of %0d beats) was accepted",
                 want.seq,
                 k,
                 rd_pend[k].seq,
                 rd_pend[k].beats_seen,
                 rd_pend[k].beats
                 ));
          end
        end
        foreach (wr_pend[k]) begin
          if (wr_pend[k].seq >= 0 && wr_pend[k].seq < want.seq && wr_pend[k].beats_seen != wr_pend[k].beats) begin
            fail("marker before a write ahead of it was accepted");
          end
        end
        foreach (cp_pend[k]) begin
          if (cp_pend[k].seq >= 0 && cp_pend[k].seq < want.seq && cp_pend[k].beats_seen != cp_pend[k].beats) begin
            fail("marker before a copy read ahead of it was accepted");
          end
        end
        marks_seen++;
      end

      // Two-beat returns back to back
      if (rtn_valid && rtn.tag.src inside {SrcHostRd, SrcMerge, SrcCopyRd}) begin
        svr_rdctx_t ctx;
        ctx = svr_rdctx_t'(rtn.ctx);
        if (ctx.two_beat && prev_rtn_valid && prev_rtn.tag == rtn.tag) adjacent_beats++;
      end
      prev_rtn_valid = rtn_valid;
      prev_rtn       = rtn;

      // Copy lines
      if (crd_valid) begin
        key = int'({crd.eng, crd.slot});
        if (!cp_pend.exists(key)) fail($sformatf("copy line for idle slot %0d", key));
        p = cp_pend[key];
        if (p.beats_seen != p.beats) fail("copy line before all its beats were issued");
        if (crd.resp != p.resp) begin
          fail($sformatf("copy of line %0d: resp %0d expected %0d", p.lop.line, crd.resp, p.resp));
        end
        if (crd.data !== p.data) begin
          fail($sformatf(
               "copy of page %0d line %0d: data\n %h\nexpected\n %h",
               p.lop.page,
               p.lop.line,
               crd.data,
               p.data
               ));
        end
        if (!p.access) begin
          copy_local++;
          // A host local completion past locate never waits for a copy one.
          // Only valid while svr_msch accepts every cycle, so locate never
          // stalls behind a beat.
          if (ready_rate == 100) begin
            foreach (rd_pend[k]) begin
              if (!rd_pend[k].access && mop_cycle.exists(k) &&
                  cycle - mop_cycle[k] > HostLocalAhead) begin
                host_late++;
                fail($sformatf("copy completion left while host read %0d waited %0d cycles", k,
                               cycle - mop_cycle[k]));
              end
            end
          end
        end
        if (p.beats == 2) copy_two_beat++;
        if (p.resp != RespOkay) copy_errors++;
        cp_pend.delete(key);
        cp_busy[key] = 1'b0;
        copies_done++;
      end

      if (trace && hrd_valid)
        $display("%0d hrd merge %0d trk %0d resp %0d", cycle, hrd.merge, hrd.trk, hrd.resp);
      if (trace && mop_valid && mop_ready)
        $display(
            "%0d mop %s trk %0d place %s cls %0d line %0d",
            cycle,
            mop.lop.op.name(),
            mop.lop.trk,
            mop.place.name(),
            mop.cls,
            mop.lop.line
        );
      if (trace && req_valid && req_ready)
        $display(
            "%0d req w%0d src %0d idx %0d addr %h ctx %h",
            cycle,
            req.write,
            req.tag.src,
            req.tag.idx,
            req.addr,
            req.ctx
        );
      if (trace && rtn_valid)
        $display("%0d rtn src %0d idx %0d ctx %h", cycle, rtn.tag.src, rtn.tag.idx, rtn.ctx);
      // Latency marks: operation accepted, and each beat returned
      if (mop_valid && mop_ready && mop.lop.op inside {LopRead, LopMerge}) begin
        mop_cycle[env.rd_key(mop.lop.op==LopMerge, int'(mop.lop.trk))] = cycle;
      end
      if (mop_valid && mop_ready && mop.lop.op == LopCopyRd) begin
        cp_cycle[int'(mop.lop.trk[CopyIdxW-1:0])] = cycle;
      end
      if (rtn_valid && rtn.tag.src inside {SrcHostRd, SrcMerge}) begin
        rtn_cycle[env.rd_key(rtn.tag.src==SrcMerge, int'(rtn.tag.idx))] = cycle;
      end
      // Locate held for a reason other than svr_msch
      if (mop_valid && !mop_ready && !(req_valid && !req_ready)) local_stalls++;
      if (mop_valid && !mop_ready && !u_dut.done_in_ready) queue_full_stalls++;

      if (hrd_valid) begin
        int unsigned latency;
        key = env.rd_key(hrd.merge, int'(hrd.trk));
        if (!rd_pend.exists(key)) fail($sformatf("read data for idle tracker %0d", key));
        p = rd_pend[key];
        if (p.beats_seen != p.beats) fail("read completed before all its beats were issued");
        if (hrd.resp != p.resp) begin
          fail($sformatf(
               "read %s line %0d: resp %0d expected %0d",
               p.lop.op.name(),
               p.lop.line,
               hrd.resp,
               p.resp
               ));
        end
        if (hrd.data !== p.data) begin
          fail($sformatf(
               "read page %0d line %0d mode %s: data\n %h\nexpected\n %h",
               p.lop.page,
               p.lop.line,
               p.lop.mode.name(),
               hrd.data,
               p.data
               ));
        end
        if (p.beats == 2) two_beat_reads++;
        if (!p.access) begin
          local_reads++;
          foreach (cp_pend[k]) begin
            if (!cp_pend[k].access && cp_cycle.exists(k) && cp_cycle[k] < mop_cycle[key]) begin
              host_passed++;
              break;
            end
          end
          latency = cycle - mop_cycle[key];
          local_lat_sum += latency;
          if (latency < local_lat_min) local_lat_min = latency;
          if (latency > local_lat_max) local_lat_max = latency;
        end else begin
          latency = cycle - rtn_cycle[key];
          if (latency < decode_lat_min) decode_lat_min = latency;
          if (latency > decode_lat_max) decode_lat_max = latency;
        end
        rd_pend.delete(key);
        if (hrd.merge) wr_busy[hrd.trk[WrTrkW-1:0]] = 1'b0;
        else rd_busy[hrd.trk] = 1'b0;
        reads_done++;
      end

      if (hwr_valid) begin
        key = int'(hwr.trk);
        if (!wr_pend.exists(key)) fail($sformatf("write completion for idle tracker %0d", key));
        p = wr_pend[key];
        if (hwr.resp != p.resp || hwr.credit != p.credit || hwr.part != p.lop.part) begin
          fail($sformatf(
               "write completion trk %0d: resp %0d credit %0d, expected %0d %0d",
               key,
               hwr.resp,
               hwr.credit,
               p.resp,
               p.credit
               ));
        end
        if (p.access && !(prev_write_accepted && prev_write_idx == key)) begin
          fail("write completed outside the cycle after its last beat");
        end
        if (p.beats_seen != p.beats) fail("write completed before all its beats");
        if (p.beats == 2) two_beat_writes++;
        wr_pend.delete(key);
        wr_busy[key] = 1'b0;
        writes_done++;
      end

      prev_write_accepted = write_accepted;
      prev_write_idx      = int'(req.tag.idx);

      if (trace && err_valid) $display("%0d err %p", cycle, err);
      if (trace && hwr_valid) $display("%0d hwr %p", cycle, hwr);
      if (err_valid) begin
        string ekey;
        ekey = env.err_key(err.code, int'(err.part), int'(err.region), err.addr);
        if (!err_expect.exists(ekey)) fail($sformatf("unexpected error report %s", ekey));
        if (--err_expect[ekey] == 0) err_expect.delete(ekey);
        errors_seen++;
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic drain();
    int unsigned idle;
    idle = 0;
    while (gen_q.size() != 0 || mop_q.size() != 0 || rd_pend.size() != 0 || wr_pend.size() != 0
           || cp_pend.size() != 0 || late_pending) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (mark_q.size() != 0) fail($sformatf("%0d commit markers missing", mark_q.size()));
  endtask

  // Reset in mid-traffic: everything in flight is dropped on both sides
  task automatic reset_assert(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    gen_q.delete();
    mop_q.delete();
    rtn_pool.delete();
    rd_pend.delete();
    wr_pend.delete();
    cp_pend.delete();
    mark_q.delete();
    err_expect.delete();
    foreach (rd_busy[t]) rd_busy[t] = 1'b0;
    foreach (wr_busy[t]) wr_busy[t] = 1'b0;
    foreach (cp_busy[t]) cp_busy[t] = 1'b0;
    resets++;
  endtask

  // Reads queued before the release are offered in the first cycle after it
  task automatic reset_release();
    bit         has_store;
    int         trk;
    int         when;
    svr_store_t entry;
    while (gen_q.size() != 0 && gen_q[0].mop.lop.op != LopWrite && launch_next(
        has_store, trk, entry, when
    )) begin
    end
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!mop_valid) fail("no operation offered in the first cycle after reset");
  endtask

  task automatic check_dram();
    foreach (expect_mem[a]) begin
      if (dram[a] !== expect_mem[a]) begin
        fail($sformatf("DRAM line %h:\n %h\nexpected\n %h", a, dram[a], expect_mem[a]));
      end
    end
  endtask

  // Read every line of a page, in order







  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed_mix;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ldec_home";
    if (!$value$plusargs("seed=%d", seed_mix)) seed_mix = 0;
    trace         = $test$plusargs("trace");
    cycle         = 0;
    mop_rate      = 100;
    ready_rate    = 100;
    rtn_err_rate  = 0;
    lat_min       = 2;
    lat_max       = 20;
    rtn_count     = 0;
    foreign_count = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    unique case (test_name)
      "ldec_home": begin
        void'($urandom(seed_mix ^ 32'h1001));
        env.scenario_home();
      end
      "ldec_home_classes": begin
        void'($urandom(seed_mix ^ 32'h1008));
        ready_rate = 60;
        env.scenario_home_classes();
      end
      "ldec_packed": begin
        void'($urandom(seed_mix ^ 32'h1002));
        ready_rate = 80;
        env.scenario_packed();
        env.scenario_pairs();
      end
      "ldec_flat": begin
        void'($urandom(seed_mix ^ 32'h1003));
        ready_rate = 70;
        mop_rate   = 80;
        env.scenario_flat();
      end
      "ldec_errors": begin
        void'($urandom(seed_mix ^ 32'h1004));
        rtn_err_rate = 30;
        ready_rate   = 80;
        env.scenario_errors();
        env.scenario_decode();
      end
      "ldec_random": begin
        void'($urandom(seed_mix ^ 32'h1005));
        ready_rate   = 60;
        mop_rate     = 90;
        rtn_err_rate = 5;
        lat_max      = 80;
        env.scenario_mixed();
        env.scenario_flat();
        env.scenario_pairs();
      end
      "ldec_reset": begin
        void'($urandom(seed_mix ^ 32'h1007));
        ready_rate = 70;
        lat_max    = 60;
        env.scenario_reads();
        repeat (400) @(posedge clk);
        reset_assert(3);
        env.scenario_reads();
        reset_release();
        repeat (250) @(posedge clk);
        reset_assert(2);
        // A read heads the queue, because a write cannot be offered before
        // its store entry is written after the release
        env.issue_read(env.add_packed_page(2), 0, 1'b0);
        env.scenario_mixed();
        reset_release();
      end
      "ldec_copy": begin
        void'($urandom(seed_mix ^ 32'h1009));
        ready_rate   = 70;
        mop_rate     = 90;
        rtn_err_rate = 20;
        lat_max      = 60;
        env.scenario_copy();
      end
      "ldec_mark": begin
        void'($urandom(seed_mix ^ 32'h100A));
        ready_rate = 40;
        mop_rate   = 90;
        lat_max    = 40;
        env.scenario_mark();
      end
      "ldec_store_fwd": begin
        // fixed latency, so the two beats of a line return back to back
        void'($urandom(seed_mix ^ 32'h100B));
        lat_min = 12;
        lat_max = 12;
        env.scenario_store();
      end
      "ldec_copy_host": begin
        void'($urandom(seed_mix ^ 32'h100C));
        lat_min = 30;
        lat_max = 30;
        env.scenario_copy_host();
      end
      "ldec_stream": begin
        // returns back to back, local completions only in the gaps
        void'($urandom(seed_mix ^ 32'h1006));
        lat_min = 30;
        lat_max = 30;
        env.scenario_burst();
        env.scenario_mixed();
      end
      default: fail("unknown test");
    endcase

    drain();
    check_dram();
    if (err_expect.size() != 0) begin
      foreach (err_expect[k]) $display("missing error report %s", k);
      fail("error reports missing");
    end
    $display(
        "MEASURE ldec %s: %0d reads (%0d two-beat, %0d local), %0d writes (%0d two-beat), %0d chunk crossings, %0d errors, %0d decode errors, %0d foreign returns, %0d cycles",
        test_name, reads_done, two_beat_reads, local_reads, writes_done, two_beat_writes,
        chunk_crossings, errors_seen, decode_errors, foreign_count, cycle);
    if (decode_lat_max != 0) begin
      $display(
          "LATENCY ldec %s: return to data %0d..%0d cycles, local completion %0d..%0d cycles (mean %0.1f) from acceptance, %0d locate stall cycles, %0d with the local queue full",
          test_name, decode_lat_min, decode_lat_max, local_lat_min, local_lat_max,
          real'(local_lat_sum) / real'(local_reads + 1), local_stalls, queue_full_stalls);
      // The decoder is a fixed pipeline
      if (decode_lat_min != decode_lat_max) fail("decode latency varies");
      if (test_name == "ldec_stream" && queue_full_stalls == 0) fail("local queue never filled");
      if (test_name == "ldec_packed") begin
        int natural[6] = '{0, 1, 2, 3, 5, 8};
        for (int layout = 0; layout <= 8; layout++) begin
          foreach (natural[n]) begin
            if (natural[n] <= layout && !pair_seen[layout][natural[n]]) begin
              fail($sformatf("layout class %0d never rewritten at class %0d", layout, natural[n]));
            end
          end
        end
        if (chunk_crossings == 0) fail("no line crossed a chunk boundary");
        foreach (form_seen[h]) begin
          if (h inside {1, 2, 3, 4, 5, 6, 8, 9} && !form_seen[h]) begin
            fail($sformatf("header %0d never decoded", h));
          end
        end
      end
    end
    if (test_name == "ldec_copy") begin
      $display(
          "MEASURE ldec copy: %0d copy lines (%0d two-beat, %0d local, %0d errors), frame %0d packed %0d slot %0d none %0d",
          copies_done, copy_two_beat, copy_local, copy_errors, copy_places[PlaceFrame],
          copy_places[PlacePacked], copy_places[PlaceSlot], copy_places[PlaceNone]);
      if (copy_two_beat == 0 || copy_local == 0 || copy_errors == 0) fail("copy cases not covered");
      if (copy_places[PlaceFrame] == 0 || copy_places[PlacePacked] == 0
          || copy_places[PlaceSlot] == 0 || copy_places[PlaceNone] == 0) begin
        fail("copy placements not covered");
      end
      if (copies_done != copy_places.sum()) fail("copy lines missing");
    end
    if (test_name == "ldec_copy_host") begin
      $display("MEASURE ldec copy_host: %0d host local completions passed an older copy one, %0d copy local completions, %0d late host completions",
               host_passed, copy_local, host_late);
      if (host_passed == 0) fail("no host local completion met an older copy one");
    end
    if (test_name inside {"ldec_copy", "ldec_mark"}) begin
      $display("MEASURE ldec %s: %0d commit markers", test_name, marks_seen);
      if (marks_seen < 20) fail("too few commit markers");
    end
    if (test_name == "ldec_store_fwd") begin
      $display(
          "MEASURE ldec store: reads %0d in the cycle of the store write, %0d one cycle after, %0d later; %0d back-to-back beat pairs",
          store_offset[0], store_offset[1], store_offset[2], adjacent_beats);
      if (store_offset[0] == 0 || store_offset[1] == 0 || store_offset[2] == 0) begin
        fail("store write timings not covered");
      end
      if (adjacent_beats == 0) fail("no two-beat line returned back to back");
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
