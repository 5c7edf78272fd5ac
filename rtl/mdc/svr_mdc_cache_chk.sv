// ============================================================================
// svr_mdc_cache_chk.sv : hit stage and MSHR assertions
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // assertions sample the reset
module svr_mdc_cache_chk
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      s2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and the partition are checked
    input mdc_req_t                                  s2_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ MdcWays-1:0]              hit_vec,
    input logic                                      nack,
    input logic                                      victim_ok,
    input logic          [ MdcWays-1:0]              way_pend,
    input logic          [ MdcWays-1:0]              way_pin,
    input logic          [ MdcWayW-1:0]              victim_way,
    /* verilator lint_off UNUSEDSIGNAL */  // only the allocation is checked
    input mdc_tag_upd_t                              tag_upd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ NumMshr-1:0]              mshr_valid,
    input logic          [ NumMshr-1:0][MdcIdxW-1:0] mshr_idx,
    input logic          [ MdcWays-1:0]              lock_pin,
    input logic                                      m_alloc,
    input logic                                      mshr_free_two,
    input logic                                      resv_valid,
    input logic          [MdcWaitW-1:0]              resv_idx,
    input logic                                      resv_host,
    input logic          [MdcWaitW-1:0]              resv_wait_idx,
    input logic                                      resv_known,
    input logic          [   PartW-1:0]              resv_part,
    input logic          [ NumPart-1:0][    MshrW:0] part_count,
    input svr_part_cfg_t [ NumPart-1:0]              csr_mdc_part_i
);

  logic mshr_dup;

  always_comb begin
    mshr_dup = 1'b0;
    for (int unsigned a = 0; a < NumMshr; a++) begin
      for (int unsigned b = a + 1; b < NumMshr; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_idx[a] == mshr_idx[b]) begin
          mshr_dup = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Hit stage invariants
  // ==========================================================================
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_i |-> $onehot0(hit_vec))
  else $fatal(1, "%m: a_hit_onehot");

  a_nack_host_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_i && nack |-> s2_req_i.kind == KindHost && !s2_req_i.replay)
  else $fatal(1, "%m: a_nack_host_only");

  a_victim_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_upd.alloc |-> victim_ok && !way_pend[victim_way] && !way_pin[victim_way] &&
                !lock_pin[victim_way])
  else $fatal(1, "%m: a_victim_eligible");

  // ==========================================================================
  // MSHRs
  // ==========================================================================
  a_mshr_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_dup)
  else $fatal(1, "%m: a_mshr_unique");

  // MSHR limits as the hit stage holds them, a cycle after svr_csr
  logic [NumPart-1:0][MshrW:0] mshr_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_max_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumPart; part++) begin
        mshr_max_q[part] <= csr_mdc_part_i[part].mshr_max;
      end
    end
  end

  // What is reserved for a refused tracker goes to nobody else: the last
  // free MSHR while its partition is below its quota, and the last quota
  // slot of its partition
  logic resv_other;
  logic resv_below;
  logic [MshrW:0] s2_count;

  assign resv_other = resv_valid && !(resv_host && resv_wait_idx == resv_idx);
  assign resv_below = !resv_known || part_count[resv_part] < mshr_max_q[resv_part];
  assign s2_count   = part_count[s2_req_i.cop.lop.part];

  a_resv_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_alloc && resv_other && resv_below |-> mshr_free_two)
  else $fatal(1, "%m: a_resv_kept");

  a_resv_quota_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_alloc && resv_other && s2_req_i.kind == KindHost &&
      (!resv_known || resv_part == s2_req_i.cop.lop.part) |->
      s2_count + (MshrW + 1)'(2) <= mshr_max_q[s2_req_i.cop.lop.part])
  else $fatal(1, "%m: a_resv_quota_kept");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_victim_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_i && nack && !victim_ok);

  c_mshr_all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mshr_valid == '1);

endmodule

bind svr_mdc_cache svr_mdc_cache_chk u_mdc_cache_chk (.*);
