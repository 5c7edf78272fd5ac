// ============================================================================
// svr_hif_rdy.sv : per-partition ready lists and NACK parking
// ============================================================================

module svr_hif_rdy
  import svr_pkg::*;
#(
    parameter  int unsigned NumTrk = 128,
    localparam int unsigned IdxW   = $clog2(NumTrk)
) (
    input logic clk_i,
    input logic rst_ni,

    // new tracker
    input logic               alloc_i,
    input logic [   IdxW-1:0] alloc_idx_i,
    input logic [  PartW-1:0] alloc_part_i,
    input logic [RegionW-1:0] alloc_region_i,
    input logic               alloc_need_i,

    // hazard permission, and clearance at first link of the tracker
    // allocated three cycles ago
    input logic [NumTrk-1:0] clear_i,
    input logic              fresh_i,

    // dispatcher
    output logic [NumPart-1:0]           nonempty_o,
    output logic [NumPart-1:0][IdxW-1:0] head_o,
    input  logic                         pop_i,
    input  logic [  PartW-1:0]           pop_part_i,
    input  logic                         held_i,
    input  logic [   IdxW-1:0]           held_idx_i,
    input  logic [ NumTrk-1:0]           done_i,
    input  logic [ NumTrk-1:0]           requeue_i,

    // parking
    input  logic                 nack_i,
    input  logic [     IdxW-1:0] nack_idx_i,
    input  logic [   NumTrk-1:0] wake_i,
    input  logic [          9:0] now_i,
    input  logic [NumRegion-1:0] hold_i,
    output logic [   NumTrk-1:0] parked_o,

    output logic [NumTrk-1:0][RegionW-1:0] region_o
);

  typedef enum logic [2:0] {
    LocIdle   = 3'd0,
    LocList   = 3'd1,
    LocFlight = 3'd2,
    LocPark   = 3'd3,
    LocHeld   = 3'd4
  } loc_e;

  logic [NumTrk-1:0] need_q;
  loc_e loc_q[NumTrk];
  logic [9:0] park_time_q[NumTrk];
  logic [NumTrk-1:0][PartW-1:0] part_q;
  logic [NumTrk-1:0][RegionW-1:0] region_q;

  // ==========================================================================
  // Push into the lists
  // ==========================================================================
  logic [NumTrk-1:0] want;
  logic push_valid;
  logic [IdxW-1:0] push_idx;
  logic [PartW-1:0] push_part;

  // ==========================================================================
  // Fresh trackers bypass an empty list
  // ==========================================================================
  // A tracker that links with nothing to wait for is offered to the
  // dispatcher in its first clear cycle when its partition's list is empty.
  // It is kept out of the push pick in that cycle and pushed a cycle later
  // if it was not taken. It is kept out even when its list is not empty,
  // which keeps the list state off the push pick's request path.
  localparam int unsigned FreshStages = 3;

  logic [FreshStages-1:0] age_valid_q;
  logic [FreshStages-1:0][IdxW-1:0] age_idx_q;
  logic [FreshStages-1:0][PartW-1:0] age_part_q;
  logic fast_fresh;
  logic fast_valid;
  logic [IdxW-1:0] fast_idx;
  logic [PartW-1:0] fast_part;
  logic [NumPart-1:0] nonempty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q <= '0;
    end else begin
      age_valid_q <= {age_valid_q[FreshStages-2:0], alloc_i && alloc_need_i};
    end
  end

  always_ff @(posedge clk_i) begin
    age_idx_q  <= {age_idx_q[FreshStages-2:0], alloc_idx_i};
    age_part_q <= {age_part_q[FreshStages-2:0], alloc_part_i};
  end

  assign fast_idx   = age_idx_q[FreshStages-1];
  assign fast_part  = age_part_q[FreshStages-1];
  assign fast_fresh = age_valid_q[FreshStages-1] && fresh_i;
  assign fast_valid = fast_fresh && !nonempty_q[fast_part];

  logic [NumTrk-1:0] fast_sel;

  svr_hif_dec #(
      .N(NumTrk)
  ) u_fast_dec (
      .valid_i(fast_fresh),
      .idx_i  (fast_idx),
      .sel_o  (fast_sel)
  );

  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      want[t] = need_q[t] && (loc_q[t] == LocIdle) && clear_i[t] && !fast_sel[t];
    end
  end

  svr_hif_pick #(
      .N(NumTrk)
  ) u_push_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (want),
      .ack_i  (1'b1),
      .valid_o(push_valid),
      .idx_o  (push_idx)
  );

  assign push_part = part_q[push_idx];

  // ==========================================================================
  // Linked lists, one per partition
  // ==========================================================================
  logic [NumPart-1:0][IdxW-1:0] head_q;
  logic [NumPart-1:0][IdxW-1:0] tail_q;
  logic [IdxW-1:0] next_q[NumTrk];
  logic [IdxW-1:0] pop_idx;
  logic pop_single;
  logic push_append;

  logic pop_list;

  assign pop_list = pop_i && nonempty_q[pop_part_i];
  assign pop_idx = nonempty_q[pop_part_i] ? head_q[pop_part_i] : fast_idx;
  assign pop_single = head_q[pop_part_i] == tail_q[pop_part_i];
  assign push_append = nonempty_q[push_part] && !(pop_list && pop_part_i == push_part && pop_single);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
    end else begin
      if (pop_list) begin
        head_q[pop_part_i] <= next_q[pop_idx];
        if (pop_single) begin
          nonempty_q[pop_part_i] <= 1'b0;
        end
      end
      if (push_valid) begin
        tail_q[push_part]     <= push_idx;
        nonempty_q[push_part] <= 1'b1;
        if (!push_append) begin
          head_q[push_part] <= push_idx;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid && push_append) begin
      next_q[tail_q[push_part]] <= push_idx;
    end
  end

  // ==========================================================================
  // Tracker location
  // ==========================================================================
  logic [NumTrk-1:0] push_sel;
  logic [NumTrk-1:0] pop_sel;
  logic [NumTrk-1:0] held_sel;
  logic [NumTrk-1:0] nack_sel;
  logic [NumTrk-1:0] alloc_sel;

  svr_hif_dec #(
      .N(NumTrk)
  ) u_push_dec (
      .valid_i(push_valid),
      .idx_i  (push_idx),
      .sel_o  (push_sel)
  );

  svr_hif_dec #(
      .N(NumTrk)
  ) u_pop_dec (
      .valid_i(pop_i),
      .idx_i  (pop_idx),
      .sel_o  (pop_sel)
  );

  svr_hif_dec #(
      .N(NumTrk)
  ) u_held_dec (
      .valid_i(held_i),
      .idx_i  (held_idx_i),
      .sel_o  (held_sel)
  );

  svr_hif_dec #(
      .N(NumTrk)
  ) u_nack_dec (
      .valid_i(nack_i),
      .idx_i  (nack_idx_i),
      .sel_o  (nack_sel)
  );

  svr_hif_dec #(
      .N(NumTrk)
  ) u_alloc_dec (
      .valid_i(alloc_i),
      .idx_i  (alloc_idx_i),
      .sel_o  (alloc_sel)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        loc_q[t] <= LocIdle;
      end
    end else begin
      for (int unsigned t = 0; t < NumTrk; t++) begin
        case (loc_q[t])
          LocPark: begin
            if (wake_i[t] || park_time_q[t] == now_i) begin
              loc_q[t] <= LocIdle;
            end
          end
          LocHeld: begin
            if (!hold_i[region_q[t]]) begin
              loc_q[t] <= LocIdle;
            end
          end
          LocIdle, LocList, LocFlight: ;
          default: ;
        endcase
        if (push_sel[t]) begin
          loc_q[t] <= LocList;
        end
        if (pop_sel[t]) begin
          loc_q[t] <= LocFlight;
        end
        if (held_sel[t]) begin
          loc_q[t] <= LocHeld;
        end
        if (requeue_i[t]) begin
          loc_q[t] <= LocIdle;
        end
        if (nack_sel[t]) begin
          loc_q[t] <= wake_i[t] ? LocIdle : LocPark;
        end
        if (done_i[t]) begin
          need_q[t] <= 1'b0;
          loc_q[t]  <= LocIdle;
        end
        if (alloc_sel[t]) begin
          need_q[t] <= alloc_need_i;
          loc_q[t]  <= LocIdle;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (nack_i) begin
      park_time_q[nack_idx_i] <= now_i;
    end
    if (alloc_i) begin
      part_q[alloc_idx_i]   <= alloc_part_i;
      region_q[alloc_idx_i] <= alloc_region_i;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      nonempty_o[p] = nonempty_q[p] || (fast_valid && fast_part == PartW'(p));
      head_o[p]     = nonempty_q[p] ? head_q[p] : fast_idx;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      parked_o[t] = loc_q[t] == LocPark;
    end
  end

  assign region_o = region_q;

endmodule
