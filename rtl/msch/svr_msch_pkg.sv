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
  localparam int unsigned RdCountW = $clog2(RdqDepth + 1);
  localparam int unsigned WrCountW = $clog2(WrqDepth + 1);

  // The host lane also carries the copy reads of every engine, and each
  // engine has its own lane inside the host lane's read range. The range
  // holds the host entries first, then the engine lanes in engine order.
  localparam int unsigned RdqHostLane = RdqHostMax + NumEng * RdqEngNum;

  localparam int unsigned RdSize[NumClient] = '{
      RdqHostLane,
      RdqMdcNum,
      RdqAllocNum,
      RdqTierNum,
      RdqRpkNum
  };
  localparam int unsigned RdBase[NumClient] = '{
      0,
      RdqHostLane,
      RdqHostLane + RdqMdcNum,
      RdqHostLane + RdqMdcNum + RdqAllocNum,
      RdqHostLane + RdqMdcNum + RdqAllocNum + RdqTierNum
  };

  // Acceptance ports: the host lane has its own, and the other clients take
  // turns at the second. Each port accepts one request per cycle, and the
  // address compares and hazard logic are built once per port.
  localparam int unsigned NumPort = 2;
  localparam int unsigned PortHost = 0;
  localparam int unsigned PortOther = 1;
  localparam int unsigned NumShared = NumClient - 1;
  localparam int unsigned SharedW = $clog2(NumShared);

  function automatic int unsigned client_port(input int unsigned client);
    return client == ClientHost ? PortHost : PortOther;
  endfunction

  // Read allocators: one per client, then one per engine lane of the host lane
  localparam int unsigned NumRdAlloc = NumClient + NumEng;
  localparam int unsigned AllocEngBase = NumClient;

  function automatic int unsigned rd_alloc_size(input int unsigned alloc);
    if (alloc >= AllocEngBase) begin
      return RdqEngNum;
    end
    return alloc == ClientHost ? RdqHostMax : RdSize[alloc];
  endfunction

  function automatic int unsigned rd_alloc_base(input int unsigned alloc);
    if (alloc >= AllocEngBase) begin
      return RdqHostMax + (alloc - AllocEngBase) * RdqEngNum;
    end
    return RdBase[alloc];
  endfunction

  // Engine named by a copy read or a destination write tag, on any port
  /* verilator lint_off UNUSEDSIGNAL */  // only the engine bits are read
  function automatic logic [EngW-1:0] tag_eng(input svr_tag_t tag);
    return tag.idx[CopyIdxW-1-:EngW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocator of a read: a copy read takes an entry of its engine's lane
  function automatic int unsigned rd_alloc_of(input int unsigned client, input svr_tag_t tag);
    if (client == ClientHost && tag.src == SrcCopyRd) begin
      return AllocEngBase + int'(tag_eng(tag));
    end
    return client;
  endfunction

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

  // ==========================================================================
  // Posted destination writes
  // ==========================================================================
  // A copy engine's destination write leaves its entry at the W handshake
  // and is answered on the engine's own write ID, in order
  localparam int unsigned PostIdxW = $clog2(EngPostMax);
  localparam int unsigned PostPtrW = PostIdxW + 1;

  function automatic logic posted(input int unsigned client, input logic write,
                                  input svr_src_e src);
    return write && ((client == ClientTier && src == SrcTier)
        || (client == ClientRpk && src == SrcRpk));
  endfunction

  // Lane that carries the destination writes of an engine
  function automatic logic lane_posts(input int unsigned client, input int unsigned eng);
    return eng == EngTier ? client == ClientTier : client == ClientRpk;
  endfunction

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
  localparam int unsigned RowKeyW = 8;
  localparam int unsigned AgeW = 10;
  localparam int unsigned RunW = 4;
  localparam int unsigned GroupSize = 16;

  // configuration field widths
  localparam int unsigned BitPosW = 6;
  localparam int unsigned RowBitsW = 5;
  localparam int unsigned WqLevelW = 7;

  // Selection levels, highest first. Aged entries and the second beats of
  // two-beat lines bypass the select. Excess entries of the partition that
  // holds the round-robin turn rank above the excess entries of the others.
  localparam int unsigned NumLevel = 8;
  localparam int unsigned LevelW = 3;
  localparam int unsigned LvlUrgent = 0;
  localparam int unsigned LvlShareHit = 1;
  localparam int unsigned LvlShare = 2;
  localparam int unsigned LvlExcessHit = 3;
  localparam int unsigned LvlExcess = 4;
  localparam int unsigned LvlExcessRest = 5;
  localparam int unsigned LvlBgHit = 6;
  localparam int unsigned LvlBg = 7;

  // Level of an eligible entry that is not urgent
  function automatic logic [LevelW-1:0] entry_level(input svr_prio_e prio, input logic row_hit,
                                                    input logic turn);
    unique case (prio)
      PrioShare: return LevelW'(row_hit ? LvlShareHit : LvlShare);
      PrioExcess: begin
        if (!turn) begin
          return LevelW'(LvlExcessRest);
        end
        return LevelW'(row_hit ? LvlExcessHit : LvlExcess);
      end
      default:   return LevelW'(row_hit ? LvlBgHit : LvlBg);
    endcase
  endfunction

  // Run-cap holds in force: the last two launches that capped a run
  localparam int unsigned NumCap = 2;

  // Bank and row fields of a DRAM line under the programmed map
  function automatic logic [BankW-1:0] bank_of(input logic [MemLineW-1:0] line,
                                               input logic [BitPosW-1:0] bank_lsb);
    logic [MemAddrW-1:0] byte_addr;
    byte_addr = mem_line_addr(line);
    return BankW'(byte_addr >> bank_lsb);
  endfunction

  // Rows are kept and compared as a fold of the row field. Two rows of one
  // bank that fold alike count as one row for runs, hits and caps, which
  // changes only the order of issue.
  function automatic logic [RowKeyW-1:0] row_of(input logic [MemLineW-1:0] line,
                                                input logic [BitPosW-1:0] row_lsb,
                                                input logic [RowBitsW-1:0] row_bits);
    logic [MemAddrW-1:0] row_field;
    logic [    RowW-1:0] row;
    logic [ RowKeyW-1:0] key;
    row_field = mem_line_addr(line) >> row_lsb;
    for (int b = 0; b < RowW; b++) begin
      row[b] = row_field[b] && b < int'(row_bits);
    end
    key = '0;
    for (int b = 0; b < RowW; b++) begin
      key[b%RowKeyW] ^= row[b];
    end
    return key;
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
    logic [RowKeyW-1:0]  row;
    logic                row_open;  // the open row of its bank
    logic                row_hit;   // select hint, run caps applied
  } svr_msch_ent_t;

  // A read entry keeps a folded key of its line for the compare, and the
  // line itself sits in RAM until the launch
  typedef struct packed {
    logic [RdKeyW-1:0]  key;
    logic               narrow;
    svr_prio_e          prio;
    logic [PartW-1:0]   part;
    logic [BankW-1:0]   bank;
    logic [RowKeyW-1:0] row;
  } svr_msch_rent_t;

  /* verilator lint_off UNUSEDSIGNAL */  // open and hit bits live in the row block
  function automatic svr_msch_rent_t rent_of(input svr_msch_ent_t ent);
    svr_msch_rent_t rent;
    rent.key    = rd_key(ent.line);
    rent.narrow = ent.narrow;
    rent.prio   = ent.prio;
    rent.part   = ent.part;
    rent.bank   = ent.bank;
    rent.row    = ent.row;
    return rent;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
    logic valid;
    logic merge;  // merge into wr_idx rather than a new entry
    logic [WrIdxW-1:0] idx;  // new entry, or the merge target
    logic [WrIdxW-1:0] own_idx;  // entry taken at acceptance
    svr_msch_ent_t ent;
    svr_msch_meta_t meta;
    logic host;
    logic wait_wr;  // waits for the BRESP of write wait_idx
    logic [WrIdxW-1:0] wait_idx;
    logic [RdIdxW:0] rd_cnt;  // older reads to the line still queued
    logic cov_lo;
    logic cov_hi;
    logic post;  // destination write, freed at its W handshake
    logic [EngW-1:0] eng;  // engine of a destination write
    logic [NumEng-1:0] post_wait;  // waits for the answers of an engine up to post_mark
    logic [NumEng-1:0][PostPtrW-1:0] post_mark;
  } svr_msch_wr_cmt_t;

endpackage
