module rkb_dv_afe_bfm
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic            clk_i,
  input  longint unsigned cycle_i,
  output logic            afe_clk_o,
  output logic            afe_rst_no,
  output logic            afe_valid_o,
  output afe_frame_t      afe_data_o
);

  // clock
  int unsigned period_ps = AfePeriodPs;
  int unsigned phase_ps = AfePhasePs;
  int unsigned wander_min_ps = AfePeriodPs;
  int unsigned wander_max_ps = AfePeriodPs;
  int unsigned wander_step_ps = 0;
  int unsigned pause_ps = 0;
  int unsigned seed = 1;
  bit enable = 1'b0;

  // a sweep walks the period from one wander limit to the other and back
  bit wander_sweep = 1'b0;
  bit sweep_up = 1'b1;

  // a halted clock stays low until resume()
  bit halted = 1'b0;

  // data
  afe_source_e source = SourceRamp;
  int ramp_step = 1;
  int ramp_channel_step = 1;
  logic [AdcW-1:0] constant_value = '0;
  logic [31:0] frame_words[$];

  // afe_valid_o low for the next valid_gap_frames edges, and high on one edge in
  // valid_every; a low edge carries the complement of the last frame, which the
  // block must not take
  int unsigned valid_gap_frames = 0;
  int unsigned valid_every = 1;
  int unsigned valid_phase = 0;
  longint unsigned valid_low_edges = 0;
  afe_frame_t last_valid_data = '0;

  // bits flipped in chosen frames, keyed by the absolute frame number
  afe_frame_t flip_mask[longint unsigned];

  // bits flipped in every frame
  afe_frame_t steady_flip = '0;

  // frame number of the next frame driven, and what the sampling edges saw; the data
  // generators and the array count frames from frame_origin, earlier frames carry zeros
  longint unsigned frame_index = 0;
  longint unsigned frame_origin = 0;
  longint unsigned frames_sampled = 0;
  realtime last_core_edge = 0;
  realtime last_sample_time = 0;

  // frames sampled between core edges c - 1 and c, keyed by c: the frame number, and
  // whether the sampling edge lay at least the specification's 0.3 ns from both core edges
  longint unsigned sampled_frame[longint unsigned];
  bit sampled_clean[longint unsigned];

  logic [14:0] prbs_state[NumChannels];
  logic [AdcW-1:0] lfsr_state[NumChannels];
  int unsigned current_period_ps;
  int unsigned stretch_ps;

  localparam int unsigned CleanMarginPs = 300;

  always @(posedge clk_i) last_core_edge = $realtime;

  function automatic logic [AdcW-1:0] channel_sample(int channel, longint unsigned absolute_frame);
    logic [14:0] state;
    longint unsigned frame;
    if (absolute_frame < frame_origin) return '0;
    frame = absolute_frame - frame_origin;
    case (source)
      SourceArray: begin
        if (frame * NumChannels + longint'(channel) < longint'(frame_words.size()))
          return frame_words[frame*NumChannels+channel][AdcW-1:0];
        return '0;
      end
      SourceRamp: return AdcW'(longint'(ramp_step) * frame + longint'(ramp_channel_step * channel));
      SourcePrbs: begin
        state = prbs_state[channel];
        for (int b = 0; b < AdcW; b++) state = {state[13:0], state[14] ^ state[13]};
        prbs_state[channel] = state;
        return state[AdcW-1:0];
      end
      SourceLfsr: begin
        lfsr_state[channel] = lfsr_next(lfsr_state[channel]);
        return lfsr_state[channel];
      end
      default: return constant_value;
    endcase
  endfunction

  task automatic drive_low();
    afe_valid_o = 1'b0;
    afe_data_o = ~last_valid_data;
    valid_low_edges++;
  endtask

  task automatic drive_next();
    if (valid_gap_frames != 0) begin
      valid_gap_frames--;
      drive_low();
      return;
    end
    if (valid_every > 1) begin
      valid_phase = (valid_phase + 1) % valid_every;
      if (valid_phase != 0) begin
        drive_low();
        return;
      end
    end
    afe_valid_o = 1'b1;
    for (int c = 0; c < NumChannels; c++) afe_data_o[c] = channel_sample(c, frame_index);
    if (flip_mask.exists(frame_index)) afe_data_o = afe_data_o ^ flip_mask[frame_index];
    afe_data_o = afe_data_o ^ steady_flip;
    last_valid_data = afe_data_o;
    frame_index++;
  endtask

  function automatic int unsigned next_period();
    int step;
    int next;
    if (wander_step_ps == 0) return period_ps;
    if (wander_sweep) begin
      if (sweep_up && current_period_ps + wander_step_ps > wander_max_ps) sweep_up = 1'b0;
      if (!sweep_up && current_period_ps < wander_min_ps + wander_step_ps) sweep_up = 1'b1;
      return sweep_up ? current_period_ps + wander_step_ps : current_period_ps - wander_step_ps;
    end
    step = int'($urandom(seed) % (2 * wander_step_ps + 1)) - int'(wander_step_ps);
    seed = $urandom(seed);
    next = int'(current_period_ps) + step;
    if (next < int'(wander_min_ps)) next = int'(wander_min_ps);
    if (next > int'(wander_max_ps)) next = int'(wander_max_ps);
    return next;
  endfunction

  task automatic record_sample();
    realtime offset;
    longint unsigned core_edge;
    offset = $realtime - last_core_edge;
    core_edge = cycle_i + 1;
    sampled_frame[core_edge] = frame_index - 1;
    sampled_clean[core_edge] = offset >= real'(CleanMarginPs) &&
        offset <= real'(CorePeriodPs - CleanMarginPs);
    frames_sampled++;
    last_sample_time = $realtime;
  endtask

  // the clock delays are programmable and never zero
  // verilator lint_off ZERODLY
  initial begin
    afe_clk_o = 1'b0;
    afe_rst_no = 1'b1;
    #1ps afe_rst_no = 1'b0;
    afe_valid_o = 1'b0;
    afe_data_o = '0;
    for (int c = 0; c < NumChannels; c++) prbs_state[c] = 15'(c * 977 + 1);
    for (int c = 0; c < NumChannels; c++) lfsr_state[c] = AdcW'(c * 977 + 1);
    wait (enable);
    current_period_ps = period_ps;
    @(posedge clk_i);
    #(phase_ps * 1ps);
    forever begin
      if (halted) wait (!halted);
      afe_clk_o = 1'b1;
      if (afe_valid_o && afe_rst_no) record_sample();
      current_period_ps = next_period();
      #((current_period_ps / 2) * 1ps);
      afe_clk_o = 1'b0;
      drive_next();

      // take the pause request before the wait, so a request made during the low half
      // stretches the next one instead of being cleared after the wait
      stretch_ps = pause_ps;
      pause_ps = 0;
      #((current_period_ps - current_period_ps / 2 + stretch_ps) * 1ps);
    end
  end
  // verilator lint_on ZERODLY

  task automatic start();
    drive_next();
    enable = 1'b1;
  endtask

  // a word with bit 31 set stands for a run of zero samples as long as its low bits
  task automatic load_frames(string path);
    logic [31:0] packed_words[$];
    if (read_hex_words(path, packed_words) < 0) $fatal(1, "afe: cannot read %s", path);
    frame_words.delete();
    foreach (packed_words[k]) begin
      if (packed_words[k][31]) repeat (int'(packed_words[k][30:0])) frame_words.push_back('0);
      else frame_words.push_back(packed_words[k]);
    end
    source = SourceArray;
  endtask

  task automatic reset_assert();
    afe_rst_no = 1'b0;
  endtask

  // release on a falling edge, half a period from the sampling edges
  task automatic reset_release();
    if (enable) @(negedge afe_clk_o);
    afe_rst_no = 1'b1;
  endtask

  // stretch the next low phase of the frame clock
  task automatic pause(int unsigned duration_ps);
    pause_ps = duration_ps;
  endtask

  // stop the frame clock after its next falling edge
  task automatic halt();
    halted = 1'b1;
  endtask

  task automatic resume();
    halted = 1'b0;
  endtask

  // flip bits of one channel in the frame with absolute number frame
  function automatic void flip(longint unsigned frame, int channel, logic [AdcW-1:0] mask);
    afe_frame_t word;
    word = flip_mask.exists(frame) ? flip_mask[frame] : '0;
    word[channel] = word[channel] ^ mask;
    flip_mask[frame] = word;
  endfunction

  function automatic bit frame_before_edge(longint unsigned core_edge);
    return sampled_frame.exists(core_edge);
  endfunction

  // frame number that a steady clock will sample just before core edge core_edge
  function automatic longint unsigned last_sample_edge();
    longint unsigned last_edge;
    last_edge = 0;
    void'(sampled_frame.last(last_edge));
    return last_edge;
  endfunction

  function automatic longint unsigned frame_at_edge(longint unsigned core_edge);
    longint unsigned last_edge;
    last_edge = last_sample_edge();
    return sampled_frame[last_edge] + (core_edge - last_edge) / 64'(CyclesPerFrame);
  endfunction

endmodule
