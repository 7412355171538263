`include "rkb_assert.svh"

module rkb_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  rkb_sync #(
      .Width     (1),
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_release_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

  `RKB_ASSERT_INIT(ResetSyncStagesMin, Stages >= 2)

endmodule
