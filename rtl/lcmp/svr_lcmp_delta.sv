// ============================================================================
// svr_lcmp_delta.sv : element deltas against element zero
// ============================================================================

module svr_lcmp_delta
  import svr_pkg::*;
#(
    parameter  int unsigned BaseBytes = 8,
    localparam int unsigned ElemBits  = 8 * BaseBytes,
    localparam int unsigned NumElems  = LineBytes / BaseBytes
) (
    input  logic [HostDataW-1:0]               line_i,
    output logic [ NumElems-1:0][ElemBits-1:0] delta_o
);

  logic [ElemBits-1:0] base;

  assign base = line_i[ElemBits-1:0];

  // Element zero is the base, so its delta is zero by definition
  assign delta_o[0] = '0;

  for (genvar elem = 1; elem < NumElems; elem++) begin : g_elem
    assign delta_o[elem] = line_i[elem*ElemBits+:ElemBits] - base;
  end

endmodule
