// ============================================================================
// svr_mdc_data.sv : descriptor banks and update buffer
// ============================================================================

module svr_mdc_data
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation leaving the hit stage
    input logic               s2_look_i,
    input logic               s2_need_i,
    input logic [MdcIdxW-1:0] s2_idx_i,

    // modify slot
    output svr_desc_t m_desc_o,
    output mdc_lay_t  m_lay_o,
    input  logic      m_wr_i,
    input  svr_desc_t m_wr_desc_i,
    input  mdc_lay_t  m_wr_lay_i,

    // occupancy for issue
    output logic             s3_held_o,
    output logic             s4_held_o,
    output logic             m_held_o,
    output logic [MdcUpdW:0] avail_o
);

  // ==========================================================================
  // Update buffer
  // ==========================================================================
  logic      [MdcUpdNum-1:0]                   buf_valid_q;
  logic      [MdcUpdNum-1:0]                   buf_dirty_q;
  logic      [MdcUpdNum-1:0][     MdcIdxW-1:0] buf_idx_q;
  svr_desc_t [MdcUpdNum-1:0]                   buf_data_q;
  mdc_lay_t  [MdcUpdNum-1:0]                   buf_lay_q;

  // stage registers
  logic                                        s3_look_q;
  logic                                        s3_need_q;
  logic      [  MdcIdxW-1:0]                   s3_idx_q;
  logic      [MdcUpdNum-1:0]                   s3_match_q;
  logic                                        s4_look_q;
  logic                                        s4_read_q;
  logic      [  MdcIdxW-1:0]                   s4_idx_q;
  logic      [MdcUpdNum-1:0]                   s4_hold_q;
  logic                                        m_look_q;
  logic      [  MdcIdxW-1:0]                   m_idx_q;
  logic      [MdcUpdNum-1:0]                   m_match_q;
  logic                                        m_same_q;
  logic      [MdcUpdNum-1:0]                   m_hold_q;
  svr_desc_t                                   m_bank_q;
  mdc_lay_t                                    m_bank_lay_q;
  logic      [  MdcUpdW-1:0]                   last_entry_q;

  logic      [MdcUpdNum-1:0]                   s2_match;
  logic      [MdcUpdNum-1:0]                   s4_match;
  logic      [MdcUpdNum-1:0]                   alloc_onehot;
  logic      [MdcUpdNum-1:0]                   free_mask;
  logic      [  MdcUpdW-1:0]                   free_entry;
  logic      [  MdcUpdW-1:0]                   match_entry;
  logic                                        m_buf_hit;
  logic      [  MdcUpdW-1:0]                   m_entry;
  logic      [  MdcUpdW-1:0]                   wr_entry;

  // bank ports
  logic      [ MdcBanks-1:0]                   bank_req;
  logic      [ MdcBanks-1:0]                   bank_we;
  logic      [ MdcBanks-1:0][MdcBankAddrW-1:0] bank_addr;
  svr_desc_t [ MdcBanks-1:0]                   bank_rdata;
  mdc_lay_t  [ MdcBanks-1:0]                   bank_lay_rdata;
  logic                                        s3_read;
  logic      [ MdcBankW-1:0]                   s3_bank;
  logic      [ MdcBankW-1:0]                   s4_bank;
  logic      [MdcUpdNum-1:0]                   drain_cand;
  logic                                        drain;
  logic      [  MdcUpdW-1:0]                   drain_entry;
  logic      [ MdcBankW-1:0]                   drain_bank;

  /* verilator lint_off UNUSEDSIGNAL */  // each helper takes its own bits of the index
  function automatic logic [MdcBankW-1:0] bank_of(input logic [MdcIdxW-1:0] idx);
    return idx[MdcWayW-1:1];
  endfunction

  function automatic logic [MdcBankAddrW-1:0] row_of(input logic [MdcIdxW-1:0] idx);
    return {idx[MdcIdxW-1:MdcWayW], idx[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Forwarding compares
  // ==========================================================================
  always_comb begin
    for (int unsigned k = 0; k < MdcUpdNum; k++) begin
      s2_match[k] = buf_valid_q[k] && buf_idx_q[k] == s2_idx_i;
      s4_match[k] = buf_valid_q[k] && buf_idx_q[k] == s4_idx_q;
    end
  end

  // An entry is reusable when clean and not relied on by an operation that
  // skipped its bank read.
  assign free_mask = ~buf_valid_q | ~(buf_dirty_q | s3_match_q | s4_hold_q);

  always_comb begin
    free_entry = '0;

    for (int k = int'(MdcUpdNum) - 1; k >= 0; k--) begin
      if (free_mask[k]) begin
        free_entry = MdcUpdW'(unsigned'(k));

      end
    end
  end

  always_comb begin
    match_entry = '0;
    for (int k = int'(MdcUpdNum) - 1; k >= 0; k--) begin
      if (m_match_q[k]) begin
        match_entry = MdcUpdW'(unsigned'(k));
      end
    end
  end

  // ==========================================================================
  // Modify slot read and write
  // ==========================================================================
  assign m_buf_hit = m_same_q || (|m_match_q);
  assign m_entry   = m_same_q ? last_entry_q : match_entry;
  assign m_desc_o  = m_buf_hit ? buf_data_q[m_entry] : m_bank_q;
  assign m_lay_o   = m_buf_hit ? buf_lay_q[m_entry] : m_bank_lay_q;
  assign wr_entry  = m_buf_hit ? m_entry : free_entry;

  always_comb begin
    alloc_onehot = '0;
    if (m_wr_i && !m_buf_hit) begin
      alloc_onehot[free_entry] = 1'b1;
    end
  end

  // ==========================================================================
  // Bank access and drain
  // ==========================================================================
  assign s3_read = s3_need_q && !(|s3_match_q);
  assign s3_bank = bank_of(s3_idx_q);
  assign s4_bank = bank_of(s4_idx_q);

  always_comb begin
    for (int unsigned k = 0; k < MdcUpdNum; k++) begin
      drain_cand[k] = buf_valid_q[k] && buf_dirty_q[k] &&
          !(s3_read && bank_of(buf_idx_q[k]) == s3_bank);
    end
  end

  always_comb begin
    drain_entry = '0;
    drain       = 1'b0;
    for (int k = int'(MdcUpdNum) - 1; k >= 0; k--) begin
      if (drain_cand[k]) begin
        drain_entry = MdcUpdW'(unsigned'(k));
        drain       = 1'b1;
      end
    end
  end

  assign drain_bank = bank_of(buf_idx_q[drain_entry]);

  always_comb begin
    for (int unsigned b = 0; b < MdcBanks; b++) begin
      bank_req[b]  = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = row_of(buf_idx_q[drain_entry]);
      if (s3_read && s3_bank == MdcBankW'(b)) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = row_of(s3_idx_q);
      end else if (drain && drain_bank == MdcBankW'(b)) begin
        bank_req[b] = 1'b1;
        bank_we[b]  = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < MdcBanks; b++) begin : g_bank
    svr_ram_1p #(
        .Words(MdcBankWords),
        .Width(DescW)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(buf_data_q[drain_entry]),
        .rdata_o(bank_rdata[b])
    );

    // packed end and chunk count beside every descriptor
    svr_ram_1p #(
        .Words(MdcBankWords),
        .Width($bits(mdc_lay_t))
    ) u_lay (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(buf_lay_q[drain_entry]),
        .rdata_o(bank_lay_rdata[b])
    );
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_look_q    <= 1'b0;
      s3_need_q    <= 1'b0;
      s3_match_q   <= '0;
      s4_look_q    <= 1'b0;
      s4_read_q    <= 1'b0;
      s4_hold_q    <= '0;
      m_look_q     <= 1'b0;
      m_match_q    <= '0;
      m_same_q     <= 1'b0;
      m_hold_q     <= '0;
      last_entry_q <= '0;
    end else begin
      s3_look_q    <= s2_look_i;
      s3_need_q    <= s2_need_i;
      s3_match_q   <= s2_look_i ? (s2_match & ~alloc_onehot) : '0;
      s4_look_q    <= s3_look_q;
      s4_read_q    <= s3_read;
      s4_hold_q    <= s3_match_q;
      m_look_q     <= s4_look_q;
      m_match_q    <= s4_look_q ? (s4_match & ~alloc_onehot) : '0;
      m_same_q     <= s4_look_q && m_wr_i && m_look_q && m_idx_q == s4_idx_q;
      m_hold_q     <= s4_hold_q;
      last_entry_q <= wr_entry;
    end
  end

  // Indices and data need no reset: they are used only under the flags above.
  always_ff @(posedge clk_i) begin
    s3_idx_q <= s2_idx_i;
    s4_idx_q <= s3_idx_q;
    m_idx_q  <= s4_idx_q;
    if (s4_read_q) begin
      m_bank_q     <= bank_rdata[s4_bank];
      m_bank_lay_q <= bank_lay_rdata[s4_bank];
    end
  end

  // ==========================================================================
  // Buffer state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
      buf_dirty_q <= '0;
    end else begin
      if (drain) begin
        buf_dirty_q[drain_entry] <= 1'b0;
      end
      if (m_wr_i) begin
        buf_valid_q[wr_entry] <= 1'b1;
        buf_dirty_q[wr_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_wr_i) begin
      buf_idx_q[wr_entry]  <= m_idx_q;
      buf_data_q[wr_entry] <= m_wr_desc_i;
      buf_lay_q[wr_entry]  <= m_wr_lay_i;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  assign s3_held_o = |s3_match_q;
  assign s4_held_o = |s4_hold_q;
  assign m_held_o  = |m_hold_q;

  // Entries reusable now: a held entry is counted by its holder instead
  always_comb begin
    avail_o = '0;
    for (int unsigned k = 0; k < MdcUpdNum; k++) begin
      avail_o = avail_o + (MdcUpdW + 1)'(free_mask[k]);
    end
  end

endmodule
