`include "rkb_formal_slot_valid.sv"

module tb_formal_slot_valid;

  localparam int unsigned Slots = 16;
  localparam int unsigned Hold = 86;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int Groups = 2500;
  localparam int RandomCycles = 200000;
  localparam int EdgeDrains = 200;
  localparam int ResetPeriod = 400;
  localparam int MinKept = 5000;
  localparam int MinDropped = 2000;
  localparam int MinHeldDrains = 300;
  localparam int MinEdgeDrains = 150;
  localparam int MinRecovered = 100;
  localparam int MinEvents = 50;
  localparam int MinResets = 5;
  localparam int HalfPeriod = 5;

  typedef enum int {
    CompoundNone,
    CompoundFirst,
    CompoundAccumulate,
    CompoundLast
  } compound_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clear = 1'b0;
  logic start = 1'b0;
  logic start_group = 1'b0;
  logic [SlotW-1:0] start_base = '0;
  logic [Slots-1:0] start_last = '0;
  logic [Slots-1:0] start_keep;
  logic drain = 1'b0;
  logic [SlotW-1:0] drain_base = '0;
  logic [Slots-1:0] drain_first = '0;
  logic [Slots-1:0] valid;
  longint unsigned cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(64'd5000000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_formal_slot_valid #(
      .Slots(Slots),
      .Hold (Hold)
  ) u_formal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .start_i      (start),
      .start_group_i(start_group),
      .start_base_i (start_base),
      .start_last_i (start_last),
      .start_keep_o (start_keep),
      .drain_i      (drain),
      .drain_base_i (drain_base),
      .drain_first_i(drain_first),
      .valid_o      (valid)
  );

  int kept = 0;
  int dropped = 0;
  int held_drains = 0;
  int edge_held = 0;
  int edge_free = 0;
  int recovered = 0;
  int aborts = 0;
  int refused = 0;
  int skipped = 0;
  int start_clears = 0;
  int resets = 0;
  longint unsigned last_clear = 0;
  longint unsigned last_reset = 0;
  bit cleared_once = 1'b0;
  bit group_broken = 1'b0;
  bit in_group = 1'b0;

  // one clock cycle, inputs change just after the edge and pulses last one cycle
  task automatic step();
    @(posedge clk);
    #1;
    clear = 1'b0;
    start = 1'b0;
    start_group = 1'b0;
    start_last = '0;
    drain = 1'b0;
    drain_first = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit in_hold();
    return clear || (cleared_once && cycle - last_clear <= 64'(Hold));
  endfunction

  task automatic pulse_clear();
    clear = 1'b1;
    last_clear = cycle;
    cleared_once = 1'b1;
    group_broken = 1'b1;
  endtask

  // outcome of the last-role lines, read once the start inputs have settled
  task automatic pulse_start(logic group, logic [SlotW-1:0] base, logic [Slots-1:0] last);
    start = 1'b1;
    start_group = group;
    start_base = base;
    start_last = last;
    if ($urandom_range(99) == 0) begin
      pulse_clear();
      start_clears++;
    end
    #1;
    kept += $countones(start_keep);
    dropped += $countones(start_last & ~start_keep);
    if (in_group && group_broken && start_keep != '0) recovered++;
  endtask

  task automatic pulse_drain(logic [SlotW-1:0] base, logic [Slots-1:0] first);
    drain = 1'b1;
    drain_base = base;
    drain_first = first;
    if (first != '0 && in_hold()) held_drains++;
  endtask

  // no firing drains within Hold cycles of a reset
  task automatic core_reset();
    step();
    rst_n = 1'b0;
    resets++;
    repeat ($urandom_range(3, 1)) step();
    rst_n = 1'b1;
    last_reset = cycle;
    group_broken = 1'b0;
    idle(Hold + 1);
  endtask

  // roles of one event by its compound field, line count and step
  task automatic roles(compound_e compound, bit rtb, int lines, int line_step,
                       output logic [Slots-1:0] last, output logic [Slots-1:0] first);
    bit has_earlier;
    bit has_later;
    bit earlier;
    bit later;
    has_earlier = compound == CompoundAccumulate || compound == CompoundLast;
    has_later = compound == CompoundFirst || compound == CompoundAccumulate;
    last = '0;
    first = '0;
    for (int l = 0; l < int'(Slots); l++) begin
      if (rtb) begin
        if (l >= lines) continue;
        earlier = has_earlier && l + line_step <= lines - 1;
        later   = has_later && l >= line_step;
      end else begin
        earlier = has_earlier;
        later   = has_later;
      end
      last[l]  = earlier && !later;
      first[l] = later && !earlier;
    end
  endtask

  // One firing from its first slot to its drain. An aborted firing drains within Hold
  // cycles of the abort or not at all.
  task automatic fire(compound_e compound, bit rtb, int lines, int line_step, int line_base);
    logic [Slots-1:0] last;
    logic [Slots-1:0] first;
    logic [SlotW-1:0] base;
    int window;
    int abort_at;
    roles(compound, rtb, lines, line_step, last, first);
    base = rtb ? SlotW'(line_base) : '0;
    idle($urandom_range(40, 1));

    if ($urandom_range(99) < 3) begin
      pulse_clear();
      refused++;
      step();
      return;
    end

    pulse_start(compound == CompoundFirst, base, last);
    step();
    window   = $urandom_range(3, 1) == 1 ? $urandom_range(Hold + 20, 1) : $urandom_range(250, 1);
    abort_at = $urandom_range(99) < 6 ? $urandom_range(window - 1) : -1;
    for (int c = 0; c < window; c++) begin
      if (c == abort_at) begin
        pulse_clear();
        aborts++;
        step();
        if ($urandom_range(1) == 0) return;
        idle($urandom_range(Hold - 1));
        pulse_drain(base, first);
        step();
        return;
      end
      step();
    end
    pulse_drain(base, first);
    step();
  endtask

  // a group of RTB events stepping sideways, or a release 1.0 compounding group
  task automatic run_group();
    int lines;
    int line_step;
    int events;
    int line_base;
    int kind;
    bit rtb;
    compound_e compound;
    rtb  = $urandom_range(9) != 0;
    kind = $urandom_range(3);
    case (kind)
      0: lines = 8;
      1: lines = 16;
      2: lines = 4;
      default: lines = $urandom_range(16, 1);
    endcase
    kind = $urandom_range(5);
    case (kind)
      0: line_step = 0;
      1: line_step = 1;
      2: line_step = lines;
      3: line_step = $urandom_range(31, lines);
      default: line_step = lines > 2 ? $urandom_range(lines - 1, 2) : 1;
    endcase
    events = $urandom_range(8, 1);
    line_base = $urandom_range(255);
    group_broken = 1'b0;
    in_group = 1'b1;
    for (int e = 0; e < events; e++) begin
      if (events == 1) compound = CompoundNone;
      else if (e == 0) compound = CompoundFirst;
      else if (e == events - 1) compound = CompoundLast;
      else compound = CompoundAccumulate;
      if (e != 0 && $urandom_range(99) < 4) begin
        skipped++;
      end else begin
        fire(compound, rtb, lines, line_step, line_base);
      end
      line_base = (line_base + line_step) % 256;
    end
  endtask

  // free inputs under the same rules, with drains on both sides of the hold edge
  task automatic run_random();
    for (int c = 0; c < RandomCycles; c++) begin
      if ($urandom_range(99) == 0) pulse_clear();
      if ($urandom_range(99) < 8) begin
        logic group;
        group = $urandom_range(4) == 0;
        pulse_start(group, SlotW'($urandom), group ? '0 : Slots'($urandom));
      end else if ($urandom_range(99) < 8) begin
        pulse_drain(SlotW'($urandom), Slots'($urandom));
      end
      step();
    end
    for (int d = 0; d < EdgeDrains; d++) begin
      idle($urandom_range(5, 1));
      pulse_clear();
      step();
      idle(Hold - 1 + $urandom_range(1));
      if (cycle - last_clear == 64'(Hold)) edge_held++;
      else edge_free++;
      pulse_drain(SlotW'($urandom), Slots'($urandom) | Slots'(1));
      step();
      idle($urandom_range(3));
      pulse_start(1'b0, SlotW'($urandom), Slots'($urandom));
      step();
    end
  endtask

  initial begin
    void'($urandom(37));

    // a falling edge at start, so the asynchronous reset takes effect at once
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    idle(Hold + 1);
    for (int g = 0; g < Groups; g++) begin
      if (g % ResetPeriod == ResetPeriod - 1) core_reset();
      run_group();
    end
    in_group = 1'b0;
    run_random();
    step();

    $display("%0d last-role lines kept, %0d dropped, %0d kept after a clear in their group", kept,
             dropped, recovered);
    $display("%0d first-role drains held, %0d at Hold and %0d at Hold + 1 cycles after a clear",
             held_drains, edge_held, edge_free);
    $display("%0d aborts, %0d refused starts, %0d skipped entries, %0d clears with a start",
             aborts, refused, skipped, start_clears);
    $display("%0d resets", resets);
    if (kept < MinKept || dropped < MinDropped || recovered < MinRecovered
        || held_drains < MinHeldDrains || edge_held < MinEdgeDrains / 2
        || edge_free < MinEdgeDrains / 2 || aborts < MinEvents || refused < MinEvents
        || skipped < MinEvents || start_clears < MinEvents || resets < MinResets) begin
      $fatal(1, "too few cases");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
