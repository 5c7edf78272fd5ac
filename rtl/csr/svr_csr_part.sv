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

    output svr_part_cfg_t [NumPart-1:0] csr_part_o
);

  typedef csr_data_t [PartRegs-1:0] part_regs_t;

  // Writable bits of each register
  localparam part_regs_t FieldMask = '{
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

  part_regs_t [NumPart-1:0] regs_q;

  logic wr_in_range;
  logic [PartW-1:0] wr_part;
  part_reg_e wr_reg;
  logic rd_in_range;
  logic [PartW-1:0] rd_part;
  part_reg_e rd_reg;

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
  // Registers
  // ==========================================================================
  for (genvar p = 0; p < NumPart; p++) begin : g_part
    for (genvar r = 0; r < PartRegs; r++) begin : g_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          regs_q[p][r] <= ResetValue[r];
        end else if (wr_in_range && wr_part == PartW'(p) && wr_reg == part_reg_e'(r)) begin
          regs_q[p][r] <= masked_write(regs_q[p][r], wr_data_i, wr_mask_i & FieldMask[r]);
        end
      end
    end

    assign csr_part_o[p].hard     = regs_q[p][PartMode][0];
    assign csr_part_o[p].rd_min   = regs_q[p][PartRdTrk][RdTrkW:0];
    assign csr_part_o[p].rd_max   = regs_q[p][PartRdTrk][16+:RdTrkW+1];
    assign csr_part_o[p].wr_min   = regs_q[p][PartWrTrk][WrTrkW:0];
    assign csr_part_o[p].wr_max   = regs_q[p][PartWrTrk][16+:WrTrkW+1];
    assign csr_part_o[p].mshr_max = regs_q[p][PartMshr][MshrW:0];
    assign csr_part_o[p].wq_max   = regs_q[p][PartWq][WrTrkW:0];
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  assign rd_hit_o  = rd_in_range;
  assign rd_data_o = rd_in_range ? regs_q[rd_part][rd_reg] : '0;

endmodule
