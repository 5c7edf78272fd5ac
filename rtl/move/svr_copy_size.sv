// ============================================================================
// svr_copy_size.sv : destination size of a compressed layout
// ============================================================================

module svr_copy_size
  import svr_pkg::*;
  import svr_copy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input logic                      repack_i,
    input logic      [PageLines-1:0] wait_lines_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only classes and slots size a layout
    input svr_desc_t                 desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                             done_o,
    output logic [PageLines-1:0][ClassW-1:0] cls_o,
    output logic [ChunkCntW-1:0]             chunks_o,
    output logic                             over_o,
    output logic [ NumSlots-1:0]             usable_o
);

  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSize = PageLines / Groups;
  localparam int unsigned GroupSumW = ClassW + 3;
  localparam int unsigned SlotWords = LineBytes / 8;

  // ==========================================================================
  // Stage valids
  // ==========================================================================
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  assign done_o = s4_valid_q;

  // ==========================================================================
  // Stage 1: sizing classes
  // ==========================================================================
  // A repack counts a line held in a slot as raw, and also a line whose write
  // waits for the repack, so that the write fits in place after the commit.
  logic [PageLines-1:0][ClassW-1:0] cls_d;
  logic [PageLines-1:0][ClassW-1:0] cls_q;

  always_comb begin
    for (int unsigned line = 0; line < PageLines; line++) begin
      cls_d[line] = desc_i.cls[line];
      if (repack_i && wait_lines_i[line]) begin
        cls_d[line] = ClassW'(ClassRaw);
      end
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (repack_i && desc_i.slot[slot].valid && desc_i.slot[slot].line == LineIdxW'(line)) begin
          cls_d[line] = ClassW'(ClassRaw);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cls_q <= cls_d;
    end
  end

  assign cls_o = cls_q;

  // ==========================================================================
  // Stage 2: group sums
  // ==========================================================================
  logic [Groups-1:0][GroupSumW-1:0] group_d;
  logic [Groups-1:0][GroupSumW-1:0] group_q;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      group_d[group] = '0;
      for (int unsigned member = 0; member < GroupSize; member++) begin
        group_d[group] += GroupSumW'(cls_q[group*GroupSize+member]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      group_q <= group_d;
    end
  end

  // ==========================================================================
  // Stage 3: packed size in words
  // ==========================================================================
  logic [SumW-1:0] sum_d;
  logic [SumW-1:0] sum_q;

  always_comb begin
    sum_d = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      sum_d += SumW'(group_q[group]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      sum_q <= sum_d;
    end
  end

  // ==========================================================================
  // Stage 4: chunks, ceil((8 S + 128) / 512) with S in words, and slots
  // ==========================================================================
  localparam int unsigned SizeW = SumW + 4;
  localparam logic [SizeW-1:0] SlotPad = SizeW'(2 * SlotWords + 64 - 1);

  logic [    SizeW-1:0] chunks_wide;
  logic [ChunkCntW-1:0] chunks_d;
  logic                 over_d;
  logic [ NumSlots-1:0] usable_d;
  logic [ChunkCntW-1:0] chunks_q;
  logic                 over_q;
  logic [ NumSlots-1:0] usable_q;

  // In words: chunks = ceil((S + 16) / 64)
  assign chunks_wide = (SizeW'(sum_q) + SlotPad) >> 6;
  assign over_d      = chunks_wide > SizeW'(MaxLayoutChunks);
  assign chunks_d    = over_d ? ChunkCntW'(MaxLayoutChunks + 1) : ChunkCntW'(chunks_wide);

  // Slot k at word 64 n - 8 (k + 1), usable at or above the packed end
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      usable_d[slot] = (SizeW'(sum_q) + SizeW'(SlotWords * (slot + 1))) <= (chunks_wide << 6);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      chunks_q <= chunks_d;
      over_q   <= over_d;
      usable_q <= usable_d;
    end
  end

  assign chunks_o = chunks_q;
  assign over_o   = over_q;
  assign usable_o = usable_q;

endmodule
