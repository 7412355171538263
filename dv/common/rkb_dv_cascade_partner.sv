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
  // first own entry after the first pulse, and this chip's own sums returned in the same cycle
  int skew = 0;
  int period = CyclesPerFrame;
  int window_frames = 0;
  longint unsigned edges = 0;
  longint first_pulse = -1;
  longint sample0 = -1;
  casc_mark_t marks[longint];
  casc_mark_t mark_q;
  longint unsigned frames_sent = 0;
  longint unsigned sums_sent = 0;

  assign casc_sum_o = local_sum_i;
  assign casc_mark_o = mark_q;

  initial mark_q = '0;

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

  // edges counts the cycle whose values this edge samples
  always @(posedge clk_i) begin
    if (local_mark_i.start) first_pulse = longint'(edges) + longint'(CascadeStartToPulse);
    if (local_mark_i.frame) schedule(longint'(edges) - 1);
    if (marks.exists(longint'(edges) + 1)) begin
      mark_q <= marks[longint'(edges)+1];
      marks.delete(longint'(edges) + 1);
      frames_sent++;
    end else begin
      mark_q <= '0;
    end
    if (local_sum_i.valid) sums_sent++;
    edges++;
  end

  // window_frames is dec x (d_0 + count), the frames from sample 0 to the last due sample
  task automatic configure(int new_skew, int unsigned new_window_frames);
    skew = new_skew;
    window_frames = int'(new_window_frames);
    first_pulse = -1;
    sample0 = -1;
    marks.delete();
  endtask

endmodule
