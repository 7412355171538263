`include "rkb_assert.svh"

module rkb_lane_array
  import rkb_pkg::*;
#(
    parameter int unsigned GroupSize = 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  delay_vec_t                           delay_i,
    input  lane_tag_t                            tag_i,
    // copies of tag_i, one for each group of lanes, of which only the valid bit is used
    // verilator lint_off UNUSEDSIGNAL
    input  lane_tag_t   [NumLanes/GroupSize-1:0] tag_copy_i,
    // verilator lint_on UNUSEDSIGNAL
    input  weight_vec_t                          weight_i,
    input  tap_set_t    [          NumLanes-1:0] taps_i,
    output lane_vec_t                            lane_o,
    output lane_tag_t                            tag_o,
    output count_t                               count_o
);

  localparam int unsigned NumGroups = NumLanes / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned LaneCountW = LaneW + 1;

  // lanes
  logic [NumLanes-1:0] lane_saturated;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    rkb_bf_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .valid_i        (tag_copy_i[k/GroupSize].valid),
        .live_i         (delay_i[k].live),
        .out_of_window_i(delay_i[k].out_of_window),
        .frac_i         (delay_i[k].frac),
        .phase_i        (delay_i[k].phase),
        .weight_i       (weight_i[k]),
        .taps_i         (taps_i[k]),
        .lane_o         (lane_o[k]),
        .saturated_o    (lane_saturated[k])
    );
  end

  // tag delay
  lane_tag_t tag_q[LaneDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < LaneDepth; n++) tag_q[n] <= '0;
    end else begin
      tag_q[0] <= tag_i;
      for (int n = 1; n < LaneDepth; n++) tag_q[n] <= tag_q[n-1];
    end
  end

  assign tag_o = tag_q[LaneDepth-1];

  // live lanes out of the window that would otherwise have a weight
  logic [   NumLanes-1:0] outside;
  logic [GroupCountW-1:0] group_count_q   [NumGroups];
  logic [ LaneCountW-1:0] outside_count_q;
  logic                   saturated_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_outside
    assign outside[k] = tag_copy_i[k/GroupSize].valid && delay_i[k].live && delay_i[k].out_of_window
                      && (weight_i[k] != '0);
  end

  function automatic logic [LaneCountW-1:0] sum_groups(logic [GroupCountW-1:0] counts[NumGroups]);
    logic [LaneCountW-1:0] total;
    total = '0;
    for (int g = 0; g < NumGroups; g++) total += LaneCountW'(counts[g]);
    return total;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < NumGroups; g++) group_count_q[g] <= '0;
      outside_count_q <= '0;
      saturated_q     <= 1'b0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        group_count_q[g] <= GroupCountW'($countones(outside[g*GroupSize+:GroupSize]));
      end
      outside_count_q <= sum_groups(group_count_q);
      saturated_q     <= |lane_saturated;
    end
  end

  always_comb begin
    count_o               = '0;
    count_o.out_of_window = outside_count_q;
    count_o.saturation    = saturated_q;
  end

  `RKB_ASSERT_INIT(LanesFillGroups, NumLanes % GroupSize == 0)
  `RKB_ASSERT_KNOWN(TagValidKnown, tag_o.valid)
  `RKB_ASSERT(TagCopiesMatch, tag_copy_i == {NumGroups{tag_i}})

endmodule
