// ============================================================================
// svr_csr_part.sv : per-partition configuration registers
// ============================================================================

module svr_csr_part
  import svr_pkg::*;
  import svr_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register access
    input  logic      wr_en_i,
    /* verilator lint_off UNUSEDSIGNAL */  // alignment is decoded on the read side
    input  csr_addr_t wr_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  csr_data_t wr_data_i,
    input  csr_data_t wr_mask_i,
    input  csr_addr_t rd_addr_i,
    output logic      rd_hit_o,
    output csr_data_t rd_data_o,

    // write checks, captured in the setup phase
    input logic                 check_en_i,
    input logic [FrameCntW-1:0] frame_avail_i,
    input logic [ PoolCntW-1:0] chunk_avail_i,

    // refused writes
    output logic     refuse_valid_o,
    output svr_err_t refuse_o,

    output svr_part_cfg_t  [NumPart-1:0] csr_part_o,
    output svr_part_pool_t [NumPart-1:0] csr_part_pool_o,
    output svr_part_tok_t  [NumPart-1:0] csr_part_tok_o
);

  typedef csr_data_t [PartRegs-1:0] part_regs_t;

  // Writable bits of each register
  localparam part_regs_t FieldMask = '{
      PartRingSize: 32'h00FF_FFFF,
      PartRingBase: 32'h00FF_FFFF,
      PartFrameLow: 32'h00FF_FFFF,
      PartFrameHigh: 32'h00FF_FFFF,
      PartChunkRsv: 32'h07FF_FFFF,
      PartChunkQuota: 32'h07FF_FFFF,
      PartFrameRsv: 32'h00FF_FFFF,
      PartFrameQuota: 32'h00FF_FFFF,
      PartBgToken: 32'hFFFF_FFFF,
      PartHostToken: 32'hFFFF_FFFF,
      PartWq: 32'h0000_007F,
      PartMshr: 32'h0000_001F,
      PartWrTrk: 32'h007F_007F,
      PartRdTrk: 32'h00FF_00FF,
      PartMode: 32'h0000_0001
  };

  localparam part_regs_t ResetValue = '{
      PartWq: 32'(WqMaxReset),
      PartMshr: 32'(MshrReset),
      PartWrTrk: {9'd0, WrMaxReset, 16'd0},
      PartRdTrk: {8'd0, RdMaxReset, 16'd0},
      default: '0
  };

  localparam int unsigned PartSelLsb = PartStrideW;
  localparam int unsigned BlockLsb = PartStrideW + PartW;
  localparam int unsigned FrameW = MemFrameW;
  localparam int unsigned ChunkW = ChunkPtrW;

  part_regs_t [NumPart-1:0] regs_q;

  logic                     check_in_range;
  csr_data_t                check_old;
  csr_data_t                check_new;
  csr_data_t                check_other;
  logic                     check_kind_q;
  part_reg_e                check_reg_q;
  logic       [ ChunkW-1:0] check_old_q;
  csr_data_t                check_new_q;
  csr_data_t                check_other_q;
  logic       [FrameCntW:0] frame_room;
  logic       [ PoolCntW:0] chunk_room;
  logic                     refuse;

  logic                     wr_in_range;
  logic       [  PartW-1:0] wr_part;
  part_reg_e                wr_reg;
  logic                     rd_in_range;
  logic       [  PartW-1:0] rd_part;
  part_reg_e                rd_reg;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  assign wr_part = wr_addr_i[PartSelLsb+:PartW];
  assign wr_reg = part_reg_e'(wr_addr_i[PartStrideW-1:2]);
  // Writes to unmapped offsets never reach here, because they end in PSLVERR
  assign wr_in_range = wr_en_i && wr_addr_i[ApbAddrW-1:BlockLsb] == OffPart[ApbAddrW-1:BlockLsb];

  assign rd_part = rd_addr_i[PartSelLsb+:PartW];
  assign rd_reg = part_reg_e'(rd_addr_i[PartStrideW-1:2]);
  assign rd_in_range = rd_addr_i[ApbAddrW-1:BlockLsb] == OffPart[ApbAddrW-1:BlockLsb]
                       && rd_addr_i[1:0] == 2'b00 && int'(rd_reg) < PartRegs;

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // The old and new values are captured in the setup phase, from the address
  // and data that the access phase will write, and compared in the access
  // phase. A raised reservation is checked against the free shared capacity
  // of the access cycle.
  assign check_in_range = check_en_i && rd_in_range;
  assign check_old = regs_q[rd_part][rd_reg];
  assign check_new = masked_write(check_old, wr_data_i, wr_mask_i & FieldMask[rd_reg]);
  assign check_other = rd_reg == PartFrameQuota ? regs_q[rd_part][PartRingSize]
                                                : regs_q[rd_part][PartFrameQuota];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_kind_q <= 1'b0;
    end else if (check_en_i) begin
      check_kind_q <= check_in_range && rd_reg inside {PartFrameRsv, PartChunkRsv, PartFrameQuota,
                                                       PartRingSize};
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_in_range) begin
      check_reg_q   <= rd_reg;
      check_old_q   <= check_old[ChunkW-1:0];
      check_new_q   <= check_new;
      check_other_q <= check_other;
    end
  end

  assign frame_room = (FrameCntW + 1)'(check_old_q[FrameW-1:0]) + (FrameCntW + 1)'(frame_avail_i);
  assign chunk_room = (PoolCntW + 1)'(check_old_q[ChunkW-1:0]) + (PoolCntW + 1)'(chunk_avail_i);

  always_comb begin
    unique case (check_reg_q)
      PartFrameRsv:   refuse = (FrameCntW + 1)'(check_new_q[FrameW-1:0]) > frame_room;
      PartChunkRsv:   refuse = (PoolCntW + 1)'(check_new_q[ChunkW-1:0]) > chunk_room;
      PartFrameQuota: refuse = check_new_q > check_other_q;
      default:        refuse = check_new_q < check_other_q;
    endcase
    refuse = refuse && check_kind_q;
  end

  assign refuse_valid_o  = wr_in_range && refuse;
  assign refuse_o.code   = ErrCmd;
  assign refuse_o.part   = wr_part;
  assign refuse_o.region = '0;
  assign refuse_o.addr   = HostAddrW'(wr_addr_i);

  // ==========================================================================
  // Registers
  // ==========================================================================
  for (genvar p = 0; p < NumPart; p++) begin : g_part
    for (genvar r = 0; r < PartRegs; r++) begin : g_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          regs_q[p][r] <= ResetValue[r];
        end else if (wr_in_range && !refuse && wr_part == PartW'(p)
                     && wr_reg == part_reg_e'(r)) begin
          regs_q[p][r] <= masked_write(regs_q[p][r], wr_data_i, wr_mask_i & FieldMask[r]);
        end
      end
    end

    assign csr_part_o[p].hard             = regs_q[p][PartMode][0];
    assign csr_part_o[p].rd_min           = regs_q[p][PartRdTrk][RdTrkW:0];
    assign csr_part_o[p].rd_max           = regs_q[p][PartRdTrk][16+:RdTrkW+1];
    assign csr_part_o[p].wr_min           = regs_q[p][PartWrTrk][WrTrkW:0];
    assign csr_part_o[p].wr_max           = regs_q[p][PartWrTrk][16+:WrTrkW+1];
    assign csr_part_o[p].mshr_max         = regs_q[p][PartMshr][MshrW:0];
    assign csr_part_o[p].wq_max           = regs_q[p][PartWq][WrTrkW:0];

    assign csr_part_pool_o[p].frame_quota = regs_q[p][PartFrameQuota][FrameW-1:0];
    assign csr_part_pool_o[p].frame_rsv   = regs_q[p][PartFrameRsv][FrameW-1:0];
    assign csr_part_pool_o[p].chunk_quota = regs_q[p][PartChunkQuota][ChunkW-1:0];
    assign csr_part_pool_o[p].chunk_rsv   = regs_q[p][PartChunkRsv][ChunkW-1:0];
    assign csr_part_pool_o[p].frame_high  = regs_q[p][PartFrameHigh][FrameW-1:0];
    assign csr_part_pool_o[p].frame_low   = regs_q[p][PartFrameLow][FrameW-1:0];
    assign csr_part_pool_o[p].ring_base   = regs_q[p][PartRingBase][FrameW-1:0];
    assign csr_part_pool_o[p].ring_size   = regs_q[p][PartRingSize][FrameW-1:0];

    assign csr_part_tok_o[p].host_rate    = regs_q[p][PartHostToken][15:0];
    assign csr_part_tok_o[p].host_depth   = regs_q[p][PartHostToken][31:16];
    assign csr_part_tok_o[p].bg_rate      = regs_q[p][PartBgToken][15:0];
    assign csr_part_tok_o[p].bg_depth     = regs_q[p][PartBgToken][31:16];
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  assign rd_hit_o  = rd_in_range;
  assign rd_data_o = rd_in_range ? regs_q[rd_part][rd_reg] : '0;

endmodule
