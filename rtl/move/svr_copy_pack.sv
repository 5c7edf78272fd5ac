// ============================================================================
// svr_copy_pack.sv : destination beats from compressed lines
// ============================================================================

module svr_copy_pack
  import svr_pkg::*;
  import svr_copy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Destination, set before the first pass
    input logic                                  init_i,
    input logic                                  raw_i,
    input logic [  PageLines-1:0][   ClassW-1:0] cls_i,
    input logic [  ChunkCntW-1:0]                chunks_i,
    input logic [ChunksPerPg-1:0][ChunkPtrW-1:0] ptr_i,
    input logic [   NumSlots-1:0]                usable_i,

    // Pass start: first pass packs in order, later passes rewrite lines
    input logic pass_i,
    input logic first_i,

    // Compressed lines in copy order
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [ LineIdxW-1:0] in_line_i,
    input  logic [   ClassW-1:0] in_cls_i,
    input  logic [HostDataW-1:0] in_payload_i,
    input  logic [HostDataW-1:0] in_raw_i,

    // Destination beats, up to two a cycle
    output logic           [1:0] push_o,
    output svr_copy_beat_t [1:0] beat_o,
    input  logic                 space_i,

    // Recopied line with no slot left
    output logic fail_o,

    // Staged layout
    output logic      [PageLines-1:0][ClassW-1:0] cls_o,
    output svr_slot_t [ NumSlots-1:0]             slot_o,
    output logic                                  idle_o
);

  localparam logic [ClassW-1:0] ClassZero = '0;
  localparam int unsigned BeatWords = LineBytes / 8;

  // ==========================================================================
  // Destination state
  // ==========================================================================
  logic                                       raw_q;
  logic                                       first_q;
  logic      [  PageLines-1:0][   ClassW-1:0] cls_q;
  logic      [  ChunkCntW-1:0]                chunks_q;
  logic      [ChunksPerPg-1:0][ChunkPtrW-1:0] ptr_q;
  logic      [   NumSlots-1:0]                usable_q;
  svr_slot_t [   NumSlots-1:0]                slot_q;
  logic      [      WordW-1:0]                run_q;
  logic      [  PageLines-1:0][    WordW-1:0] off_q;

  // ==========================================================================
  // Stage A: compressor output
  // ==========================================================================
  logic                                       a_valid_q;
  logic      [   LineIdxW-1:0]                a_line_q;
  logic      [     ClassW-1:0]                a_cls_q;
  logic      [  HostDataW-1:0]                a_payload_q;
  logic      [  HostDataW-1:0]                a_raw_q;
  logic                                       a_go;
  logic                                       b_go;
  logic                                       b_valid_q;
  logic                                       flush_q;

  assign in_ready_o = !a_valid_q || a_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      a_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      a_line_q    <= in_line_i;
      a_cls_q     <= in_cls_i;
      a_payload_q <= in_payload_i;
      a_raw_q     <= in_raw_i;
    end
  end

  // ==========================================================================
  // Stage A decision
  // ==========================================================================
  logic [  ClassW-1:0] a_layout;
  logic [   WordW-1:0] a_off;
  logic                a_fits;
  logic                a_packed;
  logic                a_zero;
  logic                a_need_slot;
  logic                a_own_hit;
  logic [SlotIdxW-1:0] a_own;
  logic                a_free_hit;
  logic [SlotIdxW-1:0] a_free;
  logic                a_slot_ok;
  logic [SlotIdxW-1:0] a_slot;
  logic                a_raw_wr;

  assign a_layout = cls_q[a_line_q];
  assign a_off    = first_q ? run_q : off_q[a_line_q];
  assign a_fits   = a_cls_q <= a_layout;

  always_comb begin
    a_own_hit  = 1'b0;
    a_own      = '0;
    a_free_hit = 1'b0;
    a_free     = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (slot_q[slot].valid && slot_q[slot].line == a_line_q) begin
        a_own_hit = 1'b1;
        a_own     = SlotIdxW'(slot);
      end
      if (!slot_q[slot].valid && usable_q[slot]) begin
        a_free_hit = 1'b1;
        a_free     = SlotIdxW'(slot);
      end
    end
  end

  // A line held in a slot leaves the stored zero line in its packed space on
  // the first pass, so every packed beat is written whole
  assign a_raw_wr    = raw_q && (a_cls_q != ClassZero);
  assign a_need_slot = !raw_q && !a_fits;
  assign a_packed    = !raw_q && (a_layout != ClassZero) && (a_fits || first_q);
  assign a_zero      = !a_fits;
  assign a_slot_ok   = a_own_hit || a_free_hit;
  assign a_slot      = a_own_hit ? a_own : a_free;

  assign a_go        = a_valid_q && (!b_valid_q || b_go);
  assign fail_o      = a_go && a_need_slot && !a_slot_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q    <= 1'b0;
      first_q  <= 1'b0;
      chunks_q <= '0;
      usable_q <= '0;
      slot_q   <= '0;
      run_q    <= '0;
    end else begin
      if (init_i) begin
        raw_q    <= raw_i;
        chunks_q <= chunks_i;
        usable_q <= usable_i;
        slot_q   <= '0;
      end
      if (pass_i) begin
        first_q <= first_i;
        run_q   <= '0;
      end else if (a_go && first_q) begin
        run_q <= run_q + WordW'(a_layout);
      end
      if (a_go && !raw_q) begin
        if (a_need_slot && a_slot_ok) begin
          slot_q[a_slot].valid <= 1'b1;
          slot_q[a_slot].line  <= a_line_q;
        end else if (!a_need_slot && a_own_hit) begin
          slot_q[a_own] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      ptr_q <= ptr_i;
      cls_q <= raw_i ? '0 : cls_i;
    end else if (a_go && raw_q) begin
      cls_q[a_line_q] <= a_cls_q;
    end
    if (a_go && first_q) begin
      off_q[a_line_q] <= run_q;
    end
  end

  // ==========================================================================
  // Stage B: stored form, beats
  // ==========================================================================
  logic                 b_raw_wr_q;
  logic                 b_packed_q;
  logic                 b_zero_q;
  logic                 b_slot_wr_q;
  logic [ SlotIdxW-1:0] b_slot_q;
  logic [   ClassW-1:0] b_layout_q;
  logic [   ClassW-1:0] b_cls_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the end value 512 is never a line offset
  logic [    WordW-1:0] b_off_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ LineIdxW-1:0] b_line_q;
  logic [HostDataW-1:0] b_payload_q;
  logic [HostDataW-1:0] b_raw_q;
  logic                 b_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || b_go) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_go) begin
      b_raw_wr_q  <= a_raw_wr;
      b_packed_q  <= a_packed;
      b_zero_q    <= a_zero;
      b_slot_wr_q <= a_need_slot && a_slot_ok;
      b_slot_q    <= a_slot;
      b_layout_q  <= a_layout;
      b_cls_q     <= a_cls_q;
      b_off_q     <= a_off;
      b_line_q    <= a_line_q;
      b_payload_q <= a_payload_q;
      b_raw_q     <= a_raw_q;
      b_last_q    <= first_q && (a_line_q == LineIdxW'(PageLines - 1));
    end
  end

  assign b_go = b_valid_q && space_i;

  svr_store_t b_store;
  svr_wdata_t b_beat0;
  svr_wdata_t b_beat1;

  assign b_store.payload = b_zero_q ? '0 : b_payload_q;
  assign b_store.strb    = '1;
  assign b_store.raw     = b_zero_q ? '0 : b_raw_q;

  svr_ldec_form u_form (
      .place_i     (PlacePacked),
      .layout_cls_i(b_layout_q),
      .new_cls_i   (b_zero_q ? ClassZero : b_cls_q),
      .word_i      (b_off_q[2:0]),
      .narrow_i    (1'b0),
      .store_i     (b_store),
      .beat0_o     (b_beat0),
      .beat1_o     (b_beat1)
  );

  // ==========================================================================
  // First pass: collect the packed stream into whole beats
  // ==========================================================================
  svr_wdata_t                 part_q;
  logic       [ BeatIdxW-1:0] part_beat_q;
  svr_wdata_t                 merged;
  logic       [HostDataW-1:0] beat0_mask;
  logic                       crosses;
  logic                       completes;
  logic       [ BeatIdxW-1:0] b_beat;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < HostStrbW; byte_idx++) begin
      beat0_mask[byte_idx*8+:8] = {8{b_beat0.strb[byte_idx]}};
    end
  end

  assign b_beat      = b_off_q[BeatIdxW+2:3];
  assign merged.data = (part_q.data & ~beat0_mask) | (b_beat0.data & beat0_mask);
  assign merged.strb = part_q.strb | b_beat0.strb;
  assign completes   = (4'(b_off_q[2:0]) + b_layout_q) >= 4'(BeatWords);
  assign crosses     = (4'(b_off_q[2:0]) + b_layout_q) > 4'(BeatWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q      <= '0;
      part_beat_q <= '0;
      flush_q     <= 1'b0;
    end else begin
      if (pass_i) begin
        part_q      <= '0;
        part_beat_q <= '0;
        flush_q     <= 1'b0;
      end else if (b_go && first_q && b_packed_q) begin
        part_q      <= completes ? b_beat1 : merged;
        part_beat_q <= completes ? b_beat + 1'b1 : b_beat;
        flush_q     <= b_last_q && (completes ? (b_beat1.strb != '0) : 1'b1);
      end else if (b_go && b_last_q) begin
        flush_q <= part_q.strb != '0;
      end else if (flush_q && !b_valid_q && space_i) begin
        flush_q <= 1'b0;
        part_q  <= '0;
      end
    end
  end

  // ==========================================================================
  // Beat addresses
  // ==========================================================================
  function automatic logic [MemAddrW-1:0] beat_addr(input logic [BeatIdxW-1:0] beat);
    return {ptr_q[beat[BeatIdxW-1:3]], beat[2:0], {LineOffW{1'b0}}};
  endfunction

  logic [ BeatIdxW-1:0] slot_beat;
  logic [ChunkIdxW-1:0] last_chunk;

  // Slot k is the (k+1)-th beat from the end of the last chunk
  assign last_chunk = ChunkIdxW'(chunks_q - 1'b1);
  assign slot_beat  = {last_chunk, 1'b1, ~b_slot_q};

  // ==========================================================================
  // Pushes
  // ==========================================================================
  always_comb begin
    push_o = '0;
    beat_o = '0;
    if (b_go) begin
      if (b_raw_wr_q) begin
        push_o[0]       = 1'b1;
        beat_o[0].beat  = b_line_q;
        beat_o[0].addr  = {ptr_q[0][ChunkPtrW-1:3], b_line_q, {LineOffW{1'b0}}};
        beat_o[0].wdata = '{strb: '1, data: b_raw_q};
      end else if (b_packed_q && first_q) begin
        push_o[0]       = completes;
        beat_o[0].beat  = b_beat;
        beat_o[0].addr  = beat_addr(b_beat);
        beat_o[0].wdata = merged;
      end else if (b_packed_q) begin
        push_o[0]       = 1'b1;
        beat_o[0].beat  = b_beat;
        beat_o[0].addr  = beat_addr(b_beat);
        beat_o[0].wdata = b_beat0;
        push_o[1]       = crosses;
        beat_o[1].beat  = b_beat + 1'b1;
        beat_o[1].addr  = beat_addr(b_beat + 1'b1);
        beat_o[1].wdata = b_beat1;
      end
      if (b_slot_wr_q) begin
        push_o[1]       = 1'b1;
        beat_o[1].beat  = slot_beat;
        beat_o[1].addr  = beat_addr(slot_beat);
        beat_o[1].wdata = '{strb: '1, data: b_raw_q};
      end
    end else if (flush_q && !b_valid_q && space_i) begin
      push_o[0]       = 1'b1;
      beat_o[0].beat  = part_beat_q;
      beat_o[0].addr  = beat_addr(part_beat_q);
      beat_o[0].wdata = part_q;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign cls_o  = cls_q;
  assign slot_o = slot_q;
  assign idle_o = !a_valid_q && !b_valid_q && !flush_q;

endmodule
