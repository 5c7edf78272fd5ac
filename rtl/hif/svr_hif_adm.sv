// ============================================================================
// svr_hif_adm.sv : address admission, region lookup and burst split
// ============================================================================

module svr_hif_adm
  import svr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // AXI address channel
    input  logic                 ax_valid_i,
    output logic                 ax_ready_o,
    input  logic [  HostIdW-1:0] ax_id_i,
    input  logic [HostAddrW-1:0] ax_addr_i,
    input  logic [          7:0] ax_len_i,
    input  logic [          2:0] ax_size_i,
    input  logic [          1:0] ax_burst_i,
    input  logic [HostUserW-1:0] ax_user_i,

    input svr_region_t [NumRegion-1:0] region_i,

    // line in the splitter, taken when a tracker is granted
    output logic                      line_valid_o,
    input  logic                      line_take_i,
    output logic      [HostLineW-1:0] line_addr_o,
    output logic      [  HostIdW-1:0] line_id_o,
    output logic      [    PartW-1:0] line_part_o,
    output logic      [  RegionW-1:0] line_region_o,
    output svr_resp_e                 line_resp_o,
    output logic                      line_first_o,
    output logic                      line_last_o,
    output logic      [          8:0] line_beats_o,
    output logic      [HostStrbW-1:0] line_lanes_o,

    // error log
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output svr_err_t err_o
);

  localparam int unsigned ReqW = HostIdW + HostAddrW + 8 + 3 + 2 + PartW;
  localparam int unsigned PageByteW = PageOffW + 5;
  localparam logic [PageByteW-1:0] PageBytes = PageByteW'(13'h1000);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] BurstRsvd = 2'b11;

  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [HostAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [PartW-1:0]     part;
  } adm_req_t;

  // ==========================================================================
  // Input buffer
  // ==========================================================================
  adm_req_t fifo_in;
  adm_req_t fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level not needed
  logic [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_pop;

  assign fifo_in.id    = ax_id_i;
  assign fifo_in.addr  = ax_addr_i;
  assign fifo_in.len   = ax_len_i;
  assign fifo_in.size  = ax_size_i;
  assign fifo_in.burst = ax_burst_i;
  assign fifo_in.part  = ax_user_i;

  svr_fifo #(
      .Width(ReqW),
      .Depth(2)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ax_valid_i && enable_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign ax_ready_o = fifo_in_ready && enable_i;

  // ==========================================================================
  // Burst checks and region compares on the buffer head
  // ==========================================================================
  logic [HostPageW-1:0] req_page;
  logic [NumRegion-1:0] region_hit;
  logic [2:0] size_eff;
  logic [PageByteW-1:0] start_aligned;
  logic [PageByteW-1:0] burst_bytes;
  logic [PageByteW-1:0] burst_end;
  logic wrap_len_ok;
  logic size_ok;
  logic addr_aligned;
  logic burst_bad;

  assign req_page = fifo_out.addr[HostAddrW-1:PageOffW];

  always_comb begin
    for (int unsigned n = 0; n < NumRegion; n++) begin
      region_hit[n] = region_i[n].en && (req_page >= region_i[n].base)
                   && (req_page <= region_i[n].limit);
    end
  end

  assign size_ok = fifo_out.size <= 3'd6;
  assign size_eff = size_ok ? fifo_out.size : 3'd6;
  assign start_aligned = PageByteW'(fifo_out.addr[PageOffW-1:0])
                       & ~((PageByteW'(1'b1) << size_eff) - PageByteW'(1'b1));
  assign burst_bytes = (PageByteW'(fifo_out.len) + 1'b1) << size_eff;
  assign burst_end = start_aligned + burst_bytes;
  assign addr_aligned = PageByteW'(fifo_out.addr[PageOffW-1:0]) == start_aligned;
  assign wrap_len_ok   = (fifo_out.len == 8'd1) || (fifo_out.len == 8'd3)
                      || (fifo_out.len == 8'd7) || (fifo_out.len == 8'd15);

  always_comb begin
    burst_bad = !size_ok;
    case (fifo_out.burst)
      BurstIncr: burst_bad = burst_bad || (burst_end > PageBytes);
      BurstWrap: burst_bad = burst_bad || !wrap_len_ok || !addr_aligned;
      BurstRsvd: burst_bad = 1'b1;
      default:   burst_bad = burst_bad;
    endcase
  end

  // ==========================================================================
  // Region select and error report
  // ==========================================================================
  // The region compares run on the buffer head and load the splitter
  // directly. While an error report is pending, no burst leaves the buffer,
  // so the pop never waits on the compares.
  logic hit_any;
  logic [RegionW-1:0] hit_idx;
  svr_resp_e lookup_resp;
  logic err_valid_q;
  svr_err_t err_q;
  logic split_free;
  logic lookup_move;

  svr_hif_ffs #(
      .N        (NumRegion),
      .GroupSize(4)
  ) u_region_ffs (
      .req_i  (region_hit),
      .valid_o(hit_any),
      .idx_o  (hit_idx)
  );

  always_comb begin
    if (burst_bad) begin
      lookup_resp = RespSlverr;
    end else if (!hit_any) begin
      lookup_resp = RespDecerr;
    end else begin
      lookup_resp = RespOkay;
    end
  end

  assign lookup_move = fifo_out_valid && split_free && (!err_valid_q || err_ready_i);
  assign fifo_pop    = lookup_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (lookup_move && lookup_resp != RespOkay) begin
      err_valid_q <= 1'b1;
    end else if (err_ready_i) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_move && lookup_resp != RespOkay) begin
      err_q.code   <= (lookup_resp == RespSlverr) ? ErrBurst : ErrDecerr;
      err_q.part   <= fifo_out.part;
      err_q.region <= '0;
      err_q.addr   <= fifo_out.addr;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ==========================================================================
  // Burst splitter
  // ==========================================================================
  logic split_valid_q;
  logic [HostIdW-1:0] split_id_q;
  logic [PartW-1:0] split_part_q;
  logic [HostAddrW-1:0] split_addr_q;
  logic [2:0] split_size_q;
  logic [1:0] split_burst_q;
  logic [8:0] split_left_q;
  logic [8:0] split_beats_q;
  logic [9:0] split_wrap_q;
  logic [RegionW-1:0] split_region_q;
  svr_resp_e split_resp_q;
  logic split_first_q;
  logic split_last;
  logic [PageOffW-1:0] beat_aligned;
  logic [PageOffW-1:0] beat_next;
  logic [PageOffW-1:0] addr_next;
  logic [6:0] size_bytes;
  logic [2:0] lookup_size_eff;
  logic [9:0] lookup_wrap;

  assign split_last      = split_left_q == 9'd1;
  assign split_free      = !split_valid_q || (line_take_i && split_last);

  assign lookup_size_eff = size_eff;
  assign lookup_wrap     = 10'(((11'(fifo_out.len) + 1'b1) << lookup_size_eff) - 1'b1);

  assign size_bytes      = 7'(1'b1) << split_size_q;
  assign beat_aligned    = split_addr_q[PageOffW-1:0] & ~PageOffW'(size_bytes - 1'b1);
  assign beat_next       = beat_aligned + PageOffW'(size_bytes);

  always_comb begin
    case (split_burst_q)
      BurstFixed: addr_next = split_addr_q[PageOffW-1:0];
      BurstWrap: begin
        addr_next = (split_addr_q[PageOffW-1:0] & ~PageOffW'(split_wrap_q))
                  | (beat_next & PageOffW'(split_wrap_q));
      end
      default:    addr_next = beat_next;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (lookup_move) begin
      split_valid_q <= 1'b1;
    end else if (line_take_i && split_last) begin
      split_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_move) begin
      split_id_q     <= fifo_out.id;
      split_part_q   <= fifo_out.part;
      split_addr_q   <= fifo_out.addr;
      split_size_q   <= lookup_size_eff;
      split_burst_q  <= fifo_out.burst;
      split_left_q   <= 9'(fifo_out.len) + 1'b1;
      split_beats_q  <= 9'(fifo_out.len) + 1'b1;
      split_wrap_q   <= lookup_wrap;
      split_region_q <= hit_idx;
      split_resp_q   <= lookup_resp;
      split_first_q  <= 1'b1;
    end else if (line_take_i) begin
      split_addr_q[PageOffW-1:0] <= addr_next;
      split_left_q               <= split_left_q - 1'b1;
      split_first_q              <= 1'b0;
    end
  end

  // ==========================================================================
  // Line outputs
  // ==========================================================================
  logic [LineOffW-1:0] lane_lo;
  logic [LineOffW-1:0] lane_hi;

  assign lane_lo = split_addr_q[LineOffW-1:0];
  assign lane_hi = split_addr_q[LineOffW-1:0] | LineOffW'(size_bytes - 1'b1);

  always_comb begin
    for (int unsigned b = 0; b < HostStrbW; b++) begin
      line_lanes_o[b] = (LineOffW'(b) >= lane_lo) && (LineOffW'(b) <= lane_hi);
    end
  end

  assign line_valid_o  = split_valid_q;
  assign line_addr_o   = split_addr_q[HostAddrW-1:LineOffW];
  assign line_id_o     = split_id_q;
  assign line_part_o   = split_part_q;
  assign line_region_o = split_region_q;
  assign line_resp_o   = split_resp_q;
  assign line_first_o  = split_first_q;
  assign line_last_o   = split_last;
  assign line_beats_o  = split_beats_q;

endmodule
