// ============================================================================
// svr_axi_host.sv : host AXI4 master for the top-level testbench
// ============================================================================

module svr_axi_host #(
  parameter int unsigned IdW     = 8,
  parameter int unsigned AddrW   = 48,
  parameter int unsigned DataW   = 512,
  parameter int unsigned UserW   = 4,
  parameter int unsigned NumPart = 16
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  output logic               s_awvalid_o,
  input  logic               s_awready_i,
  output logic [IdW-1:0]     s_awid_o,
  output logic [AddrW-1:0]   s_awaddr_o,
  output logic [7:0]         s_awlen_o,
  output logic [2:0]         s_awsize_o,
  output logic [1:0]         s_awburst_o,
  output logic               s_awlock_o,
  output logic [3:0]         s_awcache_o,
  output logic [2:0]         s_awprot_o,
  output logic [3:0]         s_awqos_o,
  output logic [UserW-1:0]   s_awuser_o,
  output logic               s_wvalid_o,
  input  logic               s_wready_i,
  output logic [DataW-1:0]   s_wdata_o,
  output logic [DataW/8-1:0] s_wstrb_o,
  output logic               s_wlast_o,
  input  logic               s_bvalid_i,
  output logic               s_bready_o,
  input  logic [IdW-1:0]     s_bid_i,
  input  logic [1:0]         s_bresp_i,
  output logic               s_arvalid_o,
  input  logic               s_arready_i,
  output logic [IdW-1:0]     s_arid_o,
  output logic [AddrW-1:0]   s_araddr_o,
  output logic [7:0]         s_arlen_o,
  output logic [2:0]         s_arsize_o,
  output logic [1:0]         s_arburst_o,
  output logic               s_arlock_o,
  output logic [3:0]         s_arcache_o,
  output logic [2:0]         s_arprot_o,
  output logic [3:0]         s_arqos_o,
  output logic [UserW-1:0]   s_aruser_o,
  input  logic               s_rvalid_i,
  output logic               s_rready_o,
  input  logic [IdW-1:0]     s_rid_i,
  input  logic [DataW-1:0]   s_rdata_i,
  input  logic [1:0]         s_rresp_i,
  input  logic               s_rlast_i
);

  // ==========================================================================
  // Types and state
  // ==========================================================================
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned NumId = 1 << IdW;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    logic [1:0]       burst;
    logic             lock;
    logic [UserW-1:0] user;
  } req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } beat_t;

  typedef struct packed {
    logic [7:0]       len;
    logic [UserW-1:0] part;
    logic [63:0]      accepted;
    logic [8:0]       beats;
  } burst_t;

  req_t   aw_q[$];
  beat_t  w_q[$];
  req_t   ar_q[$];
  burst_t rd_burst[NumId][$];
  burst_t wr_burst[NumId][$];

  // handshakes seen at the last rising edge
  bit     aw_hs;
  bit     w_hs;
  bit     ar_hs;
  bit     r_hs;
  bit     b_hs;

  // knobs
  int unsigned     r_ready_pct = 100;
  int unsigned     b_ready_pct = 100;
  int unsigned     valid_pct   = 100;
  longint unsigned rng_state   = 64'h2545_f491_4f6c_dd1d;
  string           test_name   = "svr_axi_host";

  // outstanding lines and statistics
  int              part_rd_lines[NumPart];
  int              part_wr_lines[NumPart];
  int              lines_out;
  longint unsigned cycle;
  longint unsigned n_r_beats;
  longint unsigned n_b;
  longint unsigned n_ar;
  longint unsigned n_aw;
  longint unsigned lat_sum;
  longint unsigned lat_count;
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned resp_count[4];

  // ==========================================================================
  // Knobs and queries
  // ==========================================================================
  function automatic void set_resp_ready(int r_pct, int b_pct);
    r_ready_pct = r_pct;
    b_ready_pct = b_pct;
  endfunction

  function automatic void set_valid_rate(int pct);
    valid_pct = pct;
  endfunction

  function automatic void set_seed(longint unsigned seed);
    rng_state = seed ^ 64'h2545_f491_4f6c_dd1d;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic void set_test_name(string name);
    test_name = name;
  endfunction

  function automatic int outstanding_lines(int part);
    return part_rd_lines[part] + part_wr_lines[part];
  endfunction

  function automatic int outstanding_reads(int part);
    return part_rd_lines[part];
  endfunction

  function automatic int outstanding_writes(int part);
    return part_wr_lines[part];
  endfunction

  function automatic int total_outstanding();
    return aw_q.size() + ar_q.size() + w_q.size() + lines_out;
  endfunction

  function automatic bit idle();
    return total_outstanding() == 0 && !s_awvalid_o && !s_arvalid_o && !s_wvalid_o;
  endfunction

  function automatic int queued();
    return aw_q.size() + ar_q.size();
  endfunction

  function automatic void reset_stats();
    n_r_beats = 0;
    n_b       = 0;
    n_ar      = 0;
    n_aw      = 0;
    lat_sum   = 0;
    lat_count = 0;
    lat_min   = '1;
    lat_max   = 0;
    for (int resp = 0; resp < 4; resp++) resp_count[resp] = 0;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function automatic void read(int id, longint unsigned addr, int len, int size, int burst,
                               int part, bit lock = 1'b0);
    req_t req;
    req.id    = IdW'(id);
    req.addr  = AddrW'(addr);
    req.len   = 8'(len);
    req.size  = 3'(size);
    req.burst = 2'(burst);
    req.lock  = lock;
    req.user  = UserW'(part);
    ar_q.push_back(req);
    part_rd_lines[part] += len + 1;
    lines_out += len + 1;
  endfunction

  // data and strb hold one entry per beat
  function automatic void write(int id, longint unsigned addr, int len, int size, int burst,
                                int part, ref logic [DataW-1:0] data[$],
                                ref logic [StrbW-1:0] strb[$], input bit lock = 1'b0);
    req_t  req;
    beat_t beat;
    req.id    = IdW'(id);
    req.addr  = AddrW'(addr);
    req.len   = 8'(len);
    req.size  = 3'(size);
    req.burst = 2'(burst);
    req.lock  = lock;
    req.user  = UserW'(part);
    aw_q.push_back(req);
    for (int index = 0; index <= len; index++) begin
      beat.data = data[index];
      beat.strb = strb[index];
      beat.last = index == len;
      w_q.push_back(beat);
    end
    part_wr_lines[part] += len + 1;
    lines_out += len + 1;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit draw(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return (next_random() % 100) < pct;
  endfunction

  function automatic void fail(string reason);
    $fatal(1, "TEST FAILED: %s: host port: %s", test_name, reason);
  endfunction

  // ==========================================================================
  // Handshake sampling and response tracking
  // ==========================================================================
  // Handshakes are taken at the rising edge by a plain always block, which
  // sees the values from before the edge. The drivers below act on them at
  // the next falling edge.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hs = 1'b0;
      w_hs  = 1'b0;
      ar_hs = 1'b0;
      r_hs  = 1'b0;
      b_hs  = 1'b0;
      for (int id = 0; id < NumId; id++) begin
        rd_burst[id].delete();
        wr_burst[id].delete();
      end
      for (int part = 0; part < NumPart; part++) begin
        part_rd_lines[part] = 0;
        part_wr_lines[part] = 0;
      end
      lines_out = 0;
    end else begin
      burst_t          burst;
      longint unsigned latency;
      cycle++;
      aw_hs = s_awvalid_o && s_awready_i;
      w_hs  = s_wvalid_o && s_wready_i;
      ar_hs = s_arvalid_o && s_arready_i;
      r_hs  = s_rvalid_i && s_rready_o;
      b_hs  = s_bvalid_i && s_bready_o;

      if (ar_hs) begin
        burst          = '0;
        burst.len      = s_arlen_o;
        burst.part     = s_aruser_o;
        burst.accepted = cycle;
        rd_burst[s_arid_o].push_back(burst);
        n_ar++;
      end
      if (aw_hs) begin
        burst          = '0;
        burst.len      = s_awlen_o;
        burst.part     = s_awuser_o;
        burst.accepted = cycle;
        wr_burst[s_awid_o].push_back(burst);
        n_aw++;
      end

      if (r_hs) begin
        if (rd_burst[s_rid_i].size() == 0) fail($sformatf("R beat for idle ID 0x%0h", s_rid_i));
        if (rd_burst[s_rid_i][0].beats == 0) begin
          latency = cycle - rd_burst[s_rid_i][0].accepted;
          lat_sum += latency;
          lat_count++;
          if (latency < lat_min) lat_min = latency;
          if (latency > lat_max) lat_max = latency;
        end
        rd_burst[s_rid_i][0].beats++;
        part_rd_lines[rd_burst[s_rid_i][0].part]--;
        lines_out--;
        n_r_beats++;
        resp_count[s_rresp_i]++;
        if (s_rlast_i != (9'(rd_burst[s_rid_i][0].beats) == 9'(rd_burst[s_rid_i][0].len) + 1))
          fail($sformatf("RLAST %0b on beat %0d of a %0d-beat burst, ID 0x%0h", s_rlast_i,
                         rd_burst[s_rid_i][0].beats, rd_burst[s_rid_i][0].len + 1, s_rid_i));
        if (s_rlast_i) void'(rd_burst[s_rid_i].pop_front());
      end

      if (b_hs) begin
        if (wr_burst[s_bid_i].size() == 0) fail($sformatf("B for idle ID 0x%0h", s_bid_i));
        burst = wr_burst[s_bid_i].pop_front();
        part_wr_lines[burst.part] -= int'(burst.len) + 1;
        lines_out -= int'(burst.len) + 1;
        n_b++;
        resp_count[s_bresp_i]++;
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      s_awvalid_o = 1'b0;
      s_wvalid_o  = 1'b0;
      s_arvalid_o = 1'b0;
      s_bready_o  = 1'b0;
      s_rready_o  = 1'b0;
      s_awid_o    = '0;
      s_awaddr_o  = '0;
      s_awlen_o   = '0;
      s_awsize_o  = '0;
      s_awburst_o = '0;
      s_awlock_o  = '0;
      s_awcache_o = '0;
      s_awprot_o  = '0;
      s_awqos_o   = '0;
      s_awuser_o  = '0;
      s_wdata_o   = '0;
      s_wstrb_o   = '0;
      s_wlast_o   = '0;
      s_arid_o    = '0;
      s_araddr_o  = '0;
      s_arlen_o   = '0;
      s_arsize_o  = '0;
      s_arburst_o = '0;
      s_arlock_o  = '0;
      s_arcache_o = '0;
      s_arprot_o  = '0;
      s_arqos_o   = '0;
      s_aruser_o  = '0;
    end else begin
      // retire what was taken at the rising edge
      if (aw_hs && s_awvalid_o) begin
        void'(aw_q.pop_front());
        s_awvalid_o = 1'b0;
      end
      if (w_hs && s_wvalid_o) begin
        void'(w_q.pop_front());
        s_wvalid_o = 1'b0;
      end
      if (ar_hs && s_arvalid_o) begin
        void'(ar_q.pop_front());
        s_arvalid_o = 1'b0;
      end

      // present the next request
      if (!s_awvalid_o && aw_q.size() > 0 && draw(valid_pct)) begin
        s_awvalid_o = 1'b1;
        s_awid_o    = aw_q[0].id;
        s_awaddr_o  = aw_q[0].addr;
        s_awlen_o   = aw_q[0].len;
        s_awsize_o  = aw_q[0].size;
        s_awburst_o = aw_q[0].burst;
        s_awlock_o  = aw_q[0].lock;
        s_awcache_o = 4'b0011;
        s_awuser_o  = aw_q[0].user;
      end
      if (!s_wvalid_o && w_q.size() > 0 && draw(valid_pct)) begin
        s_wvalid_o = 1'b1;
        s_wdata_o  = w_q[0].data;
        s_wstrb_o  = w_q[0].strb;
        s_wlast_o  = w_q[0].last;
      end
      if (!s_arvalid_o && ar_q.size() > 0 && draw(valid_pct)) begin
        s_arvalid_o = 1'b1;
        s_arid_o    = ar_q[0].id;
        s_araddr_o  = ar_q[0].addr;
        s_arlen_o   = ar_q[0].len;
        s_arsize_o  = ar_q[0].size;
        s_arburst_o = ar_q[0].burst;
        s_arlock_o  = ar_q[0].lock;
        s_arcache_o = 4'b0011;
        s_aruser_o  = ar_q[0].user;
      end

      // response back-pressure
      s_rready_o = draw(r_ready_pct);
      s_bready_o = draw(b_ready_pct);
    end
  end

endmodule
