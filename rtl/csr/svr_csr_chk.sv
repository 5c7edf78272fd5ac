// ============================================================================
// svr_csr_chk.sv : assertions for svr_csr
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_csr_chk
  import svr_pkg::*;
  import svr_csr_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        apb_psel_i,
    input logic                        apb_penable_i,
    input logic                        apb_pwrite_i,
    input logic        [ ApbAddrW-1:0] apb_paddr_i,
    input logic        [ ApbDataW-1:0] apb_pwdata_i,
    input logic                        apb_pready_o,
    input logic                        apb_pslverr_o,
    input svr_region_t [NumRegion-1:0] csr_region_o,
    input logic        [NumRegion-1:0] csr_hif_region_hold_o,
    input logic        [NumRegion-1:0] hif_csr_region_busy_i,
    input logic        [NumRegion-1:0] tier_csr_busy_i,
    input logic        [NumRegion-1:0] rpk_csr_busy_i,
    input logic                        csr_mdc_walk_req_o,
    input logic                        csr_mdc_walk_inval_o,
    input logic        [ MemLineW-1:0] csr_mdc_walk_lo_o,
    input logic        [ MemLineW-1:0] csr_mdc_walk_hi_o,
    input logic                        mdc_csr_walk_done_i,
    input logic                        csr_mdc_clear_valid_o,
    input logic                        csr_mdc_clear_ready_i,
    input logic        [ MemLineW-1:0] csr_mdc_clear_line_o,
    input logic                        csr_alloc_push_valid_o,
    input logic                        csr_alloc_push_ready_i,
    input svr_push_t                   csr_alloc_push_o,
    input logic                        csr_alloc_sync_req_o,
    input logic                        alloc_csr_sync_done_i,
    input logic        [  StatusW-1:0] status
);

  localparam logic [HostPageW-1:0] MaxSpan = HostPageW'(2 ** PageIdxW - 1);

  // ==========================================================================
  // APB
  // ==========================================================================
  a_apb_setup_to_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);

  a_apb_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i
        && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ));

  a_apb_slverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> apb_psel_i && apb_penable_i && apb_pready_o);

  // ==========================================================================
  // Walk and page clear handshakes
  // ==========================================================================
  a_walk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_walk_req_o && !mdc_csr_walk_done_i |=> csr_mdc_walk_req_o
        && $stable(
      csr_mdc_walk_lo_o
  ) && $stable(
      csr_mdc_walk_hi_o
  ) && $stable(
      csr_mdc_walk_inval_o
  ));

  a_walk_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_walk_req_o && mdc_csr_walk_done_i |=> !csr_mdc_walk_req_o);

  a_clear_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_clear_valid_o && !csr_mdc_clear_ready_i |=> csr_mdc_clear_valid_o
        && $stable(
      csr_mdc_clear_line_o
  ));

  a_push_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_push_valid_o && !csr_alloc_push_ready_i |=> csr_alloc_push_valid_o
        && $stable(
      csr_alloc_push_o
  ));

  a_push_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_push_valid_o |-> csr_alloc_push_o.count != '0
        && csr_alloc_push_o.list <= ListW'(ListShared));

  a_sync_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_sync_req_o && !alloc_csr_sync_done_i |=> csr_alloc_sync_req_o);

  a_sync_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_sync_req_o && alloc_csr_sync_done_i |=> !csr_alloc_sync_req_o);

  // ==========================================================================
  // Command sequencer
  // ==========================================================================
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(status));

  a_one_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(csr_hif_region_hold_o));

  a_hold_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |csr_hif_region_hold_o |-> status[StatusCommit]);

  a_walk_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_walk_req_o |-> status[StatusCommit] || status[StatusWalk]);

  a_clear_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_clear_valid_o |-> status[StatusClear]);

  a_push_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_push_valid_o |-> status[StatusFree]);

  a_sync_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_sync_req_o |-> status[StatusSync]);

  // ==========================================================================
  // Region table
  // ==========================================================================
  for (genvar n = 0; n < NumRegion; n++) begin : g_region
    a_entry_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_region_o[n].en |-> csr_region_o[n].limit >= csr_region_o[n].base
          && csr_region_o[n].limit - csr_region_o[n].base <= MaxSpan
          && csr_region_o[n].mode != ModeRsvd);

    a_entry_changes_under_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        csr_region_o[n]
    ) |-> $past(
        csr_hif_region_hold_o[n]
    ) && !$past(
        hif_csr_region_busy_i[n] || tier_csr_busy_i[n] || rpk_csr_busy_i[n]
    ));
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_commit_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (csr_hif_region_hold_o & (hif_csr_region_busy_i | tier_csr_busy_i | rpk_csr_busy_i)) != '0);

  c_flush_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) csr_mdc_walk_req_o && !csr_mdc_walk_inval_o);

  c_page_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    csr_mdc_clear_valid_o && csr_mdc_clear_ready_i);

  c_free_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    csr_alloc_push_valid_o && csr_alloc_push_ready_i);

  c_pool_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_csr_sync_done_i);

  c_apb_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i && apb_pready_o && apb_pslverr_o);

endmodule

bind svr_csr svr_csr_chk u_svr_csr_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .apb_psel_i            (apb_psel_i),
    .apb_penable_i         (apb_penable_i),
    .apb_pwrite_i          (apb_pwrite_i),
    .apb_paddr_i           (apb_paddr_i),
    .apb_pwdata_i          (apb_pwdata_i),
    .apb_pready_o          (apb_pready_o),
    .apb_pslverr_o         (apb_pslverr_o),
    .csr_region_o          (csr_region_o),
    .csr_hif_region_hold_o (csr_hif_region_hold_o),
    .hif_csr_region_busy_i (hif_csr_region_busy_i),
    .tier_csr_busy_i       (tier_csr_busy_i),
    .rpk_csr_busy_i        (rpk_csr_busy_i),
    .csr_mdc_walk_req_o    (csr_mdc_walk_req_o),
    .csr_mdc_walk_inval_o  (csr_mdc_walk_inval_o),
    .csr_mdc_walk_lo_o     (csr_mdc_walk_lo_o),
    .csr_mdc_walk_hi_o     (csr_mdc_walk_hi_o),
    .mdc_csr_walk_done_i   (mdc_csr_walk_done_i),
    .csr_mdc_clear_valid_o (csr_mdc_clear_valid_o),
    .csr_mdc_clear_ready_i (csr_mdc_clear_ready_i),
    .csr_mdc_clear_line_o  (csr_mdc_clear_line_o),
    .csr_alloc_push_valid_o(csr_alloc_push_valid_o),
    .csr_alloc_push_ready_i(csr_alloc_push_ready_i),
    .csr_alloc_push_o      (csr_alloc_push_o),
    .csr_alloc_sync_req_o  (csr_alloc_sync_req_o),
    .alloc_csr_sync_done_i (alloc_csr_sync_done_i),
    .status                (status)
);
