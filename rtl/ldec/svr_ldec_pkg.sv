// ============================================================================
// svr_ldec_pkg.sv : types shared inside svr_ldec
// ============================================================================

package svr_ldec_pkg;

  import svr_pkg::*;

  // ==========================================================================
  // Assembly and read-info space
  // ==========================================================================
  // Host reads use entries 0..127 by read tracker, merges 128..191 by write
  // tracker and copy reads 192..255 by engine and copy slot
  localparam int unsigned AsmWords = 256;
  localparam int unsigned AsmIdxW = 8;
  localparam int unsigned AsmCopyW = AsmIdxW - 2;

  function automatic logic [AsmIdxW-1:0] asm_index(input svr_tag_t tag);
    logic [AsmCopyW-1:0] copy_idx;
    copy_idx = '0;
    copy_idx[CopyIdxW-1:0] = tag.idx[CopyIdxW-1:0];
    if (tag.src == SrcMerge) begin
      return {2'b10, tag.idx[WrTrkW-1:0]};
    end else if (tag.src == SrcCopyRd) begin
      return {2'b11, copy_idx};
    end
    return {1'b0, tag.idx[RdTrkW-1:0]};
  endfunction

  // Line identity of an issued read, looked up again when it returns
  typedef struct packed {
    logic [PartW-1:0]    part;
    logic [RegionW-1:0]  region;
    logic [PageIdxW-1:0] page;
    logic [LineIdxW-1:0] line;
  } svr_ldec_info_t;

  function automatic logic [HostAddrW-1:0] line_addr(input logic [PageIdxW-1:0] page,
                                                     input logic [LineIdxW-1:0] line);
    return HostAddrW'({page, line, {LineOffW{1'b0}}});
  endfunction

  // ==========================================================================
  // Local completion
  // ==========================================================================
  typedef struct packed {
    logic            rd;     // read, merge or copy read completion with zero data
    logic            copy;   // copy read: trk holds {engine, slot}
    logic            merge;
    logic [TrkW-1:0] trk;
    svr_resp_e       resp;
    logic            log;    // error report
    svr_err_t        err;
  } svr_ldec_done_t;

  // ==========================================================================
  // Element size of a decoded form
  // ==========================================================================
  typedef enum logic [1:0] {
    Elem2 = 2'd0,
    Elem4 = 2'd1,
    Elem8 = 2'd2
  } svr_ldec_elem_e;

endpackage
