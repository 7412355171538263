`include "rkb_assert.svh"

module rkb_delay_gen
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
#(
    parameter int unsigned SliceGroups = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // only the geometry and lane settings are used here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // element table
    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,

    // geometry load
    input  logic      [NumChannels-1:0][ElementW-1:0] element_map_i,
    input  logic                                      load_start_i,
    output logic                                      load_done_o,
    output geo_beat_t                                 geo_o,

    // preparation and firing
    input  event_t                event_i,
    input  logic                  prepare_i,
    output logic                  prep_done_o,
    input  tx_ref_t               tx_ref_i,
    input  logic                  fire_i,
    input  logic signed [TcW-1:0] tc_i,
    input  logic                  tc_valid_i,

    // slot words, from the beam slots' sample, depth and shape
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t                        slot_i,
    // verilator lint_on UNUSEDSIGNAL
    output delay_vec_t                   delay_o,
    output lane_tag_t                    tag_o,
    output lane_tag_t  [SliceGroups-1:0] tag_copy_o
);

  localparam int unsigned FrontPassesAhead = NumBanks;
  localparam int unsigned WordStages = 7;
  localparam int unsigned ReadLead = GenWordOffset - WordStages - 1;
  localparam int unsigned CalcLatency = 20;
  localparam int unsigned CountW = 3;
  localparam int unsigned ReciprocalTen = 52429;
  localparam int unsigned ReciprocalShift = 19;
  localparam int unsigned TenthW = 18;
  localparam int signed TenthBias = 163845;
  localparam int signed OffsetBias = 16384;
  localparam int unsigned KLatency = 3;
  localparam int unsigned WindowSpan = RingSamples - 2;
  localparam int unsigned GroupSlices = NumLanes / SliceGroups;

  // geometry load and element table
  geo_beat_t [SliceGroups-1:0] slice_geo;

  rkb_geo_loader #(
      .Copies(SliceGroups)
  ) u_loader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sound_scale_i(cfg_i.sound_scale),
      .table_req_i  (table_req_i),
      .table_rsp_o  (table_rsp_o),
      .element_map_i(element_map_i),
      .load_start_i (load_start_i),
      .load_done_o  (load_done_o),
      .geo_o        (geo_o),
      .geo_copy_o   (slice_geo)
  );

  // preparation
  event_param_t event_param;
  line_geo_vec_t line_geo;
  line_tx_vec_t line_tx;

  logic [ChannelW-1:0] ref_channel;
  logic [ElementW-1:0] ref_element_q;
  logic signed [GeoW-1:0] ref_x_q;
  logic signed [GeoW-1:0] ref_z_q;

  rkb_delay_prep u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sound_scale_i(cfg_i.sound_scale),
      .lens_delay_i (cfg_i.lens_delay),
      .dead_mask_i  (cfg_i.dead_mask),
      .event_i      (event_i),
      .prepare_i    (prepare_i),
      .prep_done_o  (prep_done_o),
      .tx_ref_i     (tx_ref_i),
      .ref_channel_o(ref_channel),
      .ref_element_i(ref_element_q),
      .ref_x_i      (ref_x_q),
      .ref_z_i      (ref_z_q),
      .fire_i       (fire_i),
      .event_o      (event_param),
      .line_geo_o   (line_geo),
      .line_tx_o    (line_tx)
  );

  // Time correction. The slices form D = floor(S / 2^s) + offset + carry, with
  // the carry set when S mod 2^s reaches ceil(2^s (10 - m) / 10). The offset
  // and m / 10 add up exactly to 1/2 - tc x 64 / (10 dec), so D is rounded
  // once, from the exact value.
  logic [KLatency:0] tenth_valid_q;
  logic [TenthW-1:0] tenth_q;
  logic [KLatency-1:0][TenthW-1:0] tenth_hold_q;
  logic signed [TenthW+17:0] tenth_product;
  logic [TenthW-1:0] quotient;
  logic [3:0] remainder;
  logic [TenthW-1:0] tenth;

  // always positive, the bias is a multiple of ten above the largest correction
  assign tenth = TenthW'((TenthW + 1)'(TenthBias)
               - (event_param.dec4 ? ((TenthW + 1)'(tc_i) <<< 4) : ((TenthW + 1)'(tc_i) <<< 5)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenth_valid_q <= '0;
    end else begin
      tenth_valid_q <= {tenth_valid_q[KLatency-1:0], tc_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tenth_q <= tenth;
    tenth_hold_q <= {tenth_hold_q[KLatency-2:0], tenth_q};
  end

  rkb_delay_mult #(
      .AW(TenthW + 1),
      .BW(17)
  ) u_tenth (
      .clk_i(clk_i),
      .a_i  ({1'b0, tenth_q}),
      .b_i  (17'(ReciprocalTen)),
      .p_o  (tenth_product)
  );

  assign quotient  = TenthW'(tenth_product >>> ReciprocalShift);
  assign remainder = 4'(tenth_hold_q[KLatency-1] - ((quotient << 3) + (quotient << 1)));

  logic offset_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_ready_q <= 1'b0;
    end else begin
      if (fire_i) begin
        offset_ready_q <= 1'b0;
      end
      if (tenth_valid_q[KLatency]) begin
        offset_ready_q <= 1'b1;
      end
    end
  end

  // Front passes run four output samples ahead of the slot, because a pass
  // of 16 lines takes longer than two slots at dec 2.
  logic beam_slot;
  logic front_pass;
  logic front_busy;
  logic [NumBanks-1:0] bank_ready;
  logic [DepthW-1:0] front_depth_q;
  logic [CountW-1:0] front_pending_q;
  logic front_add;
  logic slice_add;
  logic [DepthCountW:0] slot_depth_ahead;
  logic [DepthCountW:0] slot_depth_next;

  assign beam_slot = slot_i.valid && slot_i.beam;
  assign slot_depth_ahead = (DepthCountW + 1)'(slot_i.depth) + (DepthCountW + 1)'(FrontPassesAhead);
  assign slot_depth_next = (DepthCountW + 1)'(slot_i.depth) + (DepthCountW + 1)'(1);
  assign front_add = beam_slot && slot_depth_ahead < (DepthCountW + 1)'(event_param.depth_count);
  assign slice_add = beam_slot && slot_depth_next < (DepthCountW + 1)'(event_param.depth_count);
  assign front_pass = !fire_i && front_pending_q != '0 && !front_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_depth_q   <= '0;
      front_pending_q <= '0;
    end else if (fire_i) begin
      front_depth_q   <= '0;
      front_pending_q <= CountW'(FrontPassesAhead);
    end else begin
      front_pending_q <= front_pending_q + CountW'(front_add) - CountW'(front_pass);
      if (front_pass) begin
        front_depth_q <= front_depth_q + DepthW'(1);
      end
    end
  end

  // the pass start is registered so busy covers back-to-back requests
  logic front_pass_q;
  logic [DepthW-1:0] front_pass_depth_q;
  logic [BankW-1:0] front_pass_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_pass_q <= 1'b0;
      front_pass_depth_q <= '0;
      front_pass_bank_q <= '0;
    end else begin
      front_pass_q <= front_pass;
      front_pass_depth_q <= front_depth_q;
      front_pass_bank_q <= front_depth_q[BankW-1:0];
    end
  end

  logic [BankW-1:0] read_bank;
  logic [LineW-1:0] read_line;
  logic signed [FinePosW-1:0] point_x;
  logic signed [FinePosW-1:0] point_z;
  logic signed [FineDtxW-1:0] point_dtx;
  logic front_active;

  rkb_delay_front u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (event_param),
      .line_geo_i  (line_geo),
      .line_tx_i   (line_tx),
      .clear_i     (fire_i),
      .pass_i      (front_pass_q),
      .pass_depth_i(front_pass_depth_q),
      .pass_bank_i (front_pass_bank_q),
      .busy_o      (front_active),
      .bank_ready_o(bank_ready),
      .read_bank_i (read_bank),
      .read_line_i (read_line),
      .point_x_o   (point_x),
      .point_z_o   (point_z),
      .dtx_o       (point_dtx)
  );

  assign front_busy = front_active || front_pass_q;

  // slice passes, one output sample ahead of the slot
  logic [DepthW-1:0] slice_depth_q;
  logic [BankW-1:0] slice_bank;
  logic [CountW-1:0] slice_pending_q;
  logic slice_start;
  logic slice_active_q;
  logic [SlotCycleW-1:0] slice_cycle_q;
  logic [SlotCycleW:0] event_cycles;
  logic slice_last;

  assign event_cycles = event_param.ch128 ? (SlotCycleW + 1)'({event_param.lines, 1'b0})
                                          : (SlotCycleW + 1)'(event_param.lines);
  assign slice_last = (SlotCycleW + 1)'(slice_cycle_q) == event_cycles - (SlotCycleW + 1)'(1);
  assign slice_start = !fire_i && !slice_active_q && slice_pending_q != '0
                    && bank_ready[slice_bank]
                    && !(front_pass_q && front_pass_bank_q == slice_bank);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_depth_q   <= '0;
      slice_pending_q <= '0;
      slice_active_q  <= 1'b0;
      slice_cycle_q   <= '0;
    end else if (fire_i) begin
      slice_depth_q   <= '0;
      slice_pending_q <= CountW'(1);
      slice_active_q  <= 1'b0;
      slice_cycle_q   <= '0;
    end else begin
      slice_pending_q <= slice_pending_q + CountW'(slice_add) - CountW'(slice_start);
      if (slice_start) begin
        slice_active_q <= 1'b1;
        slice_cycle_q  <= '0;
      end else if (slice_active_q) begin
        slice_cycle_q <= slice_cycle_q + SlotCycleW'(1);
        if (slice_last) begin
          slice_active_q <= 1'b0;
          slice_depth_q  <= slice_depth_q + DepthW'(1);
        end
      end
    end
  end

  assign slice_bank = slice_depth_q[BankW-1:0];
  assign read_bank  = slice_bank;
  assign read_line  = event_param.ch128 ? slice_cycle_q[LineW:1] : slice_cycle_q[LineW-1:0];

  // broadcast of the line point
  logic read_valid_q;
  logic read_phase_q;
  logic [SlotCycleW-1:0] read_cycle_q;
  logic calc_valid_q;
  logic [SlotCycleW-1:0] calc_cycle_q;
  logic signed [FineDtxW-1:0] calc_dtx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      calc_valid_q <= 1'b0;
    end else begin
      read_valid_q <= slice_active_q;
      calc_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_phase_q <= event_param.ch128 && slice_cycle_q[0];
    read_cycle_q <= slice_cycle_q;
    calc_cycle_q <= read_cycle_q;
    calc_dtx_q   <= point_dtx;
  end

  // transmit distance and cycle follow the slices to the store
  typedef struct packed {
    logic [SlotCycleW-1:0] cycle;
    logic signed [FineDtxW-1:0] dtx;
  } store_t;

  logic   [CalcLatency-1:0] store_valid_q;
  store_t [CalcLatency-1:0] store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= '0;
    end else begin
      store_valid_q <= {store_valid_q[CalcLatency-2:0], calc_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    store_q <= {store_q[CalcLatency-2:0], store_t'{cycle: calc_cycle_q, dtx: calc_dtx_q}};
  end

  // word sequence, ReadLead cycles after the slot launch
  typedef struct packed {
    logic dec4;
    logic ch128;
    logic [LineCountW-1:0] lines;
    logic [SampleIdxW-1:0] sample;
    logic [DepthW-1:0] depth;
  } slot_hold_t;

  logic [ReadLead-1:0] lead_valid_q;
  slot_hold_t slot_hold_q;
  slot_hold_t word_slot_q;
  logic word_active_q;
  logic [SlotCycleW-1:0] word_cycle_q;
  logic word_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_valid_q <= '0;
    end else begin
      lead_valid_q <= {lead_valid_q[ReadLead-2:0], beam_slot};
    end
  end

  always_ff @(posedge clk_i) begin
    if (beam_slot) begin
      slot_hold_q <= '{
          dec4: slot_i.dec4,
          ch128: slot_i.ch128,
          lines: slot_i.lines,
          sample : slot_i.sample,
          depth: slot_i.depth
      };
    end
  end

  logic [SlotCycleW-1:0] word_cycle_next;

  assign word_last = word_slot_q.dec4 ? (word_cycle_q == SlotCycleW'(SlotLanesDec4 - 1))
                                      : (word_cycle_q == SlotCycleW'(SlotLanesDec2 - 1));

  always_comb begin
    word_cycle_next = word_cycle_q;
    if (lead_valid_q[ReadLead-1]) begin
      word_cycle_next = '0;
    end else if (word_active_q) begin
      word_cycle_next = word_cycle_q + SlotCycleW'(1);
    end
  end

  // Keep the counter as its own flops. A read cycle copy is loaded alike, and
  // synthesis would otherwise merge the counter into one of them.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_active_q <= 1'b0;
      word_cycle_q  <= '0;
      word_slot_q   <= '0;
    end else begin
      word_cycle_q <= word_cycle_next;
      if (lead_valid_q[ReadLead-1]) begin
        word_active_q <= 1'b1;
        word_slot_q   <= slot_hold_q;
      end else if (word_active_q) begin
        word_active_q <= !word_last;
      end
    end
  end

  // word control, one stage per slice step
  typedef struct packed {
    logic live;
    logic dec4;
    logic signed [DelayW+1:0] window_lo;
    logic signed [DelayW+1:0] window_hi;
    lane_tag_t tag;
  } word_ctl_t;

  word_ctl_t word_ctl;
  word_ctl_t [WordStages-1:0] word_ctl_q;
  logic [SlotCycleW:0] word_cycles;
  logic signed [DelayW+1:0] sample_scaled;

  assign word_cycles = word_slot_q.ch128 ? (SlotCycleW + 1)'({word_slot_q.lines, 1'b0})
                                         : (SlotCycleW + 1)'(word_slot_q.lines);
  assign sample_scaled = (DelayW + 2)'(word_slot_q.sample) <<< DelayFrac;

  always_comb begin
    word_ctl = '0;
    word_ctl.live = word_active_q && ((SlotCycleW + 1)'(word_cycle_q) < word_cycles);
    word_ctl.dec4 = word_slot_q.dec4;
    word_ctl.window_lo = sample_scaled - ((DelayW + 2)'(WindowSpan) <<< DelayFrac);
    word_ctl.window_hi = sample_scaled - ((DelayW + 2)'(1) <<< DelayFrac);
    word_ctl.tag.valid = word_ctl.live;
    word_ctl.tag.line = word_slot_q.ch128 ? word_cycle_q[LineW:1] : word_cycle_q[LineW-1:0];
    word_ctl.tag.phase = word_slot_q.ch128 && word_cycle_q[0];
    word_ctl.tag.line_last = !word_slot_q.ch128 || word_cycle_q[0];
    word_ctl.tag.cycle = word_cycle_q;
    if (!word_ctl.live) begin
      word_ctl.tag = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_ctl_q <= '0;
    end else begin
      word_ctl_q <= {word_ctl_q[WordStages-2:0], word_ctl};
    end
  end

  // lane tag and one copy for every group of lanes, kept apart like the slice inputs
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_o <= '0;
      tag_copy_o <= '0;
    end else begin
      tag_o <= word_ctl_q[WordStages-2].tag;
      for (int g = 0; g < SliceGroups; g++) begin
        tag_copy_o[g] <= word_ctl_q[WordStages-2].tag;
      end
    end
  end

  // Slice inputs, one register copy for every group of GroupSlices slices.
  // Each copy is loaded as the single register it stands for, so the slices
  // see the same values in the same cycles. The group delay and the NCO
  // increment copies follow their registers a cycle late, which is safe
  // because they are written only while the sequencer is stopped.
  typedef struct packed {
    logic [SlotCycleW-1:0] read_cycle;
    logic read_dec4;
    logic signed [TcW+4:0] read_offset;
    logic [3:0] read_tenths;
    logic signed [DelayW+1:0] window_lo;
    logic signed [DelayW+1:0] window_hi;
    logic round_dec4;
    logic live;
    logic store;
  } group_ctl_t;

  typedef struct packed {
    logic calc_phase;
    logic signed [FinePosW-1:0] calc_x;
    logic signed [FinePosW-1:0] calc_z;
    logic [SlotCycleW-1:0] store_cycle;
    logic signed [FineDtxW-1:0] store_dtx;
    logic [GroupDelayW-1:0] group_delay;
    logic [NcoW-1:0] nco_increment;
  } group_data_t;

  group_ctl_t  [SliceGroups-1:0] group_ctl_q;
  group_data_t [SliceGroups-1:0] group_data_q;

  // offset and tenths masters
  logic signed [TcW+4:0] read_offset_q;
  logic signed [TcW+4:0] read_offset_next;
  logic [3:0] read_tenths_q;
  logic [3:0] read_tenths_next;

  always_comb begin
    read_offset_next = read_offset_q;
    read_tenths_next = read_tenths_q;
    if (tenth_valid_q[KLatency]) begin
      read_offset_next = (TcW + 5)'($signed({1'b0, quotient}) - OffsetBias);
      read_tenths_next = remainder;
    end
  end

  // The masters hold their value and feed only the copies. Keep them apart
  // from the copies, which synthesis would otherwise merge them into.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_offset_q <= '0;
      read_tenths_q <= '0;
    end else begin
      read_offset_q <= read_offset_next;
      read_tenths_q <= read_tenths_next;
    end
  end

  // keep stops synthesis from merging the identical copies into one register.
  // A copy of the read cycle, offset or tenths takes its master's next value in
  // every cycle instead of holding, because a hold would feed its own heavily
  // loaded output back to its input.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_ctl_q <= '0;
    end else begin
      for (int g = 0; g < SliceGroups; g++) begin
        group_ctl_q[g].read_cycle <= word_cycle_next;
        group_ctl_q[g].read_offset <= read_offset_next;
        group_ctl_q[g].read_tenths <= read_tenths_next;
        group_ctl_q[g].read_dec4 <= word_ctl.dec4;
        group_ctl_q[g].window_lo <= word_ctl_q[2].window_lo;
        group_ctl_q[g].window_hi <= word_ctl_q[2].window_hi;
        group_ctl_q[g].round_dec4 <= word_ctl_q[3].dec4;
        group_ctl_q[g].live <= word_ctl_q[4].live;
        group_ctl_q[g].store <= store_valid_q[CalcLatency-2];
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < SliceGroups; g++) begin
      group_data_q[g].calc_phase <= read_phase_q;
      group_data_q[g].calc_x <= point_x;
      group_data_q[g].calc_z <= point_z;
      group_data_q[g].store_cycle <= store_q[CalcLatency-2].cycle;
      group_data_q[g].store_dtx <= store_q[CalcLatency-2].dtx;
      group_data_q[g].group_delay <= word_ctl_q[1].dec4 ? cfg_i.group_delay4 : cfg_i.group_delay2;
      group_data_q[g].nco_increment <= cfg_i.nco_increment;
    end
  end

  // element positions kept by the slices, read for the transmit reference
  logic [ElementW-1:0] slice_element[NumLanes][NumPhases];
  logic signed [GeoW-1:0] slice_x[NumLanes][NumPhases];
  logic signed [GeoW-1:0] slice_z[NumLanes][NumPhases];

  always_ff @(posedge clk_i) begin
    ref_element_q <= slice_element[ref_channel[LaneW-1:0]][ref_channel[ChannelW-1]];
    ref_x_q <= slice_x[ref_channel[LaneW-1:0]][ref_channel[ChannelW-1]];
    ref_z_q <= slice_z[ref_channel[LaneW-1:0]][ref_channel[ChannelW-1]];
  end

  for (genvar k = 0; k < NumLanes; k++) begin : gen_slice
    rkb_delay_slice #(
        .Lane(k)
    ) u_slice (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .geo_i          (slice_geo[k/GroupSlices]),
        .element_o      (slice_element[k]),
        .element_x_o    (slice_x[k]),
        .element_z_o    (slice_z[k]),
        .calc_phase_i   (group_data_q[k/GroupSlices].calc_phase),
        .calc_x_i       (group_data_q[k/GroupSlices].calc_x),
        .calc_z_i       (group_data_q[k/GroupSlices].calc_z),
        .store_i        (group_ctl_q[k/GroupSlices].store),
        .store_cycle_i  (group_data_q[k/GroupSlices].store_cycle),
        .store_dtx_i    (group_data_q[k/GroupSlices].store_dtx),
        .read_cycle_i   (group_ctl_q[k/GroupSlices].read_cycle),
        .read_dec4_i    (group_ctl_q[k/GroupSlices].read_dec4),
        .read_offset_i  (group_ctl_q[k/GroupSlices].read_offset),
        .read_tenths_i  (group_ctl_q[k/GroupSlices].read_tenths),
        .group_delay_i  (group_data_q[k/GroupSlices].group_delay),
        .nco_increment_i(group_data_q[k/GroupSlices].nco_increment),
        .window_lo_i    (group_ctl_q[k/GroupSlices].window_lo),
        .window_hi_i    (group_ctl_q[k/GroupSlices].window_hi),
        .round_dec4_i   (group_ctl_q[k/GroupSlices].round_dec4),
        .live_i         (group_ctl_q[k/GroupSlices].live),
        .delay_o        (delay_o[k])
    );
  end

`ifndef SYNTHESIS
  // output sample held by each ring entry, for the store-before-read check
  logic [DepthW-1:0] stored_depth_q[2 ** SlotCycleW];
  logic [DepthW-1:0] store_depth_q [CalcLatency + 2];

  always_ff @(posedge clk_i) begin
    store_depth_q[0] <= slice_depth_q;
    for (int i = 1; i < int'(CalcLatency) + 2; i++) begin
      store_depth_q[i] <= store_depth_q[i-1];
    end
    if (store_valid_q[CalcLatency-1]) begin
      stored_depth_q[store_q[CalcLatency-1].cycle] <= store_depth_q[CalcLatency+1];
    end
  end

  `RKB_ASSERT(RingStoredBeforeRead,
              word_ctl.live |-> stored_depth_q[word_cycle_q] == word_slot_q.depth)
`endif

  `RKB_ASSERT(SlotDepthInOrder,
              beam_slot && slot_i.depth != '0 |-> slot_i.depth == slot_hold_q.depth + DepthW'(1))
  `RKB_ASSERT(OffsetReadyForWords, word_ctl.live |-> offset_ready_q)
  `RKB_ASSERT(FrontBankReadyForSlice, slice_active_q |-> bank_ready[slice_bank])
  `RKB_ASSERT(
      SliceMatchesEvent,
      beam_slot |-> slot_i.dec4 == event_param.dec4 && slot_i.ch128 == event_param.ch128 && slot_i.lines == event_param.lines)
  `RKB_ASSERT(PendingBounded,
              front_pending_q <= CountW'(FrontPassesAhead + 1) && slice_pending_q <= CountW'(2))
  `RKB_ASSERT_KNOWN(TagValidKnown, tag_o.valid)
  `RKB_ASSERT(TagCopiesMatch, tag_copy_o == {SliceGroups{tag_o}})
  for (genvar g = 0; g < SliceGroups; g++) begin : gen_copy_check
    `RKB_ASSERT(ReadCycleCopyMatches, group_ctl_q[g].read_cycle == word_cycle_q)
    `RKB_ASSERT(ReadOffsetCopyMatches, group_ctl_q[g].read_offset == read_offset_q)
    `RKB_ASSERT(ReadTenthsCopyMatches, group_ctl_q[g].read_tenths == read_tenths_q)
  end

endmodule
