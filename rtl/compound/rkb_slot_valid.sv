`include "rkb_assert.svh"

module rkb_slot_valid #(
    parameter  int unsigned Slots = 16,
    parameter  int unsigned Hold = 86,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             start_i,
    input  logic             start_group_i,
    input  logic [SlotW-1:0] start_base_i,
    input  logic [Slots-1:0] start_last_i,
    output logic [Slots-1:0] start_keep_o,
    input  logic             drain_i,
    input  logic [SlotW-1:0] drain_base_i,
    input  logic [Slots-1:0] drain_first_i,
    output logic [Slots-1:0] valid_o
);

  localparam int unsigned HoldW = $clog2(Hold + 1);
  localparam logic [HoldW-1:0] HoldCycles = HoldW'(Hold);

  // line l sits in slot (base + l) mod Slots
  function automatic logic [Slots-1:0] to_slots(logic [Slots-1:0] lines, logic [SlotW-1:0] base);
    logic [Slots-1:0] slots;
    for (int s = 0; s < Slots; s++) begin
      slots[s] = lines[SlotW'(SlotW'(s) - base)];
    end
    return slots;
  endfunction

  function automatic logic [Slots-1:0] to_lines(logic [Slots-1:0] slots, logic [SlotW-1:0] base);
    logic [Slots-1:0] lines;
    for (int l = 0; l < Slots; l++) begin
      lines[l] = slots[SlotW'(SlotW'(l) + base)];
    end
    return lines;
  endfunction

  logic [Slots-1:0] valid_q;
  logic [Slots-1:0] valid_d;
  logic [HoldW-1:0] hold_q;
  logic             drain_set;
  logic [Slots-1:0] start_clear;
  logic [Slots-1:0] drain_set_slots;

  // a clear in the start cycle counts as done before the bits are looked at
  assign start_keep_o = clear_i ? '0 : (start_last_i & to_lines(valid_q, start_base_i));

  assign start_clear = start_i ? to_slots(start_last_i, start_base_i) : '0;
  assign drain_set = drain_i && !clear_i && (hold_q == '0);
  assign drain_set_slots = drain_set ? to_slots(drain_first_i, drain_base_i) : '0;

  always_comb begin
    valid_d = (valid_q | drain_set_slots) & ~start_clear;
    if (clear_i || (start_i && start_group_i)) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      hold_q  <= '0;
    end else begin
      valid_q <= valid_d;
      if (clear_i) begin
        hold_q <= HoldCycles;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  assign valid_o = valid_q;

  `RKB_ASSERT_INIT(SlotValidPower, (Slots >= 2) && (Slots == (1 << SlotW)))
  `RKB_ASSERT_INIT(SlotValidHold, Hold >= 1)
  `RKB_ASSERT(SlotValidSetAtDrain, (valid_d & ~valid_q) == '0 || drain_set)
  `RKB_ASSERT(SlotValidSetFirst, (valid_d & ~valid_q & ~to_slots(drain_first_i, drain_base_i)) == '0)
  `RKB_ASSERT(SlotValidKeepLast, (start_keep_o & ~start_last_i) == '0)
  `RKB_ASSERT(SlotValidClear, clear_i |=> valid_q == '0)
  `RKB_ASSERT(SlotValidHoldBlocks, (hold_q != '0) |-> (valid_d & ~valid_q) == '0)

endmodule
