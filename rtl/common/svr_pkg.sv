// ============================================================================
// svr_pkg.sv : shared parameters, types and enums
// ============================================================================

package svr_pkg;

  // Shared constants: a build of one unit uses only some of them
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Host port
  // ==========================================================================
  localparam int unsigned HostAddrW   = 48;
  localparam int unsigned HostDataW   = 512;
  localparam int unsigned HostStrbW   = HostDataW / 8;
  localparam int unsigned HostIdW     = 8;
  localparam int unsigned HostUserW   = 4;

  // ==========================================================================
  // Memory port
  // ==========================================================================
  localparam int unsigned MemAddrW    = 36;
  localparam int unsigned MemDataW    = 512;
  localparam int unsigned MemStrbW    = MemDataW / 8;
  localparam int unsigned MemRidW     = 7;
  localparam int unsigned MemWidW     = 6;

  // ==========================================================================
  // APB
  // ==========================================================================
  localparam int unsigned ApbAddrW    = 16;
  localparam int unsigned ApbDataW    = 32;

  // ==========================================================================
  // Lines, pages, frames, chunks
  // ==========================================================================
  localparam int unsigned LineBytes   = 64;
  localparam int unsigned LineOffW    = 6;
  localparam int unsigned PageLines   = 64;
  localparam int unsigned LineIdxW    = 6;
  localparam int unsigned PageOffW    = 12;
  localparam int unsigned HostPageW   = HostAddrW - PageOffW;   // 36
  localparam int unsigned HostLineW   = HostAddrW - LineOffW;   // 42
  localparam int unsigned PageIdxW    = 25;                     // descriptor-managed pages
  localparam int unsigned MemLineW    = MemAddrW - LineOffW;    // 30
  localparam int unsigned MemFrameW   = MemAddrW - PageOffW;    // 24
  localparam int unsigned ChunkPtrW   = 27;                     // address bits 35:9
  localparam int unsigned ChunksPerPg = 8;
  localparam int unsigned NumSlots    = 4;

  // ==========================================================================
  // Partitions, regions, trackers
  // ==========================================================================
  localparam int unsigned NumPart     = 16;
  localparam int unsigned PartW       = 4;
  localparam int unsigned NumRegion   = 16;
  localparam int unsigned RegionW     = 4;
  localparam int unsigned NumRdTrk    = 128;
  localparam int unsigned RdTrkW      = 7;
  localparam int unsigned NumWrTrk    = 64;
  localparam int unsigned WrTrkW      = 6;
  localparam int unsigned TrkW        = 7;                      // wide enough for either

  // ==========================================================================
  // Descriptor cache
  // ==========================================================================
  localparam int unsigned MdcSets     = 128;
  localparam int unsigned MdcSetW     = 7;
  localparam int unsigned MdcWays     = 8;
  localparam int unsigned MdcWayW     = 3;
  localparam int unsigned MdcTagW     = MemLineW - MdcSetW;     // 23
  localparam int unsigned NumMshr     = 16;
  localparam int unsigned MshrW       = 4;
  localparam int unsigned MdcUpdBuf   = 8;

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  localparam int unsigned RdqDepth    = 128;
  localparam int unsigned WrqDepth    = 64;
  localparam int unsigned WrqHostMax  = 56;                     // host write credits
  localparam int unsigned RdqHostMax  = 112;                    // host read entries
  localparam int unsigned CtxW        = 32;

  // ==========================================================================
  // Compression
  // ==========================================================================
  localparam int unsigned ClassW      = 4;
  localparam int unsigned ClassRaw    = 8;

  // Header codes of the headed forms (byte 0 of a class 2..7 encoding)
  localparam logic [7:0] HdrB8D1      = 8'h01;
  localparam logic [7:0] HdrB8D2      = 8'h02;
  localparam logic [7:0] HdrB8D4      = 8'h03;
  localparam logic [7:0] HdrB4D1      = 8'h04;
  localparam logic [7:0] HdrB4D2      = 8'h05;
  localparam logic [7:0] HdrB2D1      = 8'h06;
  localparam logic [7:0] HdrZero      = 8'h08;
  localparam logic [7:0] HdrRepeat    = 8'h09;

  // ==========================================================================
  // Enums
  // ==========================================================================
  typedef enum logic [1:0] {
    ModeBypass = 2'd0,
    ModeCip    = 2'd1,
    ModeTiered = 2'd2,
    ModeRsvd   = 2'd3
  } svr_mode_e;

  typedef enum logic [1:0] {
    PrioShare  = 2'd0,
    PrioExcess = 2'd1,
    PrioBg     = 2'd2,
    PrioRsvd   = 2'd3
  } svr_prio_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } svr_resp_e;

  // Line operations carried from svr_hif through svr_lcmp, svr_mdc and svr_ldec
  typedef enum logic [3:0] {
    LopRead    = 4'd0,   // host read line
    LopWrite   = 4'd1,   // host write line (full after any merge)
    LopMerge   = 4'd2,   // old-line read for a partial write
    LopCopyRd  = 4'd3,   // page-move copy read
    LopCopyWr  = 4'd4,   // page-move copy write
    LopLock    = 4'd5,
    LopCommit  = 4'd6,
    LopAbort   = 4'd7,
    LopPoison  = 4'd8,
    LopClear   = 4'd9,
    LopRsvd    = 4'd15
  } svr_lop_e;

  // Sources of downstream requests, returned with every response
  typedef enum logic [2:0] {
    SrcHostRd  = 3'd0,
    SrcMerge   = 3'd1,
    SrcHostWr  = 3'd2,
    SrcMdcFill = 3'd3,
    SrcMdcWb   = 3'd4,
    SrcAlloc   = 3'd5,
    SrcTier    = 3'd6,
    SrcRpk     = 3'd7
  } svr_src_e;

  // Placement decided in the modify slot
  typedef enum logic [2:0] {
    PlaceNone    = 3'd0,   // no data access (class 0, error, descriptor only)
    PlaceBypass  = 3'd1,   // raw line at the bypass address, strobes honored
    PlaceHome    = 3'd2,   // compress-in-place home slot
    PlaceFrame   = 3'd3,   // uncompressed-tier frame
    PlacePacked  = 3'd4,   // compressed-tier packed line, in place
    PlaceSlot    = 3'd5,   // inflation slot, raw
    PlaceNack    = 3'd6    // not placed, returned to svr_hif
  } svr_place_e;

  // Error log codes
  typedef enum logic [3:0] {
    ErrNone      = 4'd0,
    ErrHostRd    = 4'd1,   // downstream SLVERR on a host line read
    ErrHostWr    = 4'd2,   // downstream SLVERR on a host line write
    ErrDescFill  = 4'd3,   // downstream SLVERR on a descriptor fetch
    ErrDescWb    = 4'd4,   // downstream SLVERR on a descriptor write-back
    ErrPoison    = 4'd5,   // access to a poisoned page
    ErrDecode    = 4'd6,   // reserved header or class in stored data
    ErrDecerr    = 4'd7,   // host request hit no enabled region
    ErrBurst     = 4'd8,   // reserved host burst type
    ErrCmd       = 4'd9    // malformed command
  } svr_err_e;

  // ==========================================================================
  // Descriptor, 512 bits, little-endian in DRAM
  // ==========================================================================
  typedef struct packed {
    logic                 valid;
    logic [LineIdxW-1:0]  line;
  } svr_slot_t;

  typedef struct packed {
    logic                                rsvd;       // [511]
    logic [ChunksPerPg-1:0][ChunkPtrW-1:0] chunk;    // [510:295]
    svr_slot_t [NumSlots-1:0]            slot;       // [294:267]
    logic [3:0]                          hotness;    // [266:263]
    logic [PartW-1:0]                    part;       // [262:259]
    logic                                spare;      // [258]
    logic                                poison;     // [257]
    logic                                tier;       // [256] 1: uncompressed
    logic [PageLines-1:0][ClassW-1:0]    cls;        // [255:0]
  } svr_desc_t;

  // ==========================================================================
  // Region entry and configuration
  // ==========================================================================
  typedef struct packed {
    logic                 en;
    svr_mode_e            mode;
    logic [HostPageW-1:0] base;        // first host page
    logic [HostPageW-1:0] limit;       // last host page, inclusive
    logic [MemFrameW-1:0] frame_base;  // DRAM frame of page index 0 (bypass, CIP)
    logic [MemFrameW-1:0] desc_base;   // DRAM frame holding descriptor 0 (CIP, tiered)
  } svr_region_t;

  typedef struct packed {
    logic                 hard;        // 1: hard reservation, 0: work-conserving share
    logic [RdTrkW:0]      rd_min;
    logic [RdTrkW:0]      rd_max;
    logic [WrTrkW:0]      wr_min;
    logic [WrTrkW:0]      wr_max;
    logic [MshrW:0]       mshr_max;
    logic [WrTrkW:0]      wq_max;      // scheduler write entries held by host writes
  } svr_part_cfg_t;

  // DRAM address map: bank group, bank and row fields as bit positions of the
  // DRAM byte address
  typedef struct packed {
    logic [5:0]  bank_lsb;             // lowest bit of the 5-bit bank id
    logic [5:0]  row_lsb;              // lowest bit of the row
    logic [4:0]  row_bits;             // row width, 10..18
    logic [6:0]  wq_high;              // write drain starts at this level
    logic [6:0]  wq_low;               // and stops at this level
    logic [3:0]  run_max;              // same-row run cap
    logic [9:0]  age_max;              // cycles before an entry is served first
  } svr_msch_cfg_t;

  // ==========================================================================
  // Line operation (svr_hif -> svr_lcmp -> svr_mdc)
  // ==========================================================================
  typedef struct packed {
    svr_lop_e              op;
    logic [TrkW-1:0]       trk;        // read tracker, or write tracker for writes and merges
    logic [PartW-1:0]      part;
    svr_prio_e             prio;
    svr_mode_e             mode;
    logic [RegionW-1:0]    region;
    logic [PageIdxW-1:0]   page;       // page index within the region
    logic [LineIdxW-1:0]   line;       // line index within the page
    logic [MemLineW-1:0]   mem_line;   // bypass or home-slot DRAM line address
    logic [MemLineW-1:0]   desc_line;  // descriptor DRAM line address
    logic                  partial;    // write with strobes not all set (bypass only)
  } svr_lop_t;

  // Write data as it leaves svr_hif (merged with the old line where needed)
  typedef struct packed {
    logic [HostStrbW-1:0]  strb;
    logic [HostDataW-1:0]  data;
  } svr_wdata_t;

  // Compressor result travelling with the operation
  typedef struct packed {
    logic [ClassW-1:0]     cls;        // natural class of the written line
    logic [7:0]            hdr;        // header code (class 2..7), else 0
  } svr_cmp_t;

  // Store buffer entry written by svr_lcmp, read by svr_ldec, indexed by write tracker
  typedef struct packed {
    logic [HostDataW-1:0]  payload;    // natural encoding, zero padded
    logic [HostStrbW-1:0]  strb;
    logic [HostDataW-1:0]  raw;
  } svr_store_t;

  // svr_lcmp -> svr_mdc
  typedef struct packed {
    svr_lop_t              lop;
    svr_cmp_t              cmp;
  } svr_cop_t;

  // svr_mdc (after svr_plc) -> svr_ldec locate
  typedef struct packed {
    svr_lop_t              lop;
    svr_place_e            place;
    logic [ClassW-1:0]     cls;        // class to locate: current (read) or new (write)
    logic [1:0]            slot;       // inflation slot for PlaceSlot
    svr_resp_e             resp;       // SLVERR for fill error or poison
    svr_err_e              err;
    svr_desc_t             desc;       // descriptor after the update
  } svr_mop_t;

  // ==========================================================================
  // Downstream requests and responses (svr_msch)
  // ==========================================================================
  typedef struct packed {
    svr_src_e              src;
    logic [TrkW-1:0]       idx;
  } svr_tag_t;

  typedef struct packed {
    logic                  write;
    logic                  narrow;     // 32-byte transfer at a 64-byte aligned address
    logic [MemAddrW-1:0]   addr;       // 64-byte aligned
    svr_tag_t              tag;
    logic [CtxW-1:0]       ctx;        // returned unchanged with the response
    svr_prio_e             prio;
    logic [PartW-1:0]      part;
  } svr_dreq_t;

  typedef struct packed {
    svr_tag_t              tag;
    logic [CtxW-1:0]       ctx;
    svr_resp_e             resp;
    logic [MemDataW-1:0]   data;
  } svr_drd_t;

  typedef struct packed {
    svr_tag_t              tag;
    logic [CtxW-1:0]       ctx;
    svr_resp_e             resp;
  } svr_dwr_t;

  // Decode context of a host line read, carried in svr_dreq_t.ctx
  typedef struct packed {
    logic [CtxW-13:0]      rsvd;
    logic                  two_beat;   // line spans two beats
    logic                  second;     // this is the second beat
    logic [5:0]            offset;     // byte offset of the line in the first beat
    logic [ClassW-1:0]     cls;        // stored class; 8 is raw
  } svr_rdctx_t;

  // Context of a host line write, carried in svr_dreq_t.ctx
  typedef struct packed {
    logic                  managed;    // descriptor-managed: poison the page on error
    logic                  rsvd;
    logic [MemLineW-1:0]   desc_line;
  } svr_wrctx_t;

  // ==========================================================================
  // Responses to svr_hif
  // ==========================================================================
  typedef struct packed {
    logic                  merge;      // 1: old line for write tracker trk
    logic [TrkW-1:0]       trk;
    svr_resp_e             resp;
    logic [HostDataW-1:0]  data;
  } svr_hrd_t;

  typedef struct packed {
    logic [WrTrkW-1:0]     trk;
    svr_resp_e             resp;
    logic                  credit;     // no scheduler write entry was used
    logic [PartW-1:0]      part;
  } svr_hwr_t;

  typedef struct packed {
    svr_lop_e              op;
    logic [TrkW-1:0]       trk;
    logic [PartW-1:0]      part;
  } svr_nack_t;

  // ==========================================================================
  // Error report to svr_csr
  // ==========================================================================
  // addr is the region-relative byte address of the line for host line
  // errors, and the DRAM byte address for metadata errors
  typedef struct packed {
    svr_err_e              code;
    logic [PartW-1:0]      part;
    logic [RegionW-1:0]    region;
    logic [HostAddrW-1:0]  addr;
  } svr_err_t;

  localparam int unsigned NumErrSrc   = 3;
  localparam int unsigned ErrSrcHif   = 0;
  localparam int unsigned ErrSrcMdc   = 1;
  localparam int unsigned ErrSrcLdec  = 2;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [MemAddrW-1:0] mem_line_addr(input logic [MemLineW-1:0] line);
    return {line, {LineOffW{1'b0}}};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
