// the cascade models use the cascade message fields, so only this testbench compiles them
`include "rkb_dv_cascade_chip.sv"
`include "rkb_dv_cascade_partner.sv"

module tb_top_cascade;

  import rkb_pkg::*;
  import rkb_dv_pkg::*;
  import rkb_dv_geometry_pkg::*;

  `include "rkb_dv_rtb_plan.svh"

  localparam longint unsigned WatchdogCycles = 3000000;
  localparam int unsigned Chips = 2;
  localparam int unsigned Primary = 0;
  localparam int unsigned Secondary = 1;
  localparam longint unsigned DefaultRingBase = 64'h1_0001_0000;
  localparam int unsigned DefaultRingBytes = 32'h0004_0000;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned PlanMargin = 200;
  localparam int unsigned PollCycles = 200;
  localparam int unsigned PairWindow = 4;

  // frame skew and partner-sum window of the specification, in core cycles
  localparam int SkewLimit = 4;
  localparam int SumWindow = 8;
  localparam int unsigned FlagCascadeSum = 4;
  localparam int unsigned FlagCompounded = 1;
  localparam real AccuracyTargetDb = 66.0;
  localparam real TieWindow = 0.01;
  localparam int DefaultLagPs = 1800;
  localparam int unsigned TriggerNone = 3;

  logic clk;
  logic core_rst_n;
  logic secondary_rst_n;
  logic [Chips-1:0] rst_n;
  longint unsigned cycle;
  logic trig_in;

  casc_sum_t sum_out[Chips];
  casc_sum_t sum_in[Chips];
  casc_mark_t mark_out[Chips];
  casc_mark_t mark_in[Chips];
  casc_sum_t model_sum;
  casc_mark_t model_mark;
  logic [Chips-1:0] trig_out;
  logic [Chips-1:0] frame_entry;
  logic [Chips-1:0] fifo_write;
  logic [SampleIdxW-1:0] fifo_depth[Chips];

  assign rst_n[Primary] = core_rst_n;
  assign rst_n[Secondary] = core_rst_n & secondary_rst_n;

  rkb_dv_core_clock u_clock (
    .clk_o  (clk),
    .rst_no (core_rst_n),
    .cycle_o(cycle)
  );

  rkb_dv_watchdog #(
    .DefaultLimit(WatchdogCycles)
  ) u_watchdog (
    .clk_i  (clk),
    .cycle_i(cycle)
  );

  // AXI of each chip to its own memory model
  logic [Chips-1:0] awvalid;
  logic [Chips-1:0] awready;
  logic [AxiIdW-1:0] awid[Chips];
  logic [AxiAddrW-1:0] awaddr[Chips];
  logic [7:0] awlen[Chips];
  logic [2:0] awsize[Chips];
  logic [1:0] awburst[Chips];
  logic [3:0] awcache[Chips];
  logic [2:0] awprot[Chips];
  logic [Chips-1:0] wvalid;
  logic [Chips-1:0] wready;
  logic [AxiDataW-1:0] wdata[Chips];
  logic [AxiStrbW-1:0] wstrb[Chips];
  logic [Chips-1:0] wlast;
  logic [Chips-1:0] bvalid;
  logic [Chips-1:0] bready;
  logic [AxiIdW-1:0] bid[Chips];
  logic [1:0] bresp[Chips];

  rkb_dv_cascade_chip u_primary (
    .clk_i        (clk),
    .rst_ni       (rst_n[Primary]),
    .cycle_i      (cycle),
    .chip_i       (Primary),
    .trig_i       (trig_in),
    .trig_o       (trig_out[Primary]),
    .casc_sum_i   (sum_in[Primary]),
    .casc_sum_o   (sum_out[Primary]),
    .casc_mark_i  (mark_in[Primary]),
    .casc_mark_o  (mark_out[Primary]),
    .frame_entry_o(frame_entry[Primary]),
    .fifo_write_o (fifo_write[Primary]),
    .fifo_depth_o (fifo_depth[Primary]),
    .awvalid_o    (awvalid[Primary]),
    .awready_i    (awready[Primary]),
    .awid_o       (awid[Primary]),
    .awaddr_o     (awaddr[Primary]),
    .awlen_o      (awlen[Primary]),
    .awsize_o     (awsize[Primary]),
    .awburst_o    (awburst[Primary]),
    .awcache_o    (awcache[Primary]),
    .awprot_o     (awprot[Primary]),
    .wvalid_o     (wvalid[Primary]),
    .wready_i     (wready[Primary]),
    .wdata_o      (wdata[Primary]),
    .wstrb_o      (wstrb[Primary]),
    .wlast_o      (wlast[Primary]),
    .bvalid_i     (bvalid[Primary]),
    .bready_o     (bready[Primary]),
    .bid_i        (bid[Primary]),
    .bresp_i      (bresp[Primary])
  );

  rkb_dv_axi_mem #(
    .MemoryId(Primary)
  ) u_primary_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n[Primary]),
    .cycle_i  (cycle),
    .awvalid_i(awvalid[Primary]),
    .awready_o(awready[Primary]),
    .awid_i   (awid[Primary]),
    .awaddr_i (awaddr[Primary]),
    .awlen_i  (awlen[Primary]),
    .awsize_i (awsize[Primary]),
    .awburst_i(awburst[Primary]),
    .awcache_i(awcache[Primary]),
    .awprot_i (awprot[Primary]),
    .wvalid_i (wvalid[Primary]),
    .wready_o (wready[Primary]),
    .wdata_i  (wdata[Primary]),
    .wstrb_i  (wstrb[Primary]),
    .wlast_i  (wlast[Primary]),
    .bvalid_o (bvalid[Primary]),
    .bready_i (bready[Primary]),
    .bid_o    (bid[Primary]),
    .bresp_o  (bresp[Primary])
  );

  rkb_dv_ring_checker #(
    .MemoryId(Primary)
  ) u_primary_ring ();

  rkb_dv_cascade_chip u_secondary (
    .clk_i        (clk),
    .rst_ni       (rst_n[Secondary]),
    .cycle_i      (cycle),
    .chip_i       (Secondary),
    .trig_i       (trig_in),
    .trig_o       (trig_out[Secondary]),
    .casc_sum_i   (sum_in[Secondary]),
    .casc_sum_o   (sum_out[Secondary]),
    .casc_mark_i  (mark_in[Secondary]),
    .casc_mark_o  (mark_out[Secondary]),
    .frame_entry_o(frame_entry[Secondary]),
    .fifo_write_o (fifo_write[Secondary]),
    .fifo_depth_o (fifo_depth[Secondary]),
    .awvalid_o    (awvalid[Secondary]),
    .awready_i    (awready[Secondary]),
    .awid_o       (awid[Secondary]),
    .awaddr_o     (awaddr[Secondary]),
    .awlen_o      (awlen[Secondary]),
    .awsize_o     (awsize[Secondary]),
    .awburst_o    (awburst[Secondary]),
    .awcache_o    (awcache[Secondary]),
    .awprot_o     (awprot[Secondary]),
    .wvalid_o     (wvalid[Secondary]),
    .wready_i     (wready[Secondary]),
    .wdata_o      (wdata[Secondary]),
    .wstrb_o      (wstrb[Secondary]),
    .wlast_o      (wlast[Secondary]),
    .bvalid_i     (bvalid[Secondary]),
    .bready_o     (bready[Secondary]),
    .bid_i        (bid[Secondary]),
    .bresp_i      (bresp[Secondary])
  );

  rkb_dv_axi_mem #(
    .MemoryId(Secondary)
  ) u_secondary_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n[Secondary]),
    .cycle_i  (cycle),
    .awvalid_i(awvalid[Secondary]),
    .awready_o(awready[Secondary]),
    .awid_i   (awid[Secondary]),
    .awaddr_i (awaddr[Secondary]),
    .awlen_i  (awlen[Secondary]),
    .awsize_i (awsize[Secondary]),
    .awburst_i(awburst[Secondary]),
    .awcache_i(awcache[Secondary]),
    .awprot_i (awprot[Secondary]),
    .wvalid_i (wvalid[Secondary]),
    .wready_o (wready[Secondary]),
    .wdata_i  (wdata[Secondary]),
    .wstrb_i  (wstrb[Secondary]),
    .wlast_i  (wlast[Secondary]),
    .bvalid_o (bvalid[Secondary]),
    .bready_i (bready[Secondary]),
    .bid_o    (bid[Secondary]),
    .bresp_o  (bresp[Secondary])
  );

  rkb_dv_ring_checker #(
    .MemoryId(Secondary)
  ) u_secondary_ring ();

  rkb_dv_cascade_partner u_partner (
    .clk_i       (clk),
    .local_sum_i (sum_out[Primary]),
    .local_mark_i(mark_out[Primary]),
    .casc_sum_o  (model_sum),
    .casc_mark_o (model_mark)
  );

  // cascade link, with the partner model in place of the secondary and a sum that can be lost
  bit use_model = 1'b0;
  bit drop_enable = 1'b0;
  int drop_event = 0;
  int drop_depth = 0;
  int drop_line = 0;
  bit drop_any_line = 1'b0;
  int unsigned sums_dropped = 0;
  logic drop_now;

  // a window marker of the primary that can be lost on the way to the secondary, and a
  // commit message that can be moved to a fixed distance after the secondary's abort message
  bit marker_drop_armed = 1'b0;
  int unsigned markers_dropped = 0;
  logic marker_drop_now;
  bit commit_moved = 1'b0;
  int commit_delay = 0;
  bit abort_watch = 1'b0;
  longint abort_message_cycle = -1;
  longint primary_abort_cycle = -1;
  longint commit_message_cycle = -1;
  longint commit_inject_cycle = -1;

  always_comb begin
    drop_now = drop_enable && sum_out[Secondary].valid &&
        int'(sum_out[Secondary].event_index) == drop_event &&
        int'(sum_out[Secondary].depth) == drop_depth &&
        (drop_any_line || int'(sum_out[Secondary].line) == drop_line);
    marker_drop_now = marker_drop_armed && mark_out[Primary].frame && mark_out[Primary].window;
    sum_in[Secondary] = sum_out[Primary];
    mark_in[Secondary] = mark_out[Primary];
    sum_in[Primary] = use_model ? model_sum : sum_out[Secondary];
    mark_in[Primary] = use_model ? model_mark : mark_out[Secondary];
    if (!use_model && drop_now) sum_in[Primary].valid = 1'b0;
    if (marker_drop_now) begin
      mark_in[Secondary].frame = 1'b0;
      mark_in[Secondary].window = 1'b0;
      mark_in[Secondary].frame_tag = '0;
    end
    if (commit_moved)
      mark_in[Secondary].commit = commit_inject_cycle >= 0 && longint'(cycle) == commit_inject_cycle;
  end

  always @(posedge clk) begin
    if (!use_model && drop_now) sums_dropped++;
    if (marker_drop_now) begin
      markers_dropped++;
      marker_drop_armed <= 1'b0;
    end

    // first abort message of the secondary and first commit message that reaches it
    if (abort_watch && abort_message_cycle < 0 && mark_out[Secondary].abort === 1'b1) begin
      abort_message_cycle = longint'(cycle);
      if (commit_moved) commit_inject_cycle = longint'(cycle) + longint'(commit_delay);
    end
    if (abort_watch && primary_abort_cycle < 0 && mark_in[Secondary].abort === 1'b1)
      primary_abort_cycle = longint'(cycle);
    if (abort_watch && commit_message_cycle < 0 && mark_in[Secondary].commit === 1'b1)
      commit_message_cycle = longint'(cycle);
  end

  // raw sums of each chip against the event that the firing must run, and against another
  bit sum_check = 1'b0;
  event_words_t sum_expected_words;
  event_words_t sum_other_words;
  int unsigned sums_seen[Chips];
  int unsigned sums_off[Chips];
  int unsigned sums_like_other[Chips];

  function automatic bit sum_of_event(casc_sum_t sum, event_words_t words);
    int dec;
    dec = ev_dec(words);
    return sum.event_index == '0 && int'(sum.line) < ev_lines(words) &&
        int'(sum.depth) < ev_count(words) &&
        sum.frame_tag == 8'(dec * (ev_first_sample(words) + int'(sum.depth)) + dec - 1);
  endfunction

  always @(posedge clk) begin
    for (int chip = 0; chip < Chips; chip++) begin
      if (!sum_check || sum_out[chip].valid !== 1'b1) continue;
      sums_seen[chip]++;
      if (sum_of_event(sum_out[chip], sum_other_words)) sums_like_other[chip]++;
      if (!sum_of_event(sum_out[chip], sum_expected_words)) begin
        if (sums_off[chip] == 0)
          dv_error($sformatf("%s: sum of line %0d, depth %0d, event %0d with frame tag %0d is not one of the event fired",
                             chip_name(chip), sum_out[chip].line, sum_out[chip].depth,
                             sum_out[chip].event_index, sum_out[chip].frame_tag));
        sums_off[chip]++;
      end
    end
  end

  // DMA FIFO writes of each chip
  typedef struct {
    longint cycle;
    int depth;
  } fifo_write_t;

  fifo_write_t writes[Chips][$];

  always @(posedge clk) begin
    for (int chip = 0; chip < Chips; chip++)
      if (rst_n[chip] && fifo_write[chip] === 1'b1)
        writes[chip].push_back('{cycle: longint'(cycle), depth: int'(fifo_depth[chip])});
  end

  initial begin
    trig_in = 1'b0;
    secondary_rst_n = 1'b1;
  end

  // run plan and programmed state
  string variant = "";
  string case_dir;
  bit have_case = 1'b0;
  int lag_ps = DefaultLagPs;
  int entry_shift = 1;
  int unsigned frame_cycles = CyclesPerFrame;
  probe_setup_t setup[Chips];
  event_words_t event_table[NumEvents];
  int unsigned frame_length = 1;
  longint unsigned ring_base = DefaultRingBase;
  int unsigned ring_bytes = DefaultRingBytes;
  int unsigned state_length = 42;
  logic [1:0] pattern_states[PatternStates];
  int unsigned pattern_length = 4;
  logic [31:0] setup_pairs[Chips][$];
  logic [31:0] meta[Chips][$];
  logic [31:0] firing_words[Chips][$];
  logic [31:0] record_words[Chips][$];
  logic [31:0] pulse_words[$];
  event_words_t case_events[Chips][NumEvents];
  longint unsigned drops_expected[Chips];
  longint unsigned cascade_errors_expected[Chips];
  longint unsigned afe_errors_expected[Chips];
  longint unsigned missed_expected[Chips];
  longint unsigned firings_checked = 0;

  // slot valid bits and GROUP_INVALID of each chip, and what the next RTB firing does there
  typedef enum int {
    RtbRun,
    RtbAbortLate,
    RtbAbortEarly,
    RtbRefused
  } rtb_outcome_e;

  logic [RtbSlots-1:0] rtb_valid[Chips];
  bit group_invalid_expected[Chips];
  rtb_outcome_e rtb_outcome[Chips];
  bit rtb_complete[Chips];

  // chip access through each chip's queue of register accesses
  task automatic apb_access(int chip, bit write, logic [ApbAddrW-1:0] addr, logic [31:0] data,
                            output logic [31:0] rdata, output logic err,
                            output longint unsigned done_edge, input longint unsigned start_edge = 0);
    int unsigned ticket;
    if (chip == Primary) begin
      u_primary.apb_requests.push_back('{write: write, addr: addr, data: data, start_edge: start_edge});
      u_primary.apb_requested++;
      ticket = u_primary.apb_requested;
      wait (u_primary.apb_served == ticket);
      {rdata, err, done_edge} = {u_primary.apb_replies[0].data, u_primary.apb_replies[0].err,
                                 u_primary.apb_replies[0].done_edge};
      void'(u_primary.apb_replies.pop_front());
    end else begin
      u_secondary.apb_requests.push_back('{write: write, addr: addr, data: data, start_edge: start_edge});
      u_secondary.apb_requested++;
      ticket = u_secondary.apb_requested;
      wait (u_secondary.apb_served == ticket);
      {rdata, err, done_edge} = {u_secondary.apb_replies[0].data, u_secondary.apb_replies[0].err,
                                 u_secondary.apb_replies[0].done_edge};
      void'(u_secondary.apb_replies.pop_front());
    end
  endtask

  task automatic direct_write(int chip, logic [ApbAddrW-1:0] addr, logic [31:0] data);
    logic [31:0] unused_rdata;
    logic err;
    longint unsigned done_edge;
    apb_access(chip, 1'b1, addr, data, unused_rdata, err, done_edge);
    if (err !== 1'b0)
      dv_error($sformatf("%s: write 0x%04h = 0x%08h answered PSLVERR", chip_name(chip), addr, data));
  endtask

  task automatic direct_read(int chip, logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic err;
    longint unsigned done_edge;
    apb_access(chip, 1'b0, addr, '0, data, err, done_edge);
    if (err !== 1'b0) dv_error($sformatf("%s: read 0x%04h answered PSLVERR", chip_name(chip), addr));
  endtask

  task automatic direct_expect(int chip, logic [ApbAddrW-1:0] addr, logic [31:0] expected,
                               logic [31:0] mask);
    logic [31:0] data;
    direct_read(chip, addr, data);
    if (((data ^ expected) & mask) != 0)
      dv_error($sformatf("%s: read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", chip_name(chip),
                         addr, data, expected, mask));
  endtask

  task automatic seq_event(int chip, int unsigned index, event_words_t words);
    for (int k = 0; k < EventWords; k++) write_reg(chip, event_addr(index, k), words[k]);
  endtask

  task automatic replay_setup(int chip);
    for (int k = 0; k + 1 < setup_pairs[chip].size(); k += 2)
      write_reg(chip, setup_pairs[chip][k][ApbAddrW-1:0], setup_pairs[chip][k+1]);
  endtask

  // a write whose completing edge is planned
  task automatic write_at(int chip, logic [ApbAddrW-1:0] addr, logic [31:0] data,
                          longint unsigned done_edge, string what);
    logic err;
    logic [31:0] unused_rdata;
    longint unsigned done;
    apb_access(chip, 1'b1, addr, data, unused_rdata, err, done, done_edge - 2);
    if (err !== 1'b0) dv_error($sformatf("%s: PSLVERR", what));
    if (done != done_edge)
      dv_error($sformatf("%s: write done at edge %0d, planned %0d", what, done, done_edge));
  endtask

  // software trigger on the primary, returns the edge that completed the CMD write
  task automatic soft_trigger(output longint unsigned done_edge, input longint unsigned start_edge = 0);
    logic err;
    logic [31:0] unused_rdata;
    apb_access(Primary, 1'b1, RegCmd, CmdSoftTrigger, unused_rdata, err, done_edge, start_edge);
    if (err !== 1'b0) dv_error("soft trigger: PSLVERR");
  endtask

  // software trigger whose CMD write completes so that the first pulse falls on first_pulse
  task automatic trigger_for_pulse(longint unsigned first_pulse);
    longint unsigned done_edge;
    soft_trigger(done_edge, first_pulse - SoftTriggerToPulse - 2);
    if (done_edge != first_pulse - SoftTriggerToPulse)
      dv_error($sformatf("CMD write done at edge %0d, planned %0d", done_edge,
                         first_pulse - SoftTriggerToPulse));
  endtask

  // waits for the swap of a commit and clears COMMIT_DONE
  task automatic wait_commit(int chip);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      direct_read(chip, RegStatus, status);
      polls++;
    end while (status[StatusCommitPending] && polls < 25000);
    if (status[StatusCommitPending]) dv_error($sformatf("%s: commit still pending", chip_name(chip)));
    direct_write(chip, RegIntStatus, 32'(1) << IntCommitDone);
  endtask

  task automatic stop_and_wait(int chip);
    logic [31:0] status;
    int polls;
    write_reg(chip, RegCmd, CmdStop);
    polls = 0;
    do begin
      read_reg(chip, RegStatus, status);
      polls++;
    end while (status[StatusRunning] && polls < 25000);
    if (status[StatusRunning]) dv_error($sformatf("%s: still running after STOP", chip_name(chip)));
  endtask

  function automatic string chip_name(int chip);
    return chip == Primary ? "primary" : "secondary";
  endfunction

  function automatic longint unsigned last_sample_edge(int chip);
    return chip == Primary ? u_primary.u_afe.last_sample_edge() : u_secondary.u_afe.last_sample_edge();
  endfunction

  // frame that a chip's steady AFE clock samples just before a later core edge
  function automatic longint unsigned frame_at_edge(int chip, longint unsigned core_edge);
    longint unsigned last_edge;
    last_edge = last_sample_edge(chip);
    return (chip == Primary ? u_primary.u_afe.sampled_frame[last_edge] :
            u_secondary.u_afe.sampled_frame[last_edge]) + (core_edge - last_edge) / 64'(frame_cycles);
  endfunction

  function automatic void align_frames(longint unsigned data_origin);
    u_primary.u_afe.frame_origin = frame_at_edge(Primary, data_origin);
    u_secondary.u_afe.frame_origin =
        frame_at_edge(Secondary, longint'(data_origin) + longint'(entry_shift));
  endfunction

  // the next core edge just after a primary frame sampling edge, past a margin
  function automatic longint unsigned next_origin(longint unsigned margin = PlanMargin);
    longint unsigned last_edge;
    last_edge = last_sample_edge(Primary);
    return last_edge + 64'(frame_cycles) * ((cycle + margin - last_edge) / 64'(frame_cycles) + 1);
  endfunction

  // a primary frame-grid origin at most one frame before T - 2, once T has passed
  function automatic longint unsigned grid_origin(longint unsigned first_pulse);
    longint unsigned last_edge;
    last_edge = last_sample_edge(Primary);
    return last_edge - 64'(frame_cycles) * ((last_edge + 2 - first_pulse) / 64'(frame_cycles) + 1);
  endfunction

  // geometry of the 256-element probe, elements 128 chip to 128 chip + 127 on each chip
  function automatic void probe_setup();
    for (int chip = 0; chip < Chips; chip++) begin
      setup[chip] = default_setup();
      for (int e = 0; e < NumChannels; e++)
        setup[chip].elem_x[e] = mm_units((real'(NumChannels * chip + e) -
                                          real'(Chips * NumChannels - 1) / 2.0) * 0.3);
      for (int k = 0; k < WindowTaps; k++) setup[chip].window[0][k] = hann_tap(k);
    end
  endfunction

  // focused event on the axis of the whole probe, d_0 placed for either chip's channels
  function automatic event_words_t cascade_event(int lines, bit dec4, real end_mm, int angle,
                                                 int firings = 1, int compound = 0);
    focused_event_t ev;
    window_fit_t fit;
    event_words_t words;
    real reference_mm;
    int first_sample;
    ev = '{focus_x_mm: 0.0, focus_z_mm: 40.0, lines: lines, line_step_mm: 0.3, dec4: dec4,
           ch128: 1'b1, start_mm: 2.0, end_mm: end_mm, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: NumChannels - 1, pattern: 0, window: 0, shift: 2,
           angle: angle, firings: firings, directivity_cos: 0.0};
    words = encode_focused(setup[Primary], ev, fit);
    words[EvCtrl][10:9] = 2'(compound);
    words[EvCtrl][27] = 1'b1;
    reference_mm = 0.0;
    for (int chip = 0; chip < Chips; chip++)
    for (int e = 0; e < NumChannels; e++)
      if (hypot(real'(setup[chip].elem_x[e]) / MmUnits, 40.0) > reference_mm)
        reference_mm = hypot(real'(setup[chip].elem_x[e]) / MmUnits, 40.0);
    words[EvTxRef] = mm_units(reference_mm);

    // the secondary's tc lies up to 4 cycles either side of the primary's range
    first_sample = 0;
    for (int chip = 0; chip < Chips; chip++) begin
      fit = fit_window(setup[chip], words, -6, 12);
      if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");
      if (fit.first_sample > first_sample) first_sample = fit.first_sample;
    end
    words[EvTiming][15:0] = 16'(first_sample);
    return words;
  endfunction

  task automatic load_body(int chip, int unsigned role, int unsigned source);
    logic [1:0] states[$];
    for (int e = 0; e < NumChannels; e++) begin
      direct_write(chip, element_addr(e, 0), setup[chip].elem_x[e]);
      direct_write(chip, element_addr(e, 1), setup[chip].elem_z[e]);
      direct_write(chip, element_addr(e, 2), normal_word(setup[chip].normal_x[e], setup[chip].normal_z[e]));
    end
    for (int k = 0; k < WindowTaps; k++) direct_write(chip, window_addr(0, k), setup[chip].window[0][k]);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseNegative, rkb_pkg::PulsePositive,
               rkb_pkg::PulseNegative, rkb_pkg::PulseEnd};
    for (int s = 0; s < states.size(); s++) direct_write(chip, pattern_addr(0, s), {30'd0, states[s]});
    direct_write(chip, RegStateLength, state_length);
    direct_write(chip, RegProbeEnd0X, setup[Primary].elem_x[0]);
    direct_write(chip, RegProbeEnd1X, setup[Secondary].elem_x[NumChannels-1]);
    for (int n = 0; n < int'(frame_length); n++)
    for (int k = 0; k < EventWords; k++) direct_write(chip, event_addr(n, k), event_table[n][k]);
    direct_write(chip, RegFrameLen, frame_length);
    direct_write(chip, RegRingBaseLo, ring_base[31:0] & 32'hFFFF_F000);
    direct_write(chip, RegRingBaseHi, {24'd0, ring_base[39:32]});
    direct_write(chip, RegRingSize, ring_bytes);
    direct_write(chip, RegRingRead, 0);
    direct_write(chip, RegCtrl, {28'd0, 2'(role), 2'(source)});
  endtask

  // the secondary's bank swaps on the primary's commit message
  task automatic commit_arm_body(bit arm_secondary, bit write_commit);
    logic [31:0] length;
    int polls;
    if (write_commit) direct_write(Primary, RegCmd, CmdCommit);
    wait_commit(Primary);
    polls = 0;
    do begin
      direct_read(Secondary, RegFrameLenActive, length);
      polls++;
    end while (length[8:0] != 9'(frame_length) && polls < 100);
    if (length[8:0] != 9'(frame_length))
      dv_error($sformatf("secondary FRAME_LEN_ACTIVE %0d after the primary's commit", length));
    direct_expect(Secondary, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
    direct_write(Secondary, RegIntStatus, 32'(1) << IntCommitDone);
    if (arm_secondary) direct_write(Secondary, RegCmd, CmdArm);
    direct_write(Primary, RegCmd, CmdArm);
    repeat (PrepareMaxCycles + 100) @(posedge clk);
  endtask

  // secondary first, so its shadow bank is written before the primary commits
  task automatic own_setup(int lines, bit dec4, real end_mm, int firings = 1);
    frame_length = 1;
    event_table[0] = cascade_event(lines, dec4, end_mm, 32'h0123, firings);
    pattern_length = 4;
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();
  endtask

  // firing time from TX_REF, as a cascaded event fires on both chips
  function automatic real cascade_firing_real(int chip, event_words_t words, int channel);
    real shift;
    shift = real'(SpuCycles) * (geo_spu(int'(words[EvTxRef]), setup[chip].sound_scale) -
                                   tx_reference(setup[chip], words));
    return firing_time_real(setup[chip], words, channel) + (words[EvCtrl][1:0] == 2'd0 ? shift : -shift);
  endfunction

  // first change of each channel at the firing time of its element
  task automatic check_pulser(int chip, longint unsigned first_pulse, int event_index,
                              bit from_case);
    channel_int_t expected;
    event_words_t words;
    longint first_change;
    real exact;
    real fraction;
    int mismatches;
    mismatches = 0;
    words = from_case ? case_events[chip][event_index] : event_table[event_index];
    if (from_case) begin
      for (int c = 0; c < NumChannels; c++)
        expected[c] = firing_words[chip][NumChannels*event_index+c] == 32'hFFFF_FFFF ? -1 :
            int'(firing_words[chip][NumChannels*event_index+c]);
    end else begin
      expected = firing_times(setup[chip], event_table[event_index]);
      for (int c = 0; c < NumChannels; c++) begin
        if (expected[c] < 0 || !event_table[event_index][EvCtrl][27]) continue;
        expected[c] = held_firing_time(cascade_firing_real(chip, event_table[event_index], c));
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      first_change = chip == Primary ?
          (u_primary.u_pulser.changes[c].size() != 0 ? longint'(u_primary.u_pulser.changes[c][0].cycle) : -1) :
          (u_secondary.u_pulser.changes[c].size() != 0 ? longint'(u_secondary.u_pulser.changes[c][0].cycle) : -1);
      if (expected[c] < 0) begin
        if (first_change >= 0) mismatches++;
        continue;
      end
      if (first_change - longint'(first_pulse) == longint'(expected[c])) continue;
      if (first_change < 0) begin
        if (mismatches < 4)
          dv_error($sformatf("%s channel %0d: no pulse, expected at T + %0d", chip_name(chip), c,
                             expected[c]));
        mismatches++;
        continue;
      end
      exact = words[EvCtrl][27] ? cascade_firing_real(chip, words, c) :
          firing_time_real(setup[chip], words, c);
      fraction = exact - $floor(exact);
      if (fraction > 0.5 - TieWindow && fraction < 0.5 + TieWindow &&
          (first_change - longint'(first_pulse) == longint'($floor(exact)) ||
           first_change - longint'(first_pulse) == longint'($floor(exact)) + 1))
        continue;
      if (mismatches < 4)
        dv_error($sformatf("%s channel %0d: first pulse at T + %0d, expected T + %0d", chip_name(chip),
                           c, first_change - longint'(first_pulse), expected[c]));
      mismatches++;
    end
    if (mismatches != 0)
      dv_error($sformatf("%s: %0d channels off their firing time", chip_name(chip), mismatches));
  endtask

  function automatic int trig_count(int chip);
    return chip == Primary ? u_primary.u_pulser.trig_cycles.size() : u_secondary.u_pulser.trig_cycles.size();
  endfunction

  function automatic longint trig_first(int chip);
    if (trig_count(chip) == 0) return -1;
    return chip == Primary ? u_primary.u_pulser.trig_cycles[0] : u_secondary.u_pulser.trig_cycles[0];
  endfunction

  function automatic void clear_pulsers();
    u_primary.u_pulser.clear();
    u_secondary.u_pulser.clear();
  endfunction

  // first pulses: trig_o of the chips that fire, in cycle T
  function automatic void check_first_pulses(longint unsigned first_pulse, bit [Chips-1:0] fires);
    for (int chip = 0; chip < Chips; chip++) begin
      if (fires[chip] && (trig_count(chip) != 1 || trig_first(chip) != longint'(first_pulse)))
        dv_error($sformatf("%s: trig_o %0d times, first in cycle %0d, first pulse due in cycle %0d",
                           chip_name(chip), trig_count(chip), trig_first(chip), first_pulse));
      if (!fires[chip] && trig_count(chip) != 0)
        dv_error($sformatf("%s: trig_o in cycle %0d, the chip must not fire", chip_name(chip),
                           trig_first(chip)));
    end
  endfunction

  // later entry of frame n of a firing on either chip: the primary's frames from the first
  // entry after T, the secondary's from its entry within 4 cycles of that one; the partner
  // model stands at a fixed skew from the primary's frames, and only the primary hears it
  function automatic bit pair_entries(int chip, longint unsigned first_pulse, int frames,
                                      int model_skew, ref longint later[$]);
    bit with_model;
    int p0;
    int s0;
    later.delete();
    with_model = use_model && chip == Primary;
    p0 = -1;
    foreach (u_primary.entries[k]) begin
      if (u_primary.entries[k] > longint'(first_pulse)) begin
        p0 = k;
        break;
      end
    end
    if (p0 < 0) return 1'b0;
    s0 = -1;
    if (!with_model) begin
      foreach (u_secondary.entries[k]) begin
        if (u_secondary.entries[k] >= u_primary.entries[p0] - PairWindow &&
            u_secondary.entries[k] <= u_primary.entries[p0] + PairWindow) begin
          s0 = k;
          break;
        end
      end
      if (s0 < 0) return 1'b0;
    end
    for (int n = 0; n < frames; n++) begin
      if (p0 + n >= u_primary.entries.size()) break;
      if (with_model) begin
        later.push_back(u_primary.entries[p0+n] + (model_skew > 0 ? longint'(model_skew) : 0));
      end else begin
        if (s0 + n >= u_secondary.entries.size()) break;
        later.push_back(u_primary.entries[p0+n] > u_secondary.entries[s0+n] ?
                        u_primary.entries[p0+n] : u_secondary.entries[s0+n]);
      end
    end
    return 1'b1;
  endfunction

  longint latency_min = 0;
  longint latency_max = 0;
  longint unsigned latency_samples = 0;

  // latency of every DMA FIFO write of one chip's firing from the later of the two entries
  function automatic void check_latency(int chip, longint unsigned first_pulse, longint unsigned until_cycle,
                                        event_words_t words, bit complete, int model_skew = 0);
    longint later[$];
    int dec;
    int first_sample;
    int count;
    int next_depth;
    int frame;
    longint latency;
    int errors;
    dec = ev_dec(words);
    first_sample = ev_first_sample(words);
    count = ev_count(words);
    if (!pair_entries(chip, first_pulse, dec * (first_sample + count), model_skew, later)) begin
      dv_error($sformatf("%s: no frame pair for the firing at cycle %0d", chip_name(chip), first_pulse));
      return;
    end
    next_depth = 0;
    errors = 0;
    foreach (writes[chip][k]) begin
      if (writes[chip][k].cycle <= longint'(first_pulse) || writes[chip][k].cycle >= longint'(until_cycle))
        continue;
      if (writes[chip][k].depth != next_depth && errors++ < 4)
        dv_error($sformatf("%s: fifo write of sample %0d follows sample %0d", chip_name(chip),
                           writes[chip][k].depth, next_depth - 1));
      next_depth = writes[chip][k].depth + 1;
      frame = dec * (first_sample + writes[chip][k].depth) + dec - 1;
      if (frame >= later.size()) begin
        if (errors++ < 4)
          dv_error($sformatf("%s: sample %0d written in cycle %0d before frame %0d entered",
                             chip_name(chip), writes[chip][k].depth, writes[chip][k].cycle, frame));
        continue;
      end
      latency = writes[chip][k].cycle - later[frame];
      if (latency_samples == 0 || latency < latency_min) latency_min = latency;
      if (latency_samples == 0 || latency > latency_max) latency_max = latency;
      latency_samples++;
      if (latency != longint'(FrameToFifoCycles) && errors++ < 4)
        dv_error($sformatf("%s: sample %0d latency %0d cycles from the later frame, expected %0d",
                           chip_name(chip), writes[chip][k].depth, latency, FrameToFifoCycles));
    end
    if (complete && next_depth != count)
      dv_error($sformatf("%s: firing at cycle %0d wrote %0d of %0d samples", chip_name(chip),
                         first_pulse, next_depth, count));
  endfunction

  function automatic int unsigned firing_bytes(event_words_t words);
    return ev_lines(words) * RecordAlignBytes * record_units(ev_count(words));
  endfunction

  function automatic void expect_records(int chip, int event_index, int firing, event_words_t words,
                                         longint frame);
    int flags;
    flags = chip == Primary ? FlagCascadeSum : 0;
    if (words[EvCtrl][10:9] == 2'(CompoundLast)) flags |= FlagCompounded;
    if (words[EvCtrl][28]) flags |= 2;
    for (int l = 0; l < ev_lines(words); l++) begin
      if (chip == Primary)
        u_primary_ring.expect_record(event_index, l, firing, flags, frame,
                                       int'($signed(words[EvAngle][15:0])), ev_count(words),
                                       ev_first_sample(words));
      else
        u_secondary_ring.expect_record(event_index, l, firing, flags, frame,
                                         int'($signed(words[EvAngle][15:0])), ev_count(words),
                                         ev_first_sample(words));
    end
  endfunction

  // waits until RING_WRITE of each chip reaches its target or the cycle limit passes
  task automatic wait_rings(int unsigned target[Chips], longint unsigned limit,
                            output logic [31:0] ring_write[Chips]);
    bit done;
    longint unsigned deadline;
    deadline = cycle + limit;
    do begin
      repeat (PollCycles) @(posedge clk);
      done = 1'b1;
      for (int chip = 0; chip < Chips; chip++) begin
        if (!live_chips[chip]) continue;
        direct_read(chip, RegRingWrite, ring_write[chip]);
        if (ring_write[chip] != target[chip] % ring_bytes) done = 1'b0;
      end
    end while (!done && cycle < deadline);
    for (int chip = 0; chip < Chips; chip++)
      if (live_chips[chip] && ring_write[chip] != target[chip] % ring_bytes)
        dv_error($sformatf("%s: RING_WRITE 0x%0h, expected 0x%0h", chip_name(chip), ring_write[chip],
                           target[chip] % ring_bytes));
  endtask

  function automatic int unsigned check_ring(int chip, logic [31:0] ring_write);
    return chip == Primary ? u_primary_ring.check_until(ring_write) :
        u_secondary_ring.check_until(ring_write);
  endfunction

  function automatic int unsigned read_offset(int chip);
    return chip == Primary ? u_primary_ring.read_offset : u_secondary_ring.read_offset;
  endfunction

  // cycles from the first pulse to the drain of a firing, with room for the secondary's lag
  function automatic longint unsigned firing_cycles(event_words_t words);
    return 64'(frame_cycles) * 64'(ev_dec(words) * (ev_first_sample(words) + ev_count(words))) +
        64'(frame_cycles) + 64'(SlotLaunchCycles) + 64'(FiringDrainCycles) + 16;
  endfunction

  // planned entry of the primary's frame n, from the data origin and the first pulse
  function automatic longint unsigned planned_entry(longint unsigned data_origin,
                                                    longint unsigned first_pulse, int n);
    longint unsigned sample0;
    sample0 = data_origin + 2 + 64'(frame_cycles) * ((first_pulse - data_origin - 2) / 64'(frame_cycles) + 1);
    return sample0 + 64'(frame_cycles) * 64'(n);
  endfunction

  // the frame boundary of a one-firing frame: launch of its last slot
  function automatic longint unsigned planned_boundary(longint unsigned data_origin,
                                                       longint unsigned first_pulse,
                                                       event_words_t words);
    int last_frame;
    last_frame = ev_dec(words) * (ev_first_sample(words) + ev_count(words) - 1) + ev_dec(words) - 1;
    return planned_entry(data_origin, first_pulse, last_frame) +
        64'(entry_shift > 0 ? entry_shift : 0) + 64'(SlotLaunchCycles);
  endfunction

  // chips whose registers and rings are checked: out of reset and configured
  bit [Chips-1:0] live_chips = 2'b11;

  // a run whose every firing is a planned abort measures no latency
  bit records_planned = 1'b0;

  // one firing with its first pulse gap cycles before the primary's sample 0; pulses says
  // which chips must fire, records which must write the event's records
  task automatic fire_body(int gap, bit [Chips-1:0] pulses, bit [Chips-1:0] records,
                           int event_index, int firing_index, int model_skew, bit wait_done);
    longint unsigned data_origin;
    longint unsigned first_pulse;
    logic [31:0] frame_count;

    data_origin = next_origin();
    align_frames(data_origin);
    first_pulse = data_origin + 64'(2 + int'(frame_cycles) - gap);
    last_origin = data_origin;
    last_pulse = first_pulse;
    clear_pulsers();
    for (int chip = 0; chip < Chips; chip++) begin
      ring_target[chip] = read_offset(chip);
      if (ev_rtb(event_table[event_index])) begin
        direct_read(chip, RegFrameCount, frame_count);
        ring_target[chip] += rtb_expect(chip, event_index, firing_index, longint'(frame_count));
        continue;
      end
      if (!records[chip] || !writes_records(event_table[event_index])) continue;
      records_planned = 1'b1;
      direct_read(chip, RegFrameCount, frame_count);
      expect_records(chip, event_index, firing_index, event_table[event_index],
                     longint'(frame_count));
      ring_target[chip] += firing_bytes(event_table[event_index]);
    end
    if (cycle + 70 > first_pulse - SoftTriggerToPulse)
      dv_error("plan: no room for the trigger before the first pulse");
    trigger_for_pulse(first_pulse);
    if (wait_done) finish_body(first_pulse, pulses, records, model_skew, 1'b0, event_index);
  endtask

  longint unsigned last_origin = 0;
  longint unsigned last_pulse = 0;
  int unsigned ring_target[Chips];

  function automatic bit writes_records(event_words_t words);
    return record_lines(words) != 0;
  endfunction

  // records, drops and slot valid bits of one chip's firing of an RTB event, from the
  // outcome planned for it; returns the ring bytes of its records
  function automatic int unsigned rtb_expect(int chip, int event_index, int firing, longint frame);
    event_words_t words;
    rtb_firing_t plan;
    int unsigned bytes;
    int flags;
    words = event_table[event_index];
    bytes = 0;
    rtb_complete[chip] = 1'b0;
    case (rtb_outcome[chip])
      RtbRun: begin
        plan = rtb_first_slot(words, rtb_valid[chip]);
        for (int l = 0; l < plan.record_lines; l++) begin
          if (plan.dropped[l]) continue;
          flags = plan.flags[l] | (chip == Primary ? FlagCascadeSum : 0);
          if (chip == Primary)
            u_primary_ring.expect_record(event_index, plan.image_line[l], firing, flags, frame,
                                         int'($signed(words[EvAngle][15:0])), ev_count(words),
                                         ev_first_sample(words));
          else
            u_secondary_ring.expect_record(event_index, plan.image_line[l], firing, flags, frame,
                                           int'($signed(words[EvAngle][15:0])), ev_count(words),
                                           ev_first_sample(words));
          bytes += RecordAlignBytes * record_units(ev_count(words));
        end
        rtb_complete[chip] = bytes != 0;
        drops_expected[chip] += 64'(plan.dropped_count);
        if (plan.group_invalid) group_invalid_expected[chip] = 1'b1;
        rtb_drain(words, rtb_valid[chip]);
      end
      RtbAbortLate: begin
        plan = rtb_first_slot(words, rtb_valid[chip]);
        drops_expected[chip] += 64'(plan.record_lines);
        if (plan.group_invalid || rtb_abort_invalidates(words)) group_invalid_expected[chip] = 1'b1;
        rtb_valid[chip] = '0;
      end
      RtbAbortEarly: begin
        drops_expected[chip] += 64'(record_lines(words));
        if (rtb_abort_invalidates(words)) group_invalid_expected[chip] = 1'b1;
        rtb_valid[chip] = '0;
      end
      default: rtb_valid[chip] = '0;
    endcase
    if (bytes != 0) records_planned = 1'b1;
    return bytes;
  endfunction

  task automatic finish_body(longint unsigned first_pulse, bit [Chips-1:0] pulses,
                             bit [Chips-1:0] records, int model_skew, bit from_case, int event_index);
    logic [31:0] ring_write[Chips];
    u_clock.wait_edge(first_pulse + firing_cycles(event_table[event_index]));
    wait_rings(ring_target, 20000, ring_write);
    check_first_pulses(first_pulse, pulses);
    for (int chip = 0; chip < Chips; chip++) begin
      if (pulses[chip]) check_pulser(chip, first_pulse, event_index, from_case);
      if (records[chip])
        check_latency(chip, first_pulse, cycle, event_table[event_index],
                      ev_rtb(event_table[event_index]) ? rtb_complete[chip] :
                      writes_records(event_table[event_index]), model_skew);
      if (!live_chips[chip]) continue;
      void'(check_ring(chip, ring_write[chip]));
      direct_write(chip, RegRingRead, ring_write[chip]);
    end
    firings_checked++;
    $display("firing of event %0d at cycle %0d: pulses %b, records %b (bit 0 primary)", event_index,
             first_pulse, pulses, records);
  endtask

  // Register accesses, chip loads, commits, firings and end checks of the run plan are
  // done by one process. Verilator inlines a task at every call site, and a direct call of
  // these from every step of every variant made a single coroutine of several megabytes
  // that gcc took most of an hour to compile. Tasks called by the job process must
  // therefore use the direct register tasks, never the job ones, or the process waits on
  // itself.
  typedef enum int {
    JobFire,
    JobFinish,
    JobWrite,
    JobRead,
    JobExpect,
    JobLoad,
    JobCommitArm,
    JobCounters
  } job_kind_e;

  typedef struct {
    job_kind_e kind;
    int chip;
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int gap;
    bit [Chips-1:0] pulses;
    bit [Chips-1:0] records;
    int event_index;
    int firing_index;
    int model_skew;
    bit wait_done;
    longint unsigned first_pulse;
  } job_t;

  job_t jobs[$];
  int unsigned jobs_requested = 0;
  int unsigned jobs_done = 0;
  logic [31:0] job_data;

  initial begin
    job_t job;
    forever begin
      wait (jobs_requested != jobs_done);
      job = jobs.pop_front();
      case (job.kind)
        JobFire:
          fire_body(job.gap, job.pulses, job.records, job.event_index, job.firing_index,
                    job.model_skew, job.wait_done);
        JobFinish:
          finish_body(job.first_pulse, job.pulses, job.records, job.model_skew, 1'b0, job.event_index);
        JobWrite: direct_write(job.chip, job.addr, job.data);
        JobRead: direct_read(job.chip, job.addr, job_data);
        JobExpect: direct_expect(job.chip, job.addr, job.data, job.mask);
        JobLoad: load_body(job.chip, job.data[3:2], job.data[1:0]);
        JobCommitArm: commit_arm_body(job.data[0], job.data[1]);
        JobCounters: counters_body(job.chip);
        default: dv_error($sformatf("job of unknown kind %0d", job.kind));
      endcase
      jobs_done++;
    end
  end

  function automatic job_t new_job(job_kind_e kind, int chip = 0);
    job_t job;
    job = '{kind: kind, chip: chip, addr: '0, data: '0, mask: '1, gap: 0, pulses: '0, records: '0,
            event_index: 0, firing_index: 0, model_skew: 0, wait_done: 1'b1, first_pulse: 0};
    return job;
  endfunction

  task automatic run_job(job_t job);
    int unsigned ticket;
    jobs.push_back(job);
    jobs_requested++;
    ticket = jobs_requested;
    wait (jobs_done == ticket);
  endtask

  task automatic write_reg(int chip, logic [ApbAddrW-1:0] addr, logic [31:0] data);
    job_t job;
    job = new_job(JobWrite, chip);
    job.addr = addr;
    job.data = data;
    run_job(job);
  endtask

  task automatic read_reg(int chip, logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    job_t job;
    job = new_job(JobRead, chip);
    job.addr = addr;
    run_job(job);
    data = job_data;
  endtask

  task automatic read_expect(int chip, logic [ApbAddrW-1:0] addr, logic [31:0] expected,
                             logic [31:0] mask = 32'hFFFF_FFFF);
    job_t job;
    job = new_job(JobExpect, chip);
    job.addr = addr;
    job.data = expected;
    job.mask = mask;
    run_job(job);
  endtask

  task automatic load_chip(int chip, int unsigned role, int unsigned source);
    job_t job;
    job = new_job(JobLoad, chip);
    job.data = {28'd0, 2'(role), 2'(source)};
    run_job(job);
  endtask

  task automatic commit_and_arm(bit arm_secondary = 1'b1, bit write_commit = 1'b1);
    job_t job;
    job = new_job(JobCommitArm);
    job.data = {30'd0, write_commit, arm_secondary};
    run_job(job);
  endtask

  task automatic check_counters(int chip);
    run_job(new_job(JobCounters, chip));
  endtask

  task automatic fire(int gap, bit [Chips-1:0] pulses, bit [Chips-1:0] records,
                      int event_index = 0, int firing_index = 0, int model_skew = 0,
                      bit wait_done = 1'b1);
    job_t job;
    job = new_job(JobFire);
    job.gap = gap;
    job.pulses = pulses;
    job.records = records;
    job.event_index = event_index;
    job.firing_index = firing_index;
    job.model_skew = model_skew;
    job.wait_done = wait_done;
    run_job(job);
  endtask

  task automatic finish_firing(longint unsigned first_pulse, bit [Chips-1:0] pulses,
                               bit [Chips-1:0] records, int model_skew, bit from_case,
                               int event_index = 0);
    job_t job;
    job = new_job(JobFinish);
    job.first_pulse = first_pulse;
    job.pulses = pulses;
    job.records = records;
    job.model_skew = model_skew;
    job.event_index = event_index;
    run_job(job);
  endtask

  // counters, sequence, interrupts and status of a chip at the end of a run
  task automatic counters_body(int chip);
    logic [31:0] expected_int;
    logic [31:0] checked_int;
    direct_expect(chip, RegDropCount, 32'(drops_expected[chip]), '1);
    direct_expect(chip, RegOverflowCount, 0, '1);
    direct_expect(chip, RegMissedTrigCount, 32'(missed_expected[chip]), '1);
    direct_expect(chip, RegOutOfWindowCount, 0, '1);
    direct_expect(chip, RegAfeErrorCount, 32'(afe_errors_expected[chip]), '1);
    direct_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]), '1);
    direct_expect(chip, RegSequence, 32'(chip == Primary ? u_primary_ring.next_sequence :
                                                        u_secondary_ring.next_sequence), '1);

    checked_int = (32'(1) << IntOverflow) | (32'(1) << IntAxiError) | (32'(1) << IntAfeError) |
        (32'(1) << IntCascadeError) | (32'(1) << IntMissedTrigger) | (32'(1) << IntGroupInvalid);
    expected_int = '0;
    if (cascade_errors_expected[chip] != 0) expected_int |= 32'(1) << IntCascadeError;
    if (afe_errors_expected[chip] != 0) expected_int |= 32'(1) << IntAfeError;
    if (missed_expected[chip] != 0) expected_int |= 32'(1) << IntMissedTrigger;
    direct_expect(chip, RegIntStatus, expected_int, checked_int);

    // running, DMA not stopped, no event in flight
    direct_expect(chip, RegStatus, 32'h1, 32'h19);
  endtask

  // samples of the firing before the last one read from the ring, for the exact-output checks
  logic [31:0] reference_samples[$];

  function automatic void ring_samples(int chip, int unsigned offset, int unsigned words_count,
                                       ref logic [31:0] samples[$]);
    samples.delete();
    for (int unsigned w = 0; w < words_count; w++)
      samples.push_back(memory_read_word(chip, ring_base + 64'((offset + w * 4) % ring_bytes)));
  endfunction

  // ten trigger phases, two chips, ramp data
  task automatic run_phases();
    own_setup(2, 1'b1, 12.0);
    for (int gap = 1; gap <= int'(frame_cycles); gap++) begin
      fire(gap, 2'b11, 2'b11);
      repeat (PrepareMaxCycles) @(posedge clk);
    end
  endtask

  `include "rkb_dv_cascade_rtb.svh"
  `include "rkb_dv_cascade_variants.svh"

  // Frame A committed on both chips while they are stopped, frame B written to both shadow
  // banks, the secondary armed on frame A and the primary armed with the commit of frame B
  // offset cycles later. Both chips must run frame B from the first start, with the case's
  // records and samples.

  // end of the first part of a case setup: its first frame, and the primary's commit of it
  function automatic int first_frame_end(int chip);
    for (int k = 0; k + 1 < setup_pairs[chip].size(); k += 2) begin
      if (setup_pairs[chip][k][ApbAddrW-1:0] != RegFrameLen) continue;
      if (k + 3 < setup_pairs[chip].size() && setup_pairs[chip][k+2][ApbAddrW-1:0] == RegCmd)
        return k + 4;
      return k + 2;
    end
    return 0;
  endfunction

  function automatic bit frame_write(logic [ApbAddrW-1:0] addr);
    return (addr >= TableEventBase && addr < TableEventActiveBase) || addr == RegFrameLen ||
        addr == RegCmd;
  endfunction

  // setup pairs first to last - 1, or only their event table, FRAME_LEN and CMD writes
  task automatic replay_part(int chip, int first, int last, bit frame_only);
    for (int k = first; k + 1 < last; k += 2) begin
      if (frame_only && !frame_write(setup_pairs[chip][k][ApbAddrW-1:0])) continue;
      write_reg(chip, setup_pairs[chip][k][ApbAddrW-1:0], setup_pairs[chip][k+1]);
    end
  endtask

  // the swap of a commit written to a stopped primary, on both chips
  task automatic first_frame_swap(int unsigned length);
    logic [31:0] status;
    logic [31:0] active_length;
    int polls;
    polls = 0;
    do begin
      read_reg(Primary, RegStatus, status);
      polls++;
    end while (status[StatusCommitPending] && polls < 100);
    polls = 0;
    do begin
      read_reg(Secondary, RegFrameLenActive, active_length);
      polls++;
    end while (active_length != length && polls < 20);
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegFrameLenActive, length);
      read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
      write_reg(chip, RegIntStatus, 32'(1) << IntCommitDone);
    end
  endtask

  int unsigned exact_expected[Chips] = '{0, 0};

  // samples of the case's first records of one chip against the model, from a ring offset
  function automatic void check_case_samples(int chip, int unsigned offset, int records);
    check_case_records(chip, offset, 0, records);
  endfunction

  // entry of every firing of one frame, and the case firing of every record
  int frame_entries[$];
  int record_firing[Chips][$];

  function automatic void case_firings();
    int repeats;
    int firing;
    frame_entries.delete();
    for (int entry = 0; entry < int'(frame_length); entry++) begin
      repeats = event_table[entry][EvCtrl][18:11] == 0 ? 1 : int'(event_table[entry][EvCtrl][18:11]);
      repeat (repeats) frame_entries.push_back(entry);
    end
    for (int chip = 0; chip < Chips; chip++) begin
      record_firing[chip].delete();
      firing = -1;
      for (int r = 0; r < int'(meta[chip][4]); r++) begin
        if (record_words[chip][8*r+1] == 0) firing++;
        record_firing[chip].push_back(firing);
      end
    end
  endfunction

  // record r of the case on one chip, its frame counted from first_frame
  function automatic void expect_case_record(int chip, int r, logic [31:0] first_frame);
    longint frame;
    frame = longint'(first_frame) + record_firing[chip][r] / frame_entries.size();
    if (chip == Primary)
      u_primary_ring.expect_record(int'(record_words[chip][8*r]), int'(record_words[chip][8*r+1]),
                                   int'(record_words[chip][8*r+2]), int'(record_words[chip][8*r+3]),
                                   frame, int'($signed(record_words[chip][8*r+4][15:0])),
                                   int'(record_words[chip][8*r+5]), int'(record_words[chip][8*r+6]));
    else
      u_secondary_ring.expect_record(int'(record_words[chip][8*r]), int'(record_words[chip][8*r+1]),
                                     int'(record_words[chip][8*r+2]), int'(record_words[chip][8*r+3]),
                                     frame, int'($signed(record_words[chip][8*r+4][15:0])),
                                     int'(record_words[chip][8*r+5]), int'(record_words[chip][8*r+6]));
  endfunction

  // a register read whose first access cycle is planned, against an expected value
  task automatic read_at(int chip, logic [ApbAddrW-1:0] addr, longint unsigned access_cycle,
                         logic [31:0] expected, string what);
    logic [31:0] data;
    logic err;
    longint unsigned done_edge;
    apb_access(chip, 1'b0, addr, '0, data, err, done_edge, access_cycle - 1);
    if (err !== 1'b0 || data !== expected)
      dv_error($sformatf("%s: %s read in cycle %0d: 0x%08h, PSLVERR %0b, expected 0x%08h",
                         chip_name(chip), what, access_cycle, data, err, expected));
  endtask

  // one armed run of the first firings of the case
  task automatic armed_run(int offset, int firings);
    logic [31:0] status[Chips];
    logic [31:0] frame_start[Chips];
    logic [31:0] frame_end[Chips];
    logic [31:0] value;
    logic [31:0] active_length;
    logic [31:0] ring_write[Chips];
    localparam longint unsigned ArmReadyCycles = 1400;
    longint unsigned arm_edge;
    longint unsigned write_edge;
    longint unsigned access_cycle;
    longint unsigned swap_bound;
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned pulses[$];
    int entries[$];
    int unsigned start[Chips];
    int unsigned target[Chips];
    int records[Chips];
    int frames;
    int entry;
    int r;

    frames = firings / frame_entries.size();
    for (int chip = 0; chip < Chips; chip++) begin
      if ((chip == Primary ? u_primary_ring.expected_q.size() : u_secondary_ring.expected_q.size()) != 0)
        dv_error($sformatf("%s: %0d records of the previous run never written", chip_name(chip),
                           chip == Primary ? u_primary_ring.expected_q.size() :
                                             u_secondary_ring.expected_q.size()));
      if (chip == Primary) u_primary_ring.expected_q.delete();
      else u_secondary_ring.expected_q.delete();
      read_reg(chip, RegStatus, status[chip]);
      read_reg(chip, RegFrameCount, frame_start[chip]);
      start[chip] = read_offset(chip);
      target[chip] = start[chip];
      records[chip] = 0;
      for (r = 0; r < record_firing[chip].size() && record_firing[chip][r] < firings; r++) begin
        expect_case_record(chip, r, frame_start[chip]);
        target[chip] += RecordAlignBytes * record_words[chip][8*r+7];
        records[chip]++;
      end
    end

    // the float reference is consumed in record order, and every run repeats the same firings
    u_primary_ring.reference_index = 0;
    u_secondary_ring.reference_index = 0;

    arm_edge = cycle + 20;
    write_at(Secondary, RegCmd, CmdArm, arm_edge, "secondary ARM");
    write_edge = arm_edge + 64'(offset);
    write_at(Primary, RegCmd, CmdArm | CmdCommit, write_edge, "primary ARM|COMMIT");

    // The primary swaps 2 cycles after the access cycle and sends the commit message in the
    // next cycle, so the secondary's cycle M is 4 cycles after it. A secondary still in its
    // geometry load, or ready on event 0, swaps in M. One that may be preparing event 0
    // swaps when the preparation ends, at most 1,000 cycles after M.
    access_cycle = write_edge - 1;
    swap_bound = access_cycle + 4 + (offset >= ArmReadyCycles ? 0 : PrepareMaxCycles);
    fork
      read_at(Primary, RegFrameLenActive, access_cycle + CommitSwapCycles + 1, frame_length,
              "FRAME_LEN_ACTIVE in the first cycle after the swap");
      if (offset >= ArmReadyCycles)
        read_at(Secondary, RegFrameLenActive, swap_bound + 1, frame_length,
                "FRAME_LEN_ACTIVE in the first cycle after the swap");
    join
    u_clock.wait_edge(write_edge + 100);
    for (int chip = 0; chip < Chips; chip++) begin
      read_reg(chip, RegStatus, value);
      read_reg(chip, RegFrameLenActive, active_length);
      $display("ARM|COMMIT %0d cycles after the secondary's ARM, 100 cycles later: %s STATUS 0x%08h, FRAME_LEN_ACTIVE %0d",
               offset, chip_name(chip), value, active_length);
    end

    // the swap of frame B is due on both chips before the first trigger
    data_origin = next_origin();
    align_frames(data_origin);
    if (offset < ArmReadyCycles)
      read_at(Secondary, RegFrameLenActive, swap_bound + 1, frame_length,
              "FRAME_LEN_ACTIVE in the cycle after the latest swap");
    u_clock.wait_edge(data_origin + 64'(pulse_words[0]) - SoftTriggerToPulse - 200);
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegFrameLenActive, frame_length);
      read_expect(chip, RegStatus, (status[chip] ^ (32'(1) << StatusActiveBank)) | (32'(1) << StatusRunning),
                  (32'(1) << StatusRunning) | (32'(1) << StatusCommitPending) | (32'(1) << StatusActiveBank));
      read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
      write_reg(chip, RegIntStatus, 32'(1) << IntCommitDone);
    end

    for (int f = 0; f < firings; f++) begin
      entry = frame_entries[f%frame_entries.size()];
      first_pulse = data_origin + 64'(pulse_words[f]);
      clear_pulsers();
      trigger_for_pulse(first_pulse);

      // every pattern has ended before the next trigger clears the pulser records
      u_clock.wait_edge(first_pulse + 64'(latest_firing(entry)) + 64'(pattern_length * state_length) + 100);
      if (f + 1 < firings && cycle + 100 > data_origin + 64'(pulse_words[f+1]) - SoftTriggerToPulse)
        dv_error("plan: no room for the pulse checks before the next trigger");
      check_first_pulses(first_pulse, 2'b11);
      for (int chip = 0; chip < Chips; chip++) check_pulser(chip, first_pulse, entry, 1'b1);
      pulses.push_back(first_pulse);
      entries.push_back(entry);
    end

    u_clock.wait_edge(pulses[$] + firing_cycles(event_table[entries[$]]));
    wait_rings(target, 40000, ring_write);
    for (int chip = 0; chip < Chips; chip++) begin
      for (int k = 0; k < pulses.size(); k++)
        check_latency(chip, pulses[k], k + 1 < pulses.size() ? pulses[k+1] : cycle,
                      event_table[entries[k]], writes_records(event_table[entries[k]]));
      void'(check_ring(chip, ring_write[chip]));
      check_case_samples(chip, start[chip], records[chip]);
      write_reg(chip, RegRingRead, ring_write[chip]);
      read_reg(chip, RegFrameCount, frame_end[chip]);
      read_reg(chip, RegCascadeErrorCount, value);
      $display("ARM|COMMIT %0d cycles after the secondary's ARM: %s passed %0d frame boundaries in %0d firings, CASCADE_ERROR_COUNT %0d",
               offset, chip_name(chip), frame_end[chip] - frame_start[chip], firings, value);
      if (value != 0) dv_error($sformatf("%s: CASCADE_ERROR_COUNT %0d", chip_name(chip), value));
      read_expect(chip, RegDropCount, 0);
      if (frame_end[chip] != frame_start[chip] + 32'(frames))
        dv_error($sformatf("%s: FRAME_COUNT %0d after %0d firings from %0d, expected %0d", chip_name(chip),
                           frame_end[chip], firings, frame_start[chip], frame_start[chip] + 32'(frames)));
    end
    if (frame_end[Primary] != frame_end[Secondary])
      dv_error($sformatf("FRAME_COUNT %0d on the primary, %0d on the secondary", frame_end[Primary],
                         frame_end[Secondary]));
    firings_checked += 64'(firings);
  endtask

  task automatic run_commit_armed(int offsets[$], int firings);
    int part_end[Chips];
    int unsigned first_length;
    case_firings();
    for (int chip = 0; chip < Chips; chip++) begin
      part_end[chip] = first_frame_end(chip);
      if (part_end[chip] == 0) $fatal(1, "case: %s setup holds no first frame", chip_name(chip));
    end
    first_length = 0;
    for (int k = 0; k + 1 < part_end[Primary]; k += 2)
      if (setup_pairs[Primary][k][ApbAddrW-1:0] == RegFrameLen) first_length = setup_pairs[Primary][k+1][8:0];
    if (firings > pulse_words.size() || firings % frame_entries.size() != 0)
      $fatal(1, "case: %0d firings of %0d planned, frames of %0d", firings, pulse_words.size(),
             frame_entries.size());
    records_planned = 1'b1;

    // secondary first, so that its shadow bank is written before the primary commits
    replay_part(Secondary, 0, part_end[Secondary], 1'b0);
    replay_part(Primary, 0, part_end[Primary], 1'b0);
    first_frame_swap(first_length);
    replay_part(Secondary, part_end[Secondary], setup_pairs[Secondary].size(), 1'b0);
    replay_part(Primary, part_end[Primary], setup_pairs[Primary].size(), 1'b0);

    foreach (offsets[run]) begin
      if (run != 0) begin
        stop_and_wait(Primary);
        stop_and_wait(Secondary);
        replay_part(Secondary, 0, part_end[Secondary], 1'b1);
        replay_part(Primary, 0, part_end[Primary], 1'b1);
        first_frame_swap(first_length);
        replay_part(Secondary, part_end[Secondary], setup_pairs[Secondary].size(), 1'b1);
        replay_part(Primary, part_end[Primary], setup_pairs[Primary].size(), 1'b1);
      end
      armed_run(offsets[run], firings);
    end

    for (int chip = 0; chip < Chips; chip++) begin
      check_newest_taps(chip);
      if (chip == Primary) u_primary_ring.report_exact(chip_name(chip), exact_expected[chip]);
      else u_secondary_ring.report_exact(chip_name(chip), exact_expected[chip]);
    end
  endtask

  // The secondary's core reset for a few cycles between two rising edges of its AFE clock,
  // before a firing's first pulse, in its receive window or while the DMA writes its
  // records; a write in the first cycle out of reset, the reset values, and the pair in
  // step again after the reload.
  typedef enum int {
    ResetBeforePulse,
    ResetInWindow,
    ResetInDma
  } short_reset_e;

  // reset from the first secondary sampling edge at or after edge earliest, released before
  // the next one; returns the first cycle out of reset
  task automatic short_secondary_reset(longint unsigned earliest, int width,
                                       output longint unsigned exit_cycle,
                                       output int unsigned outstanding);
    longint unsigned last_edge;
    longint unsigned edge_number;
    longint saved[$];
    if (width + 2 > int'(frame_cycles)) dv_error("plan: reset reaches the next AFE edge");
    last_edge = last_sample_edge(Secondary);
    if (earliest <= cycle + 2 || last_edge > earliest) dv_error("plan: reset planned too late");
    edge_number = last_edge + 64'(frame_cycles) * ((earliest - last_edge + 64'(frame_cycles) - 1) / 64'(frame_cycles));
    u_clock.wait_edge(edge_number);
    if (!u_secondary.u_afe.sampled_frame.exists(edge_number))
      dv_error($sformatf("plan: no secondary AFE edge just before core edge %0d", edge_number));

    // the entries are kept for the pairing of the firing under way
    @(negedge clk);
    saved = u_secondary.entries;
    outstanding = u_secondary_mem.outstanding;
    u_secondary.entry_check = 1'b0;
    secondary_rst_n = 1'b0;
    repeat (width) @(posedge clk);
    @(negedge clk);
    secondary_rst_n = 1'b1;
    exit_cycle = cycle + 2;
    u_secondary.entries = saved;
    $display("secondary core reset from cycle %0d to %0d, AFE edge in cycle %0d, out of reset in cycle %0d",
             edge_number, cycle, edge_number - 1, exit_cycle);
  endtask

  // a register write whose setup phase is the first cycle out of reset
  task automatic first_cycle_write(longint unsigned exit_cycle);
    logic [31:0] unused_rdata;
    logic err;
    longint unsigned done_edge;
    apb_access(Secondary, 1'b1, RegIntEnable, 32'h0000_0300, unused_rdata, err, done_edge, exit_cycle);
    if (err !== 1'b0 || done_edge != exit_cycle + 2)
      dv_error($sformatf("secondary: INT_ENABLE write with setup in cycle %0d: PSLVERR %0b, done at edge %0d",
                         exit_cycle, err, done_edge));
  endtask

  task automatic run_short_reset();
    localparam int Firings = 3;
    localparam int ResponseCycles = 300;
    short_reset_e where[$];
    int widths[$];
    bit [Chips-1:0] pulses;
    bit [Chips-1:0] records;
    longint unsigned earliest;
    longint unsigned exit_cycle;
    int unsigned outstanding;
    int firing;
    event_words_t words;
    where = '{ResetBeforePulse, ResetInWindow, ResetInDma};
    widths = '{3, 8, 5};

    // write responses held back on the secondary, so its DMA is still busy after the drain
    u_secondary_mem.latency_min = ResponseCycles;
    u_secondary_mem.latency_max = ResponseCycles;
    own_setup(1, 1'b1, 10.0, Firings);
    words = event_table[0];
    fire(2, 2'b11, 2'b11, 0, 0);
    repeat (PrepareMaxCycles) @(posedge clk);
    firing = 1;

    foreach (where[k]) begin
      pulses = where[k] == ResetBeforePulse ? 2'b01 : 2'b11;
      records = where[k] == ResetInDma ? 2'b01 : 2'b00;
      fire(3 + 2 * k, pulses, records, 0, firing, 0, 1'b0);
      case (where[k])
        ResetBeforePulse: earliest = last_pulse - 45;
        ResetInWindow:
          earliest = planned_entry(last_origin, last_pulse,
                                   ev_dec(words) * ev_first_sample(words) + ev_count(words));
        default: earliest = planned_boundary(last_origin, last_pulse, words) + 90;
      endcase
      short_secondary_reset(earliest, widths[k], exit_cycle, outstanding);
      live_chips = 2'b01;
      first_cycle_write(exit_cycle);
      if (where[k] == ResetInDma) begin
        $display("secondary reset with %0d write bursts outstanding", outstanding);
        if (outstanding == 0) dv_error("plan: the secondary's DMA is idle at the reset");
      end
      finish_firing(last_pulse, pulses, records, 0, 1'b0);
      if (where[k] != ResetInDma) begin
        drops_expected[Primary] += 64'(ev_lines(words));
        cascade_errors_expected[Primary]++;
      end
      read_expect(Primary, RegCascadeErrorCount, 32'(cascade_errors_expected[Primary]));
      read_expect(Primary, RegDropCount, 32'(drops_expected[Primary]));

      // stopped, with reset values
      read_expect(Secondary, RegIntEnable, 32'h0000_0300);
      write_reg(Secondary, RegIntEnable, 0);
      read_expect(Secondary, RegId, BlockId);
      read_expect(Secondary, RegStatus, 0);
      read_expect(Secondary, RegCtrl, 0);
      read_expect(Secondary, RegFrameLen, 0);
      read_expect(Secondary, RegFrameLenActive, 0);
      read_expect(Secondary, RegFrameCount, 0);
      read_expect(Secondary, RegSequence, 0);
      read_expect(Secondary, RegRingSize, 0);
      read_expect(Secondary, RegRingWrite, 0);
      read_expect(Secondary, RegDropCount, 0);
      read_expect(Secondary, RegCascadeErrorCount, 0);
      read_expect(Secondary, RegMissedTrigCount, 0);
      read_expect(Secondary, RegIntStatus, 0);
      read_expect(Secondary, element_addr(0, 0), 0);

      // reload and arm as firmware does, then a whole frame on both chips
      memory_clear_id(Secondary);
      u_secondary_ring.configure(ring_base, ring_bytes);
      u_secondary_ring.next_sequence = 0;
      drops_expected[Secondary] = 0;
      cascade_errors_expected[Secondary] = 0;
      missed_expected[Secondary] = 0;
      live_chips = 2'b11;
      load_chip(Secondary, RoleSecondary, TriggerNone);
      u_secondary.entry_check = 1'b1;
      stop_and_wait(Primary);
      seq_event(Primary, 0, words);
      write_reg(Primary, RegFrameLen, frame_length);
      commit_and_arm();
      for (int f = 0; f < Firings; f++) begin
        fire(1 + 3 * f, 2'b11, 2'b11, 0, f);
        repeat (PrepareMaxCycles) @(posedge clk);
      end
      firing = 0;
    end
  endtask

  // Both chips run frame A in step and are left in its middle, the primary is stopped alone,
  // frame B goes to both shadow banks and the primary is armed with its commit. The
  // secondary, which holds the commit message, refuses the first start, so that the firing
  // is lost on both chips, and both must run frame B in step from the second firing on.

  // event table and frame length as the primary's setup writes before pair last leave them
  function automatic void table_from_setup(int last);
    logic [ApbAddrW-1:0] addr;
    int index;
    for (int n = 0; n < NumEvents; n++)
    for (int k = 0; k < EventWords; k++) event_table[n][k] = '0;
    for (int k = 0; k + 1 < last; k += 2) begin
      addr = setup_pairs[Primary][k][ApbAddrW-1:0];
      if (addr >= TableEventBase && addr < TableEventActiveBase) begin
        index = (int'(addr) - int'(TableEventBase)) / 4;
        event_table[index/EventWords][index%EventWords] = setup_pairs[Primary][k+1];
      end
      if (addr == RegFrameLen) frame_length = 32'(setup_pairs[Primary][k+1][8:0]);
    end
  endfunction

  // samples of one chip's case records first to last - 1 against the model, from a ring offset
  function automatic void check_case_records(int chip, int unsigned offset, int first, int last);
    logic [31:0] predicted[$];
    logic [31:0] tolerance[$];
    logic [31:0] seen[2];
    int unsigned base;
    int unsigned count;
    int unsigned index;
    if (read_hex_words(chip_file(chip, "quantized.hex"), predicted) <= 0 ||
        read_hex_words(chip_file(chip, "tolerance.hex"), tolerance) != predicted.size()) begin
      dv_error($sformatf("case: %s quantized.hex and tolerance.hex unreadable or of different lengths",
                         chip_name(chip)));
      return;
    end
    base = 0;
    for (int r = 0; r < first; r++) base += record_words[chip][8*r+5];
    for (int r = first; r < last; r++) begin
      count = record_words[chip][8*r+5];
      if (2 * (base + count) > predicted.size()) begin
        dv_error($sformatf("case: %s prediction ends before record %0d", chip_name(chip), r));
        return;
      end
      for (int unsigned s = 0; s < count; s++) begin
        index = 2 * (base + s);
        for (int part = 0; part < 2; part++)
          seen[part] = memory_read_word(chip, ring_base +
                                        64'((offset + RecordHeaderBytes + 8 * s + 4 * part) % ring_bytes));
        if (chip == Primary)
          u_primary_ring.compare_exact(chip_name(chip), r, s, seen[0], seen[1], predicted[index],
                                       predicted[index+1], tolerance[index], tolerance[index+1]);
        else
          u_secondary_ring.compare_exact(chip_name(chip), r, s, seen[0], seen[1], predicted[index],
                                         predicted[index+1], tolerance[index], tolerance[index+1]);
      end
      exact_expected[chip] += count;
      base += count;
      offset = (offset + RecordAlignBytes * record_words[chip][8*r+7]) % ring_bytes;
    end
  endfunction

  // start messages that reach the secondary
  bit start_watch = 1'b0;
  longint start_message_cycles[$];

  always @(posedge clk)
    if (start_watch && mark_in[Secondary].start === 1'b1) start_message_cycles.push_back(longint'(cycle));

  task automatic run_commit_restart(int firings);
    localparam int FrameAFirings = 6;
    localparam longint unsigned ArmReadyCycles = 1400;
    localparam longint unsigned TriggerDelay = 2000;
    localparam longint unsigned SwapReadDelay = 1500;
    int part_end[Chips];
    int unsigned length_a;
    int unsigned length_b;
    logic [31:0] status[Chips];
    logic [31:0] count_a[Chips];
    logic [31:0] count_stop[Chips];
    logic [31:0] frame_base[Chips];
    logic [31:0] frame_end[Chips];
    logic [31:0] value;
    logic [31:0] active_length;
    logic [31:0] ring_write[Chips];
    int unsigned start[Chips];
    int unsigned target[Chips];
    int first_record[Chips];
    int last_record[Chips];
    int unsigned skipped[Chips];
    longint unsigned margin;
    longint unsigned data_origin;
    longint unsigned write_edge;
    longint unsigned access_cycle;
    longint unsigned first_pulse;
    longint unsigned pulses[$];
    int entries[$];
    int frames;
    int entry;
    int r;

    case_firings();
    for (int chip = 0; chip < Chips; chip++) begin
      part_end[chip] = first_frame_end(chip);
      if (part_end[chip] == 0) $fatal(1, "case: %s setup holds no first frame", chip_name(chip));
    end
    if (firings > pulse_words.size() || firings % frame_entries.size() != 0 || firings < 2)
      $fatal(1, "case: %0d firings of %0d planned, frames of %0d", firings, pulse_words.size(),
             frame_entries.size());
    frames = firings / frame_entries.size();
    length_b = frame_length;
    records_planned = 1'b1;

    // frame A committed on both chips, then both armed, the secondary first
    replay_part(Secondary, 0, part_end[Secondary], 1'b0);
    replay_part(Primary, 0, part_end[Primary], 1'b0);
    table_from_setup(part_end[Primary]);
    length_a = frame_length;
    for (int n = 0; n < int'(length_a); n++)
      if (event_table[n][EvCtrl][18:11] > 1) $fatal(1, "case: event %0d of the first frame fires more than once", n);
    first_frame_swap(length_a);
    write_reg(Secondary, RegCmd, CmdArm);
    write_reg(Primary, RegCmd, CmdArm);
    repeat (ArmReadyCycles + 100) @(posedge clk);

    // one whole frame A and two firings more, checked without the float reference of frame B
    u_primary_ring.have_reference = 1'b0;
    u_secondary_ring.have_reference = 1'b0;
    for (int chip = 0; chip < Chips; chip++) read_reg(chip, RegFrameCount, count_a[chip]);
    for (int f = 0; f < int'(length_a) + 2; f++) begin
      fire(1 + (3 * f) % int'(frame_cycles), 2'b11, 2'b11, f % int'(length_a), 0);
      repeat (PrepareMaxCycles) @(posedge clk);
    end
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegCascadeErrorCount, 0);
      read_expect(chip, RegDropCount, 0);
      read_expect(chip, RegFrameCount, count_a[chip] + 1);
    end

    // the primary stopped alone, frame B into both shadow banks
    stop_and_wait(Primary);
    read_expect(Secondary, RegStatus, 32'(1) << StatusRunning, 32'(1) << StatusRunning);
    table_from_setup(setup_pairs[Primary].size());
    replay_part(Secondary, part_end[Secondary], setup_pairs[Secondary].size(), 1'b1);
    replay_part(Primary, part_end[Primary], setup_pairs[Primary].size(), 1'b1);

    for (int chip = 0; chip < Chips; chip++) begin
      read_reg(chip, RegStatus, status[chip]);
      read_reg(chip, RegFrameCount, count_stop[chip]);
      start[chip] = read_offset(chip);
      target[chip] = start[chip];
      skipped[chip] = 0;
      for (r = 0; r < record_firing[chip].size() && record_firing[chip][r] < 1; r++)
        skipped[chip] += record_words[chip][8*r+5];
      first_record[chip] = r;
      for (; r < record_firing[chip].size() && record_firing[chip][r] < firings; r++)
        target[chip] += RecordAlignBytes * record_words[chip][8*r+7];
      last_record[chip] = r;
    end

    // ARM|COMMIT TriggerDelay cycles before the first trigger, the case's data from data_origin
    abort_message_cycle = -1;
    primary_abort_cycle = -1;
    commit_message_cycle = -1;
    abort_watch = 1'b1;
    start_message_cycles.delete();
    start_watch = 1'b1;
    margin = TriggerDelay + SoftTriggerToPulse + PlanMargin;
    margin = margin > 64'(pulse_words[0]) + PlanMargin ? margin - 64'(pulse_words[0]) : PlanMargin;
    data_origin = next_origin(margin);
    align_frames(data_origin);
    write_edge = data_origin + 64'(pulse_words[0]) - SoftTriggerToPulse - TriggerDelay;
    write_at(Primary, RegCmd, CmdArm | CmdCommit, write_edge, "primary ARM|COMMIT");
    access_cycle = write_edge - 1;
    read_at(Primary, RegFrameLenActive, access_cycle + CommitSwapCycles + 1, length_b,
            "FRAME_LEN_ACTIVE in the first cycle after the swap");

    // the secondary has fired events 0 and 1 of frame A, so it holds the commit message
    u_clock.wait_edge(write_edge + 100);
    if (commit_message_cycle < 0) dv_error("secondary: no commit message on casc_mark_i");
    for (int chip = 0; chip < Chips; chip++) begin
      read_reg(chip, RegStatus, value);
      read_reg(chip, RegFrameLenActive, active_length);
      $display("ARM|COMMIT on the primary in cycle %0d, 100 cycles later: %s STATUS 0x%08h, FRAME_LEN_ACTIVE %0d",
               access_cycle, chip_name(chip), value, active_length);
    end
    read_expect(Secondary, RegFrameLenActive, length_a);

    for (int f = 0; f < firings; f++) begin
      entry = frame_entries[f%frame_entries.size()];
      first_pulse = data_origin + 64'(pulse_words[f]);
      clear_pulsers();
      trigger_for_pulse(first_pulse);

      // The secondary refuses the first start in the cycle after the message is on its
      // casc_mark_i, with A2 prepared and the message held, so it swaps in that cycle.
      if (f == 0)
        read_at(Secondary, RegFrameLenActive, first_pulse - CascadeStartLead + 2, length_b,
                "FRAME_LEN_ACTIVE in the first cycle after the refused start");
      u_clock.wait_edge(first_pulse + 64'(latest_firing(entry)) + 64'(pattern_length * state_length) + 100);
      if (f + 1 < firings && cycle + 100 > data_origin + 64'(pulse_words[f+1]) - SoftTriggerToPulse)
        dv_error("plan: no room for the pulse checks before the next trigger");
      pulses.push_back(first_pulse);
      entries.push_back(entry);
      $display("firing %0d of frame B, event %0d at cycle %0d: trig_o %0d times on the primary, %0d on the secondary",
               f, entry, first_pulse, trig_count(Primary), trig_count(Secondary));
      if (f != 0) begin
        check_first_pulses(first_pulse, 2'b11);
        for (int chip = 0; chip < Chips; chip++) check_pulser(chip, first_pulse, entry, 1'b1);
        continue;
      end

      // the first start refused by the secondary and the primary's firing aborted
      $display("first start: message on the secondary's casc_mark_i in cycle T - %0d, its abort message in cycle T %0s %0d, primary %0s",
               start_message_cycles.size() != 0 ? longint'(first_pulse) - start_message_cycles[0] : -1,
               abort_message_cycle < longint'(first_pulse) ? "-" : "+",
               abort_message_cycle < longint'(first_pulse) ? longint'(first_pulse) - abort_message_cycle :
                                                              abort_message_cycle - longint'(first_pulse),
               trig_count(Primary) != 0 ? "pulsed" : "did not pulse");
      if (start_message_cycles.size() == 0 || start_message_cycles[0] != longint'(first_pulse - CascadeStartLead))
        dv_error("secondary: first start message not on casc_mark_i in cycle T - CascadeStartLead");
      if (trig_count(Secondary) != 0) dv_error("secondary: fired the first start, which it must refuse");
      if (abort_message_cycle < 0) dv_error("secondary: no abort message for the first start");
      u_clock.wait_edge(first_pulse + SwapReadDelay);
      for (int chip = 0; chip < Chips; chip++) begin
        read_expect(chip, RegCascadeErrorCount, 1);
        read_expect(chip, RegDropCount, chip == Primary ? ev_lines(event_table[entry]) : 0);
        read_expect(chip, RegFrameLenActive, length_b);
        read_expect(chip, RegStatus, (status[chip] ^ (32'(1) << StatusActiveBank)) | (32'(1) << StatusRunning),
                    (32'(1) << StatusRunning) | (32'(1) << StatusCommitPending) | (32'(1) << StatusActiveBank));
        read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
        write_reg(chip, RegIntStatus, 32'(1) << IntCommitDone);
        read_reg(chip, RegFrameCount, frame_base[chip]);
        $display("%s: FRAME_COUNT %0d after the STOP, %0d after the first firing", chip_name(chip),
                 count_stop[chip], frame_base[chip]);
      end

      // frame B's records from the second firing on, frame numbers counted from here
      for (int chip = 0; chip < Chips; chip++)
      for (r = first_record[chip]; r < last_record[chip]; r++) begin
        expect_case_record(chip, r, frame_base[chip]);
      end
    end
    abort_watch = 1'b0;
    start_watch = 1'b0;
    if (start_message_cycles.size() != firings)
      dv_error($sformatf("%0d start messages for %0d triggers", start_message_cycles.size(), firings));

    // the float reference from the records of the second firing on
    u_clock.wait_edge(pulses[$] + firing_cycles(event_table[entries[$]]));
    wait_rings(target, 40000, ring_write);
    u_primary_ring.have_reference = 1'b1;
    u_secondary_ring.have_reference = 1'b1;
    u_primary_ring.reference_index = u_primary_ring.ReferenceWordsPerSample * skipped[Primary];
    u_secondary_ring.reference_index = u_secondary_ring.ReferenceWordsPerSample * skipped[Secondary];
    cascade_errors_expected[Primary] = 1;
    cascade_errors_expected[Secondary] = 1;
    drops_expected[Primary] = 64'(ev_lines(event_table[entries[0]]));
    for (int chip = 0; chip < Chips; chip++) begin
      foreach (writes[chip][k])
        if (writes[chip][k].cycle > longint'(pulses[0]) && writes[chip][k].cycle < longint'(pulses[1]))
          dv_error($sformatf("%s: fifo write of sample %0d in cycle %0d, in the lost firing",
                             chip_name(chip), writes[chip][k].depth, writes[chip][k].cycle));
      for (int k = 1; k < pulses.size(); k++)
        check_latency(chip, pulses[k], k + 1 < pulses.size() ? pulses[k+1] : cycle,
                      event_table[entries[k]], writes_records(event_table[entries[k]]));
      void'(check_ring(chip, ring_write[chip]));
      check_case_records(chip, start[chip], first_record[chip], last_record[chip]);
      write_reg(chip, RegRingRead, ring_write[chip]);
      read_reg(chip, RegFrameCount, frame_end[chip]);
      read_reg(chip, RegCascadeErrorCount, value);
      $display("%s: %0d frame boundaries in the %0d firings after the lost one, CASCADE_ERROR_COUNT %0d",
               chip_name(chip), frame_end[chip] - frame_base[chip], firings - 1, value);
      if (value != 32'(cascade_errors_expected[chip]))
        dv_error($sformatf("%s: CASCADE_ERROR_COUNT %0d, expected %0d", chip_name(chip), value,
                           cascade_errors_expected[chip]));
      if (frame_end[chip] != frame_base[chip] + 32'(frames))
        dv_error($sformatf("%s: FRAME_COUNT %0d after %0d firings from %0d, expected %0d", chip_name(chip),
                           frame_end[chip], firings - 1, frame_base[chip], frame_base[chip] + 32'(frames)));
    end
    if (frame_end[Primary] - frame_base[Primary] != frame_end[Secondary] - frame_base[Secondary])
      dv_error($sformatf("%0d frame boundaries on the primary, %0d on the secondary",
                         frame_end[Primary] - frame_base[Primary], frame_end[Secondary] - frame_base[Secondary]));
    firings_checked += 64'(firings - 1);

    for (int chip = 0; chip < Chips; chip++) begin
      check_newest_taps(chip);
      if (chip == Primary) u_primary_ring.report_exact(chip_name(chip), exact_expected[chip]);
      else u_secondary_ring.report_exact(chip_name(chip), exact_expected[chip]);
    end
  endtask

  // Both chips run frame A in step up to the firing before refused_event, the secondary is
  // stopped alone and frame B goes to both shadow banks under FRAME_LEN length_b. The
  // secondary is armed 69 cycles before the first pulse of refused_event, so that it refuses
  // that start while it loads its geometry. Where refused_event is the last of A the primary
  // holds a COMMIT written while running, and otherwise it is stopped after the abort and
  // given ARM|COMMIT 619 cycles after the secondary's ARM, inside the 1,400 cycles of its
  // geometry load and first preparation. Either way the secondary owes the step past the
  // refused firing in frame A when the commit message comes, and both chips must then run
  // frame B in step from its first start, with the case's records of the firings of events
  // 0 to length_b - 1.
  task automatic run_commit_resync(int unsigned length_b, int refused_event);
    localparam longint unsigned ArmReadyCycles = 1400;
    localparam longint unsigned ReadyMargin = 3000;
    localparam longint unsigned ArmLead = 69;
    localparam longint unsigned CommitDelay = 619;
    int part_end[Chips];
    int unsigned length_a;
    int unsigned refused_lines;
    bit refuse_last;
    logic [31:0] status[Chips];
    logic [31:0] count_stop[Chips];
    logic [31:0] frame_base[Chips];
    logic [31:0] frame_end[Chips];
    logic [31:0] value;
    logic [31:0] ring_write[Chips];
    logic err;
    int unsigned start[Chips];
    int unsigned target[Chips];
    int unsigned offset;
    int unsigned group_end;
    int unsigned reference_samples;
    int chosen[$];
    int first_record;
    int last_record;
    longint unsigned arm_access;
    longint unsigned refused_pulse;
    longint unsigned commit_access;
    longint unsigned done_edge;
    longint unsigned ready_bound;
    longint unsigned swap_before;
    longint unsigned swap_seen;
    longint unsigned margin;
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned pulses[$];
    int entries[$];
    int frames;
    int entry;
    int r;

    // every event of B fires once, so case firing c is entry c mod FRAME_LEN
    case_firings();
    for (int chip = 0; chip < Chips; chip++) begin
      part_end[chip] = first_frame_end(chip);
      if (part_end[chip] == 0) $fatal(1, "case: %s setup holds no first frame", chip_name(chip));
    end
    if (frame_entries.size() != int'(frame_length) || pulse_words.size() % frame_entries.size() != 0)
      $fatal(1, "case: %0d firings of frames of %0d entries, %0d firings each", pulse_words.size(),
             frame_length, frame_entries.size());
    if (length_b == 0) length_b = frame_length;
    if (length_b > frame_length) $fatal(1, "plan: frame B of %0d of the case's %0d events", length_b, frame_length);
    frames = pulse_words.size() / frame_entries.size();
    for (int c = 0; c < pulse_words.size(); c++)
      if (c % frame_entries.size() < int'(length_b)) chosen.push_back(c);
    records_planned = 1'b1;

    // frame A committed on both chips, then both armed, the secondary first
    replay_part(Secondary, 0, part_end[Secondary], 1'b0);
    replay_part(Primary, 0, part_end[Primary], 1'b0);
    table_from_setup(part_end[Primary]);
    length_a = frame_length;
    for (int n = 0; n < int'(length_a); n++)
      if (event_table[n][EvCtrl][18:11] > 1) $fatal(1, "case: event %0d of the first frame fires more than once", n);
    if (refused_event < 0) refused_event = int'(length_a) - 1;
    if (refused_event >= int'(length_a)) $fatal(1, "plan: event %0d refused in a frame of %0d", refused_event, length_a);
    refuse_last = refused_event == int'(length_a) - 1;
    refused_lines = ev_lines(event_table[refused_event]);
    first_frame_swap(length_a);
    write_reg(Secondary, RegCmd, CmdArm);
    write_reg(Primary, RegCmd, CmdArm);
    repeat (ArmReadyCycles + 100) @(posedge clk);

    // frame A in step up to the refused event, without the float reference of frame B
    u_primary_ring.have_reference = 1'b0;
    u_secondary_ring.have_reference = 1'b0;
    for (int f = 0; f < refused_event; f++) begin
      fire(1 + 3 * f, 2'b11, 2'b11, f, 0);
      repeat (PrepareMaxCycles) @(posedge clk);
    end
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegCascadeErrorCount, 0);
      read_expect(chip, RegDropCount, 0);
    end

    // the secondary stopped alone, frame B into both shadow banks
    stop_and_wait(Secondary);
    read_expect(Primary, RegStatus, 32'(1) << StatusRunning, 32'(1) << StatusRunning);
    table_from_setup(setup_pairs[Primary].size());
    replay_part(Secondary, part_end[Secondary], setup_pairs[Secondary].size(), 1'b1);
    replay_part(Primary, part_end[Primary], setup_pairs[Primary].size(), 1'b1);
    if (length_b != frame_length) begin
      frame_length = length_b;
      for (int chip = 0; chip < Chips; chip++) write_reg(chip, RegFrameLen, length_b);
    end
    for (int chip = 0; chip < Chips; chip++) begin
      write_reg(chip, RegIntStatus, 32'(1) << IntFrameDone);
      read_reg(chip, RegStatus, status[chip]);
      read_reg(chip, RegFrameCount, count_stop[chip]);
      start[chip] = read_offset(chip);
      target[chip] = start[chip];
    end
    if (refuse_last) begin
      write_reg(Primary, RegCmd, CmdCommit);
      read_expect(Primary, RegStatus, 32'(1) << StatusCommitPending, 32'(1) << StatusCommitPending);
    end

    // ARM on the secondary in access cycle T - 69 and the trigger of the refused event
    abort_message_cycle = -1;
    primary_abort_cycle = -1;
    commit_message_cycle = -1;
    abort_watch = 1'b1;
    start_message_cycles.delete();
    start_watch = 1'b1;
    clear_pulsers();
    refused_pulse = cycle + PlanMargin + SoftTriggerToPulse;
    arm_access = refused_pulse - ArmLead;
    fork
      write_at(Secondary, RegCmd, CmdArm, arm_access + 1, "secondary ARM");
      trigger_for_pulse(refused_pulse);
    join

    // the stopped primary gets ARM|COMMIT once STATUS.running reads 0
    if (!refuse_last) begin
      while (abort_message_cycle < 0 && cycle < refused_pulse) @(posedge clk);
      stop_and_wait(Primary);
      commit_access = arm_access + CommitDelay;
      if (cycle + 4 > commit_access) dv_error("plan: primary not stopped before its planned ARM|COMMIT");
      write_at(Primary, RegCmd, CmdArm | CmdCommit, commit_access + 1, "primary ARM|COMMIT");
    end
    wait (commit_message_cycle >= 0 || cycle >= refused_pulse + 64'(ArmReadyCycles));
    if (commit_message_cycle < 0) $fatal(1, "secondary: no commit message on casc_mark_i");

    // The secondary owes the step in frame A, so its bank has not swapped by cycle M + 2.
    // FRAME_LEN_ACTIVE cannot show this where A and B are of one length.
    apb_access(Secondary, 1'b0, RegStatus, '0, value, err, done_edge, commit_message_cycle + 2);
    if (err !== 1'b0 || value[StatusActiveBank] !== status[Secondary][StatusActiveBank])
      dv_error($sformatf("secondary: STATUS in cycle M + 2 (%0d): 0x%08h, PSLVERR %0b, active bank of frame A %0b",
                         commit_message_cycle + 3, value, err, status[Secondary][StatusActiveBank]));

    if (!refuse_last)
      $display("ARM|COMMIT on the stopped primary in access cycle %0d", commit_access);
    $display("refused start of event %0d of A, first pulse due in cycle %0d: secondary ARM in access cycle %0d, start message on its casc_mark_i in cycle %0d, its abort message in cycle %0d, the primary's abort message in cycle %0d, commit message in cycle %0d",
             refused_event, refused_pulse, arm_access,
             start_message_cycles.size() != 0 ? start_message_cycles[0] : -1, abort_message_cycle,
             primary_abort_cycle, commit_message_cycle);
    if (start_message_cycles.size() != 1 || start_message_cycles[0] != longint'(refused_pulse - CascadeStartLead))
      dv_error("secondary: start message of the refused event not on casc_mark_i in cycle T - CascadeStartLead");
    if (trig_count(Secondary) != 0) dv_error("secondary: fired the start that it must refuse");
    if (abort_message_cycle < 0 || abort_message_cycle > commit_message_cycle)
      dv_error("secondary: no abort message before the commit message");
    if (commit_message_cycle >= longint'(arm_access + ArmReadyCycles))
      dv_error("plan: commit message after the secondary may have become ready");

    // the secondary's swap between the last read of frame A's bank and the first of B's
    swap_before = 0;
    swap_seen = 0;
    if (value[StatusActiveBank] === status[Secondary][StatusActiveBank]) swap_before = commit_message_cycle + 3;
    else swap_seen = commit_message_cycle + 3;
    while (swap_seen == 0 && cycle < arm_access + ArmReadyCycles + PrepareMaxCycles) begin
      apb_access(Secondary, 1'b0, RegStatus, '0, value, err, done_edge);
      if (value[StatusActiveBank] === status[Secondary][StatusActiveBank]) swap_before = done_edge - 1;
      else swap_seen = done_edge - 1;
    end
    $display("secondary: bank of frame A active in access cycle %0d, bank of frame B first seen active in access cycle %0d",
             swap_before, swap_seen);

    // both chips on frame B, each past the boundary of A when the last event was refused
    ready_bound = (commit_message_cycle > longint'(arm_access) ? commit_message_cycle : arm_access) +
        ArmReadyCycles + PrepareMaxCycles;
    u_clock.wait_edge(ready_bound);
    $display("refused start: trig_o %0d times on the primary, %0d on the secondary", trig_count(Primary),
             trig_count(Secondary));
    if (trig_count(Secondary) != 0) dv_error("secondary: fired the start that it must refuse");
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegFrameLenActive, length_b);
      read_expect(chip, RegStatus, (status[chip] ^ (32'(1) << StatusActiveBank)) | (32'(1) << StatusRunning),
                  (32'(1) << StatusRunning) | (32'(1) << StatusCommitPending) | (32'(1) << StatusActiveBank));
      read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
      if (refuse_last) read_expect(chip, RegIntStatus, 32'(1) << IntFrameDone, 32'(1) << IntFrameDone);
      write_reg(chip, RegIntStatus, (32'(1) << IntCommitDone) | (32'(1) << IntFrameDone));
      read_expect(chip, RegCascadeErrorCount, 1);
      read_expect(chip, RegDropCount, chip == Primary ? refused_lines : 0);
      read_reg(chip, RegFrameCount, frame_base[chip]);
      if (refuse_last && frame_base[chip] != count_stop[chip] + 1)
        dv_error($sformatf("%s: FRAME_COUNT %0d after the refused start, %0d before it, expected one frame boundary",
                           chip_name(chip), frame_base[chip], count_stop[chip]));
    end
    $display("FRAME_COUNT before frame B: %0d on the primary, %0d on the secondary (%0d and %0d before the refused start)",
             frame_base[Primary], frame_base[Secondary], count_stop[Primary], count_stop[Secondary]);
    if (frame_base[Primary] != frame_base[Secondary])
      dv_error($sformatf("FRAME_COUNT %0d on the primary, %0d on the secondary before frame B",
                         frame_base[Primary], frame_base[Secondary]));

    // records of the firings of events 0 to length_b - 1, frame numbers counted from here
    for (int chip = 0; chip < Chips; chip++)
    for (r = 0; r < record_firing[chip].size(); r++) begin
      if (record_firing[chip][r] % frame_entries.size() >= int'(length_b)) continue;
      expect_case_record(chip, r, frame_base[chip]);
      target[chip] += RecordAlignBytes * record_words[chip][8*r+7];
    end

    // software triggers 3,000 cycles after both chips are ready, the case's data from data_origin
    margin = ready_bound + ReadyMargin + SoftTriggerToPulse;
    margin = margin > cycle + 64'(pulse_words[chosen[0]]) + PlanMargin ?
        margin - cycle - 64'(pulse_words[chosen[0]]) : PlanMargin;
    data_origin = next_origin(margin);
    align_frames(data_origin);
    foreach (chosen[k]) begin
      entry = frame_entries[chosen[k] % frame_entries.size()];
      first_pulse = data_origin + 64'(pulse_words[chosen[k]]);
      clear_pulsers();
      trigger_for_pulse(first_pulse);
      u_clock.wait_edge(first_pulse + 64'(latest_firing(entry)) + 64'(pattern_length * state_length) + 100);
      if (k + 1 < chosen.size() && cycle + 100 > data_origin + 64'(pulse_words[chosen[k+1]]) - SoftTriggerToPulse)
        dv_error("plan: no room for the pulse checks before the next trigger");
      $display("firing %0d of frame B, event %0d at cycle %0d: trig_o %0d times on the primary, %0d on the secondary",
               chosen[k], entry, first_pulse, trig_count(Primary), trig_count(Secondary));
      check_first_pulses(first_pulse, 2'b11);
      for (int chip = 0; chip < Chips; chip++) check_pulser(chip, first_pulse, entry, 1'b1);
      pulses.push_back(first_pulse);
      entries.push_back(entry);
    end
    abort_watch = 1'b0;
    start_watch = 1'b0;
    if (start_message_cycles.size() != chosen.size() + 1)
      dv_error($sformatf("%0d start messages for %0d triggers", start_message_cycles.size(), chosen.size() + 1));

    // records in runs of consecutive case firings, the float reference moved to each run
    u_clock.wait_edge(pulses[$] + firing_cycles(event_table[entries[$]]));
    wait_rings(target, 40000, ring_write);
    u_primary_ring.have_reference = 1'b1;
    u_secondary_ring.have_reference = 1'b1;
    cascade_errors_expected[Primary] = 1;
    cascade_errors_expected[Secondary] = 1;
    drops_expected[Primary] = 64'(refused_lines);
    for (int chip = 0; chip < Chips; chip++) begin
      foreach (writes[chip][k])
        if (writes[chip][k].cycle > longint'(refused_pulse) && writes[chip][k].cycle < longint'(pulses[0]))
          dv_error($sformatf("%s: fifo write of sample %0d in cycle %0d, in the refused firing",
                             chip_name(chip), writes[chip][k].depth, writes[chip][k].cycle));
      for (int k = 0; k < pulses.size(); k++)
        check_latency(chip, pulses[k], k + 1 < pulses.size() ? pulses[k+1] : cycle,
                      event_table[entries[k]], writes_records(event_table[entries[k]]));
      offset = start[chip];
      r = 0;
      reference_samples = 0;
      while (r < record_firing[chip].size()) begin
        if (record_firing[chip][r] % frame_entries.size() >= int'(length_b)) begin
          reference_samples += record_words[chip][8*r+5];
          r++;
          continue;
        end
        first_record = r;
        group_end = offset;
        while (r < record_firing[chip].size() && record_firing[chip][r] % frame_entries.size() < int'(length_b)) begin
          group_end = (group_end + RecordAlignBytes * record_words[chip][8*r+7]) % ring_bytes;
          r++;
        end
        last_record = r;
        if (chip == Primary)
          u_primary_ring.reference_index = u_primary_ring.ReferenceWordsPerSample * reference_samples;
        else
          u_secondary_ring.reference_index = u_secondary_ring.ReferenceWordsPerSample * reference_samples;
        void'(check_ring(chip, group_end));
        check_case_records(chip, offset, first_record, last_record);
        for (int k = first_record; k < last_record; k++) reference_samples += record_words[chip][8*k+5];
        offset = group_end;
      end
      if (offset != ring_write[chip])
        dv_error($sformatf("%s: records end at ring offset 0x%0h, RING_WRITE 0x%0h", chip_name(chip),
                           offset, ring_write[chip]));
      write_reg(chip, RegRingRead, ring_write[chip]);
      read_reg(chip, RegFrameCount, frame_end[chip]);
      read_reg(chip, RegCascadeErrorCount, value);
      $display("%s: %0d frame boundaries in the %0d firings of frame B, FRAME_COUNT %0d, CASCADE_ERROR_COUNT %0d",
               chip_name(chip), frame_end[chip] - frame_base[chip], chosen.size(), frame_end[chip], value);
      if (value != 32'(cascade_errors_expected[chip]))
        dv_error($sformatf("%s: CASCADE_ERROR_COUNT %0d, expected %0d", chip_name(chip), value,
                           cascade_errors_expected[chip]));
      if (frame_end[chip] != frame_base[chip] + 32'(frames))
        dv_error($sformatf("%s: FRAME_COUNT %0d after %0d firings from %0d, expected %0d", chip_name(chip),
                           frame_end[chip], chosen.size(), frame_base[chip], frame_base[chip] + 32'(frames)));
    end
    if (frame_end[Primary] != frame_end[Secondary])
      dv_error($sformatf("FRAME_COUNT %0d on the primary, %0d on the secondary", frame_end[Primary],
                         frame_end[Secondary]));
    firings_checked += 64'(chosen.size());

    for (int chip = 0; chip < Chips; chip++) begin
      check_newest_taps(chip);
      if (chip == Primary) u_primary_ring.report_exact(chip_name(chip), exact_expected[chip]);
      else u_secondary_ring.report_exact(chip_name(chip), exact_expected[chip]);
    end
  endtask

  typedef enum int {
    OwnPlanNone,
    OwnPlanCommitArmed,
    OwnPlanShortReset,
    OwnPlanCommitRestart,
    OwnPlanCommitResync
  } own_plan_e;

  own_plan_e own_plan = OwnPlanNone;
  int own_offsets[$];
  int own_firings = 0;
  int unsigned own_length = 0;
  int own_refused = -1;

  initial begin
    wait (own_plan == OwnPlanCommitArmed);
    run_commit_armed(own_offsets, own_firings);
    plan_done = 1'b1;
  end

  initial begin
    wait (own_plan == OwnPlanShortReset);
    run_short_reset();
    plan_done = 1'b1;
  end

  initial begin
    wait (own_plan == OwnPlanCommitRestart);
    run_commit_restart(own_firings);
    plan_done = 1'b1;
  end

  initial begin
    wait (own_plan == OwnPlanCommitResync);
    run_commit_resync(own_length, own_refused);
    plan_done = 1'b1;
  end

  task automatic run_own_plan();
    case (variant)
      "commit_armed": begin
        own_offsets = '{2000};
        own_firings = 12;
        own_plan = OwnPlanCommitArmed;
      end
      "commit_armed_offsets": begin
        own_offsets = '{50, 300, 700, 1450, 1700, 5000};
        own_firings = 4;
        own_plan = OwnPlanCommitArmed;
      end
      "commit_restart": begin
        own_firings = 12;
        own_plan = OwnPlanCommitRestart;
      end
      "commit_resync_last", "commit_resync_last2", "commit_resync_last3", "commit_resync_mid": begin
        own_length = variant == "commit_resync_last2" ? 2 : variant == "commit_resync_last3" ? 3 : 0;
        own_refused = variant == "commit_resync_mid" ? 1 : -1;
        own_plan = OwnPlanCommitResync;
      end
      default: own_plan = OwnPlanShortReset;
    endcase
    if ((own_plan == OwnPlanCommitArmed || own_plan == OwnPlanCommitRestart ||
         own_plan == OwnPlanCommitResync) && !have_case)
      $fatal(1, "variant %s needs its case", variant);
    wait (plan_done);
  endtask

  initial begin
    void'($value$plusargs("variant=%s", variant));
    have_case = $value$plusargs("case=%s", case_dir);
    void'($value$plusargs("lag_ps=%d", lag_ps));
    for (int chip = 0; chip < Chips; chip++) begin
      drops_expected[chip] = 0;
      cascade_errors_expected[chip] = 0;
      afe_errors_expected[chip] = 0;
      missed_expected[chip] = 0;
      rtb_valid[chip] = '0;
      group_invalid_expected[chip] = 1'b0;
      rtb_outcome[chip] = RtbRun;
      rtb_complete[chip] = 1'b0;
    end
    if (have_case) case_load();
    else probe_setup();

    // the secondary's AFE clock lags the primary's by lag_ps, kept off the core edges
    void'($value$plusargs("frame_cycles=%d", frame_cycles));
    u_primary.u_afe.period_ps = frame_cycles * CorePeriodPs;
    u_secondary.u_afe.period_ps = frame_cycles * CorePeriodPs;
    u_partner.period = int'(frame_cycles);
    entry_shift = int'($floor((real'(AfePhasePs) + real'(lag_ps)) / real'(CorePeriodPs)));
    u_secondary.u_afe.phase_ps =
        32'(int'(AfePhasePs) + lag_ps + (lag_ps < 0 ? int'(frame_cycles * CorePeriodPs) : 0));
    $display("AFE frames every %0d cycles, secondary AFE clock %0d ps behind the primary's, entries %0d cycles later",
             frame_cycles, lag_ps, entry_shift);
    for (int chip = 0; chip < Chips; chip++) begin
      if (chip == Primary) u_primary.u_afe.source = SourceRamp;
      else u_secondary.u_afe.source = SourceRamp;
    end
    u_primary.u_afe.ramp_step = 37;
    u_primary.u_afe.ramp_channel_step = 101;
    u_secondary.u_afe.ramp_step = 41;
    u_secondary.u_afe.ramp_channel_step = 103;
    if (have_case) begin
      u_primary.u_afe.load_frames({case_dir, "/primary/frames.hex"});
      u_secondary.u_afe.load_frames({case_dir, "/secondary/frames.hex"});
    end

    u_primary.u_afe.start();
    u_secondary.u_afe.start();
    u_clock.reset_core(20);
    fork
      u_primary.u_afe.reset_release();
      u_secondary.u_afe.reset_release();
    join
    repeat (100) @(posedge clk);
    u_primary.entry_check = 1'b1;
    u_secondary.entry_check = 1'b1;
    u_primary_ring.configure(ring_base, ring_bytes);
    u_secondary_ring.configure(ring_base, ring_bytes);

    if (variant == "commit_armed" || variant == "commit_armed_offsets" || variant == "short_reset" ||
        variant == "commit_restart" || variant == "commit_resync_last" || variant == "commit_resync_last2" ||
        variant == "commit_resync_last3" || variant == "commit_resync_mid")
      run_own_plan();
    else run_plan();

    for (int chip = 0; chip < Chips; chip++) if (live_chips[chip]) check_counters(chip);
    $display("latency: %0d samples, min %0d max %0d cycles from the later frame (expected %0d)",
             latency_samples, latency_min, latency_max, FrameToFifoCycles);
    if (latency_samples == 0 && records_planned) dv_error("no sample latency measured");
    $display("primary records:");
    void'(u_primary_ring.report(AccuracyTargetDb));
    $display("secondary records:");
    void'(u_secondary_ring.report(AccuracyTargetDb));
    if (u_primary.u_pulser.both_high_errors + u_secondary.u_pulser.both_high_errors != 0)
      dv_error("pulser drove both levels");
    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
