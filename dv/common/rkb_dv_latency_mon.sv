module rkb_dv_latency_mon
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input longint unsigned       cycle_i,
  input logic                  trig_i,
  input logic                  frame_entry_i,
  input logic                  fifo_write_i,
  input logic [SampleIdxW-1:0] fifo_depth_i
);

  typedef struct {
    int dec;
    int first_sample;
    int count;
    bit complete;
  } firing_t;

  int unsigned expected_latency = FrameToFifoCycles;

  // one entry per expected first pulse, in order
  firing_t pending[$];

  bit active = 1'b0;
  firing_t current;
  longint trig_cycle = 0;
  longint entries[$];
  int unsigned writes_in_firing = 0;
  int last_depth = -1;

  longint unsigned writes = 0;
  longint unsigned firings = 0;
  longint latency_min = 0;
  longint latency_max = 0;
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    dv_error({"latency: ", message});
  endfunction

  function automatic void expect_firing(int dec, int first_sample, int count, bit complete = 1'b1);
    pending.push_back('{dec: dec, first_sample: first_sample, count: count, complete: complete});
  endfunction

  function automatic void close_firing();
    if (active && current.complete && writes_in_firing != current.count)
      fail($sformatf("firing at cycle %0d wrote %0d samples, expected %0d", trig_cycle,
                     writes_in_firing, current.count));
    active = 1'b0;
  endfunction

  function automatic void record(longint unsigned write_cycle, int depth);
    longint sample;
    longint frame;
    longint latency;
    writes_in_firing++;
    if (depth != last_depth + 1)
      fail($sformatf("fifo write of sample %0d follows sample %0d", depth, last_depth));
    last_depth = depth;
    sample = longint'(current.first_sample) + longint'(depth);
    frame = longint'(current.dec) * sample + longint'(current.dec) - 1;
    if (frame >= longint'(entries.size())) begin
      fail($sformatf("sample %0d written in cycle %0d before frame %0d entered", depth,
                     write_cycle, frame));
      return;
    end
    latency = longint'(write_cycle) - entries[frame];
    if (writes == 0 || latency < latency_min) latency_min = latency;
    if (writes == 0 || latency > latency_max) latency_max = latency;
    writes++;
    if (latency != longint'(expected_latency))
      fail($sformatf("sample %0d: latency %0d cycles, expected %0d", depth, latency,
                     expected_latency));
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      active = 1'b0;
      entries.delete();
    end else begin
      if (trig_i) begin
        close_firing();
        if (pending.size() == 0) begin
          fail($sformatf("first pulse in cycle %0d with no firing expected", cycle_i));
          current = '{dec: 2, first_sample: 0, count: 0, complete: 1'b0};
        end else begin
          current = pending.pop_front();
        end
        active = 1'b1;
        firings++;
        trig_cycle = longint'(cycle_i);
        entries.delete();
        writes_in_firing = 0;
        last_depth = -1;
      end
      if (frame_entry_i && active && longint'(cycle_i) > trig_cycle)
        entries.push_back(longint'(cycle_i));
      if (fifo_write_i) begin
        if (!active) fail($sformatf("fifo write in cycle %0d outside a firing", cycle_i));
        else record(cycle_i, int'(fifo_depth_i));
      end
    end
  end

  // returns the number of errors so far
  function automatic int unsigned report();
    close_firing();
    $display("latency: %0d samples in %0d firings, min %0d max %0d cycles (expected %0d)", writes,
             firings, latency_min, latency_max, expected_latency);
    return errors;
  endfunction

  // frames since sample 0 of the current firing
  function automatic int frames_since_sample0();
    return entries.size();
  endfunction

endmodule
