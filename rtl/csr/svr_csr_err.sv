// ============================================================================
// svr_csr_err.sv : error status, count and first-error log
// ============================================================================

module svr_csr_err
  import svr_pkg::*;
  import svr_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // error reports
    input logic     [NumErrSrc-1:0] err_valid_i,
    input svr_err_t [NumErrSrc-1:0] err_i,
    input logic     [          1:0] cmd_err_valid_i,
    input svr_err_t [          1:0] cmd_err_i,

    // register access
    input  logic      wr_en_i,
    input  csr_addr_t wr_addr_i,
    input  csr_data_t wr_data_i,
    input  csr_data_t wr_mask_i,
    input  csr_addr_t rd_addr_i,
    output logic      rd_hit_o,
    output csr_data_t rd_data_o,

    // interrupt causes
    output logic irq_logged_o,
    output logic irq_lost_o
);

  localparam int unsigned NumSrc = NumErrSrc + 2;
  localparam int unsigned SrcW = $clog2(NumSrc + 1);
  localparam int unsigned CodeNum = 2 ** $bits(svr_err_e);

  logic [NumSrc-1:0] report_valid;
  svr_err_t [NumSrc-1:0] report;
  logic [SrcW-1:0] report_count;
  svr_err_t first_report;
  logic [CodeNum-1:0] report_codes;

  logic status_write;
  logic count_write;
  logic rearm;
  logic log_free;
  logic capture;

  logic [CodeNum-1:0] status_clear;
  logic [CodeNum-1:0] status_q;
  csr_data_t count_base;
  csr_data_t count_q;
  csr_data_t count_sum;
  logic count_carry;
  logic log_valid_q;
  svr_err_t log_q;

  // ==========================================================================
  // Reports of this cycle
  // ==========================================================================
  // Command errors come after the unit sources, so they are logged only when
  // no unit reports in the same cycle
  assign report_valid = {cmd_err_valid_i, err_valid_i};
  assign report       = {cmd_err_i, err_i};

  always_comb begin
    report_count = '0;
    report_codes = '0;
    first_report = '0;
    for (int i = NumSrc - 1; i >= 0; i--) begin
      if (report_valid[i]) begin
        report_count = report_count + 1'b1;
        report_codes[report[i].code] = 1'b1;
        first_report = report[i];
      end
    end
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================
  assign status_write = wr_en_i && wr_addr_i == OffErrStatus;
  assign count_write = wr_en_i && wr_addr_i == OffErrCount;
  assign rearm        = wr_en_i && wr_addr_i == OffErrLog && wr_mask_i[LogValidBit]
                        && wr_data_i[LogValidBit];

  assign log_free = !log_valid_q || rearm;
  assign capture = |report_valid && log_free;

  assign status_clear = status_write ? wr_data_i[CodeNum-1:0] & wr_mask_i[CodeNum-1:0] : '0;

  // A write to ERR_COUNT clears it, and errors of the same cycle count after
  // the clear
  assign count_base = count_write ? '0 : count_q;
  assign {count_carry, count_sum} = {1'b0, count_base} + (ApbDataW + 1)'(report_count);

  // ==========================================================================
  // Status, count and log
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q    <= '0;
      count_q     <= '0;
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | report_codes;
      count_q  <= count_carry ? '1 : count_sum;
      if (capture) begin
        log_valid_q <= 1'b1;
        log_q       <= first_report;
      end else if (rearm) begin
        log_valid_q <= 1'b0;
      end
    end
  end

  assign irq_logged_o = capture;
  assign irq_lost_o   = |report_valid && (!log_free || report_count > SrcW'(1));

  // ==========================================================================
  // Read data
  // ==========================================================================
  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      OffErrStatus: rd_data_o[CodeNum-1:0] = status_q;
      OffErrCount:  rd_data_o = count_q;
      OffErrLog: begin
        rd_data_o[LogValidBit] = log_valid_q;
        rd_data_o[19:16]       = log_q.region;
        rd_data_o[11:8]        = log_q.part;
        rd_data_o[3:0]         = log_q.code;
      end
      OffErrAddrLo: rd_data_o = log_q.addr[31:0];
      OffErrAddrHi: rd_data_o[HostAddrW-33:0] = log_q.addr[HostAddrW-1:32];
      default:      rd_hit_o = 1'b0;
    endcase
  end

endmodule
