// ============================================================================
// svr_ldec_psum.sv : group sums of the classes below a line
// ============================================================================

module svr_ldec_psum
  import svr_pkg::*;
#(
    parameter int unsigned  Groups    = 8,
    localparam int unsigned GroupSize = PageLines / Groups,
    localparam int unsigned GroupSumW = ClassW + unsigned'($clog2(GroupSize))
) (
    input  logic [PageLines-1:0][   ClassW-1:0] cls_i,
    input  logic [ LineIdxW-1:0]                line_i,
    output logic [   Groups-1:0][GroupSumW-1:0] sum_o
);

  logic [PageLines-1:0] below;

  assign below = ~({PageLines{1'b1}} << line_i);

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      sum_o[group] = '0;
      for (int unsigned member = 0; member < GroupSize; member++) begin
        if (below[group*GroupSize+member]) begin
          sum_o[group] += GroupSumW'(cls_i[group*GroupSize+member]);
        end
      end
    end
  end

endmodule
