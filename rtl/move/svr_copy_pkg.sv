// ============================================================================
// svr_copy_pkg.sv : types shared inside the copy engine
// ============================================================================

package svr_copy_pkg;

  import svr_pkg::*;

  // ==========================================================================
  // Destination geometry
  // ==========================================================================
  localparam int unsigned WordW = 10;  // 8-byte words, 0..512
  localparam int unsigned BeatIdxW = 6;  // beat of the destination
  localparam int unsigned SumW = 10;  // sum of 64 classes
  localparam int unsigned SlotIdxW = 2;
  localparam int unsigned ChunkIdxW = 3;
  localparam int unsigned ChunkCntW = 4;

  // Lines inside the compressor, at most three
  localparam int unsigned LcmpCntW = 3;

  // Write context: move epoch above the destination beat. The tag index
  // carries only the engine, where svr_msch looks for it.
  localparam int unsigned EpochBit = BeatIdxW;

  // ==========================================================================
  // Buffer depths, full or reduced for layout
  // ==========================================================================
  // The line-order buffer holds more lines than there are copy slots, so
  // that a slot is free again as soon as its data is in, while the line
  // still waits for the head. The beat queue takes two beats a cycle.
`ifdef SVR_LAYOUT
  localparam int unsigned LineBufDepth = 16;
  localparam int unsigned BeatQueueDepth = 2;
`else
  localparam int unsigned LineBufDepth = 64;
  localparam int unsigned BeatQueueDepth = 4;
`endif
  localparam int unsigned LineBufW = $clog2(LineBufDepth);
  localparam int unsigned BeatQueuePtrW = $clog2(BeatQueueDepth);
  localparam int unsigned BeatQueueCntW = $clog2(BeatQueueDepth + 1);

  typedef enum logic [1:0] {
    EntryFree = 2'd0,
    EntryWait = 2'd1,
    EntryFull = 2'd2
  } svr_copy_entry_e;

  // Destination beat waiting for the scheduler
  typedef struct packed {
    logic [BeatIdxW-1:0] beat;
    logic [MemAddrW-1:0] addr;
    svr_wdata_t          wdata;
  } svr_copy_beat_t;

  // Engine control states
  typedef enum logic [3:0] {
    CpIdle       = 4'd0,
    CpCharge     = 4'd1,
    CpLock       = 4'd2,
    CpLockWait   = 4'd3,
    CpSize       = 4'd4,
    CpAlloc      = 4'd5,
    CpCopy       = 4'd6,
    CpCommit     = 4'd7,
    CpCommitWait = 4'd8,
    CpFence      = 4'd9,
    CpFreeOld    = 4'd10,
    CpDrain      = 4'd11,
    CpReturn     = 4'd12,
    CpDone       = 4'd13
  } svr_copy_st_e;

endpackage
