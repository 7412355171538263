module rkb_dv_cover
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input longint unsigned     cycle_i,
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic [ApbAddrW-1:0] paddr_i,
  input logic [ApbDataW-1:0] pwdata_i,
  input logic [ApbDataW-1:0] prdata_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic                bvalid_i,
  input logic                bready_i,
  input logic [1:0]          bresp_i,
  input logic                afe_rst_ni,
  input logic                trig_i,
  input logic                frame_entry_i,
  input casc_sum_t           casc_sum_i,
  input casc_sum_t           casc_sum_o,
  input casc_mark_t          casc_mark_i
);

  typedef enum int {
    SampleFocused,
    SamplePlane,
    SampleDiverging,
    SampleEnsemble,
    SampleOther
  } mode_e;

  typedef enum int {
    LinesOne,
    LinesEight,
    LinesSixteen,
    LinesSixteenCh64,
    LinesOther
  } lines_e;

  typedef enum int {
    ErrorAfeReset,
    ErrorFrameRate,
    ErrorClockStopped,
    ErrorCascade,
    ErrorSlverr,
    ErrorDecerr,
    ErrorRingFull,
    ErrorOverflow,
    ErrorCapacity,
    ErrorBusyTrigger,
    ErrorLockedWrite
  } error_e;

  typedef enum int {
    CornerCommitLastEvent,
    CornerEdgeBeam,
    CornerDeadCentre,
    CornerDrift,
    CornerAfeResetMidFrame,
    CornerSkewEarly,
    CornerSkewLate,
    CornerCommitAbort
  } corner_e;

  typedef enum int {
    StepZero,
    StepOne,
    StepBetween,
    StepEqual,
    StepAbove
  } step_e;

  typedef enum int {
    RtbRecovered,
    RtbRefusedStart,
    RtbSkippedEntry
  } rtb_case_e;

  localparam int unsigned SkewLimit = 8;
  localparam int unsigned EdgeSharePercent = 5;
  localparam int unsigned SumHistory = 64;
  localparam int unsigned FirTableWords = 48;
  localparam int unsigned CommitAbortCycles = 8;

  // mirror of what firmware wrote
  logic [31:0] bank_ctrl[2][NumEvents];
  logic [31:0] bank_timing[2][NumEvents];
  logic [31:0] bank_origin_x[2][NumEvents];
  logic [31:0] bank_origin_step[2][NumEvents];
  logic [31:0] bank_angle[2][NumEvents];
  logic [LineWeightW-1:0] line_weight[MaxLines];
  int unsigned active_bank;
  int unsigned frame_len;
  int unsigned frame_len_active;
  logic [31:0] ctrl_reg;
  logic [NumChannels-1:0] dead;
  int element_x[NumChannels];
  int probe_end0_x;
  int probe_end1_x;
  bit running;
  bit commit_pending;
  logic [31:0] counter_seen[logic [ApbAddrW-1:0]];

  // sequencer position and the receive window of the firing in flight
  int unsigned entry;
  int unsigned firing;
  bit window_open;
  bit last_of_frame;
  longint unsigned launch_cycle;
  longint unsigned pulse_cycle;
  int unsigned window_frames;
  int unsigned entries_in_window;
  longint unsigned last_entry_cycle;
  bit frame_started;

  // Slot valid bits as the specification sets them, from the table and from the aborts and
  // refused starts seen here. Cascade errors found inside the partner chip are not seen.
  logic [MaxLines-1:0] slot_live;
  logic [MaxLines-1:0] firing_first;
  bit firing_aborted;
  bit group_broken;
  bit group_open;
  bit group_rtb;
  longint unsigned start_message_cycle;
  longint unsigned abort_message_cycle;
  longint unsigned commit_message_cycle;
  logic [EventW-1:0] start_message_event;
  logic [FiringW-1:0] start_message_firing;

  // values reach the covergroups as sample arguments, because in Verilator a covergroup
  // that reads module variables reads those of the first instance of the module, which gave
  // the cascade's secondary chip the primary's role
  covergroup cov_event_cg with function sample (
      mode_e sample_mode,
      int unsigned sample_dec,
      lines_e sample_lines,
      int unsigned sample_compound,
      int unsigned sample_role
  );
    cov_mode: coverpoint sample_mode {
      bins focused = {SampleFocused};
      bins plane = {SamplePlane};
      bins diverging = {SampleDiverging};
      bins ensemble = {SampleEnsemble};
    }
    cov_dec: coverpoint sample_dec {
      bins dec2 = {2};
      bins dec4 = {4};
    }
    cov_lines: coverpoint sample_lines {
      bins lines1 = {LinesOne};
      bins lines8 = {LinesEight};
      bins lines16 = {LinesSixteen};
      bins lines16_ch64 = {LinesSixteenCh64};
    }
    cov_compound: coverpoint sample_compound {
      bins none = {0};
      bins first = {1};
      bins accumulate = {2};
      bins last = {3};
    }
    cov_role: coverpoint sample_role {
      bins single = {0};
      bins primary = {1};
      bins secondary = {2};
    }
    cov_event_cross: cross cov_mode, cov_dec, cov_lines, cov_compound, cov_role;
  endgroup

  covergroup cov_trigger_cg with function sample (int unsigned sample_source);
    cov_source: coverpoint sample_source {
      bins external = {TrigExternal};
      bins timer = {TrigTimer};
      bins software = {TrigSoftware};
    }
  endgroup

  covergroup cov_error_cg with function sample (error_e sample_error);
    cov_error: coverpoint sample_error {
      bins afe_reset = {ErrorAfeReset};
      bins frame_rate = {ErrorFrameRate};
      bins clock_stopped = {ErrorClockStopped};
      bins cascade = {ErrorCascade};
      bins axi_slverr = {ErrorSlverr};
      bins axi_decerr = {ErrorDecerr};
      bins ring_full = {ErrorRingFull};
      bins fifo_overflow = {ErrorOverflow};
      bins capacity_reject = {ErrorCapacity};
      bins busy_trigger = {ErrorBusyTrigger};
      bins locked_write = {ErrorLockedWrite};
    }
  endgroup

  covergroup cov_corner_cg with function sample (corner_e sample_corner);
    cov_corner: coverpoint sample_corner {
      bins commit_last_event = {CornerCommitLastEvent};
      bins edge_beam = {CornerEdgeBeam};
      bins dead_centre = {CornerDeadCentre};
      bins drift = {CornerDrift};
      bins afe_reset_mid_frame = {CornerAfeResetMidFrame};
      bins skew_early_limit = {CornerSkewEarly};
      bins skew_late_limit = {CornerSkewLate};
      bins commit_near_abort = {CornerCommitAbort};
    }
  endgroup

  covergroup cov_rtb_line_cg with function sample (int unsigned sample_role);
    cov_rtb_role: coverpoint sample_role {
      bins none = {0};
      bins first = {1};
      bins accumulate = {2};
      bins last = {3};
    }
  endgroup

  covergroup cov_rtb_event_cg with function sample (
      step_e sample_step,
      bit sample_slot_wrap,
      bit sample_base_wrap,
      bit sample_weighted
  );
    cov_rtb_step: coverpoint sample_step {
      bins zero = {StepZero};
      bins one = {StepOne};
      bins between = {StepBetween};
      bins equal = {StepEqual};
      bins above = {StepAbove};
    }
    cov_rtb_slot_wrap: coverpoint sample_slot_wrap {
      bins wrap = {1'b1};
    }
    cov_rtb_base_wrap: coverpoint sample_base_wrap {
      bins wrap = {1'b1};
    }
    cov_rtb_weight: coverpoint sample_weighted {
      bins unity = {1'b0};
      bins non_unity = {1'b1};
    }
  endgroup

  covergroup cov_rtb_case_cg with function sample (rtb_case_e sample_case);
    cov_rtb_case: coverpoint sample_case {
      bins recovered_after_abort = {RtbRecovered};
      bins refused_start = {RtbRefusedStart};
      bins skipped_entry = {RtbSkippedEntry};
    }
  endgroup

  cov_event_cg event_cg = new();
  cov_trigger_cg trigger_cg = new();
  cov_error_cg error_cg = new();
  cov_corner_cg corner_cg = new();
  cov_rtb_line_cg rtb_line_cg = new();
  cov_rtb_event_cg rtb_event_cg = new();
  cov_rtb_case_cg rtb_case_cg = new();

  function automatic void hit_error(error_e kind);
    error_cg.sample(kind);
  endfunction

  function automatic void hit_corner(corner_e kind);
    corner_cg.sample(kind);
  endfunction

  function automatic void clear_mirror();
    foreach (bank_ctrl[b, e]) begin
      bank_ctrl[b][e] = '0;
      bank_timing[b][e] = '0;
      bank_origin_x[b][e] = '0;
      bank_origin_step[b][e] = '0;
      bank_angle[b][e] = '0;
    end
    foreach (line_weight[l]) line_weight[l] = LineWeightOne;
    foreach (element_x[e]) element_x[e] = 0;
    active_bank = 0;
    frame_len = 0;
    frame_len_active = 0;
    ctrl_reg = '0;
    dead = '0;
    probe_end0_x = 0;
    probe_end1_x = 0;
    running = 1'b0;
    commit_pending = 1'b0;
    counter_seen.delete();
    entry = 0;
    firing = 0;
    window_open = 1'b0;
    last_of_frame = 1'b0;
    launch_cycle = 0;
    last_entry_cycle = 0;
    frame_started = 1'b0;
    slot_live = '0;
    firing_first = '0;
    firing_aborted = 1'b0;
    group_broken = 1'b0;
    group_open = 1'b0;
    group_rtb = 1'b0;
    start_message_cycle = 0;
    abort_message_cycle = 0;
    commit_message_cycle = 0;
    start_message_event = '0;
    start_message_firing = '0;
  endfunction

  initial clear_mirror();

  function automatic int unsigned role();
    return int'(ctrl_reg[3:2]);
  endfunction

  function automatic int unsigned entry_lines(int unsigned index);
    return int'(bank_ctrl[active_bank][index][6:2]);
  endfunction

  function automatic int unsigned entry_firings(int unsigned index);
    int unsigned count;
    count = int'(bank_ctrl[active_bank][index][18:11]);
    return count == 0 ? 1 : count;
  endfunction

  // preparation skips entries whose word 0 was never written
  function automatic void skip_empty();
    int unsigned tried;
    tried = 0;
    while (frame_len_active != 0 && entry_lines(entry) == 0 && tried < frame_len_active) begin
      entry = (entry + 1) % frame_len_active;
      tried++;
    end
    if (tried != 0 && group_open && group_rtb) rtb_case_cg.sample(RtbSkippedEntry);
  endfunction

  function automatic void swap_banks();
    active_bank = 1 - active_bank;
    frame_len_active = frame_len;
    commit_pending = 1'b0;
  endfunction

  // mapped RWL registers and tables, whose writes fail only while locked
  function automatic bit rwl_address(logic [ApbAddrW-1:0] addr);
    if (addr == RegCtrl) return 1'b1;
    if (addr >= RegTrLead && addr <= RegRingSize && addr != RegTestPattern) return 1'b1;
    if (addr >= TableElementBase && addr < TableFirBase) return 1'b1;
    if (addr >= TableFirBase && addr < TableFirBase + 16'(4 * FirTableWords)) return 1'b1;
    if (addr >= TableChannelBase && addr < TableChannelBase + 16'(4 * NumChannels)) return 1'b1;
    if (line_weight_address(addr)) return 1'b1;
    return addr >= TableMapBase && addr < TableMapBase + 16'(4 * NumChannels);
  endfunction

  function automatic bit line_weight_address(logic [ApbAddrW-1:0] addr);
    return addr >= TableLineWeightBase && addr < TableLineWeightBase + 16'(4 * MaxLines);
  endfunction

  function automatic bit shadow_address(logic [ApbAddrW-1:0] addr);
    return addr >= TableEventBase && addr < TableEventActiveBase;
  endfunction

  // line origins near or past a probe end, and dead elements nearest a line origin
  function automatic void geometry_corners(int unsigned index);
    longint origin;
    longint step;
    longint low;
    longint high;
    longint margin;
    longint distance;
    longint best_distance;
    int best;
    bit edge_seen;
    bit dead_seen;
    origin = longint'($signed(bank_origin_x[active_bank][index]));
    step = longint'($signed(bank_origin_step[active_bank][index][31:16]));
    low = probe_end0_x < probe_end1_x ? longint'(probe_end0_x) : longint'(probe_end1_x);
    high = probe_end0_x < probe_end1_x ? longint'(probe_end1_x) : longint'(probe_end0_x);
    margin = (high - low) * EdgeSharePercent / 100;
    edge_seen = 1'b0;
    dead_seen = 1'b0;
    for (int line = 0; line < int'(entry_lines(index)); line++) begin
      if (high > low && (origin <= low + margin || origin >= high - margin)) edge_seen = 1'b1;
      if (dead != '0) begin
        best = 0;
        best_distance = -1;
        for (int e = 0; e < int'(NumChannels); e++) begin
          distance = longint'(element_x[e]) - origin;
          if (distance < 0) distance = -distance;
          if (best_distance < 0 || distance < best_distance) begin
            best_distance = distance;
            best = e;
          end
        end
        if (dead[best]) dead_seen = 1'b1;
      end
      origin += step;
    end
    if (edge_seen) hit_corner(CornerEdgeBeam);
    if (dead_seen) hit_corner(CornerDeadCentre);
  endfunction

  function automatic step_e step_class(int unsigned line_step, int unsigned lines);
    if (line_step == 0) return StepZero;
    if (line_step > lines) return StepAbove;
    if (line_step == lines) return StepEqual;
    if (line_step == 1) return StepOne;
    return StepBetween;
  endfunction

  // Line roles by the compound field and LINE_STEP. An event with CTRL.rtb clear gives
  // every slot its compound role, from slot 0.
  function automatic void sample_roles(int unsigned index);
    logic [31:0] word;
    bit rtb;
    bit has_earlier;
    bit has_later;
    bit earlier;
    bit later;
    bit weighted;
    int unsigned lines;
    int unsigned line_base;
    int unsigned line_step;
    int unsigned line_role;
    int unsigned slot;
    logic [MaxLines-1:0] last_slots;
    word = bank_ctrl[active_bank][index];
    rtb = word[29];
    lines = int'(word[6:2]);
    line_base = rtb ? int'(bank_angle[active_bank][index][23:16]) : 0;
    line_step = rtb ? int'(bank_angle[active_bank][index][28:24]) : 0;
    has_earlier = word[10:9] == 2'd2 || word[10:9] == 2'd3;
    has_later = word[10:9] == 2'd1 || word[10:9] == 2'd2;
    if (word[10:9] == 2'd1) begin
      slot_live = '0;
      group_broken = 1'b0;
    end
    last_slots = '0;
    firing_first = '0;
    weighted = 1'b0;
    for (int l = 0; l < int'(MaxLines); l++) begin
      if (rtb && l >= int'(lines)) continue;
      earlier = has_earlier && (!rtb || l + int'(line_step) <= int'(lines) - 1);
      later = has_later && (!rtb || l >= int'(line_step));
      line_role = earlier ? (later ? 2 : 3) : (later ? 1 : 0);
      slot = (line_base + l) % MaxLines;
      if (line_role == 3) begin
        if (rtb && group_broken && slot_live[slot]) rtb_case_cg.sample(RtbRecovered);
        last_slots[slot] = 1'b1;
      end
      if (line_role == 1) firing_first[slot] = 1'b1;
      if (rtb) rtb_line_cg.sample(line_role);
      if (line_weight[l] != LineWeightOne) weighted = 1'b1;
    end
    slot_live &= ~last_slots;
    firing_aborted = 1'b0;
    group_open = has_later;
    group_rtb = rtb;
    if (rtb && lines != 0)
      rtb_event_cg.sample(step_class(line_step, lines), line_base % MaxLines + lines > MaxLines,
                          line_base + lines > 256, weighted);
  endfunction

  // an abort of the firing in flight, or a refused start, clears every slot bit
  function automatic void rtb_abort();
    slot_live = '0;
    firing_aborted = 1'b1;
    group_broken = 1'b1;
  endfunction

  function automatic void sample_firing();
    logic [31:0] word;
    mode_e sample_mode;
    int unsigned sample_dec;
    lines_e sample_lines;
    int unsigned sample_compound;
    int unsigned sample_role;
    word = bank_ctrl[active_bank][entry];
    sample_mode = word[28] ? SampleEnsemble : word[1:0] == 2'd3 ? SampleOther : mode_e'(int'(word[1:0]));
    sample_dec = word[7] ? 4 : 2;
    case (int'(word[6:2]))
      1: sample_lines = LinesOne;
      8: sample_lines = LinesEight;
      16: sample_lines = word[8] ? LinesSixteen : LinesSixteenCh64;
      default: sample_lines = LinesOther;
    endcase
    sample_compound = int'(word[10:9]);
    sample_role = role();
    if (sample_mode != SampleOther && sample_lines != LinesOther && sample_role <= 2)
      event_cg.sample(sample_mode, sample_dec, sample_lines, sample_compound, sample_role);
    if (role() != 2) trigger_cg.sample(int'(ctrl_reg[1:0]));
    geometry_corners(entry);
    sample_roles(entry);
  endfunction

  // depth count 0 is taken as 1 and counts past 2048 as 2048
  function automatic int depth_count(logic [11:0] count);
    if (count == 0) return 1;
    if (count > 2048) return 2048;
    return int'(count);
  endfunction

  // the firing takes the prepared entry, and the sequencer moves on to the next firing
  function automatic void start_firing();
    if (frame_len_active == 0) return;
    sample_firing();
    window_open = 1'b1;
    pulse_cycle = cycle_i;
    launch_cycle = 0;
    entries_in_window = 0;
    window_frames = int'(bank_timing[active_bank][entry][15:0]) +
        depth_count(bank_timing[active_bank][entry][27:16]);
    window_frames *= bank_ctrl[active_bank][entry][7] ? 4 : 2;
    frame_started = 1'b1;
    advance_firing();
  endfunction

  // preparation skips empty entries inside the frame at once, and those at its start after
  // the frame boundary, where a commit may swap the banks
  function automatic void advance_firing();
    firing++;
    last_of_frame = 1'b0;
    if (firing >= entry_firings(entry)) begin
      firing = 0;
      entry++;
      if (entry >= frame_len_active) begin
        entry = 0;
        last_of_frame = 1'b1;
      end else begin
        skip_empty();
      end
    end
  endfunction

  // a secondary that does not fire 65 cycles after a start message has refused it, and
  // prepares the firing after the named one
  function automatic void refused_start();
    rtb_case_cg.sample(RtbRefusedStart);
    rtb_abort();
    entry = int'(start_message_event);
    firing = int'(start_message_firing);
    if (entry < frame_len_active) advance_firing();
    else entry = 0;
  endfunction

  // the frame boundary is the launch of the last slot of the frame's last firing
  function automatic void close_window();
    window_open = 1'b0;
    launch_cycle = 0;
    if (last_of_frame) begin
      frame_started = 1'b0;
      if (commit_pending) swap_banks();
    end
    if (entry == 0) skip_empty();
  endfunction

  function automatic void apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic error);
    int unsigned index;
    int unsigned word;
    if (error) begin
      if (shadow_address(addr) && addr[5:2] == 4'(EvCtrl) && !commit_pending &&
          !capacity_accepts(data))
        hit_error(ErrorCapacity);
      else if (rwl_address(addr) || shadow_address(addr) || addr == RegFrameLen)
        hit_error(ErrorLockedWrite);
      return;
    end
    if (shadow_address(addr)) begin
      index = int'(addr[13:6]);
      word = int'(addr[5:2]);
      case (word)
        EvCtrl: bank_ctrl[1-active_bank][index] = data;
        EvTiming: bank_timing[1-active_bank][index] = data;
        EvOriginX: bank_origin_x[1-active_bank][index] = data;
        EvOriginStep: bank_origin_step[1-active_bank][index] = data;
        EvAngle: bank_angle[1-active_bank][index] = data;
        default: ;
      endcase
      return;
    end
    if (addr >= TableElementBase && addr < TableWindowBase && addr[3:2] == 2'd0) begin
      element_x[int'(addr[10:4])] = int'($signed(data));
      return;
    end
    if (line_weight_address(addr)) begin
      line_weight[int'(addr[5:2])] = data[15:0] > LineWeightOne ? LineWeightOne : data[15:0];
      return;
    end
    if (addr >= RegDeadMask0 && addr < RegRingBaseLo) begin
      dead[32*int'(addr[3:2])+:32] = data;
      return;
    end
    if (counter_address(addr)) counter_seen[addr] = data;
    case (addr)
      RegCtrl: ctrl_reg = data;
      RegFrameLen: frame_len = int'(data[8:0]);
      RegProbeEnd0X: probe_end0_x = int'($signed(data));
      RegProbeEnd1X: probe_end1_x = int'($signed(data));
      RegCmd: command(data);
      default: ;
    endcase
  endfunction

  function automatic void command(logic [31:0] data);
    bit arm;
    arm = (data & CmdArm) != 0 && (data & CmdStop) == 0;
    if ((data & CmdCommit) != 0 && role() != 2) begin
      if (!running) swap_banks();
      else begin
        if (!commit_pending && last_of_frame && window_open) hit_corner(CornerCommitLastEvent);
        commit_pending = 1'b1;
      end
    end
    if ((data & CmdStop) != 0) running = 1'b0;
    if (arm && !running && frame_len_active != 0) begin
      running = 1'b1;
      entry = 0;
      firing = 0;
      frame_started = 1'b0;
      skip_empty();
    end
  endfunction

  function automatic bit counter_address(logic [ApbAddrW-1:0] addr);
    return addr >= RegFrameCount && addr <= RegCascadeErrorCount;
  endfunction

  // status reads: counters that moved since firmware last saw them, and interrupt bits
  function automatic void apb_read(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    bit moved;
    if (addr == RegIntStatus) begin
      if (data[IntDrop]) hit_error(ErrorRingFull);
      if (data[IntOverflow]) hit_error(ErrorOverflow);
      if (data[IntCascadeError]) hit_error(ErrorCascade);
      if (data[IntMissedTrigger]) hit_error(ErrorBusyTrigger);
    end
    if (!counter_address(addr)) return;
    moved = counter_seen.exists(addr) ? data != counter_seen[addr] : data != 0;
    counter_seen[addr] = data;
    if (!moved) return;
    case (addr)
      RegOverflowCount: hit_error(ErrorOverflow);
      RegMissedTrigCount: hit_error(ErrorBusyTrigger);
      RegCascadeErrorCount: hit_error(ErrorCascade);
      default: ;
    endcase
  endfunction

  // cascade sums: cycles between the own sum and the partner's sum of the same slot
  typedef struct {
    logic [$bits(casc_sum_t)-1:0] key;
    longint unsigned cycle;
  } sum_seen_t;

  sum_seen_t own_sums[$];
  sum_seen_t partner_sums[$];

  function automatic logic [$bits(casc_sum_t)-1:0] sum_key(casc_sum_t value);
    casc_sum_t key;
    key = value;
    key.sum = '0;
    return key;
  endfunction

  function automatic void match_sum(sum_seen_t seen, bit own);
    longint skew;
    if (own) begin
      foreach (partner_sums[k]) begin
        if (partner_sums[k].key != seen.key) continue;
        skew = longint'(partner_sums[k].cycle) - longint'(seen.cycle);
        if (skew < -2 * longint'(SkewLimit)) continue;
        if (skew == -longint'(SkewLimit)) hit_corner(CornerSkewEarly);
        partner_sums.delete(k);
        return;
      end
      own_sums.push_back(seen);
      if (own_sums.size() > SumHistory) void'(own_sums.pop_front());
    end else begin
      foreach (own_sums[k]) begin
        if (own_sums[k].key != seen.key) continue;
        skew = longint'(seen.cycle) - longint'(own_sums[k].cycle);
        if (skew > 2 * longint'(SkewLimit)) continue;
        if (skew == longint'(SkewLimit)) hit_corner(CornerSkewLate);
        own_sums.delete(k);
        return;
      end
      partner_sums.push_back(seen);
      if (partner_sums.size() > SumHistory) void'(partner_sums.pop_front());
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_mirror();
      own_sums.delete();
      partner_sums.delete();
    end else begin
      if (psel_i && penable_i && pready_i) begin
        if (pwrite_i) apb_write(paddr_i, pwdata_i, pslverr_i);
        else if (!pslverr_i) apb_read(paddr_i, prdata_i);
      end
      if (bvalid_i && bready_i && bresp_i == 2'b10) hit_error(ErrorSlverr);
      if (bvalid_i && bready_i && bresp_i == 2'b11) hit_error(ErrorDecerr);
      if (role() == 2 && casc_mark_i.abort) abort_message_cycle = cycle_i;
      if (role() == 2 && casc_mark_i.commit) commit_message_cycle = cycle_i;
      if (role() == 2 && running && (casc_mark_i.abort || casc_mark_i.commit) &&
          abort_message_cycle != 0 && commit_message_cycle != 0 &&
          (abort_message_cycle > commit_message_cycle ? abort_message_cycle - commit_message_cycle :
           commit_message_cycle - abort_message_cycle) <= 64'(CommitAbortCycles))
        hit_corner(CornerCommitAbort);
      if (role() == 2 && casc_mark_i.commit) swap_banks();

      if (frame_entry_i) begin
        if (last_entry_cycle != 0 && cycle_i - last_entry_cycle < 64'(CyclesPerFrame - 1)) begin
          hit_error(ErrorFrameRate);
          if (window_open) rtb_abort();
        end else if (window_open && last_entry_cycle != 0 &&
                 (cycle_i - last_entry_cycle == 64'(CyclesPerFrame - 1) ||
                  cycle_i - last_entry_cycle == 64'(CyclesPerFrame + 1)))
          hit_corner(CornerDrift);
        last_entry_cycle = cycle_i;
        if (window_open && cycle_i > pulse_cycle) begin
          entries_in_window++;
          if (entries_in_window == window_frames) launch_cycle = cycle_i + 64'(SlotLaunchCycles);
        end
      end
      if (window_open && launch_cycle != 0 && cycle_i == launch_cycle) begin
        if (!firing_aborted) slot_live |= firing_first;
        close_window();
      end

      if (window_open && afe_rst_ni && cycle_i >= pulse_cycle + 64'(FrameGapLimit) &&
          cycle_i - (last_entry_cycle > pulse_cycle ? last_entry_cycle : pulse_cycle) ==
          64'(FrameGapLimit)) begin
        hit_error(ErrorClockStopped);
        rtb_abort();
        close_window();
      end

      if (role() != 0 && casc_mark_i.abort && window_open) rtb_abort();
      if (role() == 2 && running && casc_mark_i.start) begin
        start_message_cycle = cycle_i;
        start_message_event = casc_mark_i.event_index;
        start_message_firing = casc_mark_i.firing;
      end
      if (trig_i) start_message_cycle = 0;
      if (start_message_cycle != 0 && cycle_i == start_message_cycle + 64'(CascadeStartLead + 1))
      begin
        start_message_cycle = 0;
        refused_start();
      end

      if (trig_i) start_firing();

      if (role() == 1 && casc_sum_o.valid) match_sum('{key: sum_key(casc_sum_o), cycle: cycle_i}, 1'b1);
      if (role() == 1 && casc_sum_i.valid) match_sum('{key: sum_key(casc_sum_i), cycle: cycle_i}, 1'b0);
    end
  end

  // an AFE reset aborts the open window, and within a frame it is the mid-frame corner
  always @(negedge afe_rst_ni) begin
    if (rst_ni && running && frame_started) hit_corner(CornerAfeResetMidFrame);
    if (rst_ni && window_open) begin
      hit_error(ErrorAfeReset);
      rtb_abort();
      close_window();
    end
  end

endmodule
