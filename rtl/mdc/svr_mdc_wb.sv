// ============================================================================
// svr_mdc_wb.sv : write-back buffer and downstream request port
// ============================================================================

module svr_mdc_wb
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // hit stage
    output logic                free_any_o,
    output logic [  MdcWbW-1:0] free_idx_o,
    input  logic                alloc_i,
    input  logic [MemLineW-1:0] alloc_line_i,
    input  logic                alloc_walk_i,
    input  logic [MemLineW-1:0] look_line_i,
    output logic                look_hit_o,
    output logic [  MdcWbW-1:0] look_idx_o,
    input  logic                take_i,
    input  logic [  MdcWbW-1:0] take_idx_i,

    // modify slot copies the evicted descriptor in
    input logic                   data_we_i,
    input logic      [MdcWbW-1:0] data_idx_i,
    input svr_desc_t              data_i,
    input mdc_lay_t               data_lay_i,

    // install read, the stage before the modify slot
    input  logic                   inst_read_i,
    input  logic      [MdcWbW-1:0] inst_idx_i,
    output svr_desc_t              inst_desc_o,
    output mdc_lay_t               inst_lay_o,

    // write-back errors for the hit stage
    output logic                err_valid_o,
    output logic [  MdcWbW-1:0] err_idx_o,
    output logic [MemLineW-1:0] err_line_o,
    input  logic                err_ack_i,
    input  logic [  MdcWbW-1:0] err_ack_idx_i,
    input  logic                err_seen_i,
    input  logic [  MdcWbW-1:0] err_seen_idx_i,
    output logic                err_logged_o,
    output logic                walk_busy_o,

    // fills from the MSHRs
    input  logic                fill_valid_i,
    input  logic [   MshrW-1:0] fill_mshr_i,
    input  logic [MemLineW-1:0] fill_line_i,
    input  logic [   PartW-1:0] fill_part_i,
    output logic                fill_ack_o,

    // svr_msch
    output logic       mdc_msch_valid_o,
    input  logic       mdc_msch_ready_i,
    output svr_dreq_t  mdc_msch_req_o,
    output svr_wdata_t mdc_msch_wdata_o,
    input  logic       msch_wr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the write context is not used
    input  svr_dwr_t   msch_wr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic       [MdcWbNum-1:0]                valid_q;
  logic       [MdcWbNum-1:0]                newest_q;
  logic       [MdcWbNum-1:0]                walk_q;
  logic       [MdcWbNum-1:0]                ready_q;  // data written
  logic       [MdcWbNum-1:0]                sent_q;
  logic       [MdcWbNum-1:0]                done_q;  // answered, error handled
  logic       [MdcWbNum-1:0]                err_q;  // error waits for the hit stage
  logic       [MdcWbNum-1:0]                logged_q;
  logic       [MdcWbNum-1:0][MdcWbUseW-1:0] inst_cnt_q;  // installs still to read it
  logic       [MdcWbNum-1:0][ MemLineW-1:0] line_q;
  logic       [MdcWbNum-1:0][ MdcWbNum-1:0] older_q;  // unsent older copies of the line

  mdc_lay_t   [MdcWbNum-1:0]                lay_q;
  mdc_lay_t                                 inst_lay_q;
  logic       [  MdcWbW-1:0]                err_ptr_q;
  logic       [MdcWbNum-1:0]                err_upper;

  logic                                     last_valid_q;
  logic       [  MdcWbW-1:0]                last_idx_q;

  logic       [MdcWbNum-1:0]                look_match;
  logic       [MdcWbNum-1:0]                take_inc;
  logic       [MdcWbNum-1:0]                take_dec;
  logic                                     wr_ret;
  logic       [  MdcWbW-1:0]                wr_ret_idx;
  logic       [MdcWbNum-1:0]                send_mask;
  logic                                     send_any;
  logic       [  MdcWbW-1:0]                send_idx;

  // request port
  logic                                     out_valid_q;
  svr_dreq_t                                out_req_q;
  svr_wdata_t                               out_wdata_q;
  logic                                     rd_pend_q;
  logic       [  MdcWbW-1:0]                rd_idx_q;
  logic                                     fill_first_q;
  logic                                     pick_fill;
  logic                                     pick_wb;
  logic                                     ram_read;
  logic       [  MdcWbW-1:0]                ram_raddr;
  svr_desc_t                                ram_rdata;

  assign wr_ret     = msch_wr_valid_i && msch_wr_i.tag.src == SrcMdcWb;
  assign wr_ret_idx = msch_wr_i.tag.idx[MdcWbW-1:0];

  always_comb begin
    free_idx_o = '0;
    free_any_o = 1'b0;
    for (int k = int'(MdcWbNum) - 1; k >= 0; k--) begin
      if (!valid_q[k]) begin
        free_idx_o = MdcWbW'(unsigned'(k));
        free_any_o = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // The newest flag of an older copy drops one cycle after a new entry of
  // the same line, so in that cycle the new entry is preferred.
  always_comb begin
    for (int unsigned k = 0; k < MdcWbNum; k++) begin
      look_match[k] = valid_q[k] && newest_q[k] && line_q[k] == look_line_i;
    end
  end

  always_comb begin
    look_idx_o = '0;
    for (int k = int'(MdcWbNum) - 1; k >= 0; k--) begin
      if (look_match[k]) begin
        look_idx_o = MdcWbW'(unsigned'(k));
      end
    end
    if (last_valid_q && look_match[last_idx_q]) begin
      look_idx_o = last_idx_q;
    end
  end

  assign look_hit_o = |look_match;

  // ==========================================================================
  // Errors and walk tracking
  // ==========================================================================
  // Errored entries are offered round robin, so an entry whose set is
  // fully pinned and keeps being retried cannot hold back the others.
  always_comb begin
    err_idx_o = '0;
    for (int unsigned k = 0; k < MdcWbNum; k++) begin
      err_upper[k] = err_q[k] && MdcWbW'(k) >= err_ptr_q;
    end
    for (int k = int'(MdcWbNum) - 1; k >= 0; k--) begin
      if (err_q[k]) begin
        err_idx_o = MdcWbW'(unsigned'(k));
      end
    end
    for (int k = int'(MdcWbNum) - 1; k >= 0; k--) begin
      if (err_upper[k]) begin
        err_idx_o = MdcWbW'(unsigned'(k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ptr_q <= '0;
    end else if (err_seen_i) begin
      err_ptr_q <= err_seen_idx_i + 1'b1;
    end
  end

  assign err_valid_o  = |err_q;
  assign err_line_o   = line_q[err_idx_o];
  assign err_logged_o = logged_q[err_idx_o];
  assign walk_busy_o  = |(valid_q & walk_q);

  // ==========================================================================
  // Entry state
  // ==========================================================================
  always_comb begin
    for (int unsigned k = 0; k < MdcWbNum; k++) begin
      take_inc[k] = take_i && take_idx_i == MdcWbW'(k);
      take_dec[k] = inst_read_i && inst_idx_i == MdcWbW'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      newest_q     <= '0;
      walk_q       <= '0;
      ready_q      <= '0;
      sent_q       <= '0;
      done_q       <= '0;
      err_q        <= '0;
      logged_q     <= '0;
      inst_cnt_q   <= '0;
      older_q      <= '0;
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
    end else begin
      last_valid_q <= alloc_i;
      last_idx_q   <= free_idx_o;

      for (int unsigned k = 0; k < MdcWbNum; k++) begin
        if (take_inc[k] && !take_dec[k]) begin
          inst_cnt_q[k] <= inst_cnt_q[k] + 1'b1;
        end else if (take_dec[k] && !take_inc[k]) begin
          inst_cnt_q[k] <= inst_cnt_q[k] - 1'b1;
        end

        if (last_valid_q && MdcWbW'(k) != last_idx_q && line_q[k] == line_q[last_idx_q]) begin
          newest_q[k] <= 1'b0;
        end

        // A new copy is sent only after every older copy of its line, which
        // may sit at a higher index
        if (last_valid_q && MdcWbW'(k) == last_idx_q) begin
          for (int unsigned j = 0; j < MdcWbNum; j++) begin
            older_q[k][j] <= j != k && valid_q[j] && !sent_q[j] &&
                             !(pick_wb && send_idx == MdcWbW'(j)) && line_q[j] == line_q[k];
          end
        end else if (pick_wb) begin
          older_q[k][send_idx] <= 1'b0;
        end

        if (valid_q[k] && done_q[k] && inst_cnt_q[k] == '0 && !take_inc[k]) begin
          valid_q[k] <= 1'b0;
        end
      end

      if (data_we_i) begin
        ready_q[data_idx_i] <= 1'b1;
      end
      if (pick_wb) begin
        sent_q[send_idx] <= 1'b1;
      end
      if (wr_ret) begin
        if (msch_wr_i.resp == RespOkay) begin
          done_q[wr_ret_idx] <= 1'b1;
        end else begin
          err_q[wr_ret_idx] <= 1'b1;
        end
      end
      if (err_seen_i) begin
        logged_q[err_seen_idx_i] <= 1'b1;
      end
      if (err_ack_i) begin
        err_q[err_ack_idx_i]  <= 1'b0;
        done_q[err_ack_idx_i] <= 1'b1;
      end

      if (alloc_i) begin
        valid_q[free_idx_o]  <= 1'b1;
        newest_q[free_idx_o] <= 1'b1;
        walk_q[free_idx_o]   <= alloc_walk_i;
        ready_q[free_idx_o]  <= 1'b0;
        sent_q[free_idx_o]   <= 1'b0;
        done_q[free_idx_o]   <= 1'b0;
        err_q[free_idx_o]    <= 1'b0;
        logged_q[free_idx_o] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_idx_o] <= alloc_line_i;
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  // Installs read at a fixed pipeline time, so a send waits for the port.
  assign ram_read  = inst_read_i || pick_wb;
  assign ram_raddr = inst_read_i ? inst_idx_i : send_idx;

  svr_ram_1r1w #(
      .Words(MdcDataRamWords),
      .Width(DescW)
  ) u_data (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(MdcDataRamW'(ram_raddr)),
      .rd_data_o(ram_rdata),
      .wr_en_i  (data_we_i),
      .wr_addr_i(MdcDataRamW'(data_idx_i)),
      .wr_data_i(data_i)
  );

  assign inst_desc_o = ram_rdata;

  always_ff @(posedge clk_i) begin
    if (data_we_i) begin
      lay_q[data_idx_i] <= data_lay_i;
    end
    if (inst_read_i) begin
      inst_lay_q <= lay_q[inst_idx_i];
    end
  end

  assign inst_lay_o = inst_lay_q;

  // ==========================================================================
  // Request port
  // ==========================================================================
  always_comb begin
    send_idx = '0;
    send_any = 1'b0;
    for (int k = int'(MdcWbNum) - 1; k >= 0; k--) begin
      send_mask[k] = valid_q[k] && ready_q[k] && !sent_q[k] && older_q[k] == '0;
      if (send_mask[k]) begin
        send_idx = MdcWbW'(unsigned'(k));
        send_any = 1'b1;
      end
    end
  end

  // Fills and write-backs take turns while both wait
  always_comb begin
    pick_fill = 1'b0;
    pick_wb   = 1'b0;
    if (!out_valid_q && !rd_pend_q) begin
      if (fill_valid_i && (fill_first_q || !send_any || inst_read_i)) begin
        pick_fill = 1'b1;
      end else if (send_any && !inst_read_i) begin
        pick_wb = 1'b1;
      end
    end
  end

  assign fill_ack_o = pick_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      rd_pend_q    <= 1'b0;
      rd_idx_q     <= '0;
      fill_first_q <= 1'b0;
    end else begin
      rd_pend_q <= pick_wb;
      if (pick_wb) begin
        rd_idx_q <= send_idx;
      end
      if (pick_fill) begin
        fill_first_q <= 1'b0;
      end else if (pick_wb) begin
        fill_first_q <= 1'b1;
      end
      if (out_valid_q && mdc_msch_ready_i) begin
        out_valid_q <= 1'b0;
      end else if (pick_fill || rd_pend_q) begin
        out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fill) begin
      out_req_q         <= '0;
      out_req_q.addr    <= mem_line_addr(fill_line_i);
      out_req_q.tag.src <= SrcMdcFill;
      out_req_q.tag.idx <= TrkW'(fill_mshr_i);
      out_req_q.prio    <= PrioShare;
      out_req_q.part    <= fill_part_i;
      out_wdata_q       <= '0;
    end else if (rd_pend_q) begin
      out_req_q         <= '0;
      out_req_q.write   <= 1'b1;
      out_req_q.addr    <= mem_line_addr(line_q[rd_idx_q]);
      out_req_q.tag.src <= SrcMdcWb;
      out_req_q.tag.idx <= TrkW'(rd_idx_q);
      out_req_q.prio    <= PrioBg;
      out_wdata_q.strb  <= '1;
      out_wdata_q.data  <= ram_rdata;
    end
  end

  assign mdc_msch_valid_o = out_valid_q;
  assign mdc_msch_req_o   = out_req_q;
  assign mdc_msch_wdata_o = out_wdata_q;

endmodule
