module rkb_dv_cascade_partner
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic       clk_i,
  input  casc_sum_t  local_sum_i,
  input  casc_mark_t local_mark_i,
  output casc_sum_t  casc_sum_o,
  output casc_mark_t casc_mark_o
);

  // stands in for a cascade partner whose frames enter skew cycles after this chip's own:
  // markers predicted from the own frame period, the window and frame tag counted from the
  // first own entry after the first pulse, and this chip's own sums returned sum_shift
  // cycles after it drives them
  int skew = 0;
  int sum_shift = 0;
  int period = CyclesPerFrame;
  int window_frames = 0;
  longint unsigned edges = 0;
  longint first_pulse = -1;
  longint sample0 = -1;
  casc_mark_t marks[longint];
  casc_mark_t mark_q;
  casc_sum_t sums[longint];
  casc_sum_t sum_q;
  longint unsigned frames_sent = 0;
  longint unsigned sums_sent = 0;

  // own sums of the last firing with sum_shift 0, as cycles from its first pulse
  typedef struct {
    longint offset;
    casc_sum_t sum;
  } recorded_sum_t;

  recorded_sum_t recorded[$];
  longint record_pulse = -1;

  // an early sum cannot come from the chip itself, so it is replayed from the recording of
  // an identical firing, which must have the same sample-0 distance and data
  assign casc_sum_o = sum_shift == 0 ? local_sum_i : sum_q;
  assign casc_mark_o = mark_q;

  initial begin
    mark_q = '0;
    sum_q = '0;
  end

  // partner marker of the own entry one period after entry
  function automatic void schedule(longint entry);
    casc_mark_t mark;
    longint predicted;
    longint frame;
    predicted = entry + longint'(period);
    mark = '0;
    mark.frame = 1'b1;
    if (first_pulse >= 0 && sample0 < 0 && predicted > first_pulse) sample0 = predicted;
    if (sample0 >= 0) begin
      frame = (predicted - sample0) / longint'(period);
      if (frame < longint'(window_frames)) begin
        mark.window = 1'b1;
        mark.frame_tag = 8'(frame);
      end else begin
        first_pulse = -1;
        sample0 = -1;
      end
    end
    marks[predicted+longint'(skew)+1] = mark;
  endfunction

  function automatic void start_firing(longint pulse);
    first_pulse = pulse;
    if (sum_shift == 0) begin
      recorded.delete();
      record_pulse = pulse;
    end else if (sum_shift < 0) begin
      if (recorded.size() == 0) $error("partner model: no recorded sums to send early");
      foreach (recorded[k]) sums[pulse+recorded[k].offset+longint'(sum_shift)] = recorded[k].sum;
    end
  endfunction

  // edges counts the cycle whose values this edge samples
  always @(posedge clk_i) begin
    if (local_mark_i.start) start_firing(longint'(edges) + longint'(CascadeStartToPulse));
    if (local_mark_i.frame) schedule(longint'(edges) - 1);
    if (local_sum_i.valid) begin
      if (sum_shift == 0 && record_pulse >= 0)
        recorded.push_back('{offset: longint'(edges) - record_pulse, sum: local_sum_i});
      if (sum_shift > 0) sums[longint'(edges)+longint'(sum_shift)] = local_sum_i;
    end

    if (marks.exists(longint'(edges) + 1)) begin
      mark_q <= marks[longint'(edges)+1];
      marks.delete(longint'(edges) + 1);
      frames_sent++;
    end else begin
      mark_q <= '0;
    end
    if (sums.exists(longint'(edges) + 1)) begin
      sum_q <= sums[longint'(edges)+1];
      sums.delete(longint'(edges) + 1);
      sums_sent++;
    end else begin
      sum_q <= '0;
      if (sum_shift == 0 && local_sum_i.valid) sums_sent++;
    end
    edges++;
  end

  // window_frames is dec x (d_0 + count), the frames from sample 0 to the last due sample
  task automatic configure(int new_skew, int unsigned new_window_frames, int new_sum_shift = 0);
    skew = new_skew;
    sum_shift = new_sum_shift;
    window_frames = int'(new_window_frames);
    first_pulse = -1;
    sample0 = -1;
    marks.delete();
    sums.delete();
  endtask

endmodule
