// ============================================================================
// svr_msch_chk.sv : assertions for svr_msch
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_msch_chk
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumShared-1:0] shared_wait,
    input logic [NumShared-1:0] shared_valid,
    input logic [NumShared-1:0] shared_ready,
    input logic [NumClient-1:0] shared_accept,
    input logic [NumClient-1:0] lane_can,
    input logic [  SharedW-1:0] shared_next,
    input logic                 shared_next_valid,
    input logic [  SharedW-1:0] shared_owner,
    input logic                 ldec_msch_valid_i,
    input logic                 ldec_msch_ready_o,
    input logic                 ldec_msch_write_i,
    input logic                 mdc_msch_valid_i,
    input logic                 mdc_msch_ready_o,
    input logic                 mdc_msch_write_i,
    input logic                 alloc_msch_valid_i,
    input logic                 alloc_msch_ready_o,
    input logic                 tier_msch_valid_i,
    input logic                 tier_msch_ready_o,
    input logic                 rpk_msch_valid_i,
    input logic                 rpk_msch_ready_o,
    input logic                 rpk_msch_write_i,
    input logic                 msch_rd_valid_o,
    input logic                 msch_wr_valid_o,
    input logic                 msch_hif_wcredit_valid_o,
    input logic                 m_awvalid_o,
    input logic                 m_awready_i,
    input logic [  MemWidW-1:0] m_awid_o,
    input logic [ MemAddrW-1:0] m_awaddr_o,
    input logic [          7:0] m_awlen_o,
    input logic [          2:0] m_awsize_o,
    input logic [          1:0] m_awburst_o,
    input logic                 m_wvalid_o,
    input logic                 m_wready_i,
    input logic [ MemDataW-1:0] m_wdata_o,
    input logic [ MemStrbW-1:0] m_wstrb_o,
    input logic                 m_wlast_o,
    input logic                 m_bready_o,
    input logic                 m_arvalid_o,
    input logic                 m_arready_i,
    input logic [  MemRidW-1:0] m_arid_o,
    input logic [ MemAddrW-1:0] m_araddr_o,
    input logic [          7:0] m_arlen_o,
    input logic [          2:0] m_arsize_o,
    input logic [          1:0] m_arburst_o,
    input logic                 m_rready_o,
    input logic                 w_fifo_push,
    input logic                 w_fifo_ready,

    // client payloads and queue state
    input svr_dreq_t                                     ldec_msch_req_i,
    input svr_dreq_t                                     mdc_msch_req_i,
    input svr_dreq_t                                     alloc_msch_req_i,
    input svr_dreq_t                                     tier_msch_req_i,
    input svr_dreq_t                                     rpk_msch_req_i,
    input logic                                          m_bvalid_i,
    input logic             [ MemWidW-1:0]               m_bid_i,
    input logic                                          m_rvalid_i,
    input logic             [ MemRidW-1:0]               m_rid_i,
    input logic             [RdqDepth-1:0]               rd_valid_q,
    input logic             [RdqDepth-1:0]               rd_issued_q,
    input logic             [WrqDepth-1:0]               wr_valid_q,
    input logic             [WrqDepth-1:0]               wr_issued_q,
    input logic             [WrqDepth-1:0][    RdIdxW:0] wr_rd_cnt_q,
    input logic             [WrqDepth-1:0][    RdIdxW:0] wr_fwd_cnt_q,
    input logic             [WrqDepth-1:0]               wr_fwd_pend,
    input logic                                          rd_cnt_dec,
    input logic             [  WrIdxW-1:0]               rd_cnt_dec_idx,
    input logic                                          fwd_dec,
    input logic             [  WrIdxW-1:0]               fwd_dec_idx,
    input svr_msch_rd_cmt_t [ NumPort-1:0]               rd_cmt,
    input svr_msch_wr_cmt_t [ NumPort-1:0]               wr_cmt,
    input logic             [ NumPort-1:0][WrqDepth-1:0] wr_match,
    input logic                                          mresp_valid,
    input logic                                          mresp_room,
    input logic             [RdqDepth-1:0]               rd_aged_q,
    input logic             [RdqDepth-1:0]               rd_link_q,
    input logic                                          rd_launch,
    input logic             [  RdIdxW-1:0]               rd_launch_idx,
    input logic                                          wr_launch,
    input logic             [  WrIdxW-1:0]               wr_launch_idx,
    input logic                                          wr_launch_post,
    input logic             [WrqDepth-1:0]               wr_post_q,
    input logic             [WrqDepth-1:0][  NumEng-1:0] wr_pwait_q,
    input logic                                          post_push,
    input logic             [    EngW-1:0]               post_push_eng,
    input logic                                          post_pop,
    input logic             [    EngW-1:0]               post_pop_eng,
    input logic             [  NumEng-1:0][PostPtrW-1:0] post_count,
    input logic             [  NumEng-1:0][PostPtrW-1:0] post_open,
    input logic             [MemLineW-1:0]               post_push_line,
    input logic             [MemLineW-1:0]               wr_launch_line,
    input svr_msch_ent_t    [WrqDepth-1:0]               wr_ent_q,
    input svr_msch_rent_t   [RdqDepth-1:0]               rd_ent_q,
    input logic             [ NumPart-1:0][RdCountW-1:0] rd_excess_count,
    input logic             [ NumPart-1:0][WrCountW-1:0] wr_excess_count
);

  // ==========================================================================
  // Client handshakes
  // ==========================================================================
  // Ready is registered before the request is seen, so every accepted
  // request must find an entry of its own type.
  for (genvar c = 0; c < NumClient; c++) begin : g_accept
    a_accept_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_accept[c] |-> lane_can[c]);
  end

  // A host write holds a credit, and an engine keeps at most RdqEngNum copy
  // reads in flight, so neither lacks an entry. Either one is refused only
  // in its first cycle, while the host reads hold their whole range.
  a_host_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && !ldec_msch_ready_o
      && (ldec_msch_write_i || ldec_msch_req_i.tag.src == SrcCopyRd)
      |=> ldec_msch_ready_o);

  a_host_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && (ldec_msch_write_i || ldec_msch_req_i.tag.src == SrcCopyRd)
      |-> lane_can[ClientHost]);

  // A request refused twice in a row lacks an entry of its own type, or
  // its lane does not own the shared port.
  a_host_refused_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && !ldec_msch_ready_o ##1 ldec_msch_valid_i && !ldec_msch_ready_o
      |-> !lane_can[ClientHost]);

  // A copy read names an engine, a destination write on the repack port
  // names one of the repack engines, and one on the tier port the tier engine.
  int unsigned copy_read_eng;
  int unsigned rpk_write_eng;
  int unsigned tier_write_eng;

  assign copy_read_eng  = int'(tag_eng(ldec_msch_req_i.tag));
  assign rpk_write_eng  = int'(tag_eng(rpk_msch_req_i.tag));
  assign tier_write_eng = int'(tag_eng(tier_msch_req_i.tag));

  a_copy_read_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && !ldec_msch_write_i && ldec_msch_req_i.tag.src == SrcCopyRd
      |-> copy_read_eng < NumEng);

  a_rpk_write_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpk_msch_valid_i && rpk_msch_write_i && rpk_msch_req_i.tag.src == SrcRpk
      |-> rpk_write_eng >= EngRpk && rpk_write_eng < EngRpk + NumRpkEng);

  a_tier_write_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tier_msch_valid_i && tier_msch_req_i.write && tier_msch_req_i.tag.src == SrcTier
      |-> tier_write_eng == EngTier);

  // The repack engines only write, and their lane has no read entries.
  a_rpk_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpk_msch_valid_i |-> rpk_msch_write_i);

  // The clients other than the host share one port, so at most one of
  // them is accepted in a cycle.
  a_shared_port_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        mdc_msch_valid_i && mdc_msch_ready_o,
        alloc_msch_valid_i && alloc_msch_ready_o,
        tier_msch_valid_i && tier_msch_ready_o,
        rpk_msch_valid_i && rpk_msch_ready_o
      }
  ));

  // The shared port's owner is chosen a cycle ahead among the clients left
  // waiting, and is taken in the next cycle whatever the other clients
  // present. Ready therefore has no path from another client's valid.
  for (genvar k = 0; k < NumShared; k++) begin : g_shared
    a_shared_owner_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      shared_wait[k] && shared_next_valid && shared_next == k |=> shared_accept[k+1]);

    a_shared_ready_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_ready[k] |-> shared_owner == k);

    a_shared_refused_twice :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      shared_valid[k] && !shared_ready[k] ##1 shared_valid[k] && !shared_ready[k]
        |-> !lane_can[k+1] || shared_owner != k);
  end

  a_no_x_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        ldec_msch_ready_o,
        mdc_msch_ready_o,
        alloc_msch_ready_o,
        tier_msch_ready_o,
        rpk_msch_ready_o,
        msch_rd_valid_o,
        msch_wr_valid_o,
        msch_hif_wcredit_valid_o
      }
  ));

  // Sampled at the falling edge: flops held in reset from power-up take their
  // reset value only at the first rising edge in simulation.
  a_idle_in_reset :
  assert property (@(negedge clk_i)
    !rst_ni |-> !m_awvalid_o && !m_wvalid_o && !m_arvalid_o && !msch_rd_valid_o
                && !msch_wr_valid_o && !msch_hif_wcredit_valid_o && !ldec_msch_ready_o
                && !mdc_msch_ready_o && !alloc_msch_ready_o && !tier_msch_ready_o
                && !rpk_msch_ready_o);

  // clients hold a refused request unchanged
  a_ldec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldec_msch_valid_i && !ldec_msch_ready_o |=> ldec_msch_valid_i && $stable(
      ldec_msch_req_i
  ));

  a_mdc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mdc_msch_valid_i && !mdc_msch_ready_o |=> mdc_msch_valid_i && $stable(
      mdc_msch_req_i
  ));

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_msch_valid_i && !alloc_msch_ready_o |=> alloc_msch_valid_i && $stable(
      alloc_msch_req_i
  ));

  a_tier_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tier_msch_valid_i && !tier_msch_ready_o |=> tier_msch_valid_i && $stable(
      tier_msch_req_i
  ));

  a_rpk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpk_msch_valid_i && !rpk_msch_ready_o |=> rpk_msch_valid_i && $stable(
      rpk_msch_req_i
  ));

  a_no_x_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ldec_msch_valid_i |-> !$isunknown(
      ldec_msch_write_i
  )) and(mdc_msch_valid_i |-> !$isunknown(
      mdc_msch_write_i
  )));

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      {m_arid_o, m_araddr_o, m_arsize_o}
  ));

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      {m_awid_o, m_awaddr_o, m_awsize_o}
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(
      {m_wdata_o, m_wstrb_o}
  ));

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o |-> m_arlen_o == 8'd0 && m_arburst_o == 2'b01 && m_arsize_o inside {3'd5, 3'd6}
      && m_araddr_o[LineOffW-1:0] == '0);

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o |-> m_awlen_o == 8'd0 && m_awburst_o == 2'b01 && m_awsize_o inside {3'd5, 3'd6}
      && m_awaddr_o[LineOffW-1:0] == '0);

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_wvalid_o |-> m_wlast_o);

  a_resp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> (m_rready_o && m_bready_o));

  a_w_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fifo_push |-> w_fifo_ready);

  // ==========================================================================
  // Queue invariants
  // ==========================================================================
  // every response names an entry that was issued and is still held
  a_b_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_bvalid_i && m_bready_o && m_bid_i < MemWidW'(MemWidEngBase)
      |-> wr_valid_q[WrIdxW'(m_bid_i)] && wr_issued_q[WrIdxW'(m_bid_i)]);

  a_b_engine_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_bvalid_i && m_bready_o |-> m_bid_i < MemWidW'(MemWidEngBase + NumEng));

  // ==========================================================================
  // Posted destination writes
  // ==========================================================================
  // an answer on an engine ID finds a destination write of that engine
  a_post_pop_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_pop |-> post_count[post_pop_eng] != '0);

  // An engine keeps at most EngPostMax writes unanswered, so its FIFO never
  // overflows.
  a_post_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_push |-> post_count[post_push_eng] < PostPtrW'(EngPostMax));

  a_post_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_launch |-> wr_launch_post == wr_post_q[wr_launch_idx]);

  // only the engine lanes post, and a destination write never merges
  a_post_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_cmt[PortHost].valid && wr_cmt[PortHost].post)
      && !(wr_cmt[PortOther].valid && wr_cmt[PortOther].post && wr_cmt[PortOther].merge));

  for (genvar p = 0; p < NumPort; p++) begin : g_post

    // No read of a destination line comes before the engine's commit, which
    // waits for every answer, so no read waits for a destination write.
    a_post_no_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_cmt[p].valid && (rd_cmt[p].wait_wr || rd_cmt[p].fwd) |-> !wr_post_q[rd_cmt[p].wr_idx]);
  end

  // An engine has at most EngPostMax destination writes open, and every
  // write still unanswered in its FIFO is one of them.
  for (genvar e = 0; e < NumEng; e++) begin : g_post_open
    a_post_open_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_open[e] <= PostPtrW'(EngPostMax) && post_count[e] <= post_open[e]);
  end

  // a destination write is never the target of a merge
  for (genvar p = 0; p < NumPort; p++) begin : g_post_target
    a_post_not_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cmt[p].valid && wr_cmt[p].merge |-> !wr_post_q[wr_cmt[p].idx]);
  end

  // Lines of the destination writes still unanswered, kept in full beside
  // the folded keys of the design
  logic [NumEng-1:0][EngPostMax-1:0][MemLineW-1:0] post_line_q;
  logic [NumEng-1:0][EngPostMax-1:0]               post_live_q;
  logic [NumEng-1:0][  PostIdxW-1:0]               post_head_q;
  logic [NumEng-1:0][  PostIdxW-1:0]               post_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_line_q <= '0;
      post_live_q <= '0;
      post_head_q <= '0;
      post_tail_q <= '0;
    end else begin
      if (post_push) begin
        post_line_q[post_push_eng][post_tail_q[post_push_eng]] <= post_push_line;
        post_live_q[post_push_eng][post_tail_q[post_push_eng]] <= 1'b1;
        post_tail_q[post_push_eng]                             <= post_tail_q[post_push_eng] + 1'b1;
      end
      if (post_pop) begin
        post_live_q[post_pop_eng][post_head_q[post_pop_eng]] <= 1'b0;
        post_head_q[post_pop_eng]                            <= post_head_q[post_pop_eng] + 1'b1;
      end
    end
  end

  // Writes of one line are in flight one at a time: a write launches only
  // after the answer of every older write to its line, whether that write
  // holds its entry until its BRESP or left it at its W beat.
  logic launch_entry_hit;
  logic launch_post_hit;

  always_comb begin
    launch_entry_hit = 1'b0;
    launch_post_hit  = 1'b0;
    for (int i = 0; i < WrqDepth; i++) begin
      launch_entry_hit |= wr_valid_q[i] && wr_issued_q[i] && WrIdxW'(i) != wr_launch_idx
          && wr_ent_q[i].line == wr_launch_line;
    end
    for (int e = 0; e < NumEng; e++) begin
      for (int s = 0; s < EngPostMax; s++) begin
        launch_post_hit |= post_live_q[e][s] && post_line_q[e][s] == wr_launch_line;
      end
    end
  end

  a_wr_line_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_launch |-> !launch_entry_hit && !launch_post_hit);

  // The excess counts of the partition round robin equal the excess
  // entries of each partition that have not issued.
  logic [NumPart-1:0][RdCountW-1:0] rd_excess_ref;
  logic [NumPart-1:0][WrCountW-1:0] wr_excess_ref;

  always_comb begin
    rd_excess_ref = '0;
    wr_excess_ref = '0;
    for (int i = 0; i < RdqDepth; i++) begin
      if (rd_valid_q[i] && !rd_issued_q[i] && rd_ent_q[i].prio == PrioExcess) begin
        rd_excess_ref[rd_ent_q[i].part] += 1'b1;
      end
    end
    for (int i = 0; i < WrqDepth; i++) begin
      if (wr_valid_q[i] && !wr_issued_q[i] && wr_ent_q[i].prio == PrioExcess) begin
        wr_excess_ref[wr_ent_q[i].part] += 1'b1;
      end
    end
  end

  a_excess_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_excess_count == rd_excess_ref && wr_excess_count == wr_excess_ref);

  // a write waiting for an engine's answers is not launched
  a_post_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_launch |-> wr_pwait_q[wr_launch_idx] == '0);

  a_r_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_rvalid_i && m_rready_o |-> rd_valid_q[m_rid_i] && rd_issued_q[m_rid_i]);

  // hazard counters never wrap
  a_rd_cnt_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_cnt_dec |-> wr_rd_cnt_q[rd_cnt_dec_idx] != '0);

  a_fwd_cnt_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_dec |-> wr_fwd_cnt_q[fwd_dec_idx] != '0);

  // a forward count applied late lands on a queued write that is not launched
  a_fwd_pend_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_fwd_pend & ~(wr_valid_q & ~wr_issued_q)) == '0
      && !(wr_launch && wr_fwd_pend[wr_launch_idx]));

  // At most one write of a line is the newest, because E1 encodes the match
  // by OR-ing the indices.
  for (genvar p = 0; p < NumPort; p++) begin : g_newest
    a_newest_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_match[p]));
  end

  // a merge lands only on a queued host entry
  for (genvar p = 0; p < NumPort; p++) begin : g_merge
    a_merge_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cmt[p].valid && wr_cmt[p].merge |-> wr_valid_q[wr_cmt[p].idx]
        && !wr_issued_q[wr_cmt[p].idx] && wr_cmt[p].idx != wr_cmt[p].own_idx);
  end

  // only host writes merge, and only while a merged response has room
  for (genvar p = 0; p < NumPort; p++) begin : g_merge_host
    if (p == PortHost) begin : g_host
      a_merge_host_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_cmt[p].valid && wr_cmt[p].merge |-> wr_cmt[p].host);
    end else begin : g_lane
      a_merge_host_only :
      assert property (@(posedge clk_i) disable iff (!rst_ni) wr_cmt[p].valid |-> !wr_cmt[p].merge);
    end
  end

  // no forward or merge onto a write launched in its cycle
  for (genvar p = 0; p < NumPort; p++) begin : g_cmt_launch
    a_fwd_not_launched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_cmt[p].valid && rd_cmt[p].fwd |-> !(wr_launch && wr_launch_idx == rd_cmt[p].wr_idx));

    a_merge_not_launched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cmt[p].valid && wr_cmt[p].merge |-> !(wr_launch && wr_launch_idx == wr_cmt[p].idx));
  end

  a_mresp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mresp_valid |-> mresp_room);

  // a launch names a queued entry that has not issued
  a_rd_launch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_launch |-> rd_valid_q[rd_launch_idx] && !rd_issued_q[rd_launch_idx]);

  a_wr_launch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_launch |-> wr_valid_q[wr_launch_idx] && !wr_issued_q[wr_launch_idx]);

  // aged and linked entries are queued
  a_aged_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_aged_q & ~rd_valid_q) == '0);

  a_link_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_link_q[RdqDepth-1:RdqHostLane] & rd_valid_q[RdqDepth-1:RdqHostLane]) == '0);

  // W beats follow launched writes in order. Only one AW waits at a time, so
  // W may lead the AW handshakes by at most the AW now presented.
  int aw_count;
  int w_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= 0;
      w_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(m_awvalid_o && m_awready_i);
      w_count  <= w_count + int'(m_wvalid_o && m_wready_i);
    end
  end

  a_w_after_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && m_wready_i |-> w_count < aw_count + int'(m_awvalid_o));

  // WVALID must not wait for AWREADY; its data is read a cycle after launch
  a_w_not_behind_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_awvalid_o && !m_awready_i && $past(
      m_awvalid_o && !m_awready_i
  ) && w_count == aw_count |-> m_wvalid_o);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_read_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_q == '1);

  c_write_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q == '1);

  c_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fwd_dec);

  c_narrow_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && m_awready_i && m_awsize_o == 3'd5);

  c_narrow_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && m_arready_i && m_arsize_o == 3'd5);

  c_memory_stalls_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_awvalid_o && !m_awready_i);

  c_post_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_pwait_q != '0);

  c_post_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    post_count[EngTier] == PostPtrW'(EngPostMax));

  c_post_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    post_open[EngRpk] == PostPtrW'(EngPostMax) && rpk_msch_valid_i && !rpk_msch_ready_o);

endmodule

bind svr_msch svr_msch_chk u_svr_msch_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .shared_wait             (u_enq.shared_wait),
    .shared_valid            (u_enq.valid_i[NumClient-1:1]),
    .shared_ready            (u_enq.ready_o[NumClient-1:1]),
    .shared_accept           (u_enq.accept),
    .lane_can                (u_enq.can),
    .shared_next             (u_enq.shared_gnt_idx),
    .shared_next_valid       (u_enq.shared_gnt_valid),
    .shared_owner            (u_enq.owner_q),
    .ldec_msch_valid_i       (ldec_msch_valid_i),
    .ldec_msch_ready_o       (ldec_msch_ready_o),
    .ldec_msch_write_i       (ldec_msch_req_i.write),
    .mdc_msch_valid_i        (mdc_msch_valid_i),
    .mdc_msch_ready_o        (mdc_msch_ready_o),
    .mdc_msch_write_i        (mdc_msch_req_i.write),
    .alloc_msch_valid_i      (alloc_msch_valid_i),
    .alloc_msch_ready_o      (alloc_msch_ready_o),
    .tier_msch_valid_i       (tier_msch_valid_i),
    .tier_msch_ready_o       (tier_msch_ready_o),
    .rpk_msch_valid_i        (rpk_msch_valid_i),
    .rpk_msch_ready_o        (rpk_msch_ready_o),
    .rpk_msch_write_i        (rpk_msch_req_i.write),
    .msch_rd_valid_o         (msch_rd_valid_o),
    .msch_wr_valid_o         (msch_wr_valid_o),
    .msch_hif_wcredit_valid_o(msch_hif_wcredit_valid_o),
    .m_awvalid_o             (m_awvalid_o),
    .m_awready_i             (m_awready_i),
    .m_awid_o                (m_awid_o),
    .m_awaddr_o              (m_awaddr_o),
    .m_awlen_o               (m_awlen_o),
    .m_awsize_o              (m_awsize_o),
    .m_awburst_o             (m_awburst_o),
    .m_wvalid_o              (m_wvalid_o),
    .m_wready_i              (m_wready_i),
    .m_wdata_o               (m_wdata_o),
    .m_wstrb_o               (m_wstrb_o),
    .m_wlast_o               (m_wlast_o),
    .m_bready_o              (m_bready_o),
    .m_arvalid_o             (m_arvalid_o),
    .m_arready_i             (m_arready_i),
    .m_arid_o                (m_arid_o),
    .m_araddr_o              (m_araddr_o),
    .m_arlen_o               (m_arlen_o),
    .m_arsize_o              (m_arsize_o),
    .m_arburst_o             (m_arburst_o),
    .m_rready_o              (m_rready_o),
    .w_fifo_push             (u_issue.wdata_valid_i),
    .w_fifo_ready            (u_issue.w_in_ready),
    .ldec_msch_req_i         (ldec_msch_req_i),
    .mdc_msch_req_i          (mdc_msch_req_i),
    .alloc_msch_req_i        (alloc_msch_req_i),
    .tier_msch_req_i         (tier_msch_req_i),
    .rpk_msch_req_i          (rpk_msch_req_i),
    .m_bvalid_i              (m_bvalid_i),
    .m_bid_i                 (m_bid_i),
    .m_rvalid_i              (m_rvalid_i),
    .m_rid_i                 (m_rid_i),
    .rd_valid_q              (u_rdq.valid_q),
    .rd_issued_q             (u_rdq.issued_q),
    .wr_valid_q              (u_wrq.valid_q),
    .wr_issued_q             (u_wrq.issued_q),
    .wr_rd_cnt_q             (u_wrq.rd_cnt_q),
    .wr_fwd_cnt_q            (u_wrq.fwd_cnt_q),
    .wr_fwd_pend             (u_wrq.fwd_pend),
    .rd_cnt_dec              (rd_cnt_dec),
    .rd_cnt_dec_idx          (rd_cnt_dec_idx),
    .fwd_dec                 (fwd_dec),
    .fwd_dec_idx             (fwd_dec_idx),
    .rd_cmt                  (rd_cmt),
    .wr_cmt                  (wr_cmt),
    .wr_match                (wr_match),
    .mresp_valid             (mresp_valid),
    .mresp_room              (mresp_room),
    .rd_aged_q               (u_rdq.aged_q),
    .rd_link_q               (u_rdq.link_q),
    .rd_launch               (rd_launch),
    .rd_launch_idx           (rd_cand_idx),
    .wr_launch               (wr_launch),
    .wr_launch_idx           (wr_cand_idx),
    .wr_launch_post          (wr_cand_post),
    .wr_post_q               (u_wrq.post_q),
    .wr_pwait_q              (u_wrq.pwait_q),
    .post_push               (post_free),
    .post_push_eng           (wr_eng[post_free_idx]),
    .post_pop                (post_pop),
    .post_pop_eng            (post_pop_eng),
    .post_count              (post_count),
    .post_open               (post_open),
    .post_push_line          (post_free_line),
    .wr_launch_line          (wr_cand_ent.line),
    .wr_ent_q                (u_wrq.ent_q),
    .rd_ent_q                (u_rdq.ent_q),
    .rd_excess_count         (u_rdq.excess_count),
    .wr_excess_count         (u_wrq.excess_count)
);
