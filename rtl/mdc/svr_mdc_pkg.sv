// ============================================================================
// svr_mdc_pkg.sv : descriptor cache internal types
// ============================================================================

package svr_mdc_pkg;

  import svr_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned MdcIdxW = MdcSetW + MdcWayW;  // set and way
  localparam int unsigned MdcBanks = 4;
  localparam int unsigned MdcBankW = 2;
  localparam int unsigned MdcBankWords = 256;
  localparam int unsigned MdcBankAddrW = 8;
  localparam int unsigned MdcPlruW = MdcWays - 1;
  localparam int unsigned MdcTagRowW = MdcWays * MdcTagW;
  localparam int unsigned MdcUpdW = 3;  // update buffer index
  localparam int unsigned MdcWbNum = 8;
  localparam int unsigned MdcWbW = 3;
  localparam int unsigned MdcWbUseW = 2;  // installs still to read an entry
  localparam int unsigned MdcQueueNum = 4;  // waiting ops per MSHR
  localparam int unsigned MdcQueueIdxW = 2;
  localparam int unsigned MdcQueuePtrW = 3;
  localparam int unsigned MdcOutDepth = 8;
  localparam int unsigned MdcOutCntW = 4;
  localparam int unsigned MdcPoisonNum = 64;
  // fill and write-back data RAMs, padded to the regfile macro depth
  localparam int unsigned MdcDataRamWords = 32;
  localparam int unsigned MdcDataRamW = 5;
  localparam int unsigned DescW = $bits(svr_desc_t);

  // ==========================================================================
  // Pipeline operations
  // ==========================================================================
  typedef enum logic [2:0] {
    KindHost    = 3'd0,
    KindPoison  = 3'd1,
    KindClear   = 3'd2,
    KindWbErr   = 3'd3,
    KindWalk    = 3'd4,
    KindInstall = 3'd5
  } mdc_kind_e;

  // Modification applied in the modify slot
  typedef enum logic [1:0] {
    ModPlc     = 2'd0,
    ModPoison  = 2'd1,
    ModClear   = 2'd2,
    ModInstall = 2'd3
  } mdc_mod_e;

  typedef struct packed {
    mdc_kind_e         kind;
    logic              replay;  // reissued from an MSHR queue
    logic              fail;    // its fill failed
    logic              again;   // reported already, issued again
    logic [MshrW-1:0]  mshr;
    logic [MdcWbW-1:0] wb;      // write-back entry of a KindWbErr op
    svr_cop_t          cop;
  } mdc_req_t;

  // Work decided in the hit stage for the stages behind it
  typedef struct packed {
    logic               out;          // pushes a mop to svr_ldec
    logic               look;         // looks up the update buffer
    logic               need;         // needs the current descriptor
    logic               wr;           // writes the update buffer
    mdc_mod_e           modify;
    logic               wb_push;      // copies the descriptor to a write-back entry
    logic [MdcWbW-1:0]  wb_idx;
    logic               inst_wb;      // install data comes from a write-back entry
    logic [MdcWbW-1:0]  inst_wb_idx;
    logic               clear_done;
    logic [MdcIdxW-1:0] idx;
  } mdc_act_t;

  // Result of an internal operation in the hit stage
  typedef struct packed {
    logic valid;
    logic retry;  // resources short, issue again
    logic more;  // walk has ways left in this set
    logic [MdcWays-1:0] left;  // ways the walk still owes this set
  } mdc_ires_t;

endpackage
