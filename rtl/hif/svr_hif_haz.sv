// ============================================================================
// svr_hif_haz.sv : same-line hazard table
// ============================================================================

module svr_hif_haz
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ordering events, a read and a write per cycle
    input logic                 ord_rd_valid_i,
    input logic [   RdTrkW-1:0] ord_rd_idx_i,
    input logic [HostLineW-1:0] ord_rd_line_i,
    input logic                 ord_rd_err_i,
    input logic                 ord_wr_valid_i,
    input logic [   WrTrkW-1:0] ord_wr_idx_i,
    input logic [HostLineW-1:0] ord_wr_line_i,
    input logic                 ord_wr_err_i,

    // completions
    input logic [NumRdTrk-1:0] comp_rd_i,
    input logic [NumWrTrk-1:0] comp_wr_i,

    // dispatch permission and retirement
    output logic [NumRdTrk-1:0] rd_clear_o,
    output logic [NumWrTrk-1:0] wr_clear_o,
    output logic                rd_ret_valid_o,
    output logic [  RdTrkW-1:0] rd_ret_idx_o,
    output logic                wr_ret_valid_o,
    output logic [  WrTrkW-1:0] wr_ret_idx_o,

    output logic [NumRdTrk-1:0][HostLineW-1:0] rd_line_o,
    output logic [NumWrTrk-1:0][HostLineW-1:0] wr_line_o,

    // the operation ordered three cycles ago linked with nothing to wait for
    output logic rd_fresh_o,
    output logic wr_fresh_o
);

  // Previous-operation pointer: class bit above the tracker index
  localparam int unsigned PrevW = RdTrkW + 1;

  // ==========================================================================
  // Table state
  // ==========================================================================
  // An entry is live (hv) from ordering until it retires. An operation
  // retires once complete and once its previous operation on the line has
  // retired, so retirement runs in order along each line and a write that
  // waits for its previous operation waits for every older one.
  logic [NumRdTrk-1:0] rd_hv_q;
  logic [NumRdTrk-1:0] rd_linked_q;
  logic [NumRdTrk-1:0] rd_comp_q;
  logic [NumRdTrk-1:0] rd_tail_q;
  logic [NumRdTrk-1:0] rd_prev_valid_q;
  logic [NumRdTrk-1:0] rd_pw_valid_q;
  logic [NumRdTrk-1:0][PrevW-1:0] rd_prev_q;
  logic [NumRdTrk-1:0][WrTrkW-1:0] rd_pw_q;
  logic [NumRdTrk-1:0][HostLineW-1:0] rd_line_q;

  logic [NumWrTrk-1:0] wr_hv_q;
  logic [NumWrTrk-1:0] wr_linked_q;
  logic [NumWrTrk-1:0] wr_comp_q;
  logic [NumWrTrk-1:0] wr_tail_q;
  logic [NumWrTrk-1:0] wr_prev_valid_q;
  logic [NumWrTrk-1:0][PrevW-1:0] wr_prev_q;
  logic [NumWrTrk-1:0][HostLineW-1:0] wr_line_q;

  // ==========================================================================
  // Retire select
  // ==========================================================================
  logic [NumRdTrk-1:0] rd_ret_req;
  logic [NumWrTrk-1:0] wr_ret_req;
  logic rd_ret_valid;
  logic [RdTrkW-1:0] rd_ret_idx;
  logic wr_ret_valid;
  logic [WrTrkW-1:0] wr_ret_idx;
  logic [PrevW-1:0] rd_ret_ptr;
  logic [PrevW-1:0] wr_ret_ptr;

  assign rd_ret_req = rd_hv_q & rd_comp_q & rd_linked_q & ~rd_prev_valid_q;
  assign wr_ret_req = wr_hv_q & wr_comp_q & wr_linked_q & ~wr_prev_valid_q;

  svr_hif_pick #(
      .N(NumRdTrk)
  ) u_rd_ret_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_ret_req),
      .ack_i  (1'b1),
      .valid_o(rd_ret_valid),
      .idx_o  (rd_ret_idx)
  );

  svr_hif_pick #(
      .N(NumWrTrk)
  ) u_wr_ret_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wr_ret_req),
      .ack_i  (1'b1),
      .valid_o(wr_ret_valid),
      .idx_o  (wr_ret_idx)
  );

  assign rd_ret_ptr = {1'b0, rd_ret_idx};
  assign wr_ret_ptr = {1'b1, RdTrkW'(wr_ret_idx)};

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  logic h1_rd_valid_q;
  logic [RdTrkW-1:0] h1_rd_idx_q;
  logic [HostLineW-1:0] h1_rd_line_q;
  logic h1_rd_err_q;
  logic h1_wr_valid_q;
  logic [WrTrkW-1:0] h1_wr_idx_q;
  logic [HostLineW-1:0] h1_wr_line_q;
  logic h1_wr_err_q;

  logic h2_rd_valid_q;
  logic [RdTrkW-1:0] h2_rd_idx_q;
  logic [HostLineW-1:0] h2_rd_line_q;
  logic h2_rd_err_q;
  logic h2_wr_valid_q;
  logic [WrTrkW-1:0] h2_wr_idx_q;
  logic [HostLineW-1:0] h2_wr_line_q;
  logic h2_wr_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_rd_valid_q <= 1'b0;
      h1_wr_valid_q <= 1'b0;
      h2_rd_valid_q <= 1'b0;
      h2_wr_valid_q <= 1'b0;
    end else begin
      h1_rd_valid_q <= ord_rd_valid_i;
      h1_wr_valid_q <= ord_wr_valid_i;
      h2_rd_valid_q <= h1_rd_valid_q;
      h2_wr_valid_q <= h1_wr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    h1_rd_idx_q  <= ord_rd_idx_i;
    h1_rd_line_q <= ord_rd_line_i;
    h1_rd_err_q  <= ord_rd_err_i;
    h1_wr_idx_q  <= ord_wr_idx_i;
    h1_wr_line_q <= ord_wr_line_i;
    h1_wr_err_q  <= ord_wr_err_i;
    h2_rd_idx_q  <= h1_rd_idx_q;
    h2_rd_line_q <= h1_rd_line_q;
    h2_rd_err_q  <= h1_rd_err_q;
    h2_wr_idx_q  <= h1_wr_idx_q;
    h2_wr_line_q <= h1_wr_line_q;
    h2_wr_err_q  <= h1_wr_err_q;
  end

  // Table tails against the lines in the compare stage. Operations linking
  // in this same cycle are not tails yet and are matched by the bypass flags.
  logic [NumRdTrk-1:0] rd_match_rd;
  logic [NumWrTrk-1:0] rd_match_wr;
  logic [NumRdTrk-1:0] wr_match_rd;
  logic [NumWrTrk-1:0] wr_match_wr;
  logic h2_rd_live;
  logic h2_wr_live;

  always_comb begin
    for (int unsigned t = 0; t < NumRdTrk; t++) begin
      rd_match_rd[t] = rd_tail_q[t] && (rd_line_q[t] == h1_rd_line_q);
      wr_match_rd[t] = rd_tail_q[t] && (rd_line_q[t] == h1_wr_line_q);
    end
    for (int unsigned t = 0; t < NumWrTrk; t++) begin
      rd_match_wr[t] = wr_tail_q[t] && (wr_line_q[t] == h1_rd_line_q);
      wr_match_wr[t] = wr_tail_q[t] && (wr_line_q[t] == h1_wr_line_q);
    end
  end

  assign h2_rd_live = h2_rd_valid_q && !h2_rd_err_q;
  assign h2_wr_live = h2_wr_valid_q && !h2_wr_err_q;

  // link-stage registers
  logic [NumRdTrk-1:0] l_rd_match_rd_q;
  logic [NumWrTrk-1:0] l_rd_match_wr_q;
  logic [NumRdTrk-1:0] l_wr_match_rd_q;
  logic [NumWrTrk-1:0] l_wr_match_wr_q;
  logic l_rd_byp_rd_q;
  logic l_rd_byp_wr_q;
  logic l_wr_byp_rd_q;
  logic l_wr_byp_wr_q;
  logic l_wr_pair_q;
  logic [RdTrkW-1:0] l_byp_rd_idx_q;
  logic [WrTrkW-1:0] l_byp_wr_idx_q;

  always_ff @(posedge clk_i) begin
    l_rd_match_rd_q <= rd_match_rd;
    l_rd_match_wr_q <= rd_match_wr;
    l_wr_match_rd_q <= wr_match_rd;
    l_wr_match_wr_q <= wr_match_wr;
    l_rd_byp_rd_q   <= h2_rd_live && (h2_rd_line_q == h1_rd_line_q);
    l_rd_byp_wr_q   <= h2_wr_live && (h2_wr_line_q == h1_rd_line_q);
    l_wr_byp_rd_q   <= h2_rd_live && (h2_rd_line_q == h1_wr_line_q);
    l_wr_byp_wr_q   <= h2_wr_live && (h2_wr_line_q == h1_wr_line_q);
    l_wr_pair_q     <= h1_rd_valid_q && !h1_rd_err_q && (h1_rd_line_q == h1_wr_line_q);
    l_byp_rd_idx_q  <= h2_rd_idx_q;
    l_byp_wr_idx_q  <= h2_wr_idx_q;
  end

  // ==========================================================================
  // Link stage
  // ==========================================================================
  // A matched tail that has already retired is dropped. The youngest
  // candidate wins: same-cycle read (for the write), then the previous
  // cycle's write, then its read, then the table. A tail that retires in
  // this very cycle is still linked, and the retire broadcast is repeated
  // one cycle later to release the new link, which keeps the retire select
  // off this path.
  logic [NumRdTrk-1:0] rd_live_tail;
  logic [NumWrTrk-1:0] wr_live_tail;
  logic rd_ret_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // class bits are constant, kept for the checkers
  logic [PrevW-1:0] rd_ret_ptr_q;
  logic wr_ret_valid_q;
  logic [PrevW-1:0] wr_ret_ptr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WrTrkW-1:0] wr_ret_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ret_valid_q <= 1'b0;
      wr_ret_valid_q <= 1'b0;
    end else begin
      rd_ret_valid_q <= rd_ret_valid;
      wr_ret_valid_q <= wr_ret_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_ret_ptr_q <= rd_ret_ptr;
    wr_ret_ptr_q <= wr_ret_ptr;
    wr_ret_idx_q <= wr_ret_idx;
  end

  assign rd_live_tail = rd_hv_q;
  assign wr_live_tail = wr_hv_q;

  logic rd_tab_rd_valid;
  logic [RdTrkW-1:0] rd_tab_rd_idx;
  logic rd_tab_wr_valid;
  logic [WrTrkW-1:0] rd_tab_wr_idx;
  logic wr_tab_rd_valid;
  logic [RdTrkW-1:0] wr_tab_rd_idx;
  logic wr_tab_wr_valid;
  logic [WrTrkW-1:0] wr_tab_wr_idx;

  svr_hif_ffs #(
      .N(NumRdTrk)
  ) u_rd_tab_rd (
      .req_i  (l_rd_match_rd_q & rd_live_tail),
      .valid_o(rd_tab_rd_valid),
      .idx_o  (rd_tab_rd_idx)
  );

  svr_hif_ffs #(
      .N(NumWrTrk)
  ) u_rd_tab_wr (
      .req_i  (l_rd_match_wr_q & wr_live_tail),
      .valid_o(rd_tab_wr_valid),
      .idx_o  (rd_tab_wr_idx)
  );

  svr_hif_ffs #(
      .N(NumRdTrk)
  ) u_wr_tab_rd (
      .req_i  (l_wr_match_rd_q & rd_live_tail),
      .valid_o(wr_tab_rd_valid),
      .idx_o  (wr_tab_rd_idx)
  );

  svr_hif_ffs #(
      .N(NumWrTrk)
  ) u_wr_tab_wr (
      .req_i  (l_wr_match_wr_q & wr_live_tail),
      .valid_o(wr_tab_wr_valid),
      .idx_o  (wr_tab_wr_idx)
  );

  logic rd_link;
  logic rd_has_prev;
  logic [PrevW-1:0] rd_prev;
  logic rd_pw_valid;
  logic [WrTrkW-1:0] rd_pw;
  logic wr_link;
  logic wr_has_prev;
  logic [PrevW-1:0] wr_prev;

  assign rd_link = h2_rd_live;
  assign wr_link = h2_wr_live;

  always_comb begin
    rd_has_prev = 1'b1;
    if (l_rd_byp_wr_q) begin
      rd_prev = {1'b1, RdTrkW'(l_byp_wr_idx_q)};
    end else if (l_rd_byp_rd_q) begin
      rd_prev = {1'b0, l_byp_rd_idx_q};
    end else if (rd_tab_wr_valid) begin
      rd_prev = {1'b1, RdTrkW'(rd_tab_wr_idx)};
    end else begin
      rd_prev     = {1'b0, rd_tab_rd_idx};
      rd_has_prev = rd_tab_rd_valid;
    end
  end

  // The youngest older write of a read: its previous operation if that is a
  // write, else the one its previous read waits for
  always_comb begin
    if (!rd_has_prev) begin
      rd_pw       = '0;
      rd_pw_valid = 1'b0;
    end else if (rd_prev[PrevW-1]) begin
      rd_pw       = WrTrkW'(rd_prev);
      rd_pw_valid = 1'b1;
    end else begin
      rd_pw = rd_pw_q[RdTrkW'(rd_prev)];
      // The copied pointer may still wait for last cycle's repeated
      // broadcast, so that broadcast is applied to the copy as well.
      rd_pw_valid = rd_pw_valid_q[RdTrkW'(rd_prev)]
                 && !(wr_ret_valid_q && wr_ret_idx_q == rd_pw_q[RdTrkW'(rd_prev)]);
    end
  end

  always_comb begin
    wr_has_prev = 1'b1;
    if (l_wr_pair_q) begin
      wr_prev = {1'b0, h2_rd_idx_q};
    end else if (l_wr_byp_wr_q) begin
      wr_prev = {1'b1, RdTrkW'(l_byp_wr_idx_q)};
    end else if (l_wr_byp_rd_q) begin
      wr_prev = {1'b0, l_byp_rd_idx_q};
    end else if (wr_tab_wr_valid) begin
      wr_prev = {1'b1, RdTrkW'(wr_tab_wr_idx)};
    end else begin
      wr_prev     = {1'b0, wr_tab_rd_idx};
      wr_has_prev = wr_tab_rd_valid;
    end
  end

  // ==========================================================================
  // Retire broadcasts seen by a previous-operation pointer
  // ==========================================================================
  // The class bit of the pointer picks the read or the write broadcast, so
  // each entry compares its index against two broadcasts, the current one
  // and last cycle's repeat, rather than against all four.
  function automatic logic prev_retires(logic [PrevW-1:0] ptr);
    logic now_valid;
    logic [RdTrkW-1:0] now_idx;
    logic rep_valid;
    logic [RdTrkW-1:0] rep_idx;
    now_valid = ptr[PrevW-1] ? wr_ret_valid : rd_ret_valid;
    now_idx   = ptr[PrevW-1] ? RdTrkW'(wr_ret_idx) : rd_ret_idx;
    rep_valid = ptr[PrevW-1] ? wr_ret_valid_q : rd_ret_valid_q;
    rep_idx   = ptr[PrevW-1] ? wr_ret_ptr_q[RdTrkW-1:0] : rd_ret_ptr_q[RdTrkW-1:0];
    return (now_valid && ptr[RdTrkW-1:0] == now_idx) || (rep_valid && ptr[RdTrkW-1:0] == rep_idx);
  endfunction

  // ==========================================================================
  // Read entries
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hv_q         <= '0;
      rd_linked_q     <= '0;
      rd_comp_q       <= '0;
      rd_tail_q       <= '0;
      rd_prev_valid_q <= '0;
      rd_pw_valid_q   <= '0;
    end else begin
      for (int unsigned t = 0; t < NumRdTrk; t++) begin
        // retire broadcasts
        if (rd_prev_valid_q[t] && prev_retires(rd_prev_q[t])) begin
          rd_prev_valid_q[t] <= 1'b0;
        end
        if (rd_pw_valid_q[t] && ((wr_ret_valid && rd_pw_q[t] == wr_ret_idx)
            || (wr_ret_valid_q && rd_pw_q[t] == wr_ret_idx_q))) begin
          rd_pw_valid_q[t] <= 1'b0;
        end
        if (comp_rd_i[t]) begin
          rd_comp_q[t] <= 1'b1;
        end
        if (rd_ret_valid && rd_ret_idx == RdTrkW'(t)) begin
          rd_hv_q[t]   <= 1'b0;
          rd_tail_q[t] <= 1'b0;
        end
      end

      // link
      if (rd_link) begin
        rd_linked_q[h2_rd_idx_q]     <= 1'b1;
        rd_tail_q[h2_rd_idx_q]       <= 1'b1;
        rd_prev_valid_q[h2_rd_idx_q] <= rd_has_prev;
        rd_pw_valid_q[h2_rd_idx_q]   <= rd_pw_valid;
      end
      if (rd_link && rd_has_prev && !rd_prev[PrevW-1]) begin
        rd_tail_q[RdTrkW'(rd_prev)] <= 1'b0;
      end
      if (wr_link && wr_has_prev && !wr_prev[PrevW-1]) begin
        rd_tail_q[RdTrkW'(wr_prev)] <= 1'b0;
      end

      // order
      if (ord_rd_valid_i) begin
        rd_hv_q[ord_rd_idx_i]         <= 1'b1;
        rd_linked_q[ord_rd_idx_i]     <= ord_rd_err_i;
        rd_comp_q[ord_rd_idx_i]       <= ord_rd_err_i;
        rd_tail_q[ord_rd_idx_i]       <= 1'b0;
        rd_prev_valid_q[ord_rd_idx_i] <= 1'b0;
        rd_pw_valid_q[ord_rd_idx_i]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_link) begin
      rd_prev_q[h2_rd_idx_q] <= rd_prev;
      rd_pw_q[h2_rd_idx_q]   <= rd_pw;
    end
    if (ord_rd_valid_i) begin
      rd_line_q[ord_rd_idx_i] <= ord_rd_line_i;
    end
  end

  // ==========================================================================
  // Write entries
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hv_q         <= '0;
      wr_linked_q     <= '0;
      wr_comp_q       <= '0;
      wr_tail_q       <= '0;
      wr_prev_valid_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumWrTrk; t++) begin
        if (wr_prev_valid_q[t] && prev_retires(wr_prev_q[t])) begin
          wr_prev_valid_q[t] <= 1'b0;
        end
        if (comp_wr_i[t]) begin
          wr_comp_q[t] <= 1'b1;
        end
        if (wr_ret_valid && wr_ret_idx == WrTrkW'(t)) begin
          wr_hv_q[t]   <= 1'b0;
          wr_tail_q[t] <= 1'b0;
        end
      end

      if (wr_link) begin
        wr_linked_q[h2_wr_idx_q]     <= 1'b1;
        wr_tail_q[h2_wr_idx_q]       <= 1'b1;
        wr_prev_valid_q[h2_wr_idx_q] <= wr_has_prev;
      end
      if (rd_link && rd_has_prev && rd_prev[PrevW-1]) begin
        wr_tail_q[WrTrkW'(rd_prev)] <= 1'b0;
      end
      if (wr_link && wr_has_prev && wr_prev[PrevW-1]) begin
        wr_tail_q[WrTrkW'(wr_prev)] <= 1'b0;
      end

      if (ord_wr_valid_i) begin
        wr_hv_q[ord_wr_idx_i]         <= 1'b1;
        wr_linked_q[ord_wr_idx_i]     <= ord_wr_err_i;
        wr_comp_q[ord_wr_idx_i]       <= ord_wr_err_i;
        wr_tail_q[ord_wr_idx_i]       <= 1'b0;
        wr_prev_valid_q[ord_wr_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_link) begin
      wr_prev_q[h2_wr_idx_q] <= wr_prev;
    end
    if (ord_wr_valid_i) begin
      wr_line_q[ord_wr_idx_i] <= ord_wr_line_i;
    end
  end

  // ==========================================================================
  // Fresh clearance
  // ==========================================================================
  logic rd_fresh_q;
  logic wr_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fresh_q <= 1'b0;
      wr_fresh_q <= 1'b0;
    end else begin
      rd_fresh_q <= rd_link && !rd_pw_valid;
      wr_fresh_q <= wr_link && !wr_has_prev;
    end
  end

  assign rd_fresh_o     = rd_fresh_q;
  assign wr_fresh_o     = wr_fresh_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rd_clear_o     = rd_linked_q & ~rd_pw_valid_q;
  assign wr_clear_o     = wr_linked_q & ~wr_prev_valid_q;
  assign rd_ret_valid_o = rd_ret_valid;
  assign rd_ret_idx_o   = rd_ret_idx;
  assign wr_ret_valid_o = wr_ret_valid;
  assign wr_ret_idx_o   = wr_ret_idx;
  assign rd_line_o      = rd_line_q;
  assign wr_line_o      = wr_line_q;

endmodule
