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

  logic [1:0]                 load;
  logic [1:0][NumFreeSrc-1:0] gnt;

  for (genvar pool = 0; pool < 2; pool++) begin : g_pool
    logic [NumFreeSrc-1:0]                  want;
    logic [$clog2(NumFreeSrc)-1:0]          gnt_idx;
    logic                                   gnt_any;
    logic [   PartW-1:0]                    part_q;
    logic [ChunksPerPg-1:0]                 mask_q;
    logic [ChunksPerPg-1:0][ChunkPtrW-1:0]  ptr_q;
    logic [    EntW-1:0]                    first;
    logic [ChunksPerPg-1:0]                 mask_next;
    logic                                   last;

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

    assign last = mask_next == '0;

    // The next free loads in the cycle the last entry of this one drains
    assign load[pool] = gnt_any && (mask_q == '0 || (last && entry_ready_i[pool]));

    svr_rr_arb #(
        .N(NumFreeSrc)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (want),
        .ack_i      (load[pool]),
        .gnt_o      (gnt[pool]),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_any)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '0;
        part_q <= '0;
        ptr_q  <= '0;
      end else if (load[pool]) begin
        mask_q <= free_i[gnt_idx].mask;
        part_q <= free_i[gnt_idx].part;
        ptr_q  <= free_i[gnt_idx].ptr;
      end else if (entry_ready_i[pool] && mask_q != '0) begin
        mask_q <= mask_next;
      end
    end

    assign entry_valid_o[pool] = mask_q != '0;
    assign entry_part_o[pool]  = part_q;
    assign entry_ptr_o[pool]   = ptr_q[first];
  end

  always_comb begin
    free_ready_o = '0;
    for (int unsigned s = 0; s < NumFreeSrc; s++) begin
      free_ready_o[s] = (load[0] && gnt[0][s]) || (load[1] && gnt[1][s]);
    end
  end

endmodule
