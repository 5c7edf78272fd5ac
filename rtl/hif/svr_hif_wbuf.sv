// ============================================================================
// svr_hif_wbuf.sv : write buffer, merge buffer and B channel
// ============================================================================

module svr_hif_wbuf
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // allocation with the data beat
    input  logic                      alloc_i,
    input  logic      [   WrTrkW-1:0] alloc_idx_i,
    input  logic      [  HostIdW-1:0] alloc_id_i,
    input  logic                      alloc_first_i,
    input  logic      [          8:0] alloc_beats_i,
    input  svr_resp_e                 alloc_resp_i,
    input  logic      [HostDataW-1:0] alloc_data_i,
    input  logic      [HostStrbW-1:0] alloc_strb_i,
    output logic      [ NumWrTrk-1:0] partial_o,

    // line responses
    input logic                      wr_resp_valid_i,
    input logic      [   WrTrkW-1:0] wr_resp_idx_i,
    input svr_resp_e                 wr_resp_i,
    input logic                      merge_valid_i,
    input logic      [   WrTrkW-1:0] merge_idx_i,
    input svr_resp_e                 merge_resp_i,
    input logic      [HostDataW-1:0] merge_data_i,
    input logic                      decerr_i,
    input logic      [   WrTrkW-1:0] decerr_idx_i,

    // retirement from the hazard table
    input logic              ret_valid_i,
    input logic [WrTrkW-1:0] ret_idx_i,

    // buffer reads for dispatch
    input  logic                 rd_en_i,
    input  logic [   WrTrkW-1:0] rd_addr_i,
    output logic [HostDataW-1:0] rd_data_o,
    output logic [HostStrbW-1:0] rd_strb_o,
    output logic [HostDataW-1:0] rd_merge_o,

    // tracker release: retired lines and answered bursts
    output logic [1:0]             free_valid_o,
    output logic [1:0][WrTrkW-1:0] free_idx_o,

    // B channel
    output logic               b_valid_o,
    input  logic               b_ready_i,
    output logic [HostIdW-1:0] b_id_o,
    output logic [        1:0] b_resp_o
);

  localparam int unsigned NumId = 1 << HostIdW;

  // ==========================================================================
  // Buffers
  // ==========================================================================
  svr_ram_1r1w #(
      .Words(NumWrTrk),
      .Width(HostDataW + HostStrbW)
  ) u_wbuf_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o({rd_strb_o, rd_data_o}),
      .wr_en_i  (alloc_i),
      .wr_addr_i(alloc_idx_i),
      .wr_data_i({alloc_strb_i, alloc_data_i})
  );

  svr_ram_1r1w #(
      .Words(NumWrTrk),
      .Width(HostDataW)
  ) u_merge_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_merge_o),
      .wr_en_i  (merge_valid_i && merge_resp_i == RespOkay),
      .wr_addr_i(merge_idx_i),
      .wr_data_i(merge_data_i)
  );

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic [NumWrTrk-1:0] partial_q;
  logic [WrTrkW-1:0] owner_q[NumWrTrk];
  logic [NumWrTrk-1:0] is_owner_q;
  svr_resp_e resp_q[NumWrTrk];
  logic [WrTrkW-1:0] owner_cur_q;
  logic [WrTrkW-1:0] alloc_owner;

  assign alloc_owner = alloc_first_i ? alloc_idx_i : owner_cur_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      partial_q[alloc_idx_i] <= !(&alloc_strb_i);
      owner_q[alloc_idx_i]   <= alloc_owner;
      owner_cur_q            <= alloc_owner;
      resp_q[alloc_idx_i]    <= alloc_resp_i;
    end
    if (wr_resp_valid_i) begin
      resp_q[wr_resp_idx_i] <= wr_resp_i;
    end
    if (merge_valid_i && merge_resp_i != RespOkay) begin
      resp_q[merge_idx_i] <= merge_resp_i;
    end
    if (decerr_i) begin
      resp_q[decerr_idx_i] <= RespDecerr;
    end
  end

  assign partial_o = partial_q;

  // ==========================================================================
  // Burst state, held by the tracker of the first line
  // ==========================================================================
  logic [8:0] left_q[NumWrTrk];
  svr_resp_e bresp_q[NumWrTrk];
  logic [HostIdW-1:0] bid_q[NumWrTrk];
  logic [WrTrkW-1:0] ret_owner;
  svr_resp_e ret_resp;
  svr_resp_e merged_resp;

  assign ret_owner = owner_q[ret_idx_i];
  assign ret_resp  = resp_q[ret_idx_i];

  // DECERR over SLVERR over OKAY
  always_comb begin
    merged_resp = bresp_q[ret_owner];
    if (ret_resp == RespDecerr || (ret_resp == RespSlverr && merged_resp != RespDecerr)) begin
      merged_resp = ret_resp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && alloc_first_i) begin
      left_q[alloc_idx_i]  <= alloc_beats_i;
      bresp_q[alloc_idx_i] <= RespOkay;
      bid_q[alloc_idx_i]   <= alloc_id_i;
    end
    if (ret_valid_i) begin
      left_q[ret_owner]  <= left_q[ret_owner] - 1'b1;
      bresp_q[ret_owner] <= merged_resp;
    end
  end

  // ==========================================================================
  // Per-ID B order
  // ==========================================================================
  logic [NumWrTrk-1:0] head_q;
  logic [NumWrTrk-1:0] has_next_q;
  logic [NumWrTrk-1:0] done_q;
  logic [WrTrkW-1:0] next_q[NumWrTrk];
  logic [NumId-1:0] id_busy_q;
  logic [WrTrkW-1:0] id_tail_q[NumId];
  logic out_valid_q;
  logic stall;
  logic pick_valid;
  logic [WrTrkW-1:0] pick_idx;
  logic pop;
  logic [HostIdW-1:0] pop_id;
  logic link;
  logic link_head;

  assign stall = out_valid_q && !b_ready_i;

  svr_hif_pick #(
      .N(NumWrTrk)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (head_q & done_q),
      .ack_i  (!stall),
      .valid_o(pick_valid),
      .idx_o  (pick_idx)
  );

  assign pop = pick_valid && !stall;
  assign pop_id = bid_q[pick_idx];
  assign link = alloc_i && alloc_first_i;
  assign link_head = !id_busy_q[alloc_id_i]
      || (pop && pop_id == alloc_id_i && !has_next_q[pick_idx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      has_next_q <= '0;
      done_q     <= '0;
      is_owner_q <= '0;
      id_busy_q  <= '0;
    end else begin
      if (ret_valid_i && left_q[ret_owner] == 9'd1) begin
        done_q[ret_owner] <= 1'b1;
      end
      if (pop) begin
        done_q[pick_idx]     <= 1'b0;
        head_q[pick_idx]     <= 1'b0;
        is_owner_q[pick_idx] <= 1'b0;
        if (has_next_q[pick_idx]) begin
          head_q[next_q[pick_idx]] <= 1'b1;
        end else begin
          id_busy_q[pop_id] <= 1'b0;
        end
      end
      if (alloc_i) begin
        is_owner_q[alloc_idx_i] <= alloc_first_i;
        done_q[alloc_idx_i]     <= 1'b0;
      end
      if (link) begin
        id_busy_q[alloc_id_i]   <= 1'b1;
        head_q[alloc_idx_i]     <= link_head;
        has_next_q[alloc_idx_i] <= 1'b0;
        if (!link_head) begin
          has_next_q[id_tail_q[alloc_id_i]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link) begin
      id_tail_q[alloc_id_i] <= alloc_idx_i;
      if (!link_head) begin
        next_q[id_tail_q[alloc_id_i]] <= alloc_idx_i;
      end
    end
  end

  // ==========================================================================
  // B output
  // ==========================================================================
  logic [HostIdW-1:0] out_id_q;
  svr_resp_e out_resp_q;
  logic [WrTrkW-1:0] out_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!stall) begin
      out_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_id_q   <= pop_id;
      out_resp_q <= bresp_q[pick_idx];
      out_idx_q  <= pick_idx;
    end
  end

  assign b_valid_o = out_valid_q;
  assign b_id_o    = out_id_q;
  assign b_resp_o  = out_resp_q;

  // ==========================================================================
  // Releases
  // ==========================================================================
  // A retired line frees its tracker at once unless it holds its burst,
  // which is freed at the B handshake.
  assign free_valid_o[0] = ret_valid_i && !is_owner_q[ret_idx_i];
  assign free_idx_o[0]   = ret_idx_i;
  assign free_valid_o[1] = out_valid_q && b_ready_i;
  assign free_idx_o[1]   = out_idx_q;

endmodule
