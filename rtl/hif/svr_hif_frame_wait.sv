// ============================================================================
// svr_hif_frame_wait.sv : age order of writes parked for a frame
// ============================================================================

module svr_hif_frame_wait
  import svr_pkg::*;
#(
    parameter  int unsigned NumTrk = 64,
    localparam int unsigned IdxW   = $clog2(NumTrk)
) (
    input logic clk_i,
    input logic rst_ni,

    // write NACKs and completions
    input logic                   nack_i,
    input logic      [  IdxW-1:0] nack_idx_i,
    input logic      [ PartW-1:0] nack_part_i,
    input svr_nack_e              nack_cause_i,
    input logic      [NumTrk-1:0] done_i,

    // wake sources and parked trackers
    input logic               mdc_wake_i,
    input logic [NumPart-1:0] frame_wake_i,
    input logic [ NumTrk-1:0] parked_i,

    // order
    output logic [ NumTrk-1:0] member_o,
    output logic [ NumTrk-1:0] head_o,
    output logic [NumPart-1:0] wait_o,
    output logic [ NumTrk-1:0] wake_o
);

  logic [ NumTrk-1:0]             member_q;
  logic [ NumTrk-1:0]             member_d;
  logic [ NumTrk-1:0]             head_q;
  logic [ NumTrk-1:0]             head_d;
  logic [NumPart-1:0]             wait_q;
  logic [NumPart-1:0]             wait_d;
  logic [ NumTrk-1:0][NumTrk-1:0] older_q;
  logic [ NumTrk-1:0][NumTrk-1:0] older_d;
  logic [ NumTrk-1:0][ PartW-1:0] part_q;
  logic [ NumTrk-1:0][ PartW-1:0] part_d;
  logic [NumPart-1:0]             pending_q;
  logic [NumPart-1:0]             pending_d;

  // ==========================================================================
  // Entry and exit
  // ==========================================================================
  // A write enters at its first NackFrame and stays through later NACKs for
  // a frame, an MSHR or the ring. It leaves when it completes, or when a
  // NACK shows that it now waits for a move instead of a frame. Completions
  // are registered first, because they arrive late in the cycle from the
  // scheduler's ready through svr_ldec.
  logic [ NumTrk-1:0]             done_q;
  logic [ NumTrk-1:0]             nack_sel;
  logic                           nack_frame;
  logic                           nack_move;
  logic [ NumTrk-1:0]             enter;
  logic [ NumTrk-1:0]             leave;
  logic [ NumTrk-1:0]             same_part;

  svr_hif_dec #(
      .N(NumTrk)
  ) u_nack_dec (
      .valid_i(nack_i),
      .idx_i  (nack_idx_i),
      .sel_o  (nack_sel)
  );

  assign nack_frame = nack_cause_i == NackFrame;
  assign nack_move  = nack_cause_i == NackMove || nack_cause_i == NackRepack;

  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      enter[t]     = nack_sel[t] && nack_frame && !member_q[t];
      leave[t]     = done_q[t] || (nack_sel[t] && nack_move);
      same_part[t] = part_q[t] == nack_part_i;
      part_d[t]    = enter[t] ? nack_part_i : part_q[t];
      member_d[t]  = enter[t] || (member_q[t] && !leave[t]);
    end
  end

  // ==========================================================================
  // Age matrix
  // ==========================================================================
  // older[t][j] is set while j entered ahead of t in t's partition. A write
  // is the head of its partition when no older member is left.
  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      for (int unsigned j = 0; j < NumTrk; j++) begin
        if (enter[t]) begin
          older_d[t][j] = member_q[j] && !leave[j] && same_part[j];
        end else begin
          older_d[t][j] = older_q[t][j] && !leave[j];
        end
      end
      head_d[t] = member_d[t] && !(|older_d[t]);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      wait_d[p] = 1'b0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        wait_d[p] = wait_d[p] || (member_d[t] && part_d[t] == PartW'(p));
      end
    end
  end

  // ==========================================================================
  // Head wake
  // ==========================================================================
  // A frame offer that rises for p, or a head of p that leaves, is kept
  // pending until the head of p is parked, so a wake that arrives while the
  // head is in flight is not lost.
  logic [NumPart-1:0] head_left;
  logic [NumPart-1:0] head_parked;

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      head_left[p]   = 1'b0;
      head_parked[p] = 1'b0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (head_q[t] && part_q[t] == PartW'(p)) begin
          head_left[p]   = head_left[p] || leave[t];
          head_parked[p] = head_parked[p] || parked_i[t];
        end
      end
      pending_d[p] = wait_d[p] &&
                     (frame_wake_i[p] || head_left[p] || (pending_q[p] && !head_parked[p]));
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      wake_o[t] = head_q[t] && (mdc_wake_i || (pending_q[part_q[t]] && parked_i[t]));
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q    <= '0;
      member_q  <= '0;
      head_q    <= '0;
      wait_q    <= '0;
      older_q   <= '0;
      pending_q <= '0;
    end else begin
      done_q    <= done_i;
      member_q  <= member_d;
      head_q    <= head_d;
      wait_q    <= wait_d;
      older_q   <= older_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  assign member_o = member_q;
  assign head_o   = head_q;
  assign wait_o   = wait_q;

endmodule
