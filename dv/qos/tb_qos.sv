// ============================================================================
// tb_qos.sv : svr_qos unit testbench
// ============================================================================

module tb_qos;
  import svr_pkg::*;

  // ==========================================================================
  // Clock, reset, test selection
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  string test_name;
  int unsigned seed;
  longint cyc = 0;
  longint cycle_limit = 400000;

  localparam int MoveCost = 160;

  // ==========================================================================
  // DUT
  // ==========================================================================
  svr_part_cfg_t [NumPart-1:0]           cfg_part;
  svr_part_tok_t [NumPart-1:0]           cfg_tok;
  logic                                  disp_valid;
  logic                                  disp_share;
  svr_lop_e                              disp_op;
  logic          [PartW-1:0]             disp_part;
  logic          [NumPart-1:0]           want;
  logic          [NumPart-1:0]           allow;
  svr_prio_e     [NumPart-1:0]           prio;
  logic          [NumEng-1:0]            start_valid;
  logic          [NumEng-1:0][PartW-1:0] start_part;
  logic          [NumPart-1:0]           bg_ok;

  svr_qos u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .csr_qos_part_i       (cfg_part),
      .csr_qos_tok_i        (cfg_tok),
      .hif_disp_valid_i     (disp_valid),
      .hif_disp_op_i        (disp_op),
      .hif_disp_part_i      (disp_part),
      .hif_qos_want_i       (want),
      .qos_hif_allow_o      (allow),
      .qos_hif_prio_o       (prio),
      .eng_qos_start_valid_i(start_valid),
      .eng_qos_start_part_i (start_part),
      .qos_eng_bg_ok_o      (bg_ok)
  );

  // ==========================================================================
  // Reference buckets
  // ==========================================================================
  // Only grants made at in-share priority are charged. A bucket gains
  // rate/1,024 tokens a cycle through a 10-bit fraction whose
  // carry is added one cycle later, is capped at its depth, and then pays
  // the charge of the cycle. A host bucket owes at most one token and a
  // background bucket at most one move per extra engine. Rate and depth
  // both 0: off, empty, always ok.
  typedef struct {
    int frac;
    int gain;
    int tok;
    bit ok;
  } bucket_t;

  bucket_t m_host[NumPart];
  bucket_t m_bg[NumPart];

  function automatic bucket_t bucket_step(bucket_t b, int rate, int depth, int charge, int need,
                                          int max_debt);
    bucket_t n;
    int level;
    bit off = rate == 0 && depth == 0;
    level = b.tok + b.gain;
    if (level > depth) level = depth;
    level = level - charge;
    if (level < -max_debt) level = -max_debt;
    n.frac = off ? 0 : (b.frac + rate) % 1024;
    n.gain = off ? 0 : (b.frac + rate) / 1024;
    n.tok  = off ? 0 : level;
    n.ok   = off || level >= need;
    return n;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NumPart; p++) begin
      m_host[p] = '{0, 0, 0, 1'b1};
      m_bg[p]   = '{0, 0, 0, 1'b0};
    end
  endfunction

  // ==========================================================================
  // Dispatcher model: in-share partitions round robin, then excess ones
  // ==========================================================================
  int pending[NumPart];
  int share_ptr = 0;
  int excess_ptr = 0;
  bit slot_on = 1'b1;
  longint grants[NumPart];
  longint grants_share[NumPart];
  longint starts[NumPart];
  int host_charge_now[NumPart];
  int bg_charge_now[NumPart];
  int p_start = 0;
  int p_same = 0;
  longint last_grant[NumPart];

  function automatic int rr_pick(logic [NumPart-1:0] req, int ptr);
    for (int k = 0; k < NumPart; k++) begin
      int p = (ptr + k) % NumPart;
      if (req[p]) return p;
    end
    return -1;
  endfunction

  function automatic void fail(string msg);
    $display("TEST FAILED: %s: %s (cycle %0d)", test_name, msg, cyc);
    $fatal(1, "%s", msg);
  endfunction

  always_comb begin
    for (int p = 0; p < NumPart; p++) want[p] = pending[p] > 0;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > cycle_limit) fail("watchdog");
    if (!rst_n) begin
      disp_valid <= 1'b0;
      model_reset();
      if (bg_ok != '0) fail("bg_ok high in reset");
    end else begin
      logic [NumPart-1:0] share_req;
      logic [NumPart-1:0] any_req;
      int g;
      bit exp_allow;
      svr_prio_e exp_prio;

      // outputs against the model
      for (int p = 0; p < NumPart; p++) begin
        exp_allow = m_host[p].ok || !cfg_part[p].hard;
        exp_prio = m_host[p].ok ? PrioShare : PrioExcess;
        if (allow[p] !== exp_allow) fail($sformatf("allow[%0d] %b, expected %b (tokens %0d)", p, allow[p], exp_allow, m_host[p].tok));
        if (prio[p] !== exp_prio) fail($sformatf("prio[%0d] %0d, expected %0d (tokens %0d)", p, prio[p], exp_prio, m_host[p].tok));
        if (bg_ok[p] !== m_bg[p].ok) fail($sformatf("bg_ok[%0d] %b, expected %b (tokens %0d)", p, bg_ok[p], m_bg[p].ok, m_bg[p].tok));
        if (m_host[p].tok < -1) fail($sformatf("host bucket %0d at %0d tokens", p, m_host[p].tok));
      end

      // charges presented this cycle
      for (int p = 0; p < NumPart; p++) begin
        host_charge_now[p] = (disp_valid && disp_share && disp_part == PartW'(p)
                              && (disp_op == LopRead || disp_op == LopWrite)) ? 1 : 0;
        bg_charge_now[p] = 0;
      end
      for (int e = 0; e < NumEng; e++) begin
        if (start_valid[e]) begin
          bg_charge_now[start_part[e]] += MoveCost;
          starts[start_part[e]]++;
        end
      end
      for (int p = 0; p < NumPart; p++) begin
        m_host[p] = bucket_step(m_host[p], cfg_tok[p].host_rate, cfg_tok[p].host_depth,
                                host_charge_now[p], 1, 1);
        m_bg[p] = bucket_step(m_bg[p], cfg_tok[p].bg_rate, cfg_tok[p].bg_depth,
                              bg_charge_now[p], MoveCost,
                              (NumEng - 1) * MoveCost);
      end

      // grant on this cycle's regulator outputs, reported a cycle later
      for (int p = 0; p < NumPart; p++) begin
        any_req[p] = want[p] && allow[p];
        share_req[p] = any_req[p] && prio[p] == PrioShare;
      end
      g = -1;
      if (slot_on) begin
        if (share_req != '0) begin
          g = rr_pick(share_req, share_ptr);
          share_ptr = (g + 1) % NumPart;
        end else if (any_req != '0) begin
          g = rr_pick(any_req, excess_ptr);
          excess_ptr = (g + 1) % NumPart;
        end
      end
      if (g >= 0) begin
        pending[g]--;
        grants[g]++;
        if (prio[g] == PrioShare) grants_share[g]++;
        last_grant[g] = cyc;
        disp_valid <= 1'b1;
        disp_share <= prio[g] == PrioShare;
        disp_part <= PartW'(g);
        disp_op <= ($urandom % 2) ? LopRead : LopWrite;
      end else begin
        disp_valid <= 1'b0;
        // other operation codes never take a token
        disp_part <= PartW'($urandom);
        disp_op <= LopMerge;
      end

    end
  end

  // Engines start in a cycle whose bg_ok is high, sometimes both on one
  // partition. They decide at the falling edge on the settled outputs.
  always @(negedge clk) begin
    logic [NumEng-1:0] sv;
    logic [NumEng-1:0][PartW-1:0] sp;
    sv = '0;
    sp = '0;
    if (rst_n) begin
      for (int e = 0; e < NumEng; e++) begin
        int p;
        p = int'($urandom % NumPart);
        if (e > 0 && int'($urandom % 100) < p_same) p = sp[0];
        if (bg_ok[p] && int'($urandom % 100) < p_start) begin
          sv[e] = 1'b1;
          sp[e] = PartW'(p);
        end
      end
    end
    start_valid <= sv;
    start_part <= sp;
  end

  `include "tb_qos_tests.svh"

endmodule
