`timescale 1ns / 1ps

module tb_lane_array;
  import rkb_pkg::*;

  localparam int unsigned Watchdog = 100000;
  localparam int unsigned TapCycles = 2;
  localparam int unsigned CountLatency = 2;
  localparam int unsigned SaturationLatency = LaneDepth + 1;
  localparam int unsigned NumCycles = 3000;
  localparam int unsigned RotSteps = 2 ** RotIdxW;
  localparam int unsigned LaneGroups = 8;

  typedef struct {
    lane_tag_t               tag;
    delay_vec_t              delay;
    weight_vec_t             weight;
    tap_set_t [NumLanes-1:0] taps;
  } cycle_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.176 clk = ~clk;

  delay_vec_t                   delay;
  lane_tag_t                    tag;
  weight_vec_t                  weight;
  tap_set_t    [  NumLanes-1:0] taps;
  lane_vec_t                    lane;
  lane_tag_t                    lane_tag;
  count_t                       count;
  lane_tag_t   [LaneGroups-1:0] tag_copy;

  // the delay generator loads every copy with the tag
  assign tag_copy = {LaneGroups{tag}};

  rkb_lane_array #(
      .GroupSize(NumLanes / LaneGroups)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .delay_i   (delay),
      .tag_i     (tag),
      .tag_copy_i(tag_copy),
      .weight_i  (weight),
      .taps_i    (taps),
      .lane_o    (lane),
      .tag_o     (lane_tag),
      .count_o   (count)
  );

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) $fatal(1, "watchdog expired");
  end

  // integer model of one lane
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int bits, inout bit flag);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) begin
      flag = 1'b1;
      return high;
    end
    if (value < low) begin
      flag = 1'b1;
      return low;
    end
    return value;
  endfunction

  `include "rkb_dv_lane_tables.svh"

  function automatic longint coefficient(int tap, int index);
    return longint'(lagrange[index][tap]);
  endfunction

  function automatic void model(cycle_t item, int k, output longint out_i, output longint out_q,
                                output bit flag);
    longint sum_i = 0;
    longint sum_q = 0;
    longint y_i, y_q, z_i, z_q, cos_value, sin_value, w;
    bit any_sat = 1'b0;
    delay_word_t word = item.delay[k];
    for (int t = 0; t < LagrangeTaps; t++) begin
      sum_i += longint'(item.taps[k][t].i) * coefficient(t, int'(word.frac));
      sum_q += longint'(item.taps[k][t].q) * coefficient(t, int'(word.frac));
    end
    y_i = sat(rnd(sum_i, 14), 16, any_sat);
    y_q = sat(rnd(sum_q, 14), 16, any_sat);
    cos_value = rot_cos[word.phase];
    sin_value = rot_sin[word.phase];
    z_i = sat(rnd(y_i * cos_value - y_q * sin_value, 15), 16, any_sat);
    z_q = sat(rnd(y_i * sin_value + y_q * cos_value, 15), 16, any_sat);
    w = (item.tag.valid && word.live && !word.out_of_window) ? longint'(item.weight[k]) : 0;
    out_i = sat(rnd(z_i * w, 13), 18, any_sat);
    out_q = sat(rnd(z_q * w, 13), 18, any_sat);
    flag = any_sat && (w != 0);
  endfunction

  function automatic int expected_outside(cycle_t item);
    int total = 0;
    for (int k = 0; k < NumLanes; k++) begin
      if (item.tag.valid && item.delay[k].live && item.delay[k].out_of_window
          && item.weight[k] != '0) begin
        total++;
      end
    end
    return total;
  endfunction

  // slot-like bursts: up to 32 lane cycles, then idle cycles
  cycle_t items[NumCycles];

  task automatic build_items();
    int t = 0;
    int burst = 0;
    int gap = 0;
    for (int n = 0; n < NumCycles; n++) begin
      cycle_t item;
      item.tag = '0;
      if (gap > 0) begin
        gap--;
      end else begin
        if (t == 0) burst = 1 + int'($urandom_range(SlotLanesDec4 - 1));
        item.tag.valid = 1'b1;
        item.tag.cycle = SlotCycleW'(t);
        item.tag.line = LineW'(t / 2);
        item.tag.phase = t[0];
        item.tag.line_last = t[0];
        t++;
        if (t == burst) begin
          t   = 0;
          gap = int'($urandom_range(12));
        end
      end
      for (int k = 0; k < NumLanes; k++) begin
        item.delay[k].live = ($urandom_range(7) != 0);
        item.delay[k].out_of_window = ($urandom_range(5) == 0);
        item.delay[k].base = SampleIdxW'($urandom);
        item.delay[k].frac = DelayFrac'($urandom);
        item.delay[k].phase = RotIdxW'($urandom);
        item.weight[k] = ($urandom_range(9) == 0) ? '0 : WeightW'($urandom_range(32767));
        for (int tap = 0; tap < LagrangeTaps; tap++) begin
          // mostly moderate samples, so saturation stays an occasional event
          if ($urandom_range(199) == 0) begin
            item.taps[k][tap].i = ($urandom_range(1) == 0) ? 16'sh7FFF : 16'sh8000;
            item.taps[k][tap].q = ($urandom_range(1) == 0) ? 16'sh7FFF : 16'sh8000;
          end else begin
            item.taps[k][tap].i = IqW'(int'($urandom_range(32767)) - 16384);
            item.taps[k][tap].q = IqW'(int'($urandom_range(32767)) - 16384);
          end
        end
      end
      items[n] = item;
    end
  endtask

  // run
  int errors = 0;
  int lanes_checked = 0;
  int outside_total = 0;
  int saturated_cycles = 0;

  task automatic report(string what);
    errors++;
    if (errors <= 10) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_outputs(int n);
    if (n >= int'(LaneDepth) && n - int'(LaneDepth) < int'(NumCycles)) begin
      int source = n - int'(LaneDepth);
      if (lane_tag != items[source].tag) report("tag mismatch");
      for (int k = 0; k < NumLanes; k++) begin
        longint expected_i, expected_q;
        bit flag;
        model(items[source], k, expected_i, expected_q, flag);
        lanes_checked++;
        if (longint'(lane[k].i) != expected_i || longint'(lane[k].q) != expected_q) begin
          report($sformatf(
                 "lane %0d: (%0d, %0d), expected (%0d, %0d)",
                 k,
                 lane[k].i,
                 lane[k].q,
                 expected_i,
                 expected_q
                 ));
        end
      end
    end else if (lane_tag.valid) begin
      report("tag valid outside the stream");
    end

    if (n >= int'(CountLatency) && n - int'(CountLatency) < int'(NumCycles)) begin
      int expected = expected_outside(items[n-CountLatency]);
      outside_total += expected;
      if (int'(count.out_of_window) != expected) begin
        report($sformatf("out-of-window count %0d, expected %0d", count.out_of_window, expected));
      end
    end

    if (n >= int'(SaturationLatency) && n - int'(SaturationLatency) < int'(NumCycles)) begin
      bit any = 1'b0;
      for (int k = 0; k < NumLanes; k++) begin
        longint expected_i, expected_q;
        bit flag;
        model(items[n-SaturationLatency], k, expected_i, expected_q, flag);
        any |= flag;
      end
      if (any) saturated_cycles++;
      if (count.saturation != any) report("saturation count mismatch");
    end

    begin
      count_t others = count;
      others.out_of_window = '0;
      others.saturation = 1'b0;
      if (others != '0) report("unexpected count field");
    end
  endtask

  task automatic drive(int n);
    cycle_t idle;
    idle = items[0];
    idle.tag = '0;
    tag = (n < int'(NumCycles)) ? items[n].tag : idle.tag;
    delay = (n < int'(NumCycles)) ? items[n].delay : idle.delay;
    weight = (n < int'(NumCycles)) ? items[n].weight : idle.weight;
    taps = (n >= int'(TapCycles) && n - int'(TapCycles) < int'(NumCycles))
         ? items[n-TapCycles].taps : idle.taps;
  endtask

  initial begin
    void'($urandom(32'h51ab_0203));
    build_tables();
    build_items();
    tag = '0;
    delay = '0;
    weight = '0;
    taps = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int n = 0; n < int'(NumCycles + SaturationLatency + 2); n++) begin
      @(negedge clk);
      drive(n);
      check_outputs(n);
    end

    $display("lane outputs checked: %0d, out-of-window lanes: %0d, saturated cycles: %0d",
             lanes_checked, outside_total, saturated_cycles);
    if (outside_total == 0 || saturated_cycles == 0) $fatal(1, "stimulus too weak");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
