// ============================================================================
// svr_lcmp_fit.sv : signed range check of element deltas
// ============================================================================

module svr_lcmp_fit
  import svr_pkg::*;
#(
    parameter int unsigned BaseBytes = 8,
    parameter int unsigned DeltaBytes = 1,
    localparam int unsigned ElemBits = 8 * BaseBytes,
    localparam int unsigned NumElems = LineBytes / BaseBytes,
    localparam int unsigned SignLsb = 8 * DeltaBytes - 1
) (
    input  logic [NumElems-1:0][ElemBits-1:0] delta_i,
    output logic                              fit_o
);

  // A delta fits when every bit from the delta sign bit upward is equal
  logic [NumElems-1:0] elem_fit;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_elem
    logic [ElemBits-1-SignLsb:0] upper;

    assign upper          = delta_i[elem][ElemBits-1:SignLsb];
    assign elem_fit[elem] = (upper == '0) || (upper == '1);
  end

  assign fit_o = &elem_fit;

endmodule
