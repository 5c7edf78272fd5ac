// ============================================================================
// svr_tier_ring_buf.sv : ring head and tail buffers, popped entry
// ============================================================================

module svr_tier_ring_buf
  import svr_pkg::*;
  import svr_tier_pkg::*;
#(
    localparam int unsigned TailIdxW = $clog2(RingTopLines * RingLineEnt)
) (
    input logic clk_i,
    input logic rst_ni,

    // append into the tail
    input logic                         app_fire_i,
    input logic          [   PartW-1:0] app_part_i,
    input logic          [TailIdxW-1:0] app_wr_i,
    input svr_ring_ent_t                app_ent_i,

    // tail reads: pop, or the spill of a line
    input logic                tail_pop_i,
    input logic                spill_fire_i,
    input logic [   PartW-1:0] spill_part_i,
    input logic [TailIdxW-1:0] spill_rd_i,

    // fill data into the head
    input logic                ret_ok_i,
    input logic [   PartW-1:0] ret_part_i,
    input logic                ret_slot_i,
    input logic [RingOffW-1:0] ret_first_i,
    input logic [RingOffW-1:0] ret_last_i,
    input logic [MemDataW-1:0] ret_data_i,

    // pop
    input logic                pop_fire_i,
    input logic                pop_head_i,
    input logic                head_pop_i,
    input logic [   PartW-1:0] pop_part_i,
    input logic                head_slot_i,
    input logic                head_bad_i,
    input logic [RingOffW-1:0] head_off_i,
    input logic [TailIdxW-1:0] pop_rd_i,

    // popped entry and tail data for a spill
    output logic                                          ent_valid_o,
    output svr_ring_ent_t                                 ent_o,
    output logic          [RingLineEnt-1:0][RingEntW-1:0] tail_rd_data_o
);

  // ==========================================================================
  // Buffer RAMs, one bank per entry of a line
  // ==========================================================================
  logic [RingLineEnt-1:0][RingEntW-1:0] tail_rd_data;
  logic [RingLineEnt-1:0][RingEntW-1:0] head_rd_data;
  logic tail_rd_en;
  logic [RingLineEnt-1:0] spill_wrap;
  logic [RingRamAddrW-1:0] tail_wr_addr;
  logic [RingRamAddrW-1:0] head_rd_addr;
  logic [RingRamAddrW-1:0] head_wr_addr;

  assign spill_wrap   = ~({RingLineEnt{1'b1}} << spill_rd_i[RingOffW-1:0]);
  assign tail_rd_en   = tail_pop_i || spill_fire_i;
  assign tail_wr_addr = {app_part_i, app_wr_i[TailIdxW-1]};
  assign head_rd_addr = {pop_part_i, head_slot_i};
  assign head_wr_addr = {ret_part_i, ret_slot_i};

  logic [RingLineEnt-1:0] ret_mask;

  assign ret_mask = ring_mask(ret_first_i, ret_last_i);

  // The tail is a circular buffer of both lines. A spill reads the next
  // entries from every bank, each bank in the line that holds its entry.
  for (genvar b = 0; b < RingLineEnt; b++) begin : g_bank
    logic tail_wr_en;
    logic head_wr_en;
    logic spill_slot;
    logic [RingRamAddrW-1:0] tail_rd_addr;

    assign spill_slot = spill_rd_i[TailIdxW-1] ^ spill_wrap[b];
    assign tail_rd_addr = spill_fire_i ? {spill_part_i, spill_slot} : {pop_part_i, pop_rd_i[TailIdxW-1]};
    assign tail_wr_en = app_fire_i && app_wr_i[RingOffW-1:0] == RingOffW'(b);
    assign head_wr_en = ret_ok_i && ret_mask[b];

    svr_ram_1r1w #(
        .Words(RingRamWords),
        .Width(RingEntW)
    ) u_tail_ram (
        .clk_i    (clk_i),
        .rd_en_i  (tail_rd_en),
        .rd_addr_i(tail_rd_addr),
        .rd_data_o(tail_rd_data[b]),
        .wr_en_i  (tail_wr_en),
        .wr_addr_i(tail_wr_addr),
        .wr_data_i(app_ent_i)
    );

    svr_ram_1r1w #(
        .Words(RingRamWords),
        .Width(RingEntW)
    ) u_head_ram (
        .clk_i    (clk_i),
        .rd_en_i  (head_pop_i),
        .rd_addr_i(head_rd_addr),
        .rd_data_o(head_rd_data[b]),
        .wr_en_i  (head_wr_en),
        .wr_addr_i(head_wr_addr),
        .wr_data_i(ret_data_i[b*RingEntW+:RingEntW])
    );
  end

  assign tail_rd_data_o = tail_rd_data;

  // ==========================================================================
  // Popped entry
  // ==========================================================================
  logic pop_q;
  logic pop_head_q;
  logic pop_bad_q;
  logic [RingOffW-1:0] pop_off_q;
  svr_ring_ent_t pop_ent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q      <= 1'b0;
      pop_head_q <= 1'b0;
      pop_bad_q  <= 1'b0;
      pop_off_q  <= '0;
    end else begin
      pop_q <= pop_fire_i;
      if (pop_fire_i) begin
        pop_head_q <= pop_head_i;
        pop_bad_q  <= pop_head_i && head_bad_i;
        pop_off_q  <= pop_head_i ? head_off_i : pop_rd_i[RingOffW-1:0];
      end
    end
  end

  assign pop_ent = svr_ring_ent_t'(pop_head_q ? head_rd_data[pop_off_q] : tail_rd_data[pop_off_q]);
  assign ent_valid_o = pop_q;

  always_comb begin
    ent_o       = pop_ent;
    ent_o.valid = pop_ent.valid && !pop_bad_q;
  end

endmodule
