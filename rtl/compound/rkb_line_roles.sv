`include "rkb_assert.svh"

module rkb_line_roles
  import rkb_pkg::*;
#(
    parameter  int unsigned Lines = MaxLines,
    parameter  int unsigned StepW = LineStepW,
    localparam int unsigned CountW = $clog2(Lines + 1)
) (
    input  logic              rtb_i,
    input  compound_e         compound_i,
    input  logic [CountW-1:0] lines_i,
    input  logic [ StepW-1:0] step_i,
    output logic [ Lines-1:0] covered_o,
    output logic [ Lines-1:0] earlier_o,
    output logic [ Lines-1:0] later_o,
    output logic [ Lines-1:0] prefix_o
);

  localparam int unsigned IndexW = ((CountW > StepW) ? CountW : StepW) + 1;

  logic has_earlier;
  logic has_later;

  assign has_earlier = compound_i inside {CompoundAccumulate, CompoundLast};
  assign has_later = compound_i inside {CompoundFirst, CompoundAccumulate};

  // without rtb every line takes the compound role, lines past the count included
  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      logic below_count;
      logic step_fits;
      logic step_below;

      below_count = IndexW'(l) < IndexW'(lines_i);
      step_fits = (IndexW'(l) + IndexW'(step_i) + IndexW'(1)) <= IndexW'(lines_i);
      step_below = IndexW'(l) >= IndexW'(step_i);

      if (rtb_i) begin
        covered_o[l] = below_count;
        earlier_o[l] = below_count && has_earlier && step_fits;
        later_o[l] = below_count && has_later && step_below;
      end else begin
        covered_o[l] = 1'b1;
        earlier_o[l] = has_earlier;
        later_o[l] = has_later;
      end

      prefix_o[l] = below_count && !later_o[l];
    end
  end

  `RKB_ASSERT_INIT(LineRolesIndexWidth, IndexW >= 2)

endmodule
