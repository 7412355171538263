`include "rkb_assert.svh"

module rkb_tx_seq
  import rkb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  table_req_t                   table_req_i,
    output table_rsp_t                   table_rsp_o,
    input  geo_beat_t                    geo_i,
    input  event_t                       event_i,
    input  logic                         prepare_i,
    output logic                         prep_done_o,
    output tx_ref_t                      tx_ref_o,
    input  logic                         fire_i,
    output logic                         first_pulse_o,
    output logic                         tx_done_o,
    output logic                         trig_o,
    output logic       [NumChannels-1:0] tx_pos_o,
    output logic       [NumChannels-1:0] tx_neg_o,
    output logic                         tr_o,
    output logic                         tgc_start_o
);

  localparam int unsigned PathW = 30;
  localparam int unsigned ElapsedW = 20;
  localparam int unsigned PositionW = 2 * GeoW;
  localparam int unsigned ConvertCount = 3;
  localparam int unsigned SpuRoundShift = GeoFrac;
  localparam int unsigned PulseOffset = TrigToFirstPulse - 1;
  localparam logic [TxDelayW-1:0] DelayMax = '1;

  typedef enum logic [2:0] {
    PrepIdle,
    PrepConvert,
    PrepPass1,
    PrepPass2,
    PrepFinish,
    PrepDone
  } prep_state_e;

  // pattern table
  pulse_state_e [PatternStates-1:0] pattern_q     [NumPatterns];
  logic                             table_hit;
  logic         [     PatternW-1:0] table_pattern;
  logic         [PatternStateW-1:0] table_state;

  assign table_hit     = table_req_i.valid && (table_req_i.table_id == TablePattern);
  assign table_pattern = table_req_i.index[PatternStateW+:PatternW];
  assign table_state   = table_req_i.index[PatternStateW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pattern = 0; pattern < NumPatterns; pattern++) begin
        pattern_q[pattern] <= '0;
      end
      table_rsp_o <= '0;
    end else begin
      table_rsp_o <= '0;
      if (table_hit && !table_rsp_o.ready) begin
        table_rsp_o.ready <= 1'b1;
        if (table_req_i.write) begin
          pattern_q[table_pattern][table_state] <= pulse_state_e'(table_req_i.wdata[1:0]);
        end else begin
          table_rsp_o.rdata <= {30'b0, pattern_q[table_pattern][table_state]};
        end
      end
    end
  end

  // element positions from the loader
  logic [ ElementW-1:0] element_q      [NumChannels];
  logic                 position_req;
  logic                 position_we;
  logic [ ChannelW-1:0] position_addr;
  logic [PositionW-1:0] position_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        element_q[channel] <= ElementW'(channel);
      end
    end else if (geo_i.valid) begin
      element_q[geo_i.channel] <= geo_i.element;
    end
  end

  rkb_ram_sp #(
      .Depth(NumChannels),
      .Width(PositionW)
  ) u_positions (
      .clk_i  (clk_i),
      .req_i  (position_req),
      .we_i   (position_we),
      .addr_i (position_addr),
      .wdata_i({geo_i.x, geo_i.z}),
      .rdata_o(position_rdata)
  );

  // preparation state
  prep_state_e                    prep_state_q;
  event_entry_t                   entry_q;
  logic         [     ChannelW:0] issue_count_q;
  logic         [     ChannelW:0] result_count_q;
  logic         [            1:0] convert_issue_q;
  logic         [            1:0] convert_result_q;
  logic         [NumChannels-1:0] fires_next_q;
  logic         [NumChannels-1:0] fires_cur_q;
  logic         [   TxDelayW-1:0] delay_next_q     [NumChannels];
  logic         [   TxDelayW-1:0] delay_cur_q      [NumChannels];
  logic signed  [      PathW-1:0] path_q           [NumChannels];
  logic signed  [       GeoW-1:0] point_x_q;
  logic signed  [       GeoW-1:0] point_z_q;
  logic signed  [       GeoW-1:0] cascade_ref_q;
  logic signed  [      PathW-1:0] path_max_q;
  logic signed  [      PathW-1:0] path_min_q;
  logic                           any_fire_q;
  logic                           end_seen_q;
  logic         [   ElementW-1:0] first_element_q;
  logic         [   ElementW-1:0] last_element_q;
  logic signed  [       GeoW-1:0] end_a_x_q;
  logic signed  [       GeoW-1:0] end_a_z_q;
  logic signed  [       GeoW-1:0] end_b_x_q;
  logic signed  [       GeoW-1:0] end_b_z_q;
  logic         [   TxDelayW-1:0] delay_max_q;
  logic         [PatternStateW:0] length_next_q;
  logic         [   ElapsedW-1:0] end_next_q;
  logic                           focused;
  logic                           plane;

  assign focused = (entry_q.ctrl.mode == ModeFocused);
  assign plane   = (entry_q.ctrl.mode == ModePlane);

  // fields owned by other units
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.trig_source, cfg_i.role, cfg_i.test_pattern, cfg_i.prf_period,
                           cfg_i.nco_increment, cfg_i.lens_delay, cfg_i.group_delay2,
                           cfg_i.group_delay4, cfg_i.gain_max, cfg_i.probe_end0_x,
                           cfg_i.probe_end0_z, cfg_i.probe_end1_x, cfg_i.probe_end1_z,
                           cfg_i.ring_base, cfg_i.ring_size, cfg_i.ring_read, cfg_i.frame_length,
                           cfg_i.line_weight, entry_q.line_step, entry_q.line_base,
                           geo_i.normal_x, geo_i.normal_z, event_i.event_index, event_i.firing,
                           event_i.last_in_frame, entry_q.reserved15, entry_q.angle,
                           entry_q.reserved14, entry_q.cos_cutoff, entry_q.reserved13,
                           entry_q.reserved13b, entry_q.fnum, entry_q.surface_range,
                           entry_q.start_range, entry_q.dir_step_sin, entry_q.dir_step_cos,
                           entry_q.dir_sin, entry_q.dir_cos, entry_q.origin_step_x,
                           entry_q.origin_step_z, entry_q.origin_z, entry_q.origin_x,
                           entry_q.reserved1, entry_q.depth_count, entry_q.first_sample,
                           entry_q.ctrl.reserved30, entry_q.ctrl.rtb, entry_q.ctrl.ensemble,
                           entry_q.ctrl.shift,
                           entry_q.ctrl.window, entry_q.ctrl.repeat_count, entry_q.ctrl.compound,
                           entry_q.ctrl.dec4, entry_q.ctrl.lines};

  // conversion of the event's transmit words
  logic                   convert_valid;
  logic signed [    31:0] convert_value;
  logic                   converted_valid;
  logic signed [GeoW-1:0] converted;

  always_comb begin
    unique case (convert_issue_q)
      2'd0:    convert_value = entry_q.tx_x;
      2'd1:    convert_value = entry_q.tx_z;
      default: convert_value = entry_q.tx_ref;
    endcase
  end

  assign convert_valid = (prep_state_q == PrepConvert) && (convert_issue_q < 2'(ConvertCount));

  rkb_tx_scale u_scale (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(convert_valid),
      .value_i(convert_value),
      .scale_i(cfg_i.sound_scale),
      .valid_o(converted_valid),
      .geo_o  (converted)
  );

  // path pipeline
  logic                       read_valid_q;
  logic        [ChannelW-1:0] read_channel_q;
  logic                       path_valid;
  logic        [ChannelW-1:0] path_channel;
  logic signed [   PathW-1:0] path;
  logic signed [    GeoW-1:0] element_x;
  logic signed [    GeoW-1:0] element_z;

  assign element_x = position_rdata[PositionW-1:GeoW];
  assign element_z = position_rdata[GeoW-1:0];

  // firing set
  // The aperture is applied per element, and each channel looks up its
  // element as its position is read in pass 1. One lookup serves all channels
  // in turn, which avoids 128 element multiplexers.
  logic [NumChannels-1:0] element_fires;
  logic [   ElementW-1:0] read_element;
  logic                   read_fires;

  always_comb begin
    for (int element = 0; element < NumChannels; element++) begin
      element_fires[element] = (ElementW'(element) >= entry_q.aperture_first)
                             && (ElementW'(element) <= entry_q.aperture_last)
                             && !cfg_i.dead_mask[element];
    end
  end

  assign read_element = element_q[read_channel_q];
  assign read_fires   = element_fires[read_element]
                      && (entry_q.ctrl.ch128 || (read_channel_q < ChannelW'(NumLanes)));

  assign position_req = geo_i.valid || ((prep_state_q == PrepPass1) && !issue_count_q[ChannelW]);
  assign position_we = geo_i.valid;
  assign position_addr = geo_i.valid ? geo_i.channel : issue_count_q[ChannelW-1:0];

  rkb_tx_geometry #(
      .PathW(PathW)
  ) u_geometry (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (read_valid_q),
      .channel_i(read_channel_q),
      .x_i      (element_x),
      .z_i      (element_z),
      .point_x_i(point_x_q),
      .point_z_i(point_z_q),
      .dir_x_i  (entry_q.steer_sin),
      .dir_z_i  (entry_q.steer_cos),
      .plane_i  (plane),
      .valid_o  (path_valid),
      .channel_o(path_channel),
      .path_o   (path)
  );

  // firing time of the channel in pass 2
  // The path is read, its lead on the reference taken and the lead converted
  // to cycles in three registered steps, and the firing time is written in
  // the fourth.
  localparam int unsigned Pass2Steps = 3;

  logic                         pass2_issue;
  logic signed [     PathW-1:0] reference;
  logic        [Pass2Steps-1:0] step_valid_q;
  logic        [  ChannelW-1:0] step_channel_q[Pass2Steps];
  logic signed [     PathW-1:0] picked_path_q;
  logic signed [     PathW+1:0] lead_path_q;
  logic signed [     PathW+6:0] lead_cycles;
  logic        [  TxDelayW-1:0] fire_delay;
  logic        [  TxDelayW-1:0] fire_delay_q;
  logic                         delay_valid;
  logic        [  ChannelW-1:0] delay_channel;

  assign pass2_issue   = (prep_state_q == PrepPass2) && !issue_count_q[ChannelW];
  assign delay_valid   = step_valid_q[Pass2Steps-1];
  assign delay_channel = step_channel_q[Pass2Steps-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= '0;
    end else begin
      step_valid_q <= {step_valid_q[Pass2Steps-2:0], pass2_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    step_channel_q[0] <= issue_count_q[ChannelW-1:0];
    for (int step = 1; step < Pass2Steps; step++) begin
      step_channel_q[step] <= step_channel_q[step-1];
    end
    picked_path_q <= path_q[issue_count_q[ChannelW-1:0]];
    if (focused) begin
      lead_path_q <= (PathW + 2)'(reference) - (PathW + 2)'(picked_path_q);
    end else begin
      lead_path_q <= (PathW + 2)'(picked_path_q) - (PathW + 2)'(reference);
    end
    fire_delay_q <= fire_delay;
  end

  always_comb begin
    if (entry_q.ctrl.cascade_ref) begin
      reference = PathW'(cascade_ref_q);
    end else if (focused) begin
      reference = path_max_q;
    end else begin
      reference = path_min_q;
    end

    // 20 cycles per spu, rounded half up
    lead_cycles = ((PathW + 7)'(lead_path_q) <<< 4) + ((PathW + 7)'(lead_path_q) <<< 2)
                + (PathW + 7)'(1 <<< (SpuRoundShift - 1));

    if (lead_cycles < 0) begin
      fire_delay = '0;
    end else if ((lead_cycles >>> SpuRoundShift) > (PathW + 7)'(DelayMax)) begin
      fire_delay = DelayMax;
    end else begin
      fire_delay = TxDelayW'(lead_cycles >>> SpuRoundShift);
    end
  end

  // pattern length up to the end marker
  logic [PatternStateW:0] pattern_length;

  always_comb begin
    pattern_length = (PatternStateW + 1)'(PatternStates);
    for (int state = PatternStates - 1; state >= 0; state--) begin
      if (pattern_q[entry_q.ctrl.pattern][state] == PulseEnd) begin
        pattern_length = (PatternStateW + 1)'(state);
      end
    end
  end

  logic [7:0] state_length;

  assign state_length = (cfg_i.state_length == '0) ? 8'd1 : cfg_i.state_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q     <= PrepIdle;
      entry_q          <= '0;
      issue_count_q    <= '0;
      result_count_q   <= '0;
      convert_issue_q  <= '0;
      convert_result_q <= '0;
      fires_next_q     <= '0;
      point_x_q        <= '0;
      point_z_q        <= '0;
      cascade_ref_q    <= '0;
      path_max_q       <= '0;
      path_min_q       <= '0;
      any_fire_q       <= 1'b0;
      end_seen_q       <= 1'b0;
      first_element_q  <= '0;
      last_element_q   <= '0;
      end_a_x_q        <= '0;
      end_a_z_q        <= '0;
      end_b_x_q        <= '0;
      end_b_z_q        <= '0;
      delay_max_q      <= '0;
      length_next_q    <= '0;
      end_next_q       <= '0;
      read_valid_q     <= 1'b0;
      read_channel_q   <= '0;
    end else begin
      read_valid_q   <= (prep_state_q == PrepPass1) && !issue_count_q[ChannelW] && !geo_i.valid;
      read_channel_q <= issue_count_q[ChannelW-1:0];

      unique case (prep_state_q)
        PrepIdle, PrepDone: begin
          if (prepare_i) begin
            prep_state_q     <= PrepConvert;
            entry_q          <= event_i.entry;
            convert_issue_q  <= '0;
            convert_result_q <= '0;
          end
        end

        PrepConvert: begin
          if (convert_issue_q < 2'(ConvertCount)) begin
            convert_issue_q <= convert_issue_q + 1'b1;
          end
          if (converted_valid) begin
            convert_result_q <= convert_result_q + 1'b1;
            unique case (convert_result_q)
              2'd0:    point_x_q <= converted;
              2'd1:    point_z_q <= converted;
              default: cascade_ref_q <= converted;
            endcase
            if (convert_result_q == 2'(ConvertCount - 1)) begin
              prep_state_q   <= PrepPass1;
              issue_count_q  <= '0;
              result_count_q <= '0;
              any_fire_q     <= 1'b0;
              end_seen_q     <= 1'b0;
              path_max_q     <= '0;
              path_min_q     <= '0;
            end
          end
        end

        PrepPass1: begin
          if (!issue_count_q[ChannelW] && !geo_i.valid) begin
            issue_count_q <= issue_count_q + 1'b1;
          end

          if (read_valid_q) begin
            fires_next_q[read_channel_q] <= read_fires;
          end

          // transmit aperture ends in element order
          if (read_valid_q && read_fires) begin
            end_seen_q <= 1'b1;
            if (!end_seen_q || (read_element < first_element_q)) begin
              first_element_q <= read_element;
              end_a_x_q       <= element_x;
              end_a_z_q       <= element_z;
            end
            if (!end_seen_q || (read_element > last_element_q)) begin
              last_element_q <= read_element;
              end_b_x_q      <= element_x;
              end_b_z_q      <= element_z;
            end
          end

          if (path_valid) begin
            result_count_q <= result_count_q + 1'b1;
            if (fires_next_q[path_channel]) begin
              any_fire_q <= 1'b1;
              if (!any_fire_q || (path > path_max_q)) begin
                path_max_q <= path;
              end
              if (!any_fire_q || (path < path_min_q)) begin
                path_min_q <= path;
              end
            end
            if (result_count_q == (ChannelW + 1)'(NumChannels - 1)) begin
              prep_state_q  <= PrepPass2;
              issue_count_q <= '0;
              delay_max_q   <= '0;
            end
          end
        end

        PrepPass2: begin
          if (!issue_count_q[ChannelW]) begin
            issue_count_q <= issue_count_q + 1'b1;
          end
          if (delay_valid) begin
            if (fires_next_q[delay_channel] && (fire_delay_q > delay_max_q)) begin
              delay_max_q <= fire_delay_q;
            end
            if (delay_channel == ChannelW'(NumChannels - 1)) begin
              prep_state_q  <= PrepFinish;
              length_next_q <= pattern_length;
            end
          end
        end

        PrepFinish: begin
          end_next_q <= ElapsedW'(delay_max_q) + ElapsedW'(length_next_q) * ElapsedW'(state_length);
          prep_state_q <= PrepDone;
        end

        default: prep_state_q <= PrepIdle;
      endcase
    end
  end

  // path and firing time tables
  // Both are written for every channel before they are read, so they have no
  // reset.
  always_ff @(posedge clk_i) begin
    if ((prep_state_q == PrepPass1) && path_valid) begin
      path_q[path_channel] <= path;
    end
    if (delay_valid) begin
      delay_next_q[delay_channel] <= fires_next_q[delay_channel] ? fire_delay_q : '0;
    end
  end

  assign prep_done_o = (prep_state_q == PrepDone);

  always_comb begin
    tx_ref_o              = '0;
    tx_ref_o.valid        = prep_done_o;
    tx_ref_o.focus_x      = point_x_q;
    tx_ref_o.focus_z      = point_z_q;
    tx_ref_o.end_a_x      = end_a_x_q;
    tx_ref_o.end_a_z      = end_a_z_q;
    tx_ref_o.end_b_x      = end_b_x_q;
    tx_ref_o.end_b_z      = end_b_z_q;
    tx_ref_o.ref_distance = GeoW'(reference);
  end

  // firing
  logic                             running_q;
  logic         [     ElapsedW-1:0] elapsed_q;
  logic         [     ElapsedW-1:0] elapsed;
  logic         [     ElapsedW-1:0] end_cur_q;
  logic         [     ElapsedW-1:0] tr_off;
  logic         [     ElapsedW-1:0] tgc_at;
  logic         [     ElapsedW-1:0] stop_at;
  logic         [     ElapsedW-1:0] stop_at_q;
  logic         [              7:0] state_last_q;
  pulse_state_e [PatternStates-1:0] pattern_cur_q;
  logic         [  PatternStateW:0] length_cur_q;
  logic         [     ElapsedW-1:0] since_pulse;
  logic                             delay_range;

  assign elapsed = fire_i ? '0 : elapsed_q;
  assign tr_off  = ElapsedW'(PulseOffset) + end_cur_q + ElapsedW'(cfg_i.tr_lag);
  assign tgc_at  = ElapsedW'(PulseOffset) + ElapsedW'(cfg_i.tgc_delay);
  assign stop_at = (tr_off > tgc_at) ? tr_off : tgc_at;

  // The end of the firing is registered to take the register inputs and the
  // adders off the running flag's path. It is never below the first pulse
  // offset, so the value left from the previous firing, which is compared
  // only in the cycle after fire_i, cannot end the new firing early.
  always_ff @(posedge clk_i) begin
    stop_at_q <= stop_at;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      elapsed_q     <= '0;
      end_cur_q     <= '0;
      fires_cur_q   <= '0;
      state_last_q  <= '0;
      pattern_cur_q <= '0;
      length_cur_q  <= (PatternStateW + 1)'(PatternStates);
    end else begin
      if (fire_i) begin
        running_q     <= 1'b1;
        elapsed_q     <= ElapsedW'(1);
        end_cur_q     <= end_next_q;
        fires_cur_q   <= fires_next_q;
        state_last_q  <= state_length - 8'd1;
        pattern_cur_q <= pattern_q[entry_q.ctrl.pattern];
        length_cur_q  <= pattern_length;
      end else if (running_q) begin
        elapsed_q <= elapsed_q + 1'b1;
        if (elapsed_q >= stop_at_q) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        delay_cur_q[channel] <= delay_next_q[channel];
      end
    end
  end

  // element playback
  // Every element compares its delay with one shared count of the cycles
  // since the first pulse, which is out of range before it.
  logic [NumChannels-1:0] start;

  assign since_pulse = elapsed_q - ElapsedW'(PulseOffset);
  assign delay_range = (since_pulse[ElapsedW-1:TxDelayW] == '0);

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_element
    assign start[channel] = running_q && !fire_i && fires_cur_q[channel] && delay_range
                          && (since_pulse[TxDelayW-1:0] == delay_cur_q[channel]);

    rkb_tx_element u_element (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (start[channel]),
        .abort_i     (fire_i),
        .pattern_i   (pattern_cur_q),
        .length_i    (length_cur_q),
        .state_last_i(state_last_q),
        .pos_o       (tx_pos_o[channel]),
        .neg_o       (tx_neg_o[channel])
    );
  end

  // timing outputs
  logic active;

  assign active = running_q || fire_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pulse_o <= 1'b0;
      trig_o        <= 1'b0;
      tx_done_o     <= 1'b0;
      tgc_start_o   <= 1'b0;
      tr_o          <= 1'b0;
    end else begin
      first_pulse_o <= active && (elapsed == ElapsedW'(PulseOffset));
      trig_o        <= active && (elapsed == ElapsedW'(PulseOffset));
      tx_done_o     <= active && (elapsed == ElapsedW'(PulseOffset) + end_cur_q);
      tgc_start_o   <= active && (elapsed == tgc_at);
      if (active && (elapsed == ElapsedW'(PulseOffset) - ElapsedW'(cfg_i.tr_lead))) begin
        tr_o <= 1'b1;
      end else if (active && (elapsed == tr_off)) begin
        tr_o <= 1'b0;
      end
    end
  end

  `RKB_ASSERT(FireOnlyWhenPrepared, fire_i |-> prep_done_o)
  `RKB_ASSERT(PrepareWhenIdle, prepare_i |-> (prep_state_q inside {PrepIdle, PrepDone}))
  `RKB_ASSERT(TableResponseOneCycle, table_rsp_o.ready |=> !table_rsp_o.ready)
  `RKB_ASSERT(TrigWithFirstPulse, trig_o == first_pulse_o)

endmodule
