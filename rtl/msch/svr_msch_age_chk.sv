// ============================================================================
// svr_msch_age_chk.sv : assertions for svr_msch_age
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_msch_age_chk
  import svr_msch_pkg::*;
#(
    parameter  int unsigned Depth             = 64,
    parameter  int unsigned Base  [NumClient] = '{default: 0},
    parameter  int unsigned Size  [NumClient] = '{default: 0},
    localparam int unsigned IdxW              = $clog2(Depth),
    localparam int unsigned CountW            = IdxW + 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [    Depth-1:0]             ripe_i,
    input logic [    Depth-1:0]             aged_i,
    input logic [    Depth-1:0]             aged_set_o,
    input logic                             slot_launch_i,
    input logic                             old_valid_q,
    input logic [     IdxW-1:0]             old_idx_q,
    input logic [NumClient-1:0]             push,
    input logic [NumClient-1:0]             fifo_ready,
    input logic [NumClient-1:0]             fifo_valid,
    input logic [NumClient-1:0]             pop,
    input logic [NumClient-1:0]             take,
    input logic [NumClient-1:0]             head_valid,
    input logic [NumClient-1:0][CountW-1:0] count
);

  // ==========================================================================
  // Old slot
  // ==========================================================================
  a_take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take));

  // a launch from the slot names an entry it holds
  a_slot_launch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_launch_i |-> old_valid_q);

  // ==========================================================================
  // Client FIFOs
  // ==========================================================================
  for (genvar c = 0; c < NumClient; c++) begin : g_client
    if (Size[c] > 0) begin : g_range
      logic slot_here;

      assign slot_here = old_valid_q && aged_i[old_idx_q] && in_range(
          int'(old_idx_q), Base[c], Size[c]
      );

      // An entry is marked aged only in the cycle its index enters the FIFO,
      // so a full FIFO delays the mark and never drops an index.
      a_set_on_push :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        aged_set_o[Base[c]+:Size[c]] != '0 |-> push[c] && fifo_ready[c]);

      a_push_sets :
      assert property (@(posedge clk_i) disable iff (!rst_ni) push[c] && fifo_ready[c] |-> $onehot(
          aged_set_o[Base[c]+:Size[c]]
      ));

      a_set_ripe :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (aged_set_o[Base[c]+:Size[c]] & ~ripe_i[Base[c]+:Size[c]]) == '0);

      a_set_not_aged :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (aged_set_o[Base[c]+:Size[c]] & aged_i[Base[c]+:Size[c]]) == '0);

      // no pop from an empty FIFO, and only a live head is taken
      a_pop_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni) pop[c] |-> fifo_valid[c]);

      a_take_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni) take[c] |-> head_valid[c]);

      a_count_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count[c]) <= Size[c]);

      // Every aged entry has its index in the FIFO or sits in the old slot.
      a_aged_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
          aged_i[Base[c]+:Size[c]]
      ) <= int'(count[c]) + int'(slot_here));
    end else begin : g_none
      a_idle :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !push[c] && !fifo_valid[c] && !take[c] && count[c] == '0);
    end
  end

endmodule

bind svr_msch_age svr_msch_age_chk #(
    .Depth(Depth),
    .Base (Base),
    .Size (Size)
) u_svr_msch_age_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ripe_i       (ripe_i),
    .aged_i       (aged_i),
    .aged_set_o   (aged_set_o),
    .slot_launch_i(slot_launch_i),
    .old_valid_q  (old_valid_q),
    .old_idx_q    (old_idx_q),
    .push         (push),
    .fifo_ready   (fifo_ready),
    .fifo_valid   (fifo_valid),
    .pop          (pop),
    .take         (take),
    .head_valid   (head_valid),
    .count        (count)
);
