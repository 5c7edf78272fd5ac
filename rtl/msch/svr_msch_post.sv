// ============================================================================
// svr_msch_post.sv : answer FIFOs of posted destination writes
// ============================================================================

module svr_msch_post
  import svr_pkg::*;
  import svr_msch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry of a destination write freed at its W handshake
    input logic                          push_i,
    input logic           [    EngW-1:0] push_eng_i,
    input svr_msch_meta_t                push_meta_i,
    input logic           [MemLineW-1:0] push_line_i,

    // write response on an engine ID
    input  logic                        pop_i,
    input  logic           [  EngW-1:0] pop_eng_i,
    output svr_msch_meta_t [NumEng-1:0] head_meta_o,

    // compare of the port that carries the engine lanes, in stage E1
    /* verilator lint_off UNUSEDSIGNAL */  // only the engine lanes post writes
    input  logic [NumPort-1:0][MemLineW-1:0] cmp_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumPort-1:0][  NumEng-1:0] cmp_match_o,

    // answer pointers: a write waits until head reaches its mark
    output logic [NumEng-1:0][PostPtrW-1:0] head_o,
    output logic [NumEng-1:0][PostPtrW-1:0] mark_o,
    output logic [NumEng-1:0][PostPtrW-1:0] count_o,

    // destination writes accepted and not yet answered, per engine
    input  logic [NumEng-1:0]               accept_i,
    output logic [NumEng-1:0]               room_o,
    output logic [NumEng-1:0]               room_next_o,
    output logic [NumEng-1:0][PostPtrW-1:0] open_o
);

  // ==========================================================================
  // Open writes per engine
  // ==========================================================================
  // A destination write counts from its acceptance until its answer leaves
  // on msch_wr, a cycle after the pop, so the count never passes the one
  // the engine keeps. The engine lane is refused once EngPostMax are open
  // and the answer FIFO never overflows, whatever the engine does.
  logic [NumEng-1:0][PostPtrW-1:0] open_q;
  logic [NumEng-1:0]               room_q;
  logic                            answer_q;
  logic [  EngW-1:0]               answer_eng_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q     <= 1'b0;
      answer_eng_q <= '0;
    end else begin
      answer_q     <= pop_i;
      answer_eng_q <= pop_eng_i;
    end
  end

  logic [NumEng-1:0][PostPtrW-1:0] open_next;
  logic [NumEng-1:0]               room_next;

  always_comb begin
    for (int e = 0; e < NumEng; e++) begin
      open_next[e] = open_q[e] + PostPtrW'(accept_i[e])
          - PostPtrW'(answer_q && answer_eng_q == EngW'(e));
      room_next[e] = open_next[e] < PostPtrW'(EngPostMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      room_q <= '1;
    end else begin
      open_q <= open_next;
      room_q <= room_next;
    end
  end

  // room in the next cycle feeds the registered lane ready
  assign room_o      = room_q;
  assign room_next_o = room_next;
  assign open_o      = open_q;

  // ==========================================================================
  // One FIFO per engine
  // ==========================================================================
  // Pointers carry a wrap bit, so a mark taken while the FIFO is full still
  // differs from the head. Only a folded key of the line is kept, because a
  // false match only makes a destination write wait longer.
  logic [NumEng-1:0][PostPtrW-1:0] head_q;
  logic [NumEng-1:0][PostPtrW-1:0] tail_q;

  for (genvar e = 0; e < NumEng; e++) begin : g_eng
    logic [EngPostMax-1:0][RdKeyW-1:0] key_q;
    logic [EngPostMax-1:0]             live_q;
    logic                              push;
    logic                              pop;

    assign push = push_i && push_eng_i == EngW'(e);
    assign pop  = pop_i && pop_eng_i == EngW'(e);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[e] <= '0;
        tail_q[e] <= '0;
        live_q    <= '0;
      end else begin
        if (push) begin
          tail_q[e]                       <= tail_q[e] + 1'b1;
          live_q[tail_q[e][PostIdxW-1:0]] <= 1'b1;
        end
        if (pop) begin
          head_q[e]                       <= head_q[e] + 1'b1;
          live_q[head_q[e][PostIdxW-1:0]] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        key_q[tail_q[e][PostIdxW-1:0]] <= rd_key(push_line_i);
      end
    end

    // Tag and context in a RAM. The word of the next head is read in every
    // cycle, so the head is ready when its answer comes. A push to that word
    // in the same cycle is taken from a bypass register, because the RAM
    // returns the old word.
    logic           [PostIdxW-1:0] meta_rd_addr;
    svr_msch_meta_t                meta_rd_data;
    logic                          bypass_q;
    svr_msch_meta_t                bypass_meta_q;

    assign meta_rd_addr = pop ? head_q[e][PostIdxW-1:0] + 1'b1 : head_q[e][PostIdxW-1:0];

    svr_ram_1r1w #(
        .Words(EngPostMax),
        .Width(MetaW)
    ) u_meta_ram (
        .clk_i    (clk_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(meta_rd_addr),
        .rd_data_o(meta_rd_data),
        .wr_en_i  (push),
        .wr_addr_i(tail_q[e][PostIdxW-1:0]),
        .wr_data_i(push_meta_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= 1'b0;
      end else begin
        bypass_q <= push && tail_q[e][PostIdxW-1:0] == meta_rd_addr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        bypass_meta_q <= push_meta_i;
      end
    end

    assign head_meta_o[e] = bypass_q ? bypass_meta_q : meta_rd_data;
    assign head_o[e]      = head_q[e];
    assign mark_o[e]      = tail_q[e] + PostPtrW'(push);
    assign count_o[e]     = tail_q[e] - head_q[e];

    // lines of the writes still unanswered
    always_comb begin
      cmp_match_o[PortHost][e]  = 1'b0;
      cmp_match_o[PortOther][e] = 1'b0;
      for (int s = 0; s < EngPostMax; s++) begin
        cmp_match_o[PortOther][e] |= live_q[s] && key_q[s] == rd_key(cmp_line_i[PortOther]);
      end
    end
  end

endmodule
