// ============================================================================
// svr_msch_pkg.sv : types shared inside svr_msch
// ============================================================================

package svr_msch_pkg;

  import svr_pkg::*;

  // ==========================================================================
  // Clients and their entry ranges
  // ==========================================================================
  // Every client owns a fixed range of read and write entries, so a client
  // never waits for another client's entries. Client 0 is the host path,
  // whose writes hold credits and may merge.
  localparam int unsigned NumClient = 5;
  localparam int unsigned ClientHost = 0;
  localparam int unsigned ClientMdc = 1;
  localparam int unsigned ClientAlloc = 2;
  localparam int unsigned ClientTier = 3;
  localparam int unsigned ClientRpk = 4;

  localparam int unsigned RdIdxW = $clog2(RdqDepth);
  localparam int unsigned WrIdxW = $clog2(WrqDepth);

  localparam int unsigned RdSize[NumClient] = '{
      RdqHostMax,
      RdqMdcNum,
      RdqAllocNum,
      RdqTierNum,
      RdqRpkNum
  };
  localparam int unsigned RdBase[NumClient] = '{
      0,
      RdqHostMax,
      RdqHostMax + RdqMdcNum,
      RdqHostMax + RdqMdcNum + RdqAllocNum,
      RdqHostMax + RdqMdcNum + RdqAllocNum + RdqTierNum
  };
  localparam int unsigned WrSize[NumClient] = '{
      WrqHostMax,
      WrqMdcNum,
      WrqAllocNum,
      WrqTierNum,
      WrqRpkNum
  };
  localparam int unsigned WrBase[NumClient] = '{
      0,
      WrqHostMax,
      WrqHostMax + WrqMdcNum,
      WrqHostMax + WrqMdcNum + WrqAllocNum,
      WrqHostMax + WrqMdcNum + WrqAllocNum + WrqTierNum
  };

  function automatic logic in_range(input int unsigned idx, input int unsigned base,
                                    input int unsigned size);
    return idx >= base && idx < base + size;
  endfunction

  // Folded line address for the read-queue compare
  localparam int unsigned RdKeyW = 16;

  function automatic logic [RdKeyW-1:0] rd_key(input logic [MemLineW-1:0] line);
    return line[RdKeyW-1:0] ^ RdKeyW'(line[MemLineW-1:RdKeyW]);
  endfunction

  // Beats of a two-beat line, from a host read context
  /* verilator lint_off UNUSEDSIGNAL */  // only the beat fields are read
  function automatic logic first_beat(input logic [CtxW-1:0] ctx);
    svr_rdctx_t rdctx;
    rdctx = svr_rdctx_t'(ctx);
    return rdctx.two_beat && !rdctx.second;
  endfunction

  function automatic logic second_beat(input logic [CtxW-1:0] ctx);
    svr_rdctx_t rdctx;
    rdctx = svr_rdctx_t'(ctx);
    return rdctx.two_beat && rdctx.second;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A store of at most this many bits is kept in flops
  localparam int unsigned SmallStoreBits = 2048;

  // RAM words per client, rounded up to a whole register-file macro
  function automatic int unsigned ram_words(input int unsigned size);
    int unsigned words = 32;
    while (words < size) words = words * 2;
    return words;
  endfunction

  // ==========================================================================
  // DRAM geometry and scheduling
  // ==========================================================================
  localparam int unsigned NumBank = 32;
  localparam int unsigned BankW = 5;
  localparam int unsigned RowW = 18;
  localparam int unsigned AgeW = 10;
  localparam int unsigned RunW = 4;
  localparam int unsigned GroupSize = 16;

  // configuration field widths
  localparam int unsigned BitPosW = 6;
  localparam int unsigned RowBitsW = 5;
  localparam int unsigned WqLevelW = 7;

  // Selection levels, highest first. Aged entries and the second beats of
  // two-beat lines bypass the select.
  localparam int unsigned NumLevel = 7;
  localparam int unsigned LevelW = 3;
  localparam int unsigned LvlUrgent = 0;
  localparam int unsigned LvlShareHit = 1;
  localparam int unsigned LvlShare = 2;
  localparam int unsigned LvlExcessHit = 3;
  localparam int unsigned LvlExcess = 4;
  localparam int unsigned LvlBgHit = 5;
  localparam int unsigned LvlBg = 6;

  // Bank and row of an entry, and a row whose run reached run_max
  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [RowW-1:0]  row;
  } svr_msch_place_t;

  typedef struct packed {
    logic            valid;
    svr_msch_place_t place;
  } svr_msch_cap_t;

  // Run-cap holds in force: the last two launches that capped a run
  localparam int unsigned NumCap = 2;

  function automatic logic capped(input svr_msch_cap_t [NumCap-1:0] cap,
                                  input svr_msch_place_t place);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NumCap; k++) begin
      hit |= cap[k].valid && cap[k].place == place;
    end
    return hit;
  endfunction

  // Responses of merged writes waiting for a cycle without a BRESP
  localparam int unsigned MrespDepth = 4;

  // Cycles a forwarded line may wait behind returning reads before reads stop
  localparam int unsigned FwdWaitMax = 8;

  // ==========================================================================
  // Write data as stored
  // ==========================================================================
  typedef struct packed {
    logic [MemStrbW-1:0] strb;
    logic [MemDataW-1:0] data;
  } svr_msch_wline_t;

  localparam int unsigned WLineW = $bits(svr_msch_wline_t);

  // Tag and context of a read, kept in RAM until the read returns
  typedef struct packed {
    svr_tag_t        tag;
    logic [CtxW-1:0] ctx;
  } svr_msch_meta_t;

  localparam int unsigned MetaW = $bits(svr_msch_meta_t);

  // ==========================================================================
  // Enqueue commit to the queues
  // ==========================================================================
  typedef struct packed {
    logic [MemLineW-1:0] line;
    logic                narrow;
    svr_prio_e           prio;
    logic [PartW-1:0]    part;
    logic [BankW-1:0]    bank;
    logic [RowW-1:0]     row;
    logic                row_hit;
  } svr_msch_ent_t;

  typedef struct packed {
    logic              valid;
    logic [RdIdxW-1:0] idx;
    svr_msch_ent_t     ent;
    svr_msch_meta_t    meta;
    logic              wait_wr;   // waits for the BRESP of write wr_idx
    logic              fwd;       // takes its data from write wr_idx
    logic [WrIdxW-1:0] wr_idx;
    logic              link;      // second beat of the line whose first beat is link_idx
    logic [RdIdxW-1:0] link_idx;
  } svr_msch_rd_cmt_t;

  typedef struct packed {
    logic              valid;
    logic              merge;     // merge into wr_idx rather than a new entry
    logic [WrIdxW-1:0] idx;       // new entry, or the merge target
    logic [WrIdxW-1:0] own_idx;   // entry taken at acceptance
    svr_msch_ent_t     ent;
    svr_msch_meta_t    meta;
    logic              host;
    logic              wait_wr;   // waits for the BRESP of write wait_idx
    logic [WrIdxW-1:0] wait_idx;
    logic [RdIdxW:0]   rd_cnt;    // older reads to the line still queued
    logic              cov_lo;
    logic              cov_hi;
  } svr_msch_wr_cmt_t;

endpackage
