module rkb_dv_casc_bfm
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  casc_sum_t  local_sum_i,
  input  casc_mark_t local_mark_i,
  output casc_sum_t  casc_sum_o,
  output casc_mark_t casc_mark_o
);

  localparam int unsigned MaxSkew = 64;

  // echo mode returns this chip's own traffic after the skew, as a partner on the same
  // frames and slots would; noise mode sends random sums and markers; model mode stands in
  // for a cascade partner whose frames enter model_skew cycles after this chip's own
  partner_e mode = PartnerQuiet;
  int unsigned sum_skew = 0;
  int unsigned mark_skew = 0;
  int unsigned noise_share = 10;
  int unsigned seed = 11;

  longint unsigned sums_sent = 0;
  longint unsigned marks_sent = 0;

  casc_sum_t next_sum;
  casc_mark_t next_mark;
  casc_sum_t sum_line[MaxSkew+1];
  casc_mark_t mark_line[MaxSkew+1];
  casc_sum_t sum_q;
  casc_mark_t mark_q;

  // model partner: markers predicted from this chip's frame period, window and frame tag
  // counted from the first own entry after the first pulse, sums echoed in the same cycle
  int model_skew = 0;
  int model_period = CyclesPerFrame;
  int model_window_frames = 0;
  longint unsigned edges = 0;
  longint model_first_pulse = -1;
  longint model_sample0 = -1;
  casc_mark_t model_marks[longint];
  longint unsigned model_frames_sent = 0;

  function automatic casc_sum_t noise_sum();
    casc_sum_t sum;
    sum = '0;
    if ($urandom(seed) % 100 < noise_share) begin
      sum.valid = 1'b1;
      sum.line = LineW'($urandom(seed));
      sum.depth = DepthW'($urandom(seed));
      sum.event_index = EventW'($urandom(seed));
      sum.firing = FiringW'($urandom(seed));
      sum.frame_tag = 8'($urandom(seed));
      sum.sum = {RawSumW'($urandom(seed)), RawSumW'($urandom(seed))};
    end
    seed = $urandom(seed);
    return sum;
  endfunction

  function automatic casc_mark_t noise_mark();
    casc_mark_t mark;
    mark = '0;
    if ($urandom(seed) % 100 < noise_share) begin
      mark.frame = 1'b1;
      mark.start = ($urandom(seed) % 8) == 0;
      mark.commit = ($urandom(seed) % 8) == 0;
      mark.frame_tag = 8'($urandom(seed));
      mark.event_index = EventW'($urandom(seed));
    end
    seed = $urandom(seed);
    return mark;
  endfunction

  // a model partner's sum arrives in the cycle of this chip's own sum
  always_comb begin
    casc_sum_o = sum_q;
    casc_mark_o = mark_q;
    if (mode == PartnerModel) casc_sum_o = local_sum_i;
  end

  // partner marker of the own entry predicted one period after entry
  function automatic void model_schedule(longint entry);
    casc_mark_t mark;
    longint predicted;
    longint frame;
    predicted = entry + longint'(model_period);
    mark = '0;
    mark.frame = 1'b1;
    if (model_first_pulse >= 0 && model_sample0 < 0 && predicted > model_first_pulse)
      model_sample0 = predicted;
    if (model_sample0 >= 0) begin
      frame = (predicted - model_sample0) / longint'(model_period);
      if (frame < longint'(model_window_frames)) begin
        mark.window = 1'b1;
        mark.frame_tag = 8'(frame);
      end else begin
        model_first_pulse = -1;
        model_sample0 = -1;
      end
    end
    model_marks[predicted+longint'(model_skew)+1] = mark;
  endfunction

  initial begin
    sum_q = '0;
    mark_q = '0;
    for (int k = 0; k <= MaxSkew; k++) begin
      sum_line[k] = '0;
      mark_line[k] = '0;
    end
  end

  // edges counts the cycle whose values this edge samples
  always @(posedge clk_i) begin
    if (mode == PartnerModel) begin
      if (local_mark_i.start) model_first_pulse = longint'(edges) + longint'(CascadeStartToPulse);
      if (local_mark_i.frame) model_schedule(longint'(edges) - 1);
      if (model_marks.exists(longint'(edges) + 1)) begin
        mark_q <= model_marks[longint'(edges)+1];
        model_marks.delete(longint'(edges) + 1);
        model_frames_sent++;
      end else begin
        mark_q <= '0;
      end
      sum_q <= '0;
      if (local_sum_i.valid) sums_sent++;
    end
    edges++;
  end

  always @(posedge clk_i) begin
    for (int k = MaxSkew; k > 0; k--) begin
      sum_line[k] = sum_line[k-1];
      mark_line[k] = mark_line[k-1];
    end
    sum_line[0] = local_sum_i;
    mark_line[0] = local_mark_i;
    case (mode)
      PartnerEcho: begin
        sum_q <= sum_line[sum_skew];
        mark_q <= mark_line[mark_skew];
        if (sum_line[sum_skew].valid) sums_sent++;
        if (mark_line[mark_skew].frame) marks_sent++;
      end
      PartnerNoise: begin
        next_sum = noise_sum();
        next_mark = noise_mark();
        sum_q <= next_sum;
        mark_q <= next_mark;
        if (next_sum.valid) sums_sent++;
        if (next_mark.frame) marks_sent++;
      end
      PartnerModel: ;
      default: begin
        sum_q <= '0;
        mark_q <= '0;
      end
    endcase
  end

  task automatic configure(partner_e new_mode, int unsigned new_sum_skew,
                           int unsigned new_mark_skew);
    mode = new_mode;
    sum_skew = new_sum_skew > MaxSkew ? MaxSkew : new_sum_skew;
    mark_skew = new_mark_skew > MaxSkew ? MaxSkew : new_mark_skew;
  endtask

  // window_frames is dec x (d_0 + count), the frames from sample 0 to the last due sample
  task automatic configure_model(int skew, int unsigned window_frames);
    mode = PartnerModel;
    model_skew = skew;
    model_window_frames = int'(window_frames);
    model_first_pulse = -1;
    model_sample0 = -1;
    model_marks.delete();
  endtask

endmodule
