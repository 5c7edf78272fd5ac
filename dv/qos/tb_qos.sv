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

  localparam int LvlFloor = -(1 << (BgLvlW - 1));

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
  logic          [NumBgSrc-1:0]             chg_valid;
  svr_bgchg_t    [NumBgSrc-1:0]             chg;
  logic          [ NumPart-1:0][BgLvlW-1:0] bg_level;
  logic          [ NumPart-1:0]             bg_full;
  logic signed   [ NumPart-1:0][BgSumW-1:0] bg_sum;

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
      .bg_charge_valid_i    (chg_valid),
      .bg_charge_i          (chg),
      .qos_bg_level_o       (bg_level),
      .qos_bg_full_o        (bg_full),
      .qos_csr_bg_sum_o     (bg_sum)
  );

  // ==========================================================================
  // Reference buckets
  // ==========================================================================
  // Only grants made at in-share priority are charged. A bucket gains
  // rate/1,024 tokens a cycle through a 10-bit fraction whose
  // carry is added one cycle later, is capped at its depth, and then pays
  // the charge of the cycle. A host bucket owes at most one token. A
  // background bucket pays its charges a cycle after they are presented,
  // is capped at its depth again after a refund, and saturates at the
  // floor of its level width. Rate and depth both 0: off, empty, always ok
  // and full.
  typedef struct {
    int frac;
    int gain;
    int tok;
    bit ok;
  } bucket_t;

  bucket_t m_host[NumPart];
  bucket_t m_bg[NumPart];
  int      m_bg_pend[NumPart];
  bit      m_hard   [NumPart];  // mode as the regulator holds it, a cycle late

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

  function automatic bucket_t bg_step(bucket_t b, int rate, int depth, int charge);
    bucket_t n;
    int level;
    bit off = rate == 0 && depth == 0;
    level = b.tok + b.gain;
    if (level > depth) level = depth;
    level = level - charge;
    if (level > depth) level = depth;
    if (level < LvlFloor) level = LvlFloor;
    n.frac = off ? 0 : (b.frac + rate) % 1024;
    n.gain = off ? 0 : (b.frac + rate) / 1024;
    n.tok  = off ? 0 : level;
    n.ok   = off || level >= depth;
    return n;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NumPart; p++) begin
      m_host[p]    = '{0, 0, 0, 1'b1};
      m_bg[p]      = '{0, 0, 0, 1'b0};
      m_bg_pend[p] = 0;
      m_hard[p]    = 1'b0;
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
  longint charged[NumPart];
  int     level_min[NumPart];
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
      if (bg_full != '0 || bg_level != '0) fail("background bucket not empty in reset");
    end else begin
      logic [NumPart-1:0] share_req;
      logic [NumPart-1:0] any_req;
      int g;
      bit exp_allow;
      svr_prio_e exp_prio;

      // outputs against the model
      for (int p = 0; p < NumPart; p++) begin
        exp_allow = m_host[p].ok || !m_hard[p];
        exp_prio = m_host[p].ok ? PrioShare : PrioExcess;
        if (allow[p] !== exp_allow) fail($sformatf("allow[%0d] %b, expected %b (tokens %0d)", p, allow[p], exp_allow, m_host[p].tok));
        if (prio[p] !== exp_prio) fail($sformatf("prio[%0d] %0d, expected %0d (tokens %0d)", p, prio[p], exp_prio, m_host[p].tok));
        if (bg_full[p] !== m_bg[p].ok) fail($sformatf("bg_full[%0d] %b, expected %b (level %0d)", p, bg_full[p], m_bg[p].ok, m_bg[p].tok));
        if ($signed(bg_level[p]) != m_bg[p].tok) fail($sformatf("bg_level[%0d] %0d, expected %0d", p, $signed(bg_level[p]), m_bg[p].tok));
        if ($signed(bg_sum[p]) != m_bg_pend[p]) fail($sformatf("bg_sum[%0d] %0d, expected %0d", p, $signed(bg_sum[p]), m_bg_pend[p]));
        if (m_bg[p].tok < level_min[p]) level_min[p] = m_bg[p].tok;
        if (m_host[p].tok < -1) fail($sformatf("host bucket %0d at %0d tokens", p, m_host[p].tok));
      end

      // charges presented this cycle
      for (int p = 0; p < NumPart; p++) begin
        host_charge_now[p] = (disp_valid && disp_share && disp_part == PartW'(p)
                              && (disp_op == LopRead || disp_op == LopWrite)) ? 1 : 0;
        bg_charge_now[p] = 0;
      end
      for (int s = 0; s < NumBgSrc; s++) begin
        if (chg_valid[s]) begin
          bg_charge_now[chg[s].part] += int'($signed(chg[s].lines));
          charged[chg[s].part] += int'($signed(chg[s].lines));
        end
      end
      for (int p = 0; p < NumPart; p++) begin
        m_host[p] = bucket_step(m_host[p], cfg_tok[p].host_rate, cfg_tok[p].host_depth,
                                host_charge_now[p], 1, 1);
        m_bg[p] = bg_step(m_bg[p], cfg_tok[p].bg_rate, cfg_tok[p].bg_depth, m_bg_pend[p]);
        m_bg_pend[p] = bg_charge_now[p];
        m_hard[p] = cfg_part[p].hard;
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

  // ==========================================================================
  // Background sources
  // ==========================================================================
  // Sources below NumEng are the engines (BgSrcTier, then BgSrcRpk + k) and
  // follow the start rule: a move starts when the level of its
  // partition holds the start charge or the bucket is full, and settles at
  // its end with the difference to the lines it used, which may be a
  // refund. The stack and ring sources charge single lines at random and
  // never wait. Each source decides at the falling edge on the settled
  // outputs and presents at most one charge a cycle.
  typedef struct {
    bit busy;
    int part;
    int est;
    int used;
    int left;
  } move_t;

  move_t  mv[NumEng];
  int     p_line = 0;
  int     move_max = 130;
  int     settle_max = 60;
  bit     refund_only = 1'b0;
  bit     src_on = 1'b1;
  int     src_part[NumBgSrc];
  longint moves_done[NumPart];

  always @(negedge clk) begin
    logic [NumBgSrc-1:0] cv;
    svr_bgchg_t [NumBgSrc-1:0] cd;
    cv = '0;
    cd = '0;
    if (!rst_n) begin
      foreach (mv[e]) mv[e].busy = 1'b0;
    end else begin
      for (int e = 0; e < NumEng; e++) begin
        if (mv[e].busy) begin
          mv[e].left--;
          if (mv[e].left == 0) begin
            mv[e].busy = 1'b0;
            if (mv[e].used != mv[e].est) begin
              cv[e] = 1'b1;
              cd[e].part = PartW'(mv[e].part);
              cd[e].lines = BgChgW'(mv[e].used - mv[e].est);
            end
            moves_done[mv[e].part]++;
          end
        end else if (int'($urandom % 100) < p_start) begin
          int p;
          int est;
          p = int'($urandom % NumPart);
          if (e > 0 && int'($urandom % 100) < p_same) p = mv[0].part;
          est = 1 + int'($urandom % move_max);
          if ($signed(bg_level[p]) >= est || bg_full[p]) begin
            mv[e].busy = 1'b1;
            mv[e].part = p;
            mv[e].est  = est;
            mv[e].used = refund_only ? int'($urandom % (est + 1)) :
                         est - int'($urandom % (est + 1)) + int'($urandom % (settle_max + 1));
            mv[e].left = 1 + int'($urandom % 200);
            cv[e] = 1'b1;
            cd[e].part = PartW'(p);
            cd[e].lines = BgChgW'(est);
            starts[p]++;
          end
        end
      end
      for (int s = NumEng; s < NumBgSrc; s++) begin
        if (int'($urandom % 100) < p_line) begin
          int p;
          p = src_part[s] >= 0 ? src_part[s] : int'($urandom % NumPart);
          cv[s] = 1'b1;
          cd[s].part = PartW'(p);
          cd[s].lines = BgChgW'(1 + int'($urandom % 2));
        end
      end
    end
    if (src_on) begin
      chg_valid <= cv;
      chg <= cd;
    end
  end

  `include "tb_qos_tests.svh"

endmodule
