// ============================================================================
// svr_alloc_free.sv : free intake, one entry per cycle per pool
// ============================================================================

module svr_alloc_free
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      [NumFreeSrc-1:0] free_valid_i,
    output logic      [NumFreeSrc-1:0] free_ready_o,
    input  svr_free_t [NumFreeSrc-1:0] free_i,

    // entries, index 0 frames and 1 chunks
    output logic [1:0]                entry_valid_o,
    output logic [1:0][    PartW-1:0] entry_part_o,
    output logic [1:0][ChunkPtrW-1:0] entry_ptr_o,
    input  logic [1:0]                entry_ready_i
);

  localparam int unsigned EntW = $clog2(ChunksPerPg);

  logic [1:0]                 accept;
  logic [1:0][NumFreeSrc-1:0] gnt;

  for (genvar pool = 0; pool < 2; pool++) begin : g_pool
    logic [        NumFreeSrc-1:0]                want;
    logic [$clog2(NumFreeSrc)-1:0]                gnt_idx;
    logic                                         gnt_any;
    logic [             PartW-1:0]                part_q;
    logic [       ChunksPerPg-1:0]                mask_q;
    logic [       ChunksPerPg-1:0][ChunkPtrW-1:0] ptr_q;
    logic                                         next_valid_q;
    logic [             PartW-1:0]                next_part_q;
    logic [       ChunksPerPg-1:0]                next_mask_q;
    logic [       ChunksPerPg-1:0][ChunkPtrW-1:0] next_ptr_q;
    logic [              EntW-1:0]                first;
    logic [       ChunksPerPg-1:0]                mask_next;
    logic                                         drained;

    always_comb begin
      for (int unsigned s = 0; s < NumFreeSrc; s++) begin
        want[s] = free_valid_i[s] && free_i[s].chunk == pool[0];
      end
    end

    // lowest entry still to drain
    always_comb begin
      first = '0;
      for (int i = ChunksPerPg - 1; i >= 0; i--) begin
        if (mask_q[i]) begin
          first = EntW'(i);
        end
      end
      mask_next = mask_q;
      mask_next[first] = 1'b0;
    end

    assign drained = mask_q == '0 || (mask_next == '0 && entry_ready_i[pool]);

    // A free is accepted while the second register is empty, so that the
    // ready seen by the sources comes from a register and not from the pool.
    // It goes straight to the first register when that one drains in the
    // same cycle, which keeps one entry per cycle for single-entry frees.
    assign accept[pool] = gnt_any && !next_valid_q;

    svr_rr_arb #(
        .N(NumFreeSrc)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (want),
        .ack_i      (accept[pool]),
        .gnt_o      (gnt[pool]),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_any)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q       <= '0;
        part_q       <= '0;
        ptr_q        <= '0;
        next_valid_q <= 1'b0;
        next_mask_q  <= '0;
        next_part_q  <= '0;
        next_ptr_q   <= '0;
      end else begin
        if (drained && next_valid_q) begin
          mask_q       <= next_mask_q;
          part_q       <= next_part_q;
          ptr_q        <= next_ptr_q;
          next_valid_q <= 1'b0;
        end else if (drained && accept[pool]) begin
          mask_q <= free_i[gnt_idx].mask;
          part_q <= free_i[gnt_idx].part;
          ptr_q  <= free_i[gnt_idx].ptr;
        end else if (drained) begin
          mask_q <= '0;
        end else if (entry_ready_i[pool]) begin
          mask_q <= mask_next;
        end
        if (accept[pool] && !drained) begin
          next_valid_q <= 1'b1;
          next_mask_q  <= free_i[gnt_idx].mask;
          next_part_q  <= free_i[gnt_idx].part;
          next_ptr_q   <= free_i[gnt_idx].ptr;
        end
      end
    end

    assign entry_valid_o[pool] = mask_q != '0;
    assign entry_part_o[pool]  = part_q;
    assign entry_ptr_o[pool]   = ptr_q[first];
  end

  always_comb begin
    free_ready_o = '0;
    for (int unsigned s = 0; s < NumFreeSrc; s++) begin
      free_ready_o[s] = (accept[0] && gnt[0][s]) || (accept[1] && gnt[1][s]);
    end
  end

endmodule
