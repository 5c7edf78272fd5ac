// ============================================================================
// svr_ldec_expand.sv : base plus delta add with element carry breaks
// ============================================================================

module svr_ldec_expand
  import svr_pkg::*;
  import svr_ldec_pkg::*;
(
    input  logic           [HostDataW-1:0] base_i,
    input  logic           [HostDataW-1:0] delta_i,
    input  svr_ldec_elem_e                 elem_i,
    output logic           [HostDataW-1:0] line_o
);

  localparam int unsigned Lanes = HostDataW / 64;
  localparam int unsigned LaneSumW = 64 + 3;

  // A one in the base and a zero in the delta carry a carry across a 16-bit
  // boundary unchanged, and two zeros stop it, so one 67-bit add per lane
  // serves every element size.
  logic pass16;
  logic pass32;

  assign pass16 = elem_i != Elem2;
  assign pass32 = elem_i == Elem8;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [        63:0] base;
    logic [        63:0] delta;
    logic [LaneSumW-1:0] base_ext;
    logic [LaneSumW-1:0] delta_ext;
    /* verilator lint_off UNUSEDSIGNAL */  // carry bridge bits
    logic [LaneSumW-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */

    assign base = base_i[64*lane+:64];
    assign delta = delta_i[64*lane+:64];

    assign base_ext = {base[63:48], pass16, base[47:32], pass32, base[31:16], pass16, base[15:0]};
    assign delta_ext = {delta[63:48], 1'b0, delta[47:32], 1'b0, delta[31:16], 1'b0, delta[15:0]};
    assign sum = base_ext + delta_ext;

    assign line_o[64*lane+:64] = {sum[66:51], sum[49:34], sum[32:17], sum[15:0]};
  end

endmodule
