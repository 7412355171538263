`include "rkb_assert.svh"

module rkb_formal_slot_valid #(
    parameter  int unsigned Slots = 16,
    parameter  int unsigned Hold  = 86,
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

  rkb_slot_valid #(
      .Slots(Slots),
      .Hold (Hold)
  ) u_slot_valid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .start_group_i(start_group_i),
      .start_base_i (start_base_i),
      .start_last_i (start_last_i),
      .start_keep_o (start_keep_o),
      .drain_i      (drain_i),
      .drain_base_i (drain_base_i),
      .drain_first_i(drain_first_i),
      .valid_o      (valid_o)
  );

  localparam int unsigned SinceW = $clog2(Hold + 2);
  localparam logic [SinceW-1:0] SinceFree = SinceW'(Hold + 1);

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalSlotStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalSlotStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // cycles since the last clear and since reset, both held at Hold + 1
  logic [SinceW-1:0] since_clear_q;
  logic [SinceW-1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_clear_q <= SinceFree;
      since_reset_q <= '0;
    end else begin
      if (clear_i) begin
        since_clear_q <= SinceW'(1);
      end else if (since_clear_q != SinceFree) begin
        since_clear_q <= since_clear_q + 1'b1;
      end
      if (since_reset_q != SinceFree) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
    end
  end

  // a drain sets nothing in the cycle of a clear or within Hold cycles after it
  logic drain_held;

  assign drain_held = clear_i || since_clear_q != SinceFree;

  // line order to slot order
  function automatic logic [Slots-1:0] to_slots(logic [SlotW-1:0] base, logic [Slots-1:0] lines);
    logic [Slots-1:0] slots;
    int unsigned slot;
    slots = '0;
    for (int l = 0; l < Slots; l++) begin
      slot = int'(base) + l;
      if (slot >= Slots) slot -= Slots;
      if (lines[l]) slots[slot] = 1'b1;
    end
    return slots;
  endfunction

  function automatic logic [Slots-1:0] to_lines(logic [SlotW-1:0] base, logic [Slots-1:0] slots);
    logic [Slots-1:0] lines;
    int unsigned slot;
    for (int l = 0; l < Slots; l++) begin
      slot = int'(base) + l;
      if (slot >= Slots) slot -= Slots;
      lines[l] = slots[slot];
    end
    return lines;
  endfunction

  // Shadow bit of each slot: set by a first-role drain that no clear holds, cleared by a
  // clear, a group start or a last-role use. It is therefore set exactly when the slot's
  // latest first-role drain follows every clear, group start and last-role use of the slot.
  logic [Slots-1:0] live_q;
  logic [Slots-1:0] live_d;

  always_comb begin
    live_d = live_q;
    if (clear_i) begin
      live_d = '0;
    end else if (start_i && start_group_i) begin
      live_d = '0;
    end else if (start_i) begin
      live_d = live_q & ~to_slots(start_base_i, start_last_i);
    end else if (drain_i && !drain_held) begin
      live_d = live_q | to_slots(drain_base_i, drain_first_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  // compounding buffer
  FormalSlotStartDrain :
  assume property (@(posedge clk_i) !(start_i && drain_i));
  FormalSlotGroupRoles :
  assume property (@(posedge clk_i) !(start_i && start_group_i) || start_last_i == '0);
  FormalSlotDrainAfterReset :
  assume property (@(posedge clk_i) !drain_i || since_reset_q == SinceFree);

  // properties
  logic [Slots-1:0] expected_keep;

  assign expected_keep = clear_i ? '0 : start_last_i & to_lines(start_base_i, live_q);

  FormalSlotKeepLast :
  assert property (@(posedge clk_i) !rst_ni || !start_i || (start_keep_o & ~start_last_i) == '0);
  FormalSlotKeepOnlyIf :
  assert property (@(posedge clk_i) !rst_ni || !start_i || (start_keep_o & ~expected_keep) == '0);
  FormalSlotKeepIf :
  assert property (@(posedge clk_i) !rst_ni || !start_i || (expected_keep & ~start_keep_o) == '0);
  FormalSlotBits :
  assert property (@(posedge clk_i) !rst_ni || valid_o == live_q);
  FormalSlotReset :
  assert property (@(posedge clk_i) rst_ni || valid_o == '0);

endmodule
