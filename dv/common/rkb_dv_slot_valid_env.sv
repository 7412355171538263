`include "rkb_assert.svh"

module rkb_dv_slot_valid_env #(
    parameter int unsigned Slots = 16,
    parameter int unsigned Hold  = 86
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             start_i,
    input logic             start_group_i,
    input logic [Slots-1:0] start_last_i,
    input logic             drain_i
);

  localparam int unsigned SinceW = $clog2(Hold + 2);
  localparam logic [SinceW-1:0] SinceFree = SinceW'(Hold + 1);

  logic [SinceW-1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != SinceFree) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // the assumptions of the slot_valid proof, checked where the buffer drives the module
  `RKB_ASSERT(SlotValidStartDrain, !(start_i && drain_i))
  `RKB_ASSERT(SlotValidGroupRoles, !(start_i && start_group_i) || start_last_i == '0)
  `RKB_ASSERT(SlotValidDrainAfterReset, !drain_i || since_reset_q == SinceFree)

endmodule
