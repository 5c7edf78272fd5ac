// ============================================================================
// svr_apb_drv.sv : APB4 register driver for the testbench
// ============================================================================

module svr_apb_drv #(
  parameter int unsigned AddrW = 16,
  parameter int unsigned DataW = 32
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  output logic               apb_psel_o,
  output logic               apb_penable_o,
  output logic               apb_pwrite_o,
  output logic [AddrW-1:0]   apb_paddr_o,
  output logic [DataW-1:0]   apb_pwdata_o,
  output logic [DataW/8-1:0] apb_pstrb_o,
  output logic [2:0]         apb_pprot_o,
  input  logic               apb_pready_i,
  input  logic [DataW-1:0]   apb_prdata_i,
  input  logic               apb_pslverr_i
);

  localparam int unsigned MaxWait = 64;

  string       test_name = "svr_apb_drv";
  int          n_access  = 0;
  bit          done;
  int unsigned rdata_q;
  bit          slverr_q;

  initial begin
    apb_psel_o    = 1'b0;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = 1'b0;
    apb_paddr_o   = '0;
    apb_pwdata_o  = '0;
    apb_pstrb_o   = '0;
    apb_pprot_o   = '0;
  end

  function automatic void set_test_name(string name);
    test_name = name;
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================
  // Signals change at the falling edge. The completing rising edge is taken
  // by a plain always block, which sees PREADY, PRDATA and PSLVERR as they
  // were before the edge. Every task starts and ends at a falling edge.
  always @(posedge clk_i) begin
    done = apb_psel_o && apb_penable_o && apb_pready_i;
    if (done) begin
      rdata_q  = int'(apb_prdata_i);
      slverr_q = apb_pslverr_i;
    end
  end

  task automatic access(bit write, int unsigned addr, int unsigned wdata,
                        bit [DataW/8-1:0] strb, output int unsigned rdata, output bit slverr);
    int wait_count = 0;
    apb_psel_o    = 1'b1;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = write;
    apb_paddr_o   = AddrW'(addr);
    apb_pwdata_o  = write ? DataW'(wdata) : '0;
    apb_pstrb_o   = write ? strb : '0;
    apb_pprot_o   = 3'b000;
    @(negedge clk_i);
    apb_penable_o = 1'b1;
    do begin
      @(negedge clk_i);
      wait_count++;
      if (wait_count > MaxWait)
        $fatal(1, "TEST FAILED: %s: APB access at 0x%0h not answered", test_name, addr);
    end while (!done);
    rdata         = rdata_q;
    slverr        = slverr_q;
    apb_psel_o    = 1'b0;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = 1'b0;
    n_access++;
  endtask

  task automatic write(int unsigned addr, int unsigned data, output bit slverr);
    int unsigned unused;
    access(1'b1, addr, data, '1, unused, slverr);
  endtask

  task automatic write_strb(int unsigned addr, int unsigned data, bit [DataW/8-1:0] strb,
                            output bit slverr);
    int unsigned unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(int unsigned addr, output int unsigned data, output bit slverr);
    access(1'b0, addr, 0, '0, data, slverr);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  a_setup_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(apb_penable_o) |-> $past(apb_psel_o) && !$past(apb_penable_o))
    else $fatal(1, "TEST FAILED: %s: APB access phase without setup", test_name);

endmodule
