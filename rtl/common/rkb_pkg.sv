package rkb_pkg;

  // array sizes
  localparam int unsigned NumChannels = 128;
  localparam int unsigned NumAfeLanes = 16;
  localparam int unsigned ChPerAfeLane = 8;
  localparam int unsigned NumLanes = 64;
  localparam int unsigned NumPhases = NumChannels / NumLanes;
  localparam int unsigned MaxLines = 16;
  localparam int unsigned MaxDepths = 2048;
  localparam int unsigned NumEvents = 256;
  localparam int unsigned EventWords = 16;
  localparam int unsigned RingSamples = 512;
  localparam int unsigned DmaFifoDepth = 64;
  localparam int unsigned NumPatterns = 4;
  localparam int unsigned PatternStates = 64;
  localparam int unsigned NumWindows = 4;
  localparam int unsigned WindowTaps = 64;
  localparam int unsigned MaxGroup = 32;
  localparam int unsigned LagrangeTaps = 4;
  localparam int unsigned FracSteps = 64;
  localparam int unsigned Fir2Taps = 16;
  localparam int unsigned Fir4Taps = 32;
  localparam int unsigned RotTableSize = 4096;

  // data widths
  localparam int unsigned AdcW = 14;
  localparam int unsigned SampleW = 16;
  localparam int unsigned IqW = 16;
  localparam int unsigned CoefW = 16;
  localparam int unsigned TrigW = 16;
  localparam int unsigned NcoW = 32;
  localparam int unsigned RotIdxW = 12;
  localparam int unsigned LaneOutW = 18;
  localparam int unsigned RawSumW = 26;
  localparam int unsigned OutW = 24;
  localparam int unsigned WeightW = 16;
  localparam int unsigned GainW = 16;
  localparam int unsigned GainFrac = 14;
  localparam int unsigned ShiftW = 4;

  // index widths
  localparam int unsigned ChannelW = $clog2(NumChannels);
  localparam int unsigned ElementW = 7;
  localparam int unsigned AfeLaneW = $clog2(NumAfeLanes);
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned LineW = $clog2(MaxLines);
  localparam int unsigned LineCountW = LineW + 1;
  localparam int unsigned DepthW = $clog2(MaxDepths);
  localparam int unsigned DepthCountW = DepthW + 1;
  localparam int unsigned EventW = $clog2(NumEvents);
  localparam int unsigned EventCountW = EventW + 1;
  localparam int unsigned FiringW = 8;
  localparam int unsigned SampleIdxW = 16;
  localparam int unsigned RingAddrW = $clog2(RingSamples);
  localparam int unsigned SlotCycleW = 5;
  localparam int unsigned WindowIdxW = $clog2(WindowTaps);
  localparam int unsigned PatternW = $clog2(NumPatterns);
  localparam int unsigned PatternStateW = $clog2(PatternStates);
  localparam int unsigned GroupW = $clog2(MaxGroup);
  localparam int unsigned CounterW = 32;
  localparam int unsigned ImageLineW = 8;
  localparam int unsigned LineStepW = 5;
  localparam int unsigned LineWeightW = 16;

  // geometry: signed sample-path units (c / 21.25 MHz) with GeoFrac fraction bits
  localparam int unsigned GeoW = 26;
  localparam int unsigned GeoFrac = 12;
  localparam int unsigned MmW = 20;
  localparam int unsigned MmFrac = 10;
  localparam int unsigned UnitW = 16;
  localparam int unsigned ScaleW = 25;
  localparam int unsigned ScaleFrac = 20;
  localparam int unsigned LensW = 16;

  // delays in 1/64 IQ sample
  localparam int unsigned DelayW = 22;
  localparam int unsigned DelayFrac = 6;
  localparam int unsigned TcW = 12;
  localparam int unsigned GroupDelayW = 12;
  localparam int unsigned TxDelayW = 16;

  // bus widths
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiMaxOutstanding = 32;
  localparam int unsigned RecordHeaderBytes = 64;
  localparam int unsigned RecordSampleBytes = 8;
  localparam int unsigned RingAlignBytes = 4096;
  localparam int unsigned RingOffsetW = 32;

  // slot schedule
  localparam int unsigned CyclesPerFrame = 10;
  localparam int unsigned MinFramePeriod = 9;
  localparam int unsigned MaxFramePeriod = 11;
  localparam int unsigned SlotLanesDec4 = 32;
  localparam int unsigned SlotLanesDec2 = 16;

  // fixed offsets of the slot pipeline, in core cycles after the slot launch L;
  // L itself is SlotLaunchOffset cycles after the frame entry E
  localparam int unsigned SlotLaunchOffset = 3;
  localparam int unsigned IngressDepth = 3;
  localparam int unsigned DemodDepth = 15;
  localparam int unsigned BufWriteOffset = 18;
  localparam int unsigned GenWordOffset = 20;
  localparam int unsigned LaneDepth = 15;
  localparam int unsigned LaneOutOffset = GenWordOffset + LaneDepth;
  localparam int unsigned LineSumOffset = LaneOutOffset + 5;
  localparam int unsigned CascadeSumWindow = 8;
  localparam int unsigned DeskewCycles = CascadeSumWindow + 1;
  localparam int unsigned RawVectorOffset = LaneOutOffset + SlotLanesDec4 + 4;
  localparam int unsigned DeskewVectorOffset = RawVectorOffset + DeskewCycles;
  localparam int unsigned SumOutOffset = DeskewVectorOffset + 4;
  localparam int unsigned SumSlotOffset = SumOutOffset - 1;
  localparam int unsigned CompoundOutOffset = SumOutOffset + 2;
  localparam int unsigned DmaWriteOffset = CompoundOutOffset + 1;
  localparam int unsigned FrameToFifoLatency = SlotLaunchOffset + DmaWriteOffset;

  // transmit and time base
  localparam int unsigned TrigToFirstPulse = 64;
  localparam int unsigned CrossingLatency = 3;
  localparam int unsigned CyclesPerSpu = 20;
  localparam int unsigned MaxTrLead = 63;

  // cascade
  localparam int unsigned CascadeLinkLatency = 2;
  localparam int unsigned CascadeStartLead = 65;
  localparam int unsigned CascadePairWindow = 4;
  localparam int unsigned CascadeSkewLimit = CascadePairWindow;
  localparam int unsigned CascadePrepareDelay = 4;
  localparam int unsigned FrameTagW = 8;

  // AFE frame
  typedef logic signed [AdcW-1:0] adc_t;
  typedef adc_t [NumChannels-1:0] afe_frame_t;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef sample_t [NumChannels-1:0] frame_t;

  typedef struct packed {
    logic signed [IqW-1:0] i;
    logic signed [IqW-1:0] q;
  } iq_t;

  typedef iq_t [NumChannels-1:0] iq_frame_t;

  typedef struct packed {
    logic signed [TrigW-1:0] cos;
    logic signed [TrigW-1:0] sin;
  } trig_t;

  typedef enum logic [1:0] {
    ModeFocused = 2'd0,
    ModePlane = 2'd1,
    ModeDiverging = 2'd2,
    ModeReserved = 2'd3
  } tx_mode_e;

  typedef enum logic [1:0] {
    CompoundNone = 2'd0,
    CompoundFirst = 2'd1,
    CompoundAccumulate = 2'd2,
    CompoundLast = 2'd3
  } compound_e;

  typedef enum logic [1:0] {
    TrigExternal = 2'd0,
    TrigTimer = 2'd1,
    TrigSoftware = 2'd2,
    TrigNone = 2'd3
  } trig_source_e;

  typedef enum logic [1:0] {
    RoleSingle = 2'd0,
    RolePrimary = 2'd1,
    RoleSecondary = 2'd2,
    RoleReserved = 2'd3
  } cascade_role_e;

  typedef enum logic [1:0] {
    PatternOff = 2'd0,
    PatternRamp = 2'd1,
    PatternPrbs = 2'd2,
    PatternReserved = 2'd3
  } test_pattern_e;

  typedef enum logic [1:0] {
    PulseZero = 2'd0,
    PulsePositive = 2'd1,
    PulseNegative = 2'd2,
    PulseEnd = 2'd3
  } pulse_state_e;

  // event table entry, word 0
  typedef struct packed {
    logic [1:0] reserved30;
    logic rtb;
    logic ensemble;
    logic cascade_ref;
    logic [ShiftW-1:0] shift;
    logic [1:0] window;
    logic [PatternW-1:0] pattern;
    logic [FiringW-1:0] repeat_count;
    compound_e compound;
    logic ch128;
    logic dec4;
    logic [LineCountW-1:0] lines;
    tx_mode_e mode;
  } event_ctrl_t;

  // event table entry, word 15 first
  typedef struct packed {
    logic [2:0] reserved15;
    logic [LineStepW-1:0] line_step;
    logic [ImageLineW-1:0] line_base;
    logic signed [15:0] angle;
    logic [15:0] reserved14;
    logic [15:0] cos_cutoff;
    logic [8:0] reserved13;
    logic [ElementW-1:0] aperture_last;
    logic reserved13b;
    logic [ElementW-1:0] aperture_first;
    logic [7:0] fnum;
    logic signed [31:0] tx_ref;
    logic [31:0] surface_range;
    logic [31:0] start_range;
    logic signed [15:0] dir_step_sin;
    logic signed [15:0] dir_step_cos;
    logic signed [15:0] dir_sin;
    logic signed [15:0] dir_cos;
    logic signed [15:0] origin_step_x;
    logic signed [15:0] origin_step_z;
    logic signed [31:0] origin_z;
    logic signed [31:0] origin_x;
    logic signed [15:0] steer_sin;
    logic signed [15:0] steer_cos;
    logic signed [31:0] tx_z;
    logic signed [31:0] tx_x;
    logic [3:0] reserved1;
    logic [DepthCountW-1:0] depth_count;
    logic [SampleIdxW-1:0] first_sample;
    event_ctrl_t ctrl;
  } event_entry_t;

  // prepared event, handed from the event sequencer to every unit
  typedef struct packed {
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
    logic last_in_frame;
    event_entry_t entry;
  } event_t;

  // slot control word, launched at L and delayed by every unit
  typedef struct packed {
    logic valid;
    logic beam;
    logic first;
    logic last;
    logic [SampleIdxW-1:0] sample;
    logic [DepthW-1:0] depth;
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
    logic [LineCountW-1:0] lines;
    logic ch128;
    logic dec4;
    compound_e compound;
    logic rtb;
    logic [LineW-1:0] slot_base;
    logic [LineStepW-1:0] line_step;
    logic [ShiftW-1:0] shift;
    logic drop;
  } slot_t;

  // record lines of a firing, from the compounding buffer to the DMA with every slot
  typedef struct packed {
    logic [MaxLines-1:0] prefix;
    logic [MaxLines-1:0] keep;
    logic [MaxLines-1:0] earlier;
  } record_lines_t;

  // frame tag from the sequencer to the demodulator, with the frame at E + IngressDepth
  typedef struct packed {
    logic sample0;
    logic dec4;
    logic iq_done;
    logic [SampleIdxW-1:0] iq_index;
  } rx_tag_t;

  // one lane word of the delay generator for one (line, phase) cycle
  typedef struct packed {
    logic live;
    logic out_of_window;
    logic signed [SampleIdxW-1:0] base;
    logic [DelayFrac-1:0] frac;
    logic [RotIdxW-1:0] phase;
  } delay_word_t;

  typedef delay_word_t [NumLanes-1:0] delay_vec_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef weight_t [NumLanes-1:0] weight_vec_t;

  // lane cycle tag, travels with the generator words
  typedef struct packed {
    logic valid;
    logic [LineW-1:0] line;
    logic phase;
    logic line_last;
    logic [SlotCycleW-1:0] cycle;
  } lane_tag_t;

  typedef struct packed {
    logic signed [LaneOutW-1:0] i;
    logic signed [LaneOutW-1:0] q;
  } lane_out_t;

  typedef lane_out_t [NumLanes-1:0] lane_vec_t;

  typedef struct packed {
    logic signed [RawSumW-1:0] i;
    logic signed [RawSumW-1:0] q;
  } raw_sum_t;

  typedef struct packed {
    logic signed [OutW-1:0] i;
    logic signed [OutW-1:0] q;
  } out_sample_t;

  typedef out_sample_t [MaxLines-1:0] out_vec_t;
  typedef logic [GainW-1:0] gain_t;
  typedef gain_t [MaxLines-1:0] gain_vec_t;

  // channel buffer read request, one per lane
  typedef struct packed {
    logic valid;
    logic phase;
    logic signed [SampleIdxW-1:0] base;
  } buf_read_t;

  typedef iq_t [LagrangeTaps-1:0] tap_set_t;

  // cascade link
  typedef struct packed {
    logic valid;
    logic [LineW-1:0] line;
    logic [DepthW-1:0] depth;
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
    logic [FrameTagW-1:0] frame_tag;
    raw_sum_t sum;
  } casc_sum_t;

  // frame marker and the start, commit and abort messages, each with its own valid bit
  typedef struct packed {
    logic frame;
    logic window;
    logic [FrameTagW-1:0] frame_tag;
    logic start;
    logic commit;
    logic abort;
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
  } casc_mark_t;

  // geometry broadcast by the loader, one channel per beat
  typedef struct packed {
    logic valid;
    logic [ChannelW-1:0] channel;
    logic [ElementW-1:0] element;
    logic signed [GeoW-1:0] x;
    logic signed [GeoW-1:0] z;
    logic signed [15:0] normal_x;
    logic signed [15:0] normal_z;
  } geo_beat_t;

  // transmit reference handed to the receive side at preparation
  typedef struct packed {
    logic valid;
    logic signed [GeoW-1:0] ref_distance;
    logic signed [GeoW-1:0] focus_x;
    logic signed [GeoW-1:0] focus_z;
    logic signed [GeoW-1:0] end_a_x;
    logic signed [GeoW-1:0] end_a_z;
    logic signed [GeoW-1:0] end_b_x;
    logic signed [GeoW-1:0] end_b_z;
  } tx_ref_t;

  // table access from the register file
  typedef enum logic [3:0] {
    TableNone = 4'd0,
    TableElement = 4'd1,
    TableWindow = 4'd2,
    TablePattern = 4'd3,
    TableFir = 4'd4,
    TableChannel = 4'd5,
    TableMap = 4'd6,
    TableEvent = 4'd7,
    TableEventActive = 4'd8
  } table_e;

  typedef struct packed {
    logic valid;
    logic write;
    table_e table_id;
    logic [11:0] index;
    logic [ApbDataW-1:0] wdata;
  } table_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [ApbDataW-1:0] rdata;
  } table_rsp_t;

  // configuration registers
  typedef struct packed {
    trig_source_e trig_source;
    cascade_role_e role;
    test_pattern_e test_pattern;
    logic [31:0] prf_period;
    logic [5:0] tr_lead;
    logic [15:0] tr_lag;
    logic [15:0] tgc_delay;
    logic [7:0] state_length;
    logic [ScaleW-1:0] sound_scale;
    logic [LensW-1:0] lens_delay;
    logic [NcoW-1:0] nco_increment;
    logic [GroupDelayW-1:0] group_delay2;
    logic [GroupDelayW-1:0] group_delay4;
    logic [GainW-1:0] gain_max;
    logic signed [31:0] probe_end0_x;
    logic signed [31:0] probe_end0_z;
    logic signed [31:0] probe_end1_x;
    logic signed [31:0] probe_end1_z;
    logic [NumChannels-1:0] dead_mask;
    logic [AxiAddrW-1:0] ring_base;
    logic [RingOffsetW-1:0] ring_size;
    logic [RingOffsetW-1:0] ring_read;
    logic [EventCountW-1:0] frame_length;
    logic [MaxLines-1:0][LineWeightW-1:0] line_weight;
  } cfg_t;

  // command pulses from the register file
  typedef struct packed {
    logic soft_trigger;
    logic commit;
    logic stop;
    logic arm;
    logic ring_rearm;
  } cmd_t;

  // counter increments, one field per counter
  typedef struct packed {
    logic frame;
    logic [4:0] drop;
    logic overflow;
    logic reject;
    logic missed_trigger;
    logic [LaneW:0] out_of_window;
    logic saturation;
    logic afe_error;
    logic cascade_error;
  } count_t;

  // interrupt sources, one cycle pulses
  typedef struct packed {
    logic frame_done;
    logic event_done;
    logic drop;
    logic overflow;
    logic axi_error;
    logic afe_error;
    logic cascade_error;
    logic arm_refused;
    logic missed_trigger;
    logic commit_done;
    logic group_invalid;
  } irq_src_t;

  localparam int unsigned NumIrq = $bits(irq_src_t);

  // status seen by the register file
  typedef struct packed {
    logic running;
    logic commit_pending;
    logic active_bank;
    logic in_flight;
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
    logic dma_stopped;
    logic [RingOffsetW-1:0] ring_write;
    logic [31:0] sequence_number;
  } status_t;

  // AXI4 write channels
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  // APB register map, byte addresses
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegVersion = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegCmd = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegFrameLen = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegFrameLenActive = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegPrfPeriod = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegTrLead = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegTrLag = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegTgcDelay = 16'h002C;
  localparam logic [ApbAddrW-1:0] RegStateLength = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegSoundScale = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegLensDelay = 16'h0038;
  localparam logic [ApbAddrW-1:0] RegNcoIncrement = 16'h003C;
  localparam logic [ApbAddrW-1:0] RegGroupDelay2 = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegGroupDelay4 = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegTestPattern = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegGainMax = 16'h004C;
  localparam logic [ApbAddrW-1:0] RegProbeEnd0X = 16'h0050;
  localparam logic [ApbAddrW-1:0] RegProbeEnd0Z = 16'h0054;
  localparam logic [ApbAddrW-1:0] RegProbeEnd1X = 16'h0058;
  localparam logic [ApbAddrW-1:0] RegProbeEnd1Z = 16'h005C;
  localparam logic [ApbAddrW-1:0] RegDeadMask0 = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegRingBaseLo = 16'h0070;
  localparam logic [ApbAddrW-1:0] RegRingBaseHi = 16'h0074;
  localparam logic [ApbAddrW-1:0] RegRingSize = 16'h0078;
  localparam logic [ApbAddrW-1:0] RegRingWrite = 16'h007C;
  localparam logic [ApbAddrW-1:0] RegRingRead = 16'h0080;
  localparam logic [ApbAddrW-1:0] RegIntStatus = 16'h0084;
  localparam logic [ApbAddrW-1:0] RegIntEnable = 16'h0088;
  localparam logic [ApbAddrW-1:0] RegSequence = 16'h008C;
  localparam logic [ApbAddrW-1:0] RegFrameCount = 16'h0090;
  localparam logic [ApbAddrW-1:0] RegDropCount = 16'h0094;
  localparam logic [ApbAddrW-1:0] RegOverflowCount = 16'h0098;
  localparam logic [ApbAddrW-1:0] RegRejectCount = 16'h009C;
  localparam logic [ApbAddrW-1:0] RegMissedTrigCount = 16'h00A0;
  localparam logic [ApbAddrW-1:0] RegOutOfWindowCount = 16'h00A4;
  localparam logic [ApbAddrW-1:0] RegSaturationCount = 16'h00A8;
  localparam logic [ApbAddrW-1:0] RegAfeErrorCount = 16'h00AC;
  localparam logic [ApbAddrW-1:0] RegCascadeErrorCount = 16'h00B0;
  localparam logic [ApbAddrW-1:0] RegPatternError0 = 16'h00C0;
  localparam logic [ApbAddrW-1:0] TableElementBase = 16'h0800;
  localparam logic [ApbAddrW-1:0] TableWindowBase = 16'h1000;
  localparam logic [ApbAddrW-1:0] TablePatternBase = 16'h1400;
  localparam logic [ApbAddrW-1:0] TableFirBase = 16'h1800;
  localparam logic [ApbAddrW-1:0] TableChannelBase = 16'h1900;
  localparam logic [ApbAddrW-1:0] TableMapBase = 16'h1C00;
  localparam logic [ApbAddrW-1:0] TableLineWeightBase = 16'h1E00;
  localparam logic [ApbAddrW-1:0] TableEventBase = 16'h4000;
  localparam logic [ApbAddrW-1:0] TableEventActiveBase = 16'h8000;

  localparam logic [31:0] BlockId = 32'h524B_4246;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // reset values
  localparam logic [ScaleW-1:0] SoundScaleReset = 25'd14468987;
  localparam logic [NcoW-1:0] NcoIncrementReset = 32'd505290270;
  localparam logic [GroupDelayW-1:0] GroupDelay2Reset = 12'd208;
  localparam logic [GroupDelayW-1:0] GroupDelay4Reset = 12'd200;
  localparam logic [GainW-1:0] GainMaxReset = 16'd65535;
  localparam logic [31:0] PrfPeriodReset = 32'd42500;
  localparam logic [LineWeightW-1:0] LineWeightOne = 16'd32768;

  // capacity rule: lines x (channels / 64) at most 8 x dec, lines at most 16
  function automatic logic capacity_ok(event_ctrl_t ctrl);
    logic [5:0] need;
    logic [5:0] have;
    need = {1'b0, ctrl.lines} << ctrl.ch128;
    have = ctrl.dec4 ? 6'd32 : 6'd16;
    return (ctrl.lines != '0) && (ctrl.lines <= LineCountW'(MaxLines)) && (need <= have);
  endfunction

  // quarter-wave table values moved into their quadrant
  function automatic trig_t fold_quadrant(logic [1:0] quadrant,
                                          logic signed [TrigW-1:0] quarter_cos,
                                          logic signed [TrigW-1:0] quarter_sin);
    trig_t folded;
    unique case (quadrant)
      2'd0: begin
        folded.cos = quarter_cos;
        folded.sin = quarter_sin;
      end
      2'd1: begin
        folded.cos = -quarter_sin;
        folded.sin = quarter_cos;
      end
      2'd2: begin
        folded.cos = -quarter_cos;
        folded.sin = -quarter_sin;
      end
      default: begin
        folded.cos = quarter_sin;
        folded.sin = -quarter_cos;
      end
    endcase
    return folded;
  endfunction

endpackage
