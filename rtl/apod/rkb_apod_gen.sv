`include "rkb_assert.svh"

module rkb_apod_gen
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  cfg_t       cfg_i,
    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,

    // geometry load
    input geo_beat_t geo_i,

    // preparation
    input  event_t event_i,
    input  logic   prepare_i,
    output logic   prep_done_o,
    input  logic   fire_i,

    // slot pipeline
    input  slot_t       slot_i,
    output weight_vec_t weight_o,
    output gain_vec_t   gain_o
);

  localparam int unsigned FrontDepth = 6;
  localparam int unsigned SliceDepth = 10;
  localparam int unsigned FrontLead = GenWordOffset - FrontDepth - SliceDepth;
  localparam int unsigned GainLead = GenWordOffset - 1;
  localparam int unsigned SliceGroups = 8;
  localparam int unsigned GroupSlices = NumLanes / SliceGroups;

  // registers and event fields owned by other units
  logic unused_cfg;
  logic unused_event;
  assign unused_cfg = ^{cfg_i.trig_source, cfg_i.role, cfg_i.test_pattern, cfg_i.prf_period,
                        cfg_i.tr_lead, cfg_i.tr_lag, cfg_i.tgc_delay, cfg_i.state_length,
                        cfg_i.lens_delay, cfg_i.nco_increment, cfg_i.group_delay2,
                        cfg_i.group_delay4, cfg_i.ring_base, cfg_i.ring_size, cfg_i.ring_read,
                        cfg_i.frame_length};
  assign unused_event = ^{event_i.event_index, event_i.firing, event_i.last_in_frame};

  // window table
  window_t [NumWindows-1:0] windows;

  rkb_apod_table u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .table_req_i(table_req_i),
      .table_rsp_o(table_rsp_o),
      .windows_o  (windows)
  );

  // preparation of the next event
  event_params_t prep_params;
  dir_vec_t prep_cos;
  dir_vec_t prep_sin;
  offset_vec_t prep_offset_lo;
  offset_vec_t prep_offset_hi;
  cum_table_t prep_cum;

  rkb_apod_prep u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sound_scale_i(cfg_i.sound_scale),
      .end0_x_i     (cfg_i.probe_end0_x),
      .end0_z_i     (cfg_i.probe_end0_z),
      .end1_x_i     (cfg_i.probe_end1_x),
      .end1_z_i     (cfg_i.probe_end1_z),
      .windows_i    (windows),
      .entry_i      (event_i.entry),
      .prepare_i    (prepare_i),
      .prep_done_o  (prep_done_o),
      .params_o     (prep_params),
      .cos_o        (prep_cos),
      .sin_o        (prep_sin),
      .offset_lo_o  (prep_offset_lo),
      .offset_hi_o  (prep_offset_hi),
      .cum_o        (prep_cum)
  );

  // current event
  event_params_t params_q;
  dir_vec_t cos_q;
  dir_vec_t sin_q;
  offset_vec_t offset_lo_q;
  offset_vec_t offset_hi_q;
  cum_table_t cum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q <= '0;
      cos_q <= '0;
      sin_q <= '0;
      offset_lo_q <= '0;
      offset_hi_q <= '0;
      cum_q <= '0;
    end else if (fire_i) begin
      params_q <= prep_params;
      cos_q <= prep_cos;
      sin_q <= prep_sin;
      offset_lo_q <= prep_offset_lo;
      offset_hi_q <= prep_offset_hi;
      cum_q <= prep_cum;
    end
  end

  // beam slots delayed to the front start and to the gain update
  typedef struct packed {
    logic beam;
    logic [DepthW-1:0] depth;
    logic [LineCountW-1:0] lines;
    logic ch128;
    logic dec4;
  } slot_step_t;

  slot_step_t slot_step_q[GainLead];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < GainLead; s++) begin
        slot_step_q[s] <= '0;
      end
    end else begin
      slot_step_q[0].beam  <= slot_i.valid && slot_i.beam;
      slot_step_q[0].depth <= slot_i.depth;
      slot_step_q[0].lines <= slot_i.lines;
      slot_step_q[0].ch128 <= slot_i.ch128;
      slot_step_q[0].dec4  <= slot_i.dec4;
      for (int s = 1; s < GainLead; s++) begin
        slot_step_q[s] <= slot_step_q[s-1];
      end
    end
  end

  // per-depth aperture and gains
  slot_step_t front_slot;
  slot_step_t gain_slot;
  aperture_t aperture;
  logic aperture_ready;
  gain_vec_t gains;
  logic gains_ready;

  assign front_slot = slot_step_q[FrontLead-1];
  assign gain_slot  = slot_step_q[GainLead-1];

  // the gain update needs only the beam flag and depth
  logic unused_gain_slot;
  assign unused_gain_slot = ^{gain_slot.lines, gain_slot.ch128, gain_slot.dec4};

  // slot fields used further down the pipeline
  logic unused_slot;
  assign unused_slot = ^{slot_i.first, slot_i.last, slot_i.sample, slot_i.event_index,
                         slot_i.firing, slot_i.compound, slot_i.rtb, slot_i.slot_base,
                         slot_i.line_step, slot_i.shift, slot_i.drop};

  rkb_apod_depth u_depth (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fire_i          (fire_i),
      .params_i        (params_q),
      .offset_lo_i     (offset_lo_q),
      .offset_hi_i     (offset_hi_q),
      .cum_i           (cum_q),
      .gain_max_i      (cfg_i.gain_max),
      .line_weight_i   (cfg_i.line_weight),
      .aperture_depth_i(front_slot.depth),
      .aperture_o      (aperture),
      .aperture_ready_o(aperture_ready),
      .release_i       (gain_slot.beam),
      .gain_depth_i    (gain_slot.depth),
      .gains_o         (gains),
      .gains_ready_o   (gains_ready)
  );

  // lane cycle words, one copy for every group of slices
  line_word_t [SliceGroups-1:0] line_word;

  rkb_apod_front #(
      .Copies(SliceGroups)
  ) u_front (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (front_slot.beam),
      .lines_i   (front_slot.lines),
      .ch128_i   (front_slot.ch128),
      .dec4_i    (front_slot.dec4),
      .depth_i   (front_slot.depth),
      .aperture_i(aperture),
      .params_i  (params_q),
      .cos_i     (cos_q),
      .sin_i     (sin_q),
      .line_o    (line_word)
  );

  // Slice inputs, one register copy for every group of GroupSlices slices.
  // The window copies follow the table a cycle late, which is safe because
  // the table is written only while the sequencer is stopped.
  geo_beat_t [SliceGroups-1:0] beat_q;
  logic [SliceGroups-1:0] beat_dead_q;
  logic [SliceGroups-1:0][CutW-1:0] cut_squared_q;
  window_t [SliceGroups-1:0] window_q;
  logic [1:0] window_select;

  assign window_select = fire_i ? prep_params.window : params_q.window;

  // keep stops synthesis from merging the identical copies into one register
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      beat_dead_q <= '0;
      cut_squared_q <= '0;
    end else begin
      beat_q <= {SliceGroups{geo_i}};
      beat_dead_q <= {SliceGroups{cfg_i.dead_mask[geo_i.element]}};
      if (fire_i) begin
        cut_squared_q <= {SliceGroups{prep_params.cut_squared}};
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    window_q <= {SliceGroups{windows[window_select]}};
  end

  // slices
  for (genvar k = 0; k < NumLanes; k++) begin : gen_slice
    rkb_apod_slice #(
        .Lane(k)
    ) u_slice (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .geo_i        (beat_q[k/GroupSlices]),
        .dead_i       (beat_dead_q[k/GroupSlices]),
        .line_i       (line_word[k/GroupSlices]),
        .cut_squared_i(cut_squared_q[k/GroupSlices]),
        .window_i     (window_q[k/GroupSlices]),
        .weight_o     (weight_o[k])
    );
  end

  // renormalization gains, held until the next beam slot
  gain_vec_t gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= {MaxLines{GainUnity}};
    end else if (gain_slot.beam) begin
      gain_q <= gains;
    end
  end

  assign gain_o = gain_q;

  `RKB_ASSERT(fire_after_prep, fire_i |-> prep_done_o)
  `RKB_ASSERT(aperture_in_time, front_slot.beam |-> aperture_ready)
  `RKB_ASSERT(gains_in_time, gain_slot.beam |-> gains_ready)
  `RKB_ASSERT_KNOWN(gain_known, gain_q)
  `RKB_ASSERT_INIT(lead_positive, FrontLead >= 1)

endmodule
