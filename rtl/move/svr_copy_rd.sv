// ============================================================================
// svr_copy_rd.sv : copy-read issue and in-order line buffer
// ============================================================================

module svr_copy_rd
  import svr_pkg::*;
  import svr_copy_pkg::*;
#(
    parameter int unsigned Eng = EngTier
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    input  logic                     start_i,
    input  logic     [PageLines-1:0] lines_i,
    input  logic                     stop_i,
    input  svr_eop_t                 base_i,
    input  logic     [PageLines-1:0] two_i,
    output logic                     idle_o,

    // Copy reads into svr_mdc
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output svr_eop_t op_o,

    // Decoded lines from svr_ldec
    input logic     ldec_eng_rd_valid_i,
    input svr_crd_t ldec_eng_rd_i,

    // Lines in copy order
    output logic                 line_valid_o,
    input  logic                 line_ready_i,
    output logic [ LineIdxW-1:0] line_idx_o,
    output logic [HostDataW-1:0] line_data_o,

    // Copy-read error, line dropped
    output logic                err_o,
    output logic [LineIdxW-1:0] err_line_o
);

  localparam logic [LineBufW-1:0] LastEntry = LineBufW'(LineBufDepth - 1);
  localparam int unsigned FlightW = $clog2(RdqEngNum + 1);
  localparam int unsigned SlotSelW = $clog2(CopySlots);

  // ==========================================================================
  // Lines still to read
  // ==========================================================================
  logic [PageLines-1:0] todo_q;
  logic [ LineIdxW-1:0] next_line;
  logic                 next_two;
  logic                 issue;

  always_comb begin
    next_line = '0;
    for (int line = PageLines - 1; line >= 0; line--) begin
      if (todo_q[line]) begin
        next_line = LineIdxW'(line);
      end
    end
  end

  // ==========================================================================
  // Decoded lines
  // ==========================================================================
  // A line is registered before it is taken, because its data is written to
  // the line buffer RAM, and an input straight into a RAM pin cannot meet
  // hold against the later clock of the macros.
  logic     rd_take;
  logic     rd_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the engine is matched before the register
  svr_crd_t rd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_take = ldec_eng_rd_valid_i && (ldec_eng_rd_i.eng == EngW'(Eng));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      rd_q <= ldec_eng_rd_i;
    end
  end

  // ==========================================================================
  // Copy slots
  // ==========================================================================
  // A slot names the svr_ldec copy entry of a read in flight and is free
  // again at its return. It records the buffer entry that takes the data.
  // The layout sizes keep fewer slots than a slot number can name, so the
  // slot arrays are indexed by the low bits alone.
  logic [CopySlots-1:0]               slot_busy_q;
  logic [CopySlots-1:0][LineBufW-1:0] slot_entry_q;
  logic [CopySlots-1:0]               slot_two_q;
  logic                               slot_free;
  logic [CopySlotW-1:0]               free_slot;
  logic                               ret;
  /* verilator lint_off UNUSEDSIGNAL */  // high bits unused at the layout sizes
  logic [CopySlotW-1:0]               ret_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ LineBufW-1:0]               ret_entry;
  logic [ SlotSelW-1:0]               free_sel;
  logic [ SlotSelW-1:0]               ret_sel;

  always_comb begin
    slot_free = 1'b0;
    free_slot = '0;
    for (int slot = CopySlots - 1; slot >= 0; slot--) begin
      if (!slot_busy_q[slot]) begin
        slot_free = 1'b1;
        free_slot = CopySlotW'(slot);
      end
    end
  end

  assign ret       = rd_valid_q;
  assign ret_slot  = rd_q.slot;
  assign free_sel  = free_slot[SlotSelW-1:0];
  assign ret_sel   = ret_slot[SlotSelW-1:0];
  assign ret_entry = slot_entry_q[ret_sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      if (ret) begin
        slot_busy_q[ret_sel] <= 1'b0;
      end
      if (issue) begin
        slot_busy_q[free_sel] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Buffer entry state
  // ==========================================================================
  svr_copy_entry_e [LineBufDepth-1:0]               state_q;
  logic            [LineBufDepth-1:0][LineIdxW-1:0] line_q;
  logic            [LineBufDepth-1:0]               err_q;
  logic            [    LineBufW-1:0]               tail_q;
  logic            [    LineBufW-1:0]               head_q;
  logic                                             head_full;
  logic                                             fetch;
  logic                                             take;

  // Issue register: a request once shown is held until taken
  logic                                             op_valid_q;
  svr_eop_t                                         op_q;

  // Scheduler entries of the copy reads in flight: at most the engine's read
  // entries in svr_msch, so that the lane never refuses one and svr_ldec
  // never stalls on it. A packed line that spans two beats takes two.
  logic            [     FlightW-1:0]               flight_q;
  logic                                             room;

  assign next_two = two_i[next_line];
  assign room = next_two ? (flight_q <= FlightW'(RdqEngNum - 2)) :
      (flight_q <= FlightW'(RdqEngNum - 1));
  assign issue = (todo_q != '0) && !stop_i && (state_q[tail_q] == EntryFree) && slot_free &&
      room && (!op_valid_q || op_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q     <= '0;
      op_valid_q <= 1'b0;
      tail_q     <= '0;
    end else begin
      if (start_i) begin
        todo_q <= lines_i;
      end else if (stop_i) begin
        todo_q <= '0;
      end else if (issue) begin
        todo_q[next_line] <= 1'b0;
      end
      if (issue) begin
        op_valid_q <= 1'b1;
        tail_q     <= (tail_q == LastEntry) ? '0 : tail_q + 1'b1;
      end else if (op_ready_i) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_q                   <= base_i;
      op_q.op                <= LopCopyRd;
      op_q.eng               <= EngW'(Eng);
      op_q.slot              <= free_slot;
      op_q.line              <= next_line;
      op_q.hold              <= 1'b0;
      op_q.force_age         <= 1'b0;
      slot_entry_q[free_sel] <= tail_q;
      slot_two_q[free_sel]   <= next_two;
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + (issue ? FlightW'(next_two) + 1'b1 : '0) -
          (ret ? FlightW'(slot_two_q[ret_sel]) + 1'b1 : '0);
    end
  end

  // ==========================================================================
  // Head entry into the output register, in issue order
  // ==========================================================================
  // An entry is freed when its data is read from the RAM. Its next write can
  // come only after a new issue, so a read never meets a write of its entry.
  logic                out_valid_q;
  logic                out_err_q;
  logic [LineIdxW-1:0] out_line_q;

  assign head_full = state_q[head_q] == EntryFull;
  assign take      = out_valid_q && (out_err_q || line_ready_i);
  assign fetch     = head_full && (!out_valid_q || take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {LineBufDepth{EntryFree}};
      head_q      <= '0;
      out_valid_q <= 1'b0;
      out_err_q   <= 1'b0;
      out_line_q  <= '0;
    end else begin
      if (issue) begin
        state_q[tail_q] <= EntryWait;
      end
      if (ret) begin
        state_q[ret_entry] <= EntryFull;
      end
      if (fetch) begin
        state_q[head_q] <= EntryFree;
        head_q          <= (head_q == LastEntry) ? '0 : head_q + 1'b1;
        out_valid_q     <= 1'b1;
        out_err_q       <= err_q[head_q];
        out_line_q      <= line_q[head_q];
      end else if (take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      line_q[tail_q] <= next_line;
    end
    if (ret) begin
      err_q[ret_entry] <= rd_q.resp != RespOkay;
    end
  end

  // ==========================================================================
  // Line data
  // ==========================================================================
  svr_ram_1r1w #(
      .Words(LineBufDepth),
      .Width(HostDataW)
  ) u_data (
      .clk_i    (clk_i),
      .rd_en_i  (fetch),
      .rd_addr_i(head_q),
      .rd_data_o(line_data_o),
      .wr_en_i  (ret),
      .wr_addr_i(ret_entry),
      .wr_data_i(rd_q.data)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign line_valid_o = out_valid_q && !out_err_q;
  assign line_idx_o = out_line_q;
  assign err_o = out_valid_q && out_err_q;
  assign err_line_o = out_line_q;

  assign idle_o = (todo_q == '0) && !op_valid_q && !out_valid_q &&
      (state_q == {LineBufDepth{EntryFree}});

endmodule
