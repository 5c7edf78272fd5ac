// ============================================================================
// svr_msch_enq.sv : client acceptance, address compare and hazard commit
// ============================================================================

module svr_msch_enq
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [ BitPosW-1:0] bank_lsb_i,
    input logic [ BitPosW-1:0] row_lsb_i,
    input logic [RowBitsW-1:0] row_bits_i,

    // clients
    input  logic       [NumClient-1:0] valid_i,
    output logic       [NumClient-1:0] ready_o,
    input  svr_dreq_t  [NumClient-1:0] req_i,
    input  svr_wdata_t [NumClient-1:0] wdata_i,

    // allocation
    input  logic [NumRdAlloc-1:0]             rd_avail_i,
    input  logic [NumRdAlloc-1:0]             rd_avail_next_i,
    input  logic [NumRdAlloc-1:0][RdIdxW-1:0] rd_alloc_idx_i,
    output logic [NumRdAlloc-1:0]             rd_take_o,
    input  logic [ NumClient-1:0]             wr_avail_i,
    input  logic [ NumClient-1:0]             wr_avail_next_i,
    input  logic [ NumClient-1:0][WrIdxW-1:0] wr_alloc_idx_i,
    output logic [ NumClient-1:0]             wr_take_o,
    input  logic [    NumEng-1:0]             post_room_i,
    input  logic [    NumEng-1:0]             post_room_next_i,
    output logic [    NumEng-1:0]             post_accept_o,

    // stage E1 address compare
    output logic            [  NumPort-1:0][MemLineW-1:0] cmp_line_o,
    input  logic            [  NumPort-1:0][RdqDepth-1:0] rd_match_i,
    input  logic            [  NumPort-1:0][WrqDepth-1:0] wr_match_i,
    input  logic            [NumClient-1:0]               rsv_yield_i,
    input  logic                                          mresp_room_i,
    output svr_msch_wline_t [NumClient-1:0]               e0_wline_o,
    input  logic            [  NumPort-1:0][  NumEng-1:0] post_match_i,

    // queue state seen in stage E2
    input logic [RdqDepth-1:0]               rd_valid_i,
    input logic [RdqDepth-1:0]               rd_blk_i,
    input logic                              rd_done_i,
    input logic [  RdIdxW-1:0]               rd_done_idx_i,
    input logic [WrqDepth-1:0]               wr_valid_i,
    input logic [WrqDepth-1:0]               wr_issued_i,
    input logic [WrqDepth-1:0]               wr_host_i,
    input logic [WrqDepth-1:0]               wr_urgent_i,
    input logic [WrqDepth-1:0]               wr_old_i,
    input logic [WrqDepth-1:0]               wr_fwd_zero_i,
    input logic [WrqDepth-1:0]               wr_cov_lo_i,
    input logic [WrqDepth-1:0]               wr_cov_hi_i,
    input logic                              wr_free_i,
    input logic [  WrIdxW-1:0]               wr_free_idx_i,
    input logic [WrqDepth-1:0]               wr_post_i,
    input logic [WrqDepth-1:0][    EngW-1:0] wr_eng_i,
    input logic                              wr_post_free_i,
    input logic [  WrIdxW-1:0]               wr_post_free_idx_i,
    input logic [  NumEng-1:0][PostPtrW-1:0] post_mark_i,
    input logic [ NumBank-1:0]               row_open_i,
    input logic [ NumBank-1:0][ RowKeyW-1:0] row_i,
    input logic [ NumBank-1:0]               row_capped_i,

    // stage E2 commit, one per port
    output svr_msch_rd_cmt_t [  NumPort-1:0]               rd_cmt_o,
    output logic             [  NumPort-1:0]               claim_valid_o,
    output logic             [  NumPort-1:0][RdqDepth-1:0] claim_vec_o,
    output logic             [  NumPort-1:0][  WrIdxW-1:0] claim_widx_o,
    output svr_msch_wr_cmt_t [  NumPort-1:0]               wr_cmt_o,
    output svr_msch_wline_t                                wr_cmt_wline_o,
    output logic             [NumClient-1:0]               merge_rsv_o,
    output logic             [  NumPort-1:0]               urgent_set_o,
    output logic             [  NumPort-1:0]               fwd_inc_o,
    output logic             [ WrqDepth-1:0]               fwd_hold_o,
    output logic             [  NumPort-1:0][  WrIdxW-1:0] rd_widx_o,
    output logic             [   WrIdxW-1:0]               mresp_look_idx_o,
    output logic                                           credit_o,
    output logic             [    PartW-1:0]               credit_part_o
);

  localparam int unsigned CntW = RdIdxW + 1;
  localparam int unsigned ClientW = $clog2(NumClient);

  // ==========================================================================
  // Stage E0: acceptance
  // ==========================================================================
  // Reads wait only for an entry of their own client, and a copy read only
  // for an entry of its engine's lane. A host write always finds one because
  // it holds a credit, which the checker asserts. A destination write also
  // waits while its engine has EngPostMax writes open.
  logic [NumClient-1:0]             can;
  logic [NumClient-1:0]             can_next;
  logic [NumClient-1:0]             lane_next;
  logic [NumClient-1:0]             post;
  logic [NumClient-1:0][  EngW-1:0] post_eng;
  logic [NumClient-1:0][RdIdxW-1:0] e0_rd_idx;
  logic [NumClient-1:0]             accept;
  logic [NumClient-1:0]             ready_q;

  always_comb begin
    for (int c = 0; c < NumClient; c++) begin
      int unsigned range;
      logic        wr_ok;
      range        = rd_alloc_of(c, req_i[c].tag);
      post[c]      = posted(c, req_i[c].write, req_i[c].tag.src);
      post_eng[c]  = post[c] ? tag_eng(req_i[c].tag) : '0;
      wr_ok        = wr_avail_i[c] && (!post[c] || post_room_i[post_eng[c]]);
      can[c]       = req_i[c].write ? wr_ok : rd_avail_i[range];
      e0_rd_idx[c] = rd_alloc_idx_i[range];
    end
  end

  // the same in the next cycle, for a request held unchanged
  always_comb begin
    for (int c = 0; c < NumClient; c++) begin
      logic wr_ok_next;
      wr_ok_next  = wr_avail_next_i[c] && (!post[c] || post_room_next_i[post_eng[c]]);
      can_next[c] = req_i[c].write ? wr_ok_next : rd_avail_next_i[rd_alloc_of(c, req_i[c].tag)];
    end
  end

  // Entries of every type that a lane sends, free in the next cycle. The
  // ldec lane counts its host reads only, because its writes hold credits
  // and its copy reads their engine's lane.
  always_comb begin
    lane_next[ClientHost] = rd_avail_next_i[ClientHost];
    for (int c = 1; c < NumClient; c++) begin
      lane_next[c] = wr_avail_next_i[c] && (RdSize[c] == 0 || rd_avail_next_i[c]);
      for (int e = 0; e < NumEng; e++) begin
        if (lane_posts(c, e)) begin
          lane_next[c] &= post_room_next_i[e];
        end
      end
    end
  end

  // The clients other than the host share the second port, which is owned
  // by one of them at a time. The owner is chosen a cycle ahead among the
  // clients left waiting with their own resources free, and otherwise stays,
  // so a client that streams alone keeps the port. A waiting request stays
  // valid and its resources only grow until it is taken, so the new owner
  // is accepted at once.
  logic [NumShared-1:0] shared_wait;
  /* verilator lint_off UNUSEDSIGNAL */  // the owner keeps the index
  logic [NumShared-1:0] shared_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  SharedW-1:0] shared_gnt_idx;
  logic                 shared_gnt_valid;
  logic [  SharedW-1:0] owner_next;
  logic [  SharedW-1:0] owner_q;

  svr_rr_arb #(
      .N(NumShared)
  ) u_shared_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (shared_wait),
      .ack_i      (1'b1),
      .gnt_o      (shared_gnt),
      .gnt_idx_o  (shared_gnt_idx),
      .gnt_valid_o(shared_gnt_valid)
  );

  assign owner_next = shared_gnt_valid ? shared_gnt_idx : owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner_next;
    end
  end

  always_comb begin
    rd_take_o     = '0;
    post_accept_o = '0;
    for (int c = 0; c < NumClient; c++) begin
      accept[c]    = valid_i[c] && ready_q[c];
      wr_take_o[c] = accept[c] && req_i[c].write;
      if (accept[c] && !req_i[c].write) begin
        rd_take_o[rd_alloc_of(c, req_i[c].tag)] = 1'b1;
      end
      if (accept[c] && post[c]) begin
        post_accept_o[post_eng[c]] = 1'b1;
      end
    end
    for (int k = 0; k < NumShared; k++) begin
      shared_wait[k] = valid_i[k+1] && can[k+1] && !accept[k+1];
    end
  end

  // Ready is a flop, so no client input reaches it in the same cycle. A
  // refused request is held unchanged, so the next cycle's ready looks at
  // the entries of its own type. Any other next request may be of every
  // type that its lane sends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q[ClientHost] <= valid_i[ClientHost] && !accept[ClientHost]
          ? can_next[ClientHost] : lane_next[ClientHost];
      for (int c = 1; c < NumClient; c++) begin
        ready_q[c] <= owner_next == SharedW'(c - 1)
            && (valid_i[c] && !accept[c] ? can_next[c] : lane_next[c]);
      end
    end
  end

  assign ready_o = ready_q;

  // Only the host port carries its line to stage E3, where it may merge.
  // The other clients store their line at acceptance.
  always_comb begin
    for (int c = 0; c < NumClient; c++) begin
      e0_wline_o[c] = wline_of(req_i[c].narrow, wdata_i[c]);
    end
  end

  function automatic svr_msch_wline_t wline_of(input logic narrow, input svr_wdata_t wdata);
    svr_msch_wline_t wline;
    wline.data = wdata.data;
    wline.strb = wdata.strb;
    if (narrow) begin
      wline.strb[MemStrbW-1:MemStrbW/2] = '0;
    end
    return wline;
  endfunction

  // request of each port
  logic      [NumPort-1:0]              e0_valid;
  logic      [NumPort-1:0][ClientW-1:0] e0_client;
  svr_dreq_t [NumPort-1:0]              e0_req;
  logic      [NumPort-1:0][        1:0] e0_cov;
  logic      [NumPort-1:0][ RdIdxW-1:0] e0_port_rd_idx;
  logic      [NumPort-1:0][ WrIdxW-1:0] e0_port_wr_idx;

  always_comb begin
    int unsigned other;
    other                     = int'(owner_q) + 1;
    e0_valid[PortHost]        = accept[ClientHost];
    e0_client[PortHost]       = ClientW'(ClientHost);
    e0_req[PortHost]          = req_i[ClientHost];
    e0_port_rd_idx[PortHost]  = e0_rd_idx[ClientHost];
    e0_port_wr_idx[PortHost]  = wr_alloc_idx_i[ClientHost];
    e0_valid[PortOther]       = accept[other];
    e0_client[PortOther]      = ClientW'(other);
    e0_req[PortOther]         = req_i[other];
    e0_port_rd_idx[PortOther] = e0_rd_idx[other];
    e0_port_wr_idx[PortOther] = wr_alloc_idx_i[other];
    for (int p = 0; p < NumPort; p++) begin
      logic [MemStrbW-1:0] strb;
      strb      = p == PortHost ? e0_wline_o[ClientHost].strb : e0_wline_o[other].strb;
      e0_cov[p] = {&strb[MemStrbW-1:MemStrbW/2] && !e0_req[p].narrow, &strb[MemStrbW/2-1:0]};
    end
  end

  // ==========================================================================
  // Stage E1: compare
  // ==========================================================================
  logic            [NumPort-1:0]               e1_valid_q;
  logic            [NumPort-1:0][ ClientW-1:0] e1_client_q;
  svr_dreq_t       [NumPort-1:0]               e1_req_q;
  svr_msch_wline_t                             e1_wline_q;
  logic            [NumPort-1:0][         1:0] e1_cov_q;
  logic            [NumPort-1:0][  RdIdxW-1:0] e1_rd_idx_q;
  logic            [NumPort-1:0][  WrIdxW-1:0] e1_wr_idx_q;
  logic            [NumPort-1:0][   BankW-1:0] e1_bank;
  logic            [NumPort-1:0][ RowKeyW-1:0] e1_row;
  logic            [NumPort-1:0][ NumPort-1:0] e1_prev_match;
  logic            [NumPort-1:0][ NumPort-1:0] e1_same_match;

  logic            [NumPort-1:0]               e2_valid_q;
  logic            [NumPort-1:0][ ClientW-1:0] e2_client_q;
  svr_dreq_t       [NumPort-1:0]               e2_req_q;
  svr_msch_wline_t                             e2_wline_q;
  logic            [NumPort-1:0][         1:0] e2_cov_q;
  logic            [NumPort-1:0]               e2_first_q;
  logic            [NumPort-1:0][  RdIdxW-1:0] e2_rd_idx_q;
  logic            [NumPort-1:0][  WrIdxW-1:0] e2_wr_idx_q;
  logic            [NumPort-1:0][   BankW-1:0] e2_bank_q;
  logic            [NumPort-1:0][ RowKeyW-1:0] e2_row_q;
  logic            [NumPort-1:0][RdqDepth-1:0] e2_rd_match_q;
  logic            [NumPort-1:0]               e2_newest_q;
  logic            [NumPort-1:0][  WrIdxW-1:0] e2_newest_idx_q;
  logic            [NumPort-1:0][ NumPort-1:0] e2_prev_match_q;
  logic            [NumPort-1:0][ NumPort-1:0] e2_same_match_q;
  logic            [NumPort-1:0][  NumEng-1:0] e2_post_match_q;

  // results of the ports that committed in the previous cycle
  logic            [NumPort-1:0]               prev_write_q;
  logic            [NumPort-1:0][  WrIdxW-1:0] prev_wr_idx_q;
  logic            [NumPort-1:0][  RdIdxW-1:0] prev_rd_idx_q;
  logic                                        prev_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
    end else begin
      e1_valid_q <= e0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPort; p++) begin
      if (e0_valid[p]) begin
        e1_client_q[p] <= e0_client[p];
        e1_req_q[p]    <= e0_req[p];
        e1_cov_q[p]    <= e0_cov[p];
        e1_rd_idx_q[p] <= e0_port_rd_idx[p];
        e1_wr_idx_q[p] <= e0_port_wr_idx[p];
      end
    end
    if (accept[ClientHost]) begin
      e1_wline_q <= req_i[ClientHost].write ? e0_wline_o[ClientHost] : '0;
    end
  end

  // bank and row fields of the DRAM byte address
  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      cmp_line_o[p] = e1_req_q[p].addr[MemAddrW-1:LineOffW];
      e1_bank[p]    = bank_of(cmp_line_o[p], bank_lsb_i);
      e1_row[p]     = row_of(cmp_line_o[p], row_lsb_i, row_bits_i);
    end
  end

  // older requests still in flight: the ports in E2, and the host port in E1
  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      for (int o = 0; o < NumPort; o++) begin
        e1_prev_match[p][o] = e2_valid_q[o]
            && e2_req_q[o].addr[MemAddrW-1:LineOffW] == cmp_line_o[p];
        e1_same_match[p][o] = o < p && e1_valid_q[o] && cmp_line_o[o] == cmp_line_o[p];
      end
    end
  end

  // The compare finds at most one newest write, so its index is the OR of
  // the indices that match. The checker asserts that the match is one-hot.
  logic [NumPort-1:0]             e1_newest;
  logic [NumPort-1:0][WrIdxW-1:0] e1_newest_idx;

  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      e1_newest[p]     = |wr_match_i[p];
      e1_newest_idx[p] = '0;
      for (int i = 0; i < WrqDepth; i++) begin
        e1_newest_idx[p] |= wr_match_i[p][i] ? WrIdxW'(i) : '0;
      end
    end
  end

  // a host write merges into the newest write found here, or into one
  // committed since
  assign mresp_look_idx_o = e1_newest_idx[PortHost];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= '0;
    end else begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPort; p++) begin
      if (e1_valid_q[p]) begin
        e2_client_q[p]     <= e1_client_q[p];
        e2_req_q[p]        <= e1_req_q[p];
        e2_cov_q[p]        <= e1_cov_q[p];
        e2_rd_idx_q[p]     <= e1_rd_idx_q[p];
        e2_wr_idx_q[p]     <= e1_wr_idx_q[p];
        e2_bank_q[p]       <= e1_bank[p];
        e2_row_q[p]        <= e1_row[p];
        e2_rd_match_q[p]   <= rd_match_i[p];
        e2_newest_q[p]     <= e1_newest[p];
        e2_newest_idx_q[p] <= e1_newest_idx[p];
        e2_prev_match_q[p] <= e1_prev_match[p];
        e2_same_match_q[p] <= e1_same_match[p];
        e2_post_match_q[p] <= post_match_i[p];
      end
    end
    if (e1_valid_q[PortHost]) begin
      e2_wline_q <= e1_wline_q;
    end
  end

  // the second beat of a two-beat line follows its first on the host port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_first_q <= '0;
    end else begin
      e2_first_q[PortOther] <= 1'b0;
      e2_first_q[PortHost] <= e1_valid_q[PortHost] && !e1_req_q[PortHost].write && first_beat(
          e1_req_q[PortHost].ctx
      );
    end
  end

  // The host RAM read port is held in E2 for a write that may merge. After a
  // held cycle that kept a launch or forward off the port, the next write is
  // not held and does not merge, so that a stream of merging writes cannot
  // lock the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_rsv_o <= '0;
    end else begin
      merge_rsv_o <= '0;
      merge_rsv_o[ClientHost] <= e1_valid_q[PortHost] && e1_req_q[PortHost].write
          && e1_req_q[PortHost].tag.src == SrcHostWr
          && (|wr_match_i[PortHost] || |e1_prev_match[PortHost])
          && !rsv_yield_i[ClientHost];
    end
  end

  // ==========================================================================
  // Stage E2: hazard resolution and commit
  // ==========================================================================
  // The host port resolves first, so the other port sees a host commit of
  // the same cycle as older.
  logic [RdqDepth-1:0] rd_done_vec;
  logic [WrqDepth-1:0] wr_free_vec;
  logic [WrqDepth-1:0] post_free_vec;

  always_comb begin
    rd_done_vec                       = '0;
    wr_free_vec                       = '0;
    post_free_vec                     = '0;
    rd_done_vec[rd_done_idx_i]        = rd_done_i;
    post_free_vec[wr_post_free_idx_i] = wr_post_free_i;
    wr_free_vec[wr_free_idx_i]        = wr_free_i;
    wr_free_vec                       = wr_free_vec | post_free_vec;
  end

  // E2 sees a launch only through the issued flags of the next cycle, to keep
  // the launch choice off the hazard logic. A write that a read in E2 may
  // forward from is held back for that cycle instead, unless it is aged.
  // A merge target is already kept off the port by the merge reservation.
  // The hold vector is formed in E1 and registered, because it reaches the
  // launch through the write eligibility.
  logic [WrqDepth-1:0] e1_fwd_hold;

  always_comb begin
    e1_fwd_hold = '0;
    for (int p = 0; p < NumPort; p++) begin
      if (e1_valid_q[p] && !e1_req_q[p].write) begin
        e1_fwd_hold |= wr_match_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_hold_o <= '0;
    end else begin
      fwd_hold_o <= e1_fwd_hold;
    end
  end

  // More than one bit set, by a balanced tree, because the count is too slow
  // for the merge decision
  localparam int unsigned TreeN = 1 << $clog2(RdqDepth);

  function automatic logic several(input logic [RdqDepth-1:0] vec);
    logic [TreeN-1:0] any;
    logic [TreeN-1:0] many;
    any = '0;
    any[RdqDepth-1:0] = vec;
    many = '0;
    for (int width = TreeN >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return many[0];
  endfunction

  // Older reads of the line that no queued write waits for yet. The read
  // completing in this cycle is taken out through its index, so that the
  // completion does not run through the vector.
  logic [NumPort-1:0][RdqDepth-1:0] claims_old;
  logic [NumPort-1:0]               done_hit;
  logic [NumPort-1:0]               old_zero;
  logic [NumPort-1:0][    CntW-1:0] old_cnt;

  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      claims_old[p] = e2_rd_match_q[p] & rd_valid_i & ~rd_blk_i;
      for (int o = 0; o < NumPort; o++) begin
        if (e2_prev_match_q[p][o] && !prev_write_q[o]
            && rd_valid_i[prev_rd_idx_q[o]] && !rd_blk_i[prev_rd_idx_q[o]]) begin
          claims_old[p][prev_rd_idx_q[o]] = 1'b1;
        end
      end
      done_hit[p] = rd_done_i && claims_old[p][rd_done_idx_i];
      old_cnt[p]  = CntW'($countones(claims_old[p]));
      old_zero[p] = claims_old[p] == '0 || (done_hit[p] && !several(claims_old[p]));
    end
  end

  // A host write named by the other port in its cycle does not merge, so
  // the other port takes its own entry without waiting for the merge
  // decision.
  logic seen_later;

  assign seen_later = e2_valid_q[PortOther] && e2_same_match_q[PortOther][PortHost];

  logic [NumPort-1:0]             res_write;
  logic [NumPort-1:0][WrIdxW-1:0] res_wr_idx;
  logic [NumPort-1:0]             res_host;
  logic [NumPort-1:0]             res_cov_lo;
  logic [NumPort-1:0]             res_cov_hi;

  /* verilator lint_off ALWCOMBORDER */  // a port reads only the results of the host port
  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      svr_dreq_t                     req;
      svr_msch_ent_t                 ent;
      svr_msch_meta_t                meta;
      logic                          cand;
      logic                          cand_same;
      logic           [  WrIdxW-1:0] cand_idx;
      logic                          cand_live;
      logic                          cand_issued;
      logic                          cand_host;
      logic                          cand_urgent;
      logic                          cand_old;
      logic                          cand_fwd_zero;
      logic                          cand_cov_lo;
      logic                          cand_cov_hi;
      logic                          same_write;
      logic           [RdqDepth-1:0] claims;
      logic                          claims_zero;
      logic                          same_read;
      logic           [    CntW-1:0] rd_cnt;
      logic                          own_cov_lo;
      logic                          own_cov_hi;
      logic                          covered;
      logic                          merge;
      logic                          newest_post;
      logic           [  NumEng-1:0] post_wait;

      req = e2_req_q[p];
      meta = '{tag: req.tag, ctx: req.ctx};

      ent.line = req.addr[MemAddrW-1:LineOffW];
      ent.narrow = req.narrow;
      ent.prio = req.prio;
      ent.part = req.part;
      ent.bank = e2_bank_q[p];
      ent.row = e2_row_q[p];
      // once a run is capped, the other rows of its bank are preferred
      ent.row_open = row_open_i[e2_bank_q[p]] && row_i[e2_bank_q[p]] == e2_row_q[p];
      ent.row_hit = row_open_i[e2_bank_q[p]] && (ent.row_open != row_capped_i[e2_bank_q[p]]);

      // newest write to the line: queued, committed last cycle, or same cycle
      cand_idx = e2_newest_idx_q[p];
      cand = e2_newest_q[p] && wr_valid_i[cand_idx];

      // A destination write that left its entry since E1 is still waiting
      // for its answer, so a newer write of the line waits for its engine.
      newest_post = e2_newest_q[p] && wr_post_i[cand_idx]
          && (!wr_valid_i[cand_idx] || post_free_vec[cand_idx]);
      post_wait = e2_post_match_q[p];
      for (int o = 0; o < NumPort; o++) begin
        if (e2_prev_match_q[p][o] && prev_write_q[o]) begin
          cand        = 1'b1;
          cand_idx    = prev_wr_idx_q[o];
          newest_post = 1'b0;
        end
      end
      cand_same   = 1'b0;
      cand_host   = 1'b0;
      cand_cov_lo = 1'b0;
      cand_cov_hi = 1'b0;
      if (p == PortOther && e2_same_match_q[p][PortHost] && res_write[PortHost]) begin
        cand        = 1'b1;
        cand_same   = 1'b1;
        cand_idx    = res_wr_idx[PortHost];
        cand_host   = res_host[PortHost];
        cand_cov_lo = res_cov_lo[PortHost];
        cand_cov_hi = res_cov_hi[PortHost];
      end
      if (cand_same) begin
        newest_post = 1'b0;
      end
      if (newest_post) begin
        post_wait[wr_eng_i[e2_newest_idx_q[p]]] = 1'b1;
      end
      if (!cand_same) begin
        cand_host   = wr_host_i[cand_idx];
        cand_cov_lo = wr_cov_lo_i[cand_idx];
        cand_cov_hi = wr_cov_hi_i[cand_idx];
      end
      cand_live     = cand && (cand_same || !wr_free_vec[cand_idx]);
      cand_issued   = !cand_same && wr_issued_i[cand_idx];
      cand_urgent   = !cand_same && wr_urgent_i[cand_idx];
      cand_old      = !cand_same && wr_old_i[cand_idx];
      cand_fwd_zero = cand_same || wr_fwd_zero_i[cand_idx];

      // older reads, then a read of the host port in this cycle
      claims        = claims_old[p] & ~rd_done_vec;
      same_write    = 1'b0;
      same_read     = 1'b0;
      if (p == PortOther && e2_same_match_q[p][PortHost]) begin
        if (res_write[PortHost]) begin
          same_write = 1'b1;
          claims     = '0;
        end else begin
          same_read                     = 1'b1;
          claims[e2_rd_idx_q[PortHost]] = 1'b1;
        end
      end
      if (same_write) begin
        rd_cnt      = '0;
        claims_zero = 1'b1;
      end else begin
        rd_cnt      = old_cnt[p] - CntW'(done_hit[p]) + CntW'(same_read);
        claims_zero = old_zero[p] && !same_read;
      end

      own_cov_lo = e2_cov_q[p][0];
      own_cov_hi = e2_cov_q[p][1];
      covered = cand_cov_lo && (req.narrow || cand_cov_hi);

      merge = p == PortHost && merge_rsv_o[ClientHost] && mresp_room_i && req.write && cand_live
          && cand_host && !cand_issued && !cand_urgent && cand_fwd_zero && claims_zero
          && !same_write && !seen_later;

      // read commit
      rd_cmt_o[p] = '0;
      rd_cmt_o[p].valid = e2_valid_q[p] && !req.write;
      rd_cmt_o[p].idx = e2_rd_idx_q[p];
      rd_cmt_o[p].ent = ent;
      rd_cmt_o[p].meta = meta;
      // An old write takes no more forwarded reads, so that a stream of
      // reads to its line cannot hold it back.
      rd_cmt_o[p].wait_wr = cand_live && (cand_issued || !covered || cand_old);
      rd_cmt_o[p].fwd = cand_live && !cand_issued && covered && !cand_old;
      rd_cmt_o[p].wr_idx = cand_idx;
      rd_cmt_o[p].link = p == PortHost && rd_cmt_o[p].valid && prev_first_q && second_beat(req.ctx);
      rd_cmt_o[p].link_idx = prev_rd_idx_q[PortHost];
      urgent_set_o[p] = rd_cmt_o[p].valid && cand_live && !cand_issued && !covered;
      fwd_inc_o[p] = rd_cmt_o[p].valid && rd_cmt_o[p].fwd;
      rd_widx_o[p] = cand_idx;

      // write commit
      wr_cmt_o[p] = '0;
      wr_cmt_o[p].valid = e2_valid_q[p] && req.write;
      wr_cmt_o[p].merge = merge;
      wr_cmt_o[p].idx = merge ? cand_idx : e2_wr_idx_q[p];
      wr_cmt_o[p].own_idx = e2_wr_idx_q[p];
      wr_cmt_o[p].ent = ent;
      wr_cmt_o[p].meta = meta;
      wr_cmt_o[p].host = p == PortHost && req.tag.src == SrcHostWr;
      wr_cmt_o[p].wait_wr = cand_live;
      wr_cmt_o[p].wait_idx = cand_idx;
      wr_cmt_o[p].rd_cnt = rd_cnt;
      wr_cmt_o[p].cov_lo = own_cov_lo;
      wr_cmt_o[p].cov_hi = own_cov_hi;
      wr_cmt_o[p].post = posted(int'(e2_client_q[p]), req.write, req.tag.src);
      wr_cmt_o[p].eng = wr_cmt_o[p].post ? tag_eng(req.tag) : '0;
      wr_cmt_o[p].post_wait = post_wait;
      wr_cmt_o[p].post_mark = post_mark_i;

      claim_valid_o[p] = wr_cmt_o[p].valid && !merge;
      claim_vec_o[p] = claims;
      claim_widx_o[p] = e2_wr_idx_q[p];

      res_write[p] = wr_cmt_o[p].valid;
      res_wr_idx[p] = e2_wr_idx_q[p];
      res_host[p] = wr_cmt_o[p].host;
      res_cov_lo[p] = own_cov_lo;
      res_cov_hi[p] = own_cov_hi;
    end
  end
  /* verilator lint_on ALWCOMBORDER */

  assign wr_cmt_wline_o = e2_wline_q;

  // only host writes merge, and a merge returns the credit of its own entry
  assign credit_o       = wr_cmt_o[PortHost].valid && wr_cmt_o[PortHost].merge;
  assign credit_part_o  = e2_req_q[PortHost].part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_write_q  <= '0;
      prev_wr_idx_q <= '0;
      prev_rd_idx_q <= '0;
      prev_first_q  <= 1'b0;
    end else begin
      prev_first_q <= e2_first_q[PortHost];
      for (int p = 0; p < NumPort; p++) begin
        prev_write_q[p]  <= res_write[p];
        prev_wr_idx_q[p] <= wr_cmt_o[p].idx;
        prev_rd_idx_q[p] <= e2_rd_idx_q[p];
      end
    end
  end

endmodule
