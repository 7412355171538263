module tb_event_seq;
  import rkb_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int Seed = 11;
  localparam int LoadCycles = 20;
  localparam int FramePeriod = 10;
  localparam int DrainCycles = 86;
  localparam int FirstPulse = 64;
  localparam int EventBase = 'h4000;
  localparam int ActiveBase = 'h8000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endfunction

  // register file and sequencer, wired as in the top level
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic        [   ApbAddrW-1:0] paddr;
  logic        [   ApbDataW-1:0] pwdata;
  logic        [   ApbDataW-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  cfg_t                          cfg;
  cmd_t                          cmd;
  table_req_t                    table_req;
  table_rsp_t                    table_rsp;
  status_t                       status;
  count_t                        count;
  irq_src_t                      irq_src;
  logic                          irq;
  logic                          running;
  logic                          shadow_locked;
  logic        [EventCountW-1:0] active_length;
  logic        [           31:0] frame_count;

  logic                          trig = 1'b0;
  logic                          frame_entry = 1'b0;
  logic                          afe_in_reset = 1'b0;
  logic                          frame_rate_error = 1'b0;
  logic                          cascade_error = 1'b0;
  casc_mark_t                    casc_mark_out;
  rx_tag_t                       rx_tag;
  slot_t                         slot;
  event_t                        next_event;
  logic                          prepare;
  logic        [            2:0] prep_done = 3'b111;
  logic                          fire;
  logic                          first_pulse;
  logic signed [        TcW-1:0] tc;
  logic                          tc_valid;
  logic                          load_start;
  logic                          load_done = 1'b0;
  logic                          abort;
  logic                          refused;

  rkb_dv_apb_driver u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  rkb_regfile u_regfile (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hf),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .cmd_o           (cmd),
      .table_req_o     (table_req),
      .table_rsp_i     (table_rsp),
      .tables_locked_i (running),
      .shadow_locked_i (shadow_locked),
      .status_i        (status),
      .active_length_i (active_length),
      .count_i         (count),
      .pattern_errors_i('0),
      .irq_src_i       (irq_src),
      .irq_o           (irq)
  );

  rkb_event_seq u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .cmd_i                 (cmd),
      .table_req_i           (table_req),
      .table_rsp_o           (table_rsp),
      .trig_i                (trig),
      .frame_entry_i         (frame_entry),
      .afe_in_reset_i        (afe_in_reset),
      .frame_rate_error_i    (frame_rate_error),
      .cascade_error_i       (cascade_error),
      .cascade_error_event_i ('0),
      .cascade_error_firing_i('0),
      .casc_mark_i           ('0),
      .casc_mark_o           (casc_mark_out),
      .rx_tag_o              (rx_tag),
      .slot_o                (slot),
      .event_o               (next_event),
      .prepare_o             (prepare),
      .tx_prep_done_i        (prep_done[0]),
      .delay_prep_done_i     (prep_done[1]),
      .apod_prep_done_i      (prep_done[2]),
      .fire_o                (fire),
      .first_pulse_i         (first_pulse),
      .tx_done_i             (1'b0),
      .tc_o                  (tc),
      .tc_valid_o            (tc_valid),
      .load_start_o          (load_start),
      .load_done_i           (load_done),
      .abort_o               (abort),
      .refused_o             (refused),
      .running_o             (running),
      .shadow_locked_o       (shadow_locked),
      .active_length_o       (active_length),
      .frame_count_o         (frame_count),
      .status_o              (status),
      .ring_write_i          ('0),
      .sequence_i            ('0),
      .dma_stopped_i         (1'b0),
      .count_o               (count),
      .irq_o                 (irq_src)
  );

  // unit stubs: geometry load, preparation and transmit first pulse
  logic [FirstPulse-1:0] fire_delay = '0;
  int                    prep_wait       [3] = '{0, 0, 0};
  int                    load_wait = 0;
  int                    prep_extra = 0;

  assign first_pulse = fire_delay[FirstPulse-1];

  always @(posedge clk) begin
    fire_delay <= {fire_delay[FirstPulse-2:0], fire && rst_n};
    load_done  <= 1'b0;
    if (load_start) load_wait <= LoadCycles;
    else if (load_wait == 1) begin
      load_done <= 1'b1;
      load_wait <= 0;
    end else if (load_wait > 1) load_wait <= load_wait - 1;
    for (int u = 0; u < 3; u++) begin
      if (prepare) begin
        prep_done[u] <= 1'b0;
        prep_wait[u] <= $urandom_range(3, 40) + prep_extra;
      end else if (prep_wait[u] == 1) begin
        prep_done[u] <= 1'b1;
        prep_wait[u] <= 0;
      end else if (prep_wait[u] > 1) prep_wait[u] <= prep_wait[u] - 1;
    end
  end

  // frame entries, every FramePeriod cycles from frame_next unless gaps are asked for
  bit frames_on = 1'b0;
  int frame_next = 0;
  int frame_gap_at = -1;
  int frame_gap = FramePeriod;
  bit frame_at[int];

  always @(posedge clk) begin
    #1;
    frame_entry = 1'b0;
    if (frames_on && cycle == frame_next) begin
      frame_entry = 1'b1;
      frame_at[cycle] = 1'b1;
      frame_next = (cycle == frame_gap_at) ? cycle + frame_gap : cycle + FramePeriod;
    end
  end

  function automatic int next_frame_after(int c);
    int f;
    f = c + 1;
    while (!frame_at.exists(
        f
    )) begin
      f++;
      if (f > c + 4 * FramePeriod) return -1;
    end
    return f;
  endfunction

  // predicted frame cycle, for frames not yet seen
  function automatic int predicted_frame_after(int c);
    int f;
    f = frame_next;
    while (f <= c) f += FramePeriod;
    return f;
  endfunction

  // monitors, each record is the cycle in which the signal is high
  typedef struct {
    int    at;
    slot_t slot;
  } slot_rec_t;

  typedef struct {
    int      at;
    rx_tag_t tag;
  } tag_rec_t;

  typedef struct {
    int     at;
    event_t ev;
  } event_rec_t;

  slot_rec_t  slot_log         [$];
  tag_rec_t   tag_log          [$];
  event_rec_t fire_log         [$];
  event_rec_t prepare_log      [$];
  int         tc_at            [$];
  int         tc_value         [$];
  int         abort_log        [$];
  int         boundary_log     [$];
  int         swap_log         [$];
  int         commit_done_log  [$];
  int         load_log         [$];
  int         load_done_log    [$];
  logic       bank_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (slot.valid) slot_log.push_back('{cycle, slot});
      if (frame_at.exists(cycle - 3)) tag_log.push_back('{cycle, rx_tag});
      if (fire) fire_log.push_back('{cycle, next_event});
      if (prepare) prepare_log.push_back('{cycle, next_event});
      if (tc_valid) begin
        tc_at.push_back(cycle);
        tc_value.push_back(int'(tc));
      end
      if (abort) abort_log.push_back(cycle);
      if (count.frame) boundary_log.push_back(cycle);
      if (irq_src.commit_done) commit_done_log.push_back(cycle);
      if (load_start) load_log.push_back(cycle);
      if (load_done) load_done_log.push_back(cycle);
      if (status.active_bank != bank_last) swap_log.push_back(cycle);
      bank_last <= status.active_bank;
      if (slot.valid)
        check(frame_at.exists(cycle - 3), "slot launched without a frame 3 cycles before");
      check(!refused, "refused start pulse on a single chip");
    end
  end

  // cycle in which the last transfer was released
  int last_complete = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    int wait_cycles;
    u_apb.transfer(write, addr, data, rdata, err, wait_cycles);
    last_complete = cycle;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf(
          "write 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] rdata, input bit expect_err = 0);
    bit err;
    apb(1'b0, addr, '0, rdata, err);
    check(err == expect_err, $sformatf(
          "read 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected, string what);
    logic [31:0] rdata;
    rd(addr, rdata);
    check(rdata == expected, $sformatf("%s: 0x%08h, expected 0x%08h", what, rdata, expected));
  endtask

  // a write whose completing edge is edge number done_edge, so its command
  // pulse is high in cycle done_edge
  task automatic wr_done_at(input logic [15:0] addr, input logic [31:0] data, input int done_edge);
    check(cycle < done_edge - 3, $sformatf("write for edge %0d scheduled too late", done_edge));
    while (cycle < done_edge - 3) @(negedge clk);
    wr(addr, data);
    check(last_complete == done_edge, $sformatf(
          "write completed at %0d, wanted %0d", last_complete, done_edge));
  endtask

  // software trigger seen by the acceptance logic in cycle accept_at
  task automatic soft_trigger_at(input int accept_at);
    wr_done_at(RegCmd, 32'h8, accept_at - 1);
  endtask

  // defined bits of the event entry words, reserved bits read as zero
  localparam logic [31:0] WordMask[16] = '{
      32'h3FFF_FFFF,
      32'h0FFF_FFFF,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      32'h007F_7FFF,
      32'h0000_FFFF,
      32'h1FFF_FFFF
  };

  function automatic logic [31:0] stored(int word, logic [31:0] value);
    return value & WordMask[word];
  endfunction

  // TX_REF of -6801 in 1/1024 mm, a cascade reference below zero
  localparam logic [31:0] NegativeTxRef = 32'hFFFF_E56F;

  // event entries as the testbench writes them, reserved bits included
  typedef struct {
    logic [31:0] words[16];
    int          dec;
    int          lines;
    bit          ch128;
    int          first_sample;
    int          depth_count;
    int          firings;
    int          compound;
    int          shift;
  } entry_t;

  function automatic entry_t make_entry(int lines, int dec, bit ch128, int first_sample,
                                        int depth_count, int firings, int tag);
    entry_t e;
    e.dec = dec;
    e.lines = lines;
    e.ch128 = ch128;
    e.first_sample = first_sample;
    e.depth_count = depth_count;
    e.firings = firings;
    e.compound = $urandom_range(3);
    e.shift = $urandom_range(15);
    for (int w = 2; w < 16; w++) e.words[w] = $urandom;
    e.words[15] = {16'($urandom), 16'(tag)};
    e.words[0] = 32'($urandom_range(2)) | (32'(lines) << 2) | (32'(dec == 4) << 7) |
        (32'(ch128) << 8) | (32'(e.compound) << 9) | (32'(firings) << 11) | (32'(e.shift) << 23) |
        (32'($urandom_range(7)) << 29);
    e.words[1] = 32'(first_sample) | (32'(depth_count) << 16) | (32'($urandom_range(15)) << 28);
    return e;
  endfunction

  task automatic write_entry(int index, entry_t e);
    for (int w = 0; w < 16; w++) wr(16'(EventBase + 64 * index + 4 * w), e.words[w]);
  endtask

  // RTB fields of an entry: CTRL [29], word 15 LINE_BASE [23:16] and LINE_STEP [28:24]
  function automatic bit rtb_of(entry_t e);
    return e.words[0][29];
  endfunction

  function automatic logic [7:0] line_base_of(entry_t e);
    return e.words[15][23:16];
  endfunction

  function automatic logic [4:0] line_step_of(entry_t e);
    return e.words[15][28:24];
  endfunction

  // the entry as every unit sees it, LINE_BASE and LINE_STEP taken as zero
  // when rtb is clear
  function automatic bit entry_matches(event_t ev, entry_t e);
    logic [511:0] flat;
    for (int w = 0; w < 16; w++) flat[32*w+:32] = stored(w, e.words[w]);
    if (!rtb_of(e)) flat[32*15+16+:13] = '0;
    return ev.entry == event_entry_t'(flat);
  endfunction

  // receive timeline model
  // Returns the cycle of the last slot launch, or the abort cycle when
  // abort_detect is not negative.
  function automatic int check_firing(int fire_at, entry_t e, int event_index, int firing,
                                      int abort_detect = -1);
    int t;
    int e0;
    int n;
    int k;
    int frame;
    int last_k;
    int last_launch;
    int slots_expected;
    int slots_seen;
    bit done;

    t  = fire_at + FirstPulse;
    e0 = next_frame_after(t);
    if (e0 < 0) begin
      check(0, "no frame after the first pulse");
      return -1;
    end
    last_k = e.first_sample + e.depth_count - 1;

    // time correction
    if (abort_detect < 0 || e0 < abort_detect) begin
      int idx[$];
      idx = tc_at.find_index with (item == e0 + 1);
      check(idx.size() == 1, $sformatf("tc_valid not at E0 + 1 = %0d", e0 + 1));
      if (idx.size() == 1) begin
        check(tc_value[idx[0]] == e0 - 3 - t, $sformatf(
              "tc %0d, expected %0d (E0 %0d, T %0d)", tc_value[idx[0]], e0 - 3 - t, e0, t));
      end
    end

    // slots and tags per frame
    n = 0;
    frame = e0;
    done = 1'b0;
    last_launch = -1;
    slots_expected = 0;
    while (!done) begin
      bit iq_done;
      slot_rec_t found[$];
      tag_rec_t tags[$];
      if (abort_detect >= 0 && frame >= abort_detect) break;
      iq_done = (n % e.dec) == e.dec - 1;
      k = n / e.dec;
      tags = tag_log.find with (item.at == frame + 3);
      if (abort_detect < 0 || frame + 3 <= abort_detect) begin
        check(tags.size() == 1, "no tag at E + 3");
        if (tags.size() == 1) begin
          check(tags[0].tag.sample0 == (n == 0), "tag sample0");
          check(tags[0].tag.iq_done == iq_done, $sformatf("tag iq_done for frame %0d", n));
          check(tags[0].tag.dec4 == (e.dec == 4), $sformatf(
                "tag dec4 at %0d, frame %0d, dec %0d", tags[0].at, n, e.dec));
          if (iq_done) check(tags[0].tag.iq_index == 16'(k), "tag iq_index");
        end
      end
      found = slot_log.find with (item.at == frame + 3);
      if (iq_done && (abort_detect < 0 || frame + 3 <= abort_detect)) begin
        bit beam;
        beam = (k >= e.first_sample) && (k <= last_k);
        slots_expected++;
        check(found.size() == 1, $sformatf("no slot at E + 3 = %0d for k %0d", frame + 3, k));
        if (found.size() == 1) begin
          slot_t s;
          s = found[0].slot;
          check(s.beam == beam && s.sample == 16'(k), $sformatf(
                "slot k %0d: beam %0d sample %0d", k, s.beam, s.sample));
          if (beam) begin
            check(s.depth == 11'(k - e.first_sample), "slot depth");
          end
          check(s.first == (beam && k == e.first_sample), "slot first");
          check(s.last == (beam && k == last_k), "slot last");
          check(s.event_index == 8'(event_index) && s.firing == 8'(firing),
                "slot event and firing");
          check(s.lines == 5'(e.lines) && s.ch128 == e.ch128 && s.dec4 == (e.dec == 4),
                "slot lines, channels, decimation");
          check(s.compound == compound_e'(e.compound) && s.shift == 4'(e.shift) && !s.drop,
                "slot compound, shift, drop");
          check(s.rtb == rtb_of(e), $sformatf("slot rtb %0d, expected %0d", s.rtb, rtb_of(e)));
          check(s.slot_base == (rtb_of(e) ? line_base_of(e)[3:0] : 4'd0) &&
                  s.line_step == (rtb_of(e) ? line_step_of(e) : 5'd0), $sformatf(
                "slot base %0d and line step %0d, entry rtb %0d LINE_BASE %0d LINE_STEP %0d",
                s.slot_base, s.line_step, rtb_of(e), line_base_of(e), line_step_of(e)));
        end
        last_launch = frame + 3;
        if (k == last_k) done = 1'b1;
      end else begin
        check(found.size() == 0, $sformatf("unexpected slot at %0d", frame + 3));
      end
      n++;
      frame = next_frame_after(frame);
      if (frame < 0) break;
    end

    slots_seen = 0;
    foreach (slot_log[i]) begin
      if (slot_log[i].at > t && slot_log[i].at <= last_launch) slots_seen++;
    end
    check(slots_seen == slots_expected, $sformatf(
          "%0d slots, expected %0d", slots_seen, slots_expected));
    if (abort_detect >= 0) begin
      int later[$];
      later = slot_log.find_index with (item.at > abort_detect && item.at < abort_detect + 40);
      check(later.size() == 0, "slot launched after the abort");
      check(abort_log.size() > 0 && abort_log[$] == abort_detect + 1,
            "abort_o not one cycle after the error");
    end
    return last_launch;
  endfunction

  // predicted cycle of the last launch of a firing, from the frame schedule
  function automatic int predict_last_launch(int fire_at, entry_t e);
    int f;
    int frames;
    f = predicted_frame_after(fire_at + FirstPulse);
    frames = (e.first_sample + e.depth_count) * e.dec;
    return f + (frames - 1) * FramePeriod + 3;
  endfunction

  task automatic wait_cycle(int c);
    while (cycle < c) @(negedge clk);
  endtask

  task automatic wait_idle();
    @(negedge clk);
    while (status.in_flight) @(negedge clk);
  endtask

  // capacity rule of the specification
  function automatic bit capacity(int lines, int dec, bit ch128);
    return lines >= 1 && lines <= 16 && lines * (ch128 ? 2 : 1) <= 8 * dec;
  endfunction

  localparam int SpareEntry = 5;

  entry_t bank_a[3];
  entry_t bank_b[1];
  entry_t spare;

  function automatic entry_t lookup(event_t ev);
    if (entry_matches(ev, bank_b[0])) return bank_b[0];
    for (int i = 0; i < 2; i++) begin
      if (entry_matches(ev, bank_a[i]) && ev.event_index == 8'(i)) return bank_a[i];
    end
    check(0, $sformatf("event %0d does not match a written entry", ev.event_index));
    return bank_a[0];
  endfunction

  // fire the prepared event with a software trigger and return the fire cycle
  task automatic wait_prepared();
    int last_fire;
    last_fire = (fire_log.size() > 0) ? fire_log[$].at : -1;
    if (load_log.size() > 0 && load_log[$] > last_fire) last_fire = load_log[$];
    @(negedge clk);
    while (!(prepare_log.size() > 0 && prepare_log[$].at > last_fire && (&prep_done))) begin
      @(negedge clk);
    end
  endtask

  task automatic fire_next(output int fire_at);
    int fires;
    wait_prepared();
    fires   = fire_log.size();
    fire_at = cycle + 12;
    soft_trigger_at(fire_at - 1);
    wait_cycle(fire_at + 1);
    check(fire_log.size() == fires + 1 && fire_log[$].at == fire_at, "software trigger fire time");
  endtask

  task automatic run_next();
    int fire_at;
    fire_next(fire_at);
    wait_idle();
    void'(check_firing(
        fire_at,
        lookup(
            fire_log[$].ev
        ),
        int'(fire_log[$].ev.event_index),
        int'(fire_log[$].ev.firing)
    ));
  endtask

  // A commit after ARM waits for the boundary of the frame run from the old
  // bank, whether it arrives during the geometry load (phase 0), while event 0
  // is fetched (1) or once event 0 is ready (2). A commit written together with
  // ARM (3) finds the sequencer stopped and swaps two cycles after the write.
  task automatic commit_after_arm(int phase);
    static int order_entry[3] = '{0, 0, 1};
    static int order_firing[3] = '{0, 1, 0};
    logic [31:0] rdata;
    logic old_bank;
    int swaps;
    int commits;
    int loads;
    int load_dones;
    int prepares;
    int fire_at;
    int boundary_at;

    // old frame active, one-entry frame of bank_b in the shadow bank
    check(!running, "sequencer stopped before the commit case");
    expect_reg(RegFrameLenActive, 32'd3, "old frame length");
    expect_reg(16'(ActiveBase + 60), stored(15, bank_a[0].words[15]), "old bank active");
    expect_reg(16'(EventBase + 60), stored(15, bank_b[0].words[15]), "new bank in the shadow");
    wr(RegFrameLen, 32'd1);
    old_bank = status.active_bank;
    swaps = swap_log.size();
    commits = commit_done_log.size();
    loads = load_log.size();
    load_dones = load_done_log.size();
    prepares = prepare_log.size();

    if (phase == 3) begin
      wr(RegCmd, 32'h5);
      repeat (4) @(negedge clk);
      check(running && load_log.size() == loads + 1, "ARM with COMMIT started the sequencer");
      check(
          swap_log.size() == swaps + 1 && swap_log[$] == last_complete + 2, $sformatf(
          "ARM with COMMIT swapped at %0d, write completed at edge %0d", swap_log[$], last_complete
          ));
      check(commit_done_log.size() == commits + 1, "COMMIT_DONE with ARM");
      wait_prepared();
      check(prepare_log.size() == prepares + 1 && entry_matches(prepare_log[$].ev, bank_b[0]
            ) && prepare_log[$].ev.event_index == 0, "ARM with COMMIT prepared the new bank");
    end else begin
      wr(RegCmd, 32'h1);
      case (phase)
        0: wr(RegCmd, 32'h4);
        1: begin
          while (load_done_log.size() == load_dones) @(negedge clk);
          wait_cycle(load_done_log[$] + 2);
          wr(RegCmd, 32'h4);
        end
        default: begin
          while (load_log.size() == loads) @(negedge clk);
          wait_prepared();
          wait_cycle(cycle + 10);
          wr(RegCmd, 32'h4);
        end
      endcase
      case (phase)
        0: check(load_done_log.size() == load_dones, "commit landed after the load");
        1:
        check(load_done_log.size() == load_dones + 1 && prepare_log.size() == prepares,
              "commit landed outside the fetch of event 0");
        default:
        check(prepare_log.size() == prepares + 1 && (&prep_done) && fire_log[$].at < load_log[$],
              "commit landed outside the ready state");
      endcase

      // pending until the boundary, shadow bank and FRAME_LEN locked
      rd(RegStatus, rdata);
      check(rdata[3:0] == {1'b0, old_bank, 2'b11}, $sformatf(
            "STATUS 0x%08h with a pending commit", rdata));
      wr(16'h40C4, 32'h0, 1'b1);
      wr(RegFrameLen, 32'd2, 1'b1);
      expect_reg(RegFrameLen, 32'd1, "FRAME_LEN kept while pending");
      check(swap_log.size() == swaps && commit_done_log.size() == commits,
            "commit after ARM swapped before the boundary");

      // the old frame runs to its boundary
      for (int position = 0; position < 3; position++) begin
        fire_next(fire_at);
        check(entry_matches(fire_log[$].ev, bank_a[order_entry[position]]
              ) && fire_log[$].ev.event_index == 8'(order_entry[position]) &&
                  fire_log[$].ev.firing == 8'(order_firing[position]),
              "old frame fired after the commit");
        if (position < 2) begin
          wait_idle();
          void'(check_firing(
              fire_at, bank_a[order_entry[position]], order_entry[position], order_firing[position]
          ));
          check(swap_log.size() == swaps, "swap inside the old frame");
        end
      end
      boundary_at = predict_last_launch(fire_at, bank_a[1]);
      wait_idle();
      void'(check_firing(fire_at, bank_a[1], 1, 0));
      check(boundary_log.size() > 0 && boundary_log[$] == boundary_at, "old frame boundary");
      check(swap_log.size() == swaps + 1 && swap_log[$] == boundary_at + 1, $sformatf(
            "swap at %0d, boundary %0d", swap_log[$], boundary_at));
      check(commit_done_log.size() == commits + 1 && commit_done_log[$] == boundary_at,
            "COMMIT_DONE at the boundary");
      wait_prepared();
      check(prepare_log[$].at > boundary_at && entry_matches(prepare_log[$].ev, bank_b[0]
            ) && prepare_log[$].ev.event_index == 0, "next frame prepared from the new bank");
    end
    expect_reg(RegFrameLenActive, 32'd1, "FRAME_LEN_ACTIVE after the swap");
    rd(RegStatus, rdata);
    check(rdata[3:0] == {1'b0, !old_bank, 2'b01}, $sformatf("STATUS 0x%08h after the swap", rdata));

    // stop, then swap back with the old frame length
    wr(RegCmd, 32'h2);
    repeat (4) @(negedge clk);
    check(!running, "STOP with the new frame prepared");
    wr(RegFrameLen, 32'd3);
    wr(RegCmd, 32'h4);
    repeat (4) @(negedge clk);
    check(status.active_bank == old_bank && active_length == 9'd3, "swap back while stopped");
    wr(RegIntStatus, 32'h7ff);
  endtask

  // A STOP during a preparation leaves the sequencer running until every unit
  // has reported the preparation done, and no unit is prepared again before.
  always @(posedge clk) begin
    if (rst_n && prepare)
      check(prep_wait[0] == 0 && prep_wait[1] == 0 && prep_wait[2] == 0,
            "prepare while a unit is still preparing");
  end

  task automatic stop_in_preparation();
    int prepares;
    int loads;
    int done_at;
    int stopped_at;

    check(!running, "sequencer stopped before the STOP in preparation case");
    wr(RegCtrl, 32'(TrigSoftware));
    prep_extra = 200;

    // STOP during the geometry load: the load finishes, nothing is prepared
    prepares = prepare_log.size();
    loads = load_done_log.size();
    wr(RegCmd, 32'h1);
    wr(RegCmd, 32'h2);
    while (running) @(negedge clk);
    check(load_done_log.size() == loads + 1, "STOP during the load waits for its end");
    check(prepare_log.size() == prepares, "STOP during the load prepares nothing");

    // STOP during the preparation of event 0
    for (int offset = 0; offset < 3; offset++) begin
      wr(RegCmd, 32'h1);
      while (prepare_log.size() == prepares) @(negedge clk);
      prepares = prepare_log.size();
      repeat (offset * 80) @(negedge clk);
      wr(RegCmd, 32'h2);
      done_at = -1;
      while (running) begin
        if (done_at < 0 && (&prep_done)) done_at = cycle;
        @(negedge clk);
      end
      stopped_at = cycle;
      check(done_at >= 0 && stopped_at - done_at <= 3, $sformatf(
            "STOP %0d cycles into the preparation: stopped at %0d, preparation done at %0d",
            offset * 80, stopped_at, done_at));
      check(prepare_log.size() == prepares, "no second preparation after STOP");
    end
    prep_extra = 0;

    // the next ARM loads and prepares event 0 afresh and fires it
    loads = load_log.size();
    wr(RegCmd, 32'h1);
    while (load_log.size() == loads) @(negedge clk);
    wait_prepared();
    check(prepare_log[$].ev.event_index == 8'd0 && prepare_log[$].at > load_log[$],
          "ARM after a STOP in preparation prepares event 0 after a load");
    run_next();
    wr(RegCmd, 32'h2);
    while (running) @(negedge clk);
  endtask

  // depth counts at and past the ends of the specified range
  localparam int SpecMaxDepth = 2048;

  function automatic int clamped_depth(logic [31:0] timing);
    int written;
    written = int'(timing[27:16]);
    if (written == 0) return 1;
    if (written > SpecMaxDepth) return SpecMaxDepth;
    return written;
  endfunction

  task automatic depth_clamp();
    static int written[5] = '{0, 1, 2048, 2049, 4095};
    entry_t entries[5];
    int swaps;
    int loads;
    int fire_at;

    check(!running, "sequencer stopped before the depth count case");
    foreach (written[i]) begin
      entries[i] = make_entry(1, 2, 0, 0, written[i], 1, 'hd0 + i);
      write_entry(i, entries[i]);
    end
    wr(RegFrameLen, 32'd5);
    swaps = swap_log.size();
    wr(RegCmd, 32'h4);
    repeat (4) @(negedge clk);
    check(swap_log.size() == swaps + 1, "depth count frame committed");
    wr(RegIntStatus, 32'h7ff);
    loads = load_log.size();
    wr(RegCmd, 32'h1);
    while (load_log.size() == loads) @(negedge clk);

    foreach (entries[i]) begin
      entry_t e;
      int expected;
      e = entries[i];
      expected = clamped_depth(e.words[1]);
      e.depth_count = expected;
      e.words[1][27:16] = 12'(expected);

      wait_prepared();
      check(prepare_log[$].ev.event_index == 8'(i) && prepare_log[$].ev.entry.depth_count ==
            DepthCountW'(expected), $sformatf(
            "depth count %0d prepared as %0d, expected %0d", written[i],
            prepare_log[$].ev.entry.depth_count, expected));
      fire_next(fire_at);
      check(fire_log[$].ev.event_index == 8'(i) && entry_matches(fire_log[$].ev, e), $sformatf(
            "depth count %0d fired as %0d, expected %0d", written[i],
            fire_log[$].ev.entry.depth_count, expected));
      wait_idle();
      void'(check_firing(fire_at, e, i, 0));
    end

    wr(RegCmd, 32'h2);
    repeat (4) @(negedge clk);
    check(!running, "STOP after the depth count frame");
    wr(RegIntStatus, 32'h7ff);
  endtask

  // CTRL.rtb, LINE_BASE and LINE_STEP read back as written. The prepared event
  // and the slot words carry them with rtb set and zero with it clear, also for
  // an old table whose word 15 holds a sign-extended angle tag.
  task automatic rtb_fields();
    static logic [2:0] ctrl_top[5] = '{3'b001, 3'b000, 3'b001, 3'b110, 3'b111};
    static logic [31:0] angle_word[5] = '{
        32'h11F3_0a0b,
        32'hFFFF_8000,
        32'h0010_7fff,
        32'hE123_4567,
        32'hFFFF_FFFF
    };
    entry_t entries[5];
    int swaps;
    int loads;
    int fire_at;

    check(!running, "sequencer stopped before the RTB field case");
    foreach (entries[i]) begin
      entries[i] = make_entry(2, 2, 0, 1, 3, 1, 'he0 + i);
      entries[i].words[0][31:29] = ctrl_top[i];
      entries[i].words[15] = angle_word[i];
      write_entry(i, entries[i]);
      expect_reg(16'(EventBase + 64 * i), entries[i].words[0] & 32'h3FFF_FFFF,
                 "CTRL with rtb read back");
      expect_reg(16'(EventBase + 64 * i + 60), entries[i].words[15] & 32'h1FFF_FFFF,
                 "word 15 read back");
    end
    wr(RegFrameLen, 32'd5);
    swaps = swap_log.size();
    wr(RegCmd, 32'h4);
    repeat (4) @(negedge clk);
    check(swap_log.size() == swaps + 1, "RTB field frame committed");
    expect_reg(16'(ActiveBase + 60), 32'h11F3_0a0b, "active word 15 read back");
    wr(RegIntStatus, 32'h7ff);
    loads = load_log.size();
    wr(RegCmd, 32'h1);
    while (load_log.size() == loads) @(negedge clk);

    foreach (entries[i]) begin
      event_t ev;
      bit rtb;
      rtb = ctrl_top[i][0];
      wait_prepared();
      ev = prepare_log[$].ev;
      check(ev.event_index == 8'(i) && ev.entry.ctrl.rtb == rtb, $sformatf(
            "entry %0d prepared with rtb %0d", i, ev.entry.ctrl.rtb));
      check(ev.entry.line_base == (rtb ? angle_word[i][23:16] : 8'd0) &&
              ev.entry.line_step == (rtb ? angle_word[i][28:24] : 5'd0) &&
              ev.entry.angle == angle_word[i][15:0] && ev.entry.reserved15 == '0 &&
              ev.entry.ctrl.reserved30 == '0, $sformatf(
            "entry %0d prepared with LINE_BASE %0d, LINE_STEP %0d, angle 0x%04h", i,
            ev.entry.line_base, ev.entry.line_step, ev.entry.angle));
      fire_next(fire_at);
      check(fire_log[$].ev.event_index == 8'(i) && entry_matches(fire_log[$].ev, entries[i]),
            $sformatf("entry %0d fired with other fields", i));
      wait_idle();
      void'(check_firing(fire_at, entries[i], i, 0));
    end

    wr(RegCmd, 32'h2);
    repeat (4) @(negedge clk);
    check(!running, "STOP after the RTB field frame");
    wr(RegIntStatus, 32'h7ff);
  endtask

  // cascade pair: chip 0 is the primary and chip 1 the secondary, each with its
  // own register file, their marker ports wired to each other
  localparam int Prim = 0;
  localparam int Sec = 1;
  localparam int LinkDirect = 0;
  localparam int LinkSynthetic = 1;

  logic                          c_rst_n        [2];
  logic                          c_psel         [2];
  logic                          c_penable      [2];
  logic                          c_pwrite       [2];
  logic        [   ApbAddrW-1:0] c_paddr        [2];
  logic        [   ApbDataW-1:0] c_pwdata       [2];
  logic        [   ApbDataW-1:0] c_prdata       [2];
  logic                          c_pready       [2];
  logic                          c_pslverr      [2];
  cfg_t                          c_cfg          [2];
  cmd_t                          c_cmd          [2];
  table_req_t                    c_table_req    [2];
  table_rsp_t                    c_table_rsp    [2];
  status_t                       c_status       [2];
  count_t                        c_count        [2];
  irq_src_t                      c_irq_src      [2];
  logic                          c_irq          [2];
  logic                          c_running      [2];
  logic                          c_shadow_locked[2];
  logic        [EventCountW-1:0] c_active_length[2];
  logic        [           31:0] c_frame_count  [2];
  logic                          c_frame_entry  [2];
  logic                          c_afe_in_reset [2];
  logic                          c_rate_error   [2];
  logic                          c_sum_error    [2];
  logic                          c_trig         [2];
  bit                            c_sum_stale    [2] = '{1'b0, 1'b0};
  casc_mark_t                    c_mark_out     [2];
  casc_mark_t                    c_mark_in      [2];
  rx_tag_t                       c_rx_tag       [2];
  slot_t                         c_slot         [2];
  event_t                        c_event        [2];
  logic                          c_prepare      [2];
  logic        [            2:0] c_prep_done    [2];
  logic                          c_fire         [2];
  logic                          c_first_pulse  [2];
  logic signed [        TcW-1:0] c_tc           [2];
  logic                          c_tc_valid     [2];
  logic                          c_load_start   [2];
  logic                          c_load_done    [2];
  logic                          c_abort        [2];
  logic                          c_refused      [2];

  initial begin
    for (int c = 0; c < 2; c++) begin
      c_rst_n[c]        = 1'b0;
      c_frame_entry[c]  = 1'b0;
      c_afe_in_reset[c] = 1'b0;
      c_rate_error[c]   = 1'b0;
      c_sum_error[c]    = 1'b0;
      c_trig[c]         = 1'b0;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_chip
    rkb_dv_apb_driver u_apb (
        .clk_i    (clk),
        .psel_o   (c_psel[c]),
        .penable_o(c_penable[c]),
        .pwrite_o (c_pwrite[c]),
        .paddr_o  (c_paddr[c]),
        .pwdata_o (c_pwdata[c]),
        .prdata_i (c_prdata[c]),
        .pready_i (c_pready[c]),
        .pslverr_i(c_pslverr[c])
    );

    rkb_regfile u_regfile (
        .clk_i           (clk),
        .rst_ni          (c_rst_n[c]),
        .psel_i          (c_psel[c]),
        .penable_i       (c_penable[c]),
        .pwrite_i        (c_pwrite[c]),
        .paddr_i         (c_paddr[c]),
        .pwdata_i        (c_pwdata[c]),
        .pstrb_i         (4'hf),
        .pprot_i         (3'b000),
        .prdata_o        (c_prdata[c]),
        .pready_o        (c_pready[c]),
        .pslverr_o       (c_pslverr[c]),
        .cfg_o           (c_cfg[c]),
        .cmd_o           (c_cmd[c]),
        .table_req_o     (c_table_req[c]),
        .table_rsp_i     (c_table_rsp[c]),
        .tables_locked_i (c_running[c]),
        .shadow_locked_i (c_shadow_locked[c]),
        .status_i        (c_status[c]),
        .active_length_i (c_active_length[c]),
        .count_i         (c_count[c]),
        .pattern_errors_i('0),
        .irq_src_i       (c_irq_src[c]),
        .irq_o           (c_irq[c])
    );

    rkb_event_seq u_seq (
        .clk_i                 (clk),
        .rst_ni                (c_rst_n[c]),
        .cfg_i                 (c_cfg[c]),
        .cmd_i                 (c_cmd[c]),
        .table_req_i           (c_table_req[c]),
        .table_rsp_o           (c_table_rsp[c]),
        .trig_i                (c_trig[c]),
        .frame_entry_i         (c_frame_entry[c]),
        .afe_in_reset_i        (c_afe_in_reset[c]),
        .frame_rate_error_i    (c_rate_error[c]),
        .cascade_error_i       (c_sum_error[c]),
        .cascade_error_event_i (c_status[c].event_index),
        .cascade_error_firing_i(c_status[c].firing + FiringW'(c_sum_stale[c])),
        .casc_mark_i           (c_mark_in[c]),
        .casc_mark_o           (c_mark_out[c]),
        .rx_tag_o              (c_rx_tag[c]),
        .slot_o                (c_slot[c]),
        .event_o               (c_event[c]),
        .prepare_o             (c_prepare[c]),
        .tx_prep_done_i        (c_prep_done[c][0]),
        .delay_prep_done_i     (c_prep_done[c][1]),
        .apod_prep_done_i      (c_prep_done[c][2]),
        .fire_o                (c_fire[c]),
        .first_pulse_i         (c_first_pulse[c]),
        .tx_done_i             (1'b0),
        .tc_o                  (c_tc[c]),
        .tc_valid_o            (c_tc_valid[c]),
        .load_start_o          (c_load_start[c]),
        .load_done_i           (c_load_done[c]),
        .abort_o               (c_abort[c]),
        .refused_o             (c_refused[c]),
        .running_o             (c_running[c]),
        .shadow_locked_o       (c_shadow_locked[c]),
        .active_length_o       (c_active_length[c]),
        .frame_count_o         (c_frame_count[c]),
        .status_o              (c_status[c]),
        .ring_write_i          ('0),
        .sequence_i            ('0),
        .dma_stopped_i         (1'b0),
        .count_o               (c_count[c]),
        .irq_o                 (c_irq_src[c])
    );

    // unit stubs, a slow preparation can be asked for
    logic [FirstPulse-1:0] fire_line = '0;
    int                    prep_left = 0;
    int                    load_left = 0;

    assign c_first_pulse[c] = fire_line[FirstPulse-1];

    always @(posedge clk) begin
      // a new fire restarts the count, as in the transmit sequencer, so the
      // first pulse of a firing aborted early does not land in the next one
      fire_line      <= (c_fire[c] && c_rst_n[c]) ? FirstPulse'(1) : (fire_line << 1);
      c_load_done[c] <= 1'b0;
      if (c_load_start[c]) load_left <= load_length[c];
      else if (load_left == 1) begin
        c_load_done[c] <= 1'b1;
        load_left <= 0;
      end else if (load_left > 1) load_left <= load_left - 1;
      if (c_prepare[c]) begin
        c_prep_done[c] <= 3'b000;
        prep_left <= prep_slow[c] ? 1000 : $urandom_range(3, 40);
      end else if (prep_left == 1) begin
        c_prep_done[c] <= 3'b111;
        prep_left <= 0;
      end else if (prep_left > 1) prep_left <= prep_left - 1;
    end
  end

  bit prep_slow[2] = '{1'b0, 1'b0};
  int load_length[2] = '{LoadCycles, LoadCycles};

  initial begin
    c_prep_done[0] = 3'b111;
    c_prep_done[1] = 3'b111;
  end

  // frames, chip 1 skewed from chip 0 by skew cycles
  bit c_frames_on = 1'b0;
  int skew = 0;
  int frame_phase = 0;
  bit c_frame_at[2][int];

  function automatic bit frame_due(int chip, int at);
    int rel;
    rel = at - frame_phase - ((chip == Sec) ? skew : 0);
    return c_frames_on && (((rel % FramePeriod) + FramePeriod) % FramePeriod == 0);
  endfunction

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < 2; c++) begin
      c_frame_entry[c] = frame_due(c, cycle);
      if (c_frame_entry[c]) c_frame_at[c][cycle] = 1'b1;
    end
  end

  // link into the primary: the secondary's output, or markers made by the
  // testbench at E_n + offset + 1 for the primary's frames n of one firing
  int         link_mode = LinkDirect;
  int         synth_first = -1;
  int         synth_frames = 0;
  int         synth_offset = 0;
  casc_mark_t synth_mark;
  bit         cut_to_secondary = 1'b0;

  always @(posedge clk) begin
    #1;
    synth_mark = '0;
    if (synth_first >= 0) begin
      int rel;
      rel = cycle - synth_first - synth_offset - 1;
      if (rel >= 0 && rel % FramePeriod == 0 && rel / FramePeriod < synth_frames) begin
        synth_mark.frame = 1'b1;
        synth_mark.window = 1'b1;
        synth_mark.frame_tag = FrameTagW'(rel / FramePeriod);
      end
    end
  end

  // a start message made by the testbench, put on the secondary's input for a cycle
  bit                       inject_start = 1'b0;
  logic       [ EventW-1:0] inject_event = '0;
  logic       [FiringW-1:0] inject_firing = '0;
  casc_mark_t               inject_mark;

  always_comb begin
    inject_mark             = c_mark_out[Prim];
    inject_mark.start       = 1'b1;
    inject_mark.event_index = inject_event;
    inject_mark.firing      = inject_firing;
  end

  assign c_mark_in[Prim] = (link_mode == LinkSynthetic) ? synth_mark : c_mark_out[Sec];
  assign c_mark_in[Sec]  = cut_to_secondary ? '0 : (inject_start ? inject_mark : c_mark_out[Prim]);

  // monitors
  typedef struct {
    int         at;
    casc_mark_t mark;
  } mark_rec_t;

  slot_rec_t  c_slot_log    [2]                 [$];
  event_rec_t c_fire_log    [2]                 [$];
  event_rec_t c_prepare_log [2]                 [$];
  int         c_tc_at       [2]                 [$];
  int         c_tc_value    [2]                 [$];
  int         c_abort_log   [2]                 [$];
  int         c_boundary_log[2]                 [$];
  int         c_swap_log    [2]                 [$];
  int         c_read_log    [2]                 [$];
  mark_rec_t  c_message_log [2]                 [$];
  int         c_refused_log [2]                 [$];
  int         c_load_done_log[2]                [$];
  int         c_prep_end_log[2]                 [$];
  bit         c_prep_all_last[2] = '{1'b1, 1'b1};
  logic       c_bank_last   [2] = '{1'b0, 1'b0};
  logic       c_start_last  [2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!c_rst_n[c]) begin
        check(c_mark_out[c] == '0, $sformatf("chip %0d in reset drives its marker port", c));
      end else begin
        if (c_slot[c].valid) c_slot_log[c].push_back('{cycle, c_slot[c]});
        if (c_fire[c]) c_fire_log[c].push_back('{cycle, c_event[c]});
        if (c_prepare[c]) c_prepare_log[c].push_back('{cycle, c_event[c]});
        if (c_tc_valid[c]) begin
          c_tc_at[c].push_back(cycle);
          c_tc_value[c].push_back(int'(c_tc[c]));
        end
        if (c_abort[c]) c_abort_log[c].push_back(cycle);
        if (c_load_done[c]) c_load_done_log[c].push_back(cycle);
        if ((&c_prep_done[c]) && !c_prep_all_last[c]) c_prep_end_log[c].push_back(cycle);
        if (c_count[c].frame) c_boundary_log[c].push_back(cycle);
        if (c_status[c].active_bank != c_bank_last[c]) c_swap_log[c].push_back(cycle);
        c_bank_last[c] <= c_status[c].active_bank;
        if (c_mark_out[c].start || c_mark_out[c].commit || c_mark_out[c].abort) begin
          c_message_log[c].push_back('{cycle, c_mark_out[c]});
        end

        // a refusal is counted in its own cycle, the cycle after the start message
        if (c_refused[c]) begin
          c_refused_log[c].push_back(cycle);
          check(c_start_last[c], $sformatf(
                "chip %0d refused a start without a start message on casc_mark_i", c));
          check(c_count[c].cascade_error && c_irq_src[c].cascade_error, $sformatf(
                "chip %0d refused start not counted in its cycle", c));
        end
      end
      c_start_last[c] <= c_rst_n[c] && c_mark_in[c].start;
      c_prep_all_last[c] <= &c_prep_done[c];
    end
  end

  // each refused start of the secondary pulses refused_o once, in the cycle
  // after its start message is on casc_mark_i
  task automatic expect_refused(int start_at, int earlier, string what);
    check(c_refused_log[Sec].size() == earlier + 1 && c_refused_log[Sec][$] == start_at + 1,
          $sformatf("%s: %0d refused pulses, last at %0d, expected one at %0d", what,
                    c_refused_log[Sec].size() - earlier,
                    c_refused_log[Sec].size() > 0 ? c_refused_log[Sec][$] : -1, start_at + 1));
  endtask

  // the secondary's provisional frame 0 given up for its next frame
  int restarts = 0;

  always @(posedge clk) begin
    if (c_rst_n[Sec] && g_chip[Sec].u_seq.u_rx_timeline.restart) restarts++;
    if (c_rst_n[Prim] && g_chip[Prim].u_seq.read_req) c_read_log[Prim].push_back(cycle);
    if (c_rst_n[Sec] && g_chip[Sec].u_seq.read_req) c_read_log[Sec].push_back(cycle);
    if (!c_rst_n[Sec]) begin
      check(g_chip[Sec].u_seq.u_cascade_link.mark_in_q == '0, "secondary in reset took a marker");
    end
  end

  // the sequencer's ready state, reached after any resynchronization
  localparam int SeqLoadCode = 1;
  localparam int SeqFetchCode = 2;
  localparam int SeqPrepWaitCode = 5;
  localparam int SeqReadyCode = 6;

  // the secondary's state in each cycle with a commit message on its receive register
  mark_rec_t c_commit_in_log  [$];
  int        c_commit_in_state[$];

  always @(posedge clk) begin
    if (c_rst_n[Sec] && g_chip[Sec].u_seq.u_event_fsm.commit_message_i) begin
      c_commit_in_log.push_back('{cycle, g_chip[Sec].u_seq.u_cascade_link.partner_mark_o});
      c_commit_in_state.push_back(int'(g_chip[Sec].u_seq.u_event_fsm.state_q));
    end
  end

  function automatic bit seq_ready(int chip);
    if (chip == Prim) return int'(g_chip[Prim].u_seq.u_event_fsm.state_q) == SeqReadyCode;
    return int'(g_chip[Sec].u_seq.u_event_fsm.state_q) == SeqReadyCode
        && !g_chip[Sec].u_seq.u_event_fsm.resync_q;
  endfunction

  // APB master of one chip
  task automatic capb(input int chip, input bit write, input logic [15:0] addr,
                      input logic [31:0] data, output logic [31:0] rdata, output bit err);
    int wait_cycles;
    if (chip == Prim) g_chip[Prim].u_apb.transfer(write, addr, data, rdata, err, wait_cycles);
    else g_chip[Sec].u_apb.transfer(write, addr, data, rdata, err, wait_cycles);
    last_complete = cycle;
  endtask

  task automatic cwr(input int chip, input logic [15:0] addr, input logic [31:0] data,
                     input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    capb(chip, 1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("chip %0d write 0x%04h: pslverr %0d", chip, addr, err));
  endtask

  task automatic crd(input int chip, input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    capb(chip, 1'b0, addr, '0, rdata, err);
    check(!err, $sformatf("chip %0d read 0x%04h failed", chip, addr));
  endtask

  task automatic cexpect(input int chip, input logic [15:0] addr, input logic [31:0] expected,
                         input string what);
    logic [31:0] rdata;
    crd(chip, addr, rdata);
    check(rdata == expected, $sformatf(
          "chip %0d %s: 0x%08h, expected 0x%08h", chip, what, rdata, expected));
  endtask

  task automatic cwait_idle();
    @(negedge clk);
    while (c_status[Prim].in_flight || c_status[Sec].in_flight) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic cwait_prepared(int chip);
    int last_fire;
    last_fire = (c_fire_log[chip].size() > 0) ? c_fire_log[chip][$].at : -1;
    @(negedge clk);
    while (!(c_prepare_log[chip].size() > 0 && c_prepare_log[chip][$].at > last_fire &&
             (&c_prep_done[chip]) && seq_ready(
        chip
    ) && !c_status[chip].in_flight)) begin
      @(negedge clk);
    end
  endtask

  // primary software trigger whose registered pulse is in cycle accept_at - 1,
  // so the primary fires in cycle accept_at + 1
  task automatic primary_trigger_at(int fire_at);
    while (cycle < fire_at - 5) @(negedge clk);
    cwr(Prim, RegCmd, 32'h8);
    check(last_complete == fire_at - 2, $sformatf(
          "primary trigger write at %0d, wanted %0d", last_complete, fire_at - 2));
    wait_cycle(fire_at + 1);
  endtask

  // the frame schedule ahead of the frame log
  function automatic int predicted_chip_frame(int chip, int after);
    for (int f = after + 1; f <= after + FramePeriod; f++) begin
      if (frame_due(chip, f)) return f;
    end
    return -1;
  endfunction

  function automatic int chip_frame_after(int chip, int after);
    for (int f = after + 1; f <= after + 4 * FramePeriod; f++) begin
      if (c_frame_at[chip].exists(f)) return f;
    end
    return -1;
  endfunction

  // the partner frame within CascadePairWindow cycles
  function automatic int paired_frame(int chip, int at);
    for (int f = at - int'(CascadePairWindow); f <= at + int'(CascadePairWindow); f++) begin
      if (c_frame_at[chip].exists(f)) return f;
    end
    return -1;
  endfunction

  // one firing of both chips: start, fire, sample 0 of each, launches at the
  // later frame of each pair
  task automatic check_pair(entry_t e, int fire_at, int event_index, int firing);
    int t;
    int primary_frame;
    int secondary_frame;
    int last_k;
    int n;
    int slots_expected;
    mark_rec_t starts[$];
    event_rec_t fires[$];

    t = fire_at + FirstPulse;
    last_k = e.first_sample + e.depth_count - 1;

    starts = c_message_log[Prim].find with (item.at == fire_at - 1 && item.mark.start);
    check(starts.size() == 1, "start message not CascadeStartLead cycles before the first pulse");
    if (starts.size() == 1) begin
      check(starts[0].mark.event_index == 8'(event_index) && starts[0].mark.firing == 8'(firing),
            "start message event and firing");
    end
    fires = c_fire_log[Sec].find with (item.at == fire_at);
    check(fires.size() == 1, $sformatf("secondary did not fire with the primary at %0d", fire_at));
    if (fires.size() == 1) begin
      check(fires[0].ev.event_index == 8'(event_index) && fires[0].ev.firing == 8'(firing),
            "secondary fired another event");
    end

    primary_frame   = chip_frame_after(Prim, t);
    secondary_frame = paired_frame(Sec, primary_frame);
    check(secondary_frame >= 0, "no secondary frame pairs with sample 0");
    begin
      int idx[$];
      idx = c_tc_at[Prim].find_index with (item == primary_frame + 1);
      check(idx.size() == 1 && c_tc_value[Prim][idx[0]] == primary_frame - 3 - t, "primary tc");
      idx = c_tc_at[Sec].find_index with (item == secondary_frame + 1);
      check(idx.size() == 1 && c_tc_value[Sec][idx[0]] == secondary_frame - 3 - t, $sformatf(
            "secondary tc at %0d, sample 0 at %0d, T %0d", secondary_frame + 1, secondary_frame, t
            ));
    end

    n = 0;
    slots_expected = 0;
    while (primary_frame >= 0 && secondary_frame >= 0) begin
      if (n % e.dec == e.dec - 1) begin
        int k;
        int launch;
        k = n / e.dec;
        launch = ((primary_frame > secondary_frame) ? primary_frame : secondary_frame) + 3;
        for (int c = 0; c < 2; c++) begin
          slot_rec_t found[$];
          found = c_slot_log[c].find with (item.at == launch);
          check(
              found.size() == 1 && found[0].slot.sample == 16'(k) &&
                found[0].slot.event_index == 8'(event_index) && found[0].slot.firing == 8'(firing),
              $sformatf("chip %0d: no slot of k %0d at %0d (skew %0d)", c, k, launch, skew));
        end
        slots_expected++;
        if (k == last_k) break;
      end
      n++;
      primary_frame   = chip_frame_after(Prim, primary_frame);
      secondary_frame = chip_frame_after(Sec, secondary_frame);
    end
    for (int c = 0; c < 2; c++) begin
      int seen[$];
      seen = c_slot_log[c].find_index with (item.at > t && item.at < t + 400);
      check(seen.size() == slots_expected, $sformatf(
            "chip %0d: %0d slots, expected %0d", c, seen.size(), slots_expected));
    end
  endtask

  task automatic expect_cascade_errors(int primary_count, int secondary_count, string what);
    cexpect(Prim, RegCascadeErrorCount, 32'(primary_count), {what, ", CASCADE_ERROR_COUNT"});
    cexpect(Sec, RegCascadeErrorCount, 32'(secondary_count), {what, ", CASCADE_ERROR_COUNT"});
  endtask

  task automatic run_cascade();
    entry_t casc_a[2];
    entry_t casc_b;
    logic [31:0] rdata;
    int fire_at;
    int errors_p;
    int errors_s;
    int refusals;

    c_rst_n[Prim] = 1'b1;
    c_rst_n[Sec]  = 1'b1;
    repeat (2) @(negedge clk);

    // roles, identical tables, the secondary swaps on the primary's commit message
    cwr(Prim, RegCtrl, 32'(TrigSoftware) | (32'(RolePrimary) << 2));
    cwr(Sec, RegCtrl, 32'(TrigSoftware) | (32'(RoleSecondary) << 2));
    casc_a[0] = make_entry(2, 2, 1, 2, 4, 2, 'hc0);
    casc_a[1] = make_entry(1, 4, 0, 0, 3, 1, 'hc1);
    casc_b    = make_entry(3, 2, 0, 1, 3, 1, 'hcb);
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2; i++) begin
        for (int w = 0; w < 16; w++) cwr(c, 16'(EventBase + 64 * i + 4 * w), casc_a[i].words[w]);
      end
      cwr(c, RegFrameLen, 32'd2);
    end
    cwr(Sec, RegCmd, 32'h4);
    repeat (4) @(negedge clk);
    check(c_swap_log[Sec].size() == 0 && !c_shadow_locked[Sec], "commit written to the secondary");
    cexpect(Sec, RegRejectCount, 32'd1, "REJECT_COUNT after a commit to the secondary");
    cwr(Sec, RegFrameLen, 32'd2);
    cwr(Prim, RegCmd, 32'h4);
    repeat (6) @(negedge clk);
    check(c_swap_log[Prim].size() == 1 && c_swap_log[Prim][0] == last_complete + 2,
          "primary commit while stopped");
    check(c_swap_log[Sec].size() == 1 && c_swap_log[Sec][0] == c_swap_log[Prim][0] + 2,
          "secondary swap on the commit message");
    begin
      mark_rec_t commits[$];
      commits = c_message_log[Prim].find with (item.mark.commit);
      check(commits.size() == 1 && commits[0].at == c_swap_log[Prim][0],
            "commit message in the cycle after the swap");
    end
    for (int c = 0; c < 2; c++) begin
      cexpect(c, RegFrameLenActive, 32'd2, "FRAME_LEN_ACTIVE after the commit");
      cexpect(c, RegIntStatus, 32'h200, "COMMIT_DONE");
      cwr(c, RegIntStatus, 32'h7ff);
    end

    // arm, frames on
    frame_phase = 3;
    skew = 0;
    c_frames_on = 1'b1;
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);

    // the secondary's own trigger is counted, and it never fires on it
    cwait_prepared(Sec);
    cwr(Sec, RegCmd, 32'h8);
    repeat (4) @(negedge clk);
    check(c_fire_log[Sec].size() == 0, "secondary fired on its own trigger");
    cexpect(Sec, RegMissedTrigCount, 32'd1, "secondary's own trigger counted");

    // start and launch at every frame phase and skews within the pairing window
    begin
      static int skews[7] = '{0, 1, -1, 2, -2, 4, -4};
      static int order_entry[3] = '{0, 0, 1};
      static int order_firing[3] = '{0, 1, 0};
      int position;
      position = 0;
      foreach (skews[s]) begin
        skew = skews[s];
        for (int phase = 0; phase < FramePeriod; phase++) begin
          cwait_prepared(Prim);
          cwait_prepared(Sec);
          fire_at = cycle + 12;
          while ((fire_at + FirstPulse - frame_phase) % FramePeriod != phase) fire_at++;
          primary_trigger_at(fire_at);
          wait_cycle(fire_at + 2);
          check(c_fire_log[Prim].size() > 0 && c_fire_log[Prim][$].at == fire_at,
                "primary fire time");
          cwait_idle();
          check_pair(casc_a[order_entry[position]], fire_at, order_entry[position],
                     order_firing[position]);
          position = (position + 1) % 3;
        end
      end
    end
    expect_cascade_errors(0, 0, "paired firings");
    check(restarts > 0 && restarts < 7 * FramePeriod, $sformatf(
          "secondary moved its frame 0 in %0d of %0d firings", restarts, 7 * FramePeriod));
    for (int c = 0; c < 2; c++) begin
      check(c_abort_log[c].size() == 0, $sformatf("chip %0d aborted while paired", c));
    end
    skew = 0;
    errors_p = 0;
    errors_s = 0;

    // refused start: the secondary is still preparing, counts the error, sends
    // an abort and prepares the firing after the named one
    begin
      event_t named;
      event_t next_primary;
      mark_rec_t aborts[$];
      int refused_at;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      prep_slow[Sec] = 1'b1;
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      cwait_prepared(Prim);
      named = c_event[Prim];
      check(!(&c_prep_done[Sec]), "secondary still preparing");
      refusals = c_refused_log[Sec].size();
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      prep_slow[Sec] = 1'b0;
      refused_at = fire_at;
      errors_p++;
      errors_s++;
      expect_cascade_errors(errors_p, errors_s, "refused start");
      expect_refused(refused_at - 1, refusals, "start refused while preparing");
      aborts = c_message_log[Sec].find with (item.mark.abort && item.at == refused_at + 1);
      check(
          aborts.size() == 1 && aborts[0].mark.event_index == named.event_index &&
            aborts[0].mark.firing == named.firing,
          "abort message of the refused start");
      check(c_abort_log[Prim].size() == 1 && c_abort_log[Prim][0] == refused_at + 3,
            "primary aborted by the abort message");
      check(c_fire_log[Sec][$].at < refused_at, "secondary fired on a refused start");
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      next_primary = c_event[Prim];
      check(
          c_event[Sec].event_index == next_primary.event_index &&
            c_event[Sec].firing == next_primary.firing &&
            c_event[Sec].entry == next_primary.entry,
          "secondary resynchronized");
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      check(c_fire_log[Sec][$].at == fire_at, "secondary in step after the resynchronization");
      expect_cascade_errors(errors_p, errors_s, "after the resynchronization");
      for (int c = 0; c < 2; c++) begin
        crd(c, RegIntStatus, rdata);
        check(rdata[6], $sformatf("chip %0d CASCADE_ERROR", c));
      end
    end
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);

    // a secondary prepared for another firing refuses the start as well and
    // steps to the firing after the named one
    begin
      mark_rec_t aborts[$];
      int refused_at;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      while (!(c_event[Prim].event_index == 0 && c_event[Prim].firing == 1)) begin
        fire_at = cycle + 12;
        primary_trigger_at(fire_at);
        cwait_idle();
        cwait_prepared(Prim);
        cwait_prepared(Sec);
      end
      cwr(Prim, RegCmd, 32'h2);
      while (c_running[Prim]) @(negedge clk);
      cwr(Prim, RegCmd, 32'h1);
      cwait_prepared(Prim);
      check(
          c_event[Prim].event_index == 0 && c_event[Prim].firing == 0 &&
                c_event[Sec].event_index == 0 && c_event[Sec].firing == 1,
          "primary restarted its frame, secondary one firing ahead");
      refusals = c_refused_log[Sec].size();
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      refused_at = fire_at;
      cwait_idle();
      errors_p++;
      errors_s++;
      expect_cascade_errors(errors_p, errors_s, "start of another firing");
      expect_refused(refused_at - 1, refusals, "start of another firing");
      aborts = c_message_log[Sec].find with (item.mark.abort && item.at == refused_at + 1);
      check(aborts.size() == 1 && aborts[0].mark.event_index == 0 && aborts[0].mark.firing == 0,
            "abort message of the start of another firing");
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      check(
          c_event[Sec].event_index == c_event[Prim].event_index &&
                c_event[Sec].firing == c_event[Prim].firing,
          "secondary resynchronized after a start of another firing");
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      check(c_fire_log[Sec][$].at == fire_at, "secondary in step after another firing's start");
      expect_cascade_errors(errors_p, errors_s, "after the start of another firing");
    end

    // an abort on either chip aborts the partner's firing as a cascade error
    for (int source = 0; source < 2; source++) begin
      int error_at;
      int chip;
      chip = (source == 0) ? Sec : Prim;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      error_at = predicted_chip_frame(Prim, fire_at + FirstPulse) + 5;
      wait_cycle(error_at);
      if (source == 0) c_rate_error[chip] = 1'b1;
      else c_sum_error[chip] = 1'b1;
      @(negedge clk);
      c_rate_error[chip] = 1'b0;
      c_sum_error[chip]  = 1'b0;
      cwait_idle();
      if (source == 0) begin
        errors_p++;
        check(c_abort_log[Sec][$] == error_at + 1, "secondary abort on its rate error");
        check(c_abort_log[Prim][$] == error_at + 4, "primary abort on the abort message");
      end else begin
        errors_p++;
        errors_s++;
        check(c_abort_log[Prim][$] == error_at + 1, "primary abort on a sum error");
        check(c_abort_log[Sec][$] == error_at + 4, "secondary abort on the abort message");
      end
      expect_cascade_errors(errors_p, errors_s, (source == 0) ? "rate error" : "sum error");
    end

    // a sum error that names another firing, a stale sum of an aborted one,
    // leaves the firing in flight alone
    begin
      int aborts;
      int error_at;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      aborts  = c_abort_log[Prim].size();
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      error_at = predicted_chip_frame(Prim, fire_at + FirstPulse) + 5;
      wait_cycle(error_at);
      c_sum_stale[Prim] = 1'b1;
      c_sum_error[Prim] = 1'b1;
      @(negedge clk);
      c_sum_error[Prim] = 1'b0;
      c_sum_stale[Prim] = 1'b0;
      cwait_idle();
      check(c_abort_log[Prim].size() == aborts, "sum error of another firing aborted");
      expect_cascade_errors(errors_p, errors_s, "sum error of another firing");
    end

    // The primary's firing is aborted in its last drain cycle, so its abort
    // message and the start message of the next trigger, accepted in the next
    // cycle, both want the marker port in one cycle. The start keeps its cycle
    // and the abort follows in the next one.
    begin
      event_rec_t aborted;
      event_rec_t started;
      slot_rec_t lasts[$];
      mark_rec_t starts[$];
      mark_rec_t messages[$];
      int last_at;
      int error_at;
      int aborts_s;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      aborts_s = c_abort_log[Sec].size();
      fire_at  = cycle + 12;
      primary_trigger_at(fire_at);
      aborted = c_fire_log[Prim][$];
      do begin
        @(negedge clk);
        lasts = c_slot_log[Prim].find with (item.at > fire_at && item.slot.last);
      end while (lasts.size() == 0);
      last_at  = lasts[0].at;
      error_at = last_at + DrainCycles - 1;
      fire_at  = last_at + DrainCycles + 2;
      fork
        primary_trigger_at(fire_at);
        begin
          wait_cycle(error_at);
          c_sum_error[Prim] = 1'b1;
          @(negedge clk);
          c_sum_error[Prim] = 1'b0;
        end
      join
      cwait_idle();
      errors_p++;
      started = c_fire_log[Prim][$];
      check(started.at == fire_at, "primary fire after the abort in its last drain cycle");
      check(c_abort_log[Prim][$] == error_at + 1, "primary abort in its last drain cycle");
      check(c_abort_log[Sec].size() == aborts_s,
            "secondary aborted by an abort of a drained firing");
      starts = c_message_log[Prim].find with (item.mark.start && item.at == fire_at - 1);
      check(
          starts.size() == 1 && starts[0].mark.event_index == started.ev.event_index &&
            starts[0].mark.firing == started.ev.firing,
          "start message in the cycle of the abort message");
      messages = c_message_log[Prim].find with (item.mark.abort && item.at > error_at);
      check(
          messages.size() == 1 && messages[0].at == fire_at &&
            messages[0].mark.event_index == aborted.ev.event_index &&
            messages[0].mark.firing == aborted.ev.firing && !messages[0].mark.start,
          "abort message after the start message");
      expect_cascade_errors(errors_p, errors_s, "abort meeting a start message");
      check_pair(casc_a[started.ev.event_index], fire_at, int'(started.ev.event_index),
                 int'(started.ev.firing));
    end

    // A start refused by a secondary busy with its firing meets that firing's
    // own abort. The secondary sends its own abort first, then the refusal's.
    begin
      event_rec_t flight;
      mark_rec_t messages[$];
      int error_at;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      flight = c_fire_log[Sec][$];
      check(flight.at == fire_at, "secondary fired before the refused start");
      error_at = predicted_chip_frame(Prim, fire_at + FirstPulse) + 15;
      refusals = c_refused_log[Sec].size();
      wait_cycle(error_at);
      inject_event     = flight.ev.event_index;
      inject_firing    = flight.ev.firing;
      inject_start     = 1'b1;
      c_sum_error[Sec] = 1'b1;
      @(negedge clk);
      inject_start     = 1'b0;
      c_sum_error[Sec] = 1'b0;
      cwait_idle();
      errors_p++;
      errors_s += 2;
      check(c_abort_log[Sec][$] == error_at + 1, "secondary abort on its sum error");
      check(c_abort_log[Prim][$] == error_at + 4, "primary abort on the abort message");
      messages = c_message_log[Sec].find with (item.mark.abort && item.at > error_at);
      check(
          messages.size() == 2 && messages[0].at == error_at + 2 && messages[1].at == error_at + 3 &&
            messages[0].mark.event_index == flight.ev.event_index &&
            messages[0].mark.firing == flight.ev.firing &&
            messages[1].mark.event_index == flight.ev.event_index &&
            messages[1].mark.firing == flight.ev.firing,
          "abort of the secondary's firing and abort of the refused start");
      expect_cascade_errors(errors_p, errors_s, "refused start meeting an abort");
      expect_refused(error_at, refusals, "refused start meeting an abort");
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      check(
          c_event[Sec].event_index == c_event[Prim].event_index &&
            c_event[Sec].firing == c_event[Prim].firing,
          "secondary in step after the refused start and the abort");
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      check(c_fire_log[Sec][$].at == fire_at,
            "secondary fires after the refused start and the abort");
      expect_cascade_errors(errors_p, errors_s, "after the refused start and the abort");
    end

    // commit at the boundary of the primary's last event: both swap before
    // they fetch event 0, CascadePrepareDelay cycles after the boundary
    begin
      int boundary_at;
      int reads;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      while (c_event[Prim].event_index != 1) begin
        fire_at = cycle + 12;
        primary_trigger_at(fire_at);
        cwait_idle();
        cwait_prepared(Prim);
        cwait_prepared(Sec);
      end
      for (int c = 0; c < 2; c++) begin
        for (int w = 0; w < 16; w++) cwr(c, 16'(EventBase + 4 * w), casc_b.words[w]);
        cwr(c, RegFrameLen, 32'd1);
      end
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      boundary_at = predicted_chip_frame(Prim, fire_at + FirstPulse) +
          (casc_a[1].first_sample + casc_a[1].depth_count) * casc_a[1].dec * FramePeriod -
          FramePeriod + 3;
      while (cycle < boundary_at - 3) @(negedge clk);
      reads = c_read_log[Sec].size();
      cwr(Prim, RegCmd, 32'h4);
      cwait_idle();
      check(c_boundary_log[Prim][$] == boundary_at && c_boundary_log[Sec][$] == boundary_at,
            "both boundaries at the last launch");
      check(c_swap_log[Prim][$] == boundary_at + 1 && c_swap_log[Sec][$] == boundary_at + 3,
            "swaps at the boundary and on the commit message");
      for (int c = 0; c < 2; c++) begin
        int first_read[$];
        first_read = c_read_log[c].find with (item > boundary_at);
        check(first_read.size() > 0 && first_read[0] == boundary_at + int'(CascadePrepareDelay),
              $sformatf("chip %0d fetch of event 0 after the boundary", c));
      end
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      check(entry_matches(c_event[Prim], casc_b) && entry_matches(c_event[Sec], casc_b),
            "both chips prepared the new bank");
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      check_pair(casc_b, fire_at, 0, 0);
    end

    // the start lead holds for the external pin and the PRF timer
    for (int source = 0; source < 2; source++) begin
      int fires;
      cwr(Prim, RegCmd, 32'h2);
      while (c_running[Prim]) @(negedge clk);
      cwr(Prim, RegCtrl, 32'((source == 0) ? TrigExternal : TrigTimer) | (32'(RolePrimary) << 2));
      cwr(Prim, RegPrfPeriod, 32'd700);
      cwr(Prim, RegCmd, 32'h1);
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      fires = c_fire_log[Prim].size();
      if (source == 0) begin
        int sample_edge;
        @(posedge clk);
        #1 c_trig[Prim] = 1'b1;
        sample_edge = cycle + 1;
        repeat (4) @(posedge clk);
        #1 c_trig[Prim] = 1'b0;
        wait_cycle(sample_edge + 8);
        check(c_fire_log[Prim].size() == fires + 1 && c_fire_log[Prim][$].at == sample_edge + 3,
              "primary fire after the external pin");
        cwait_idle();
        check_pair(casc_b, c_fire_log[Prim][$].at, 0, 0);
      end else begin
        for (int n = 0; n < 2; n++) begin
          while (c_fire_log[Prim].size() == fires + n) @(negedge clk);
          cwait_idle();
          check_pair(casc_b, c_fire_log[Prim][$].at, 0, 0);
        end
      end
    end
    cwr(Prim, RegCmd, 32'h2);
    while (c_running[Prim]) @(negedge clk);
    cwr(Prim, RegCtrl, 32'(TrigSoftware) | (32'(RolePrimary) << 2));
    cwr(Prim, RegCmd, 32'h1);
    expect_cascade_errors(errors_p, errors_s, "external and timer starts");

    // the primary against markers made by the testbench: up to
    // CascadeSkewLimit cycles early or late pairs, one more is a cascade
    // error, and so is a partner nearly a frame off
    cwr(Sec, RegCmd, 32'h2);
    repeat (4) @(negedge clk);
    link_mode = LinkSynthetic;
    begin
      static int limit = int'(CascadeSkewLimit);
      static int offsets[8] = '{-limit, limit, -limit - 1, limit + 1, -8, 8, -9, 9};
      foreach (offsets[o]) begin
        int first;
        int frames;
        int aborts;
        cwait_prepared(Prim);
        fire_at = cycle + 12;
        synth_offset = offsets[o];
        synth_first = -1;
        aborts = c_abort_log[Prim].size();
        primary_trigger_at(fire_at);
        first = predicted_chip_frame(Prim, fire_at + FirstPulse);
        frames = (casc_b.first_sample + casc_b.depth_count) * casc_b.dec;
        synth_frames = frames;
        synth_first = first;
        cwait_idle();
        synth_first = -1;
        if (offsets[o] >= -limit && offsets[o] <= limit) begin
          int delay;
          delay = (offsets[o] > 0) ? offsets[o] : 0;
          check(c_abort_log[Prim].size() == aborts, $sformatf("offset %0d aborted", offsets[o]));
          for (int k = 0; k < casc_b.first_sample + casc_b.depth_count; k++) begin
            slot_rec_t found[$];
            int launch;
            launch = first + (casc_b.dec * k + casc_b.dec - 1) * FramePeriod + 3 + delay;
            found  = c_slot_log[Prim].find with (item.at == launch);
            check(found.size() == 1 && found[0].slot.sample == 16'(k), $sformatf(
                  "offset %0d: no launch of k %0d at %0d", offsets[o], k, launch));
          end
        end else begin
          int error_at;
          errors_p++;
          error_at = first + limit + 2;
          check(c_abort_log[Prim].size() == aborts + 1 && c_abort_log[Prim][$] == error_at + 1,
                $sformatf(
                "offset %0d: abort at %0d, expected %0d",
                offsets[o],
                c_abort_log[Prim].size() > aborts ? c_abort_log[Prim][$] : -1,
                error_at + 1
                ));
          check(c_message_log[Prim][$].mark.abort && c_message_log[Prim][$].at == error_at + 2,
                "abort message of the primary");
        end
        expect_cascade_errors(errors_p, errors_s, $sformatf("offset %0d", offsets[o]));
      end
    end
    link_mode = LinkDirect;

    // a secondary in reset drives zero and takes nothing, the primary's
    // firing aborts on the missing markers
    begin
      int aborts;
      cwait_prepared(Prim);
      c_rst_n[Sec] = 1'b0;
      aborts = c_abort_log[Prim].size();
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      errors_p++;
      check(c_abort_log[Prim].size() == aborts + 1 && c_abort_log[Prim][$] == chip_frame_after(
            Prim, fire_at + FirstPulse) + 3 + int'(CascadeSkewLimit),
            "primary abort with its partner in reset");
      c_rst_n[Sec] = 1'b1;
      errors_s = 0;
      expect_cascade_errors(errors_p, errors_s, "partner in reset");
    end
    c_frames_on = 1'b0;

    // the three refusals above and no other, none on the primary, also while the
    // secondary was stopped or in reset
    check(c_refused_log[Sec].size() == 3 && c_refused_log[Prim].size() == 0, $sformatf(
          "refused pulses: secondary %0d, primary %0d, expected 3 and 0",
          c_refused_log[Sec].size(), c_refused_log[Prim].size()));
  endtask

  // Commits at a boundary that the secondary reaches by an abort. The secondary
  // starts its settle at the primary's abort message of that firing, or
  // AbortReplyLimit cycles after its boundary, and takes a commit message only
  // while it fetches nothing.
  localparam int AbortReplyLimit = 8;
  localparam int CauseSecondaryAfe = 0;
  localparam int CausePrimarySum = 1;
  localparam int CauseBothRate = 2;

  entry_t abort_frames[2][2];
  int     abort_active;
  int     abort_errors[2];

  function automatic int first_read_after(int chip, int after);
    int found[$];
    found = c_read_log[chip].find_first with (item > after);
    return (found.size() > 0) ? found[0] : -1;
  endfunction

  function automatic int message_at(int chip, int after, bit commit);
    mark_rec_t found[$];
    if (commit) found = c_message_log[chip].find_first with (item.at > after && item.mark.commit);
    else found = c_message_log[chip].find_first with (item.at > after && item.mark.abort);
    return (found.size() > 0) ? found[0].at : -1;
  endfunction

  // secondary first, as firmware writes it before the primary commits
  task automatic write_shadow_frame(int frame);
    for (int c = Sec; c >= Prim; c--) begin
      for (int i = 0; i < 2; i++) begin
        for (int w = 0; w < 16; w++) begin
          cwr(c, 16'(EventBase + 64 * i + 4 * w), abort_frames[frame][i].words[w]);
        end
      end
      cwr(c, RegFrameLen, 32'd2);
    end
  endtask

  task automatic fire_until_last();
    int fire_at;
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    while (c_event[Prim].event_index != 1) begin
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      cwait_idle();
      cwait_prepared(Prim);
      cwait_prepared(Sec);
    end
  endtask

  // the next firing is event 0 of the active frame on both chips
  task automatic expect_frame_start(string what);
    int fire_at;
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    check(
        entry_matches(c_event[Prim], abort_frames[abort_active][0]) &&
          entry_matches(c_event[Sec], abort_frames[abort_active][0]),
        {what, ": both chips prepared event 0 of the active frame"});
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    check_pair(abort_frames[abort_active][0], fire_at, 0, 0);
  endtask

  // The last firing of the frame ends in an abort in cycle error_at + 1 on the
  // chip that sees the error. With commit, the primary commits during the firing.
  // With cut, the secondary sees nothing of the primary from error_at + 2 on.
  task automatic abort_last_firing(int cause, bit commit, bit cut, bit stop_secondary,
                                   output int error_at);
    int fire_at;
    fire_until_last();
    if (commit) write_shadow_frame(1 - abort_active);
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    if (commit) cwr(Prim, RegCmd, 32'h4);
    error_at = predicted_chip_frame(Prim, fire_at + FirstPulse) + 15;
    wait_cycle(error_at);
    case (cause)
      CauseSecondaryAfe: c_afe_in_reset[Sec] = 1'b1;
      CausePrimarySum:   c_sum_error[Prim] = 1'b1;
      default: begin
        c_rate_error[Prim] = 1'b1;
        c_rate_error[Sec]  = 1'b1;
      end
    endcase
    @(negedge clk);
    c_sum_error[Prim]  = 1'b0;
    c_rate_error[Prim] = 1'b0;
    c_rate_error[Sec]  = 1'b0;
    fork
      begin
        if (cut) begin
          wait_cycle(error_at + 2);
          cut_to_secondary = 1'b1;
          wait_cycle(error_at + 40);
          cut_to_secondary = 1'b0;
        end
      end
      begin
        if (stop_secondary) begin
          wait_cycle(error_at + 2);
          cwr(Sec, RegCmd, 32'h2);
        end
      end
      begin
        wait_cycle(error_at + 70);
        c_afe_in_reset[Sec] = 1'b0;
      end
    join
    cwait_idle();
    if (commit) abort_active = 1 - abort_active;
  endtask

  task automatic run_cascade_abort_commit();
    int error_at;
    int boundary_at;

    c_frames_on = 1'b0;
    link_mode = LinkDirect;
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b0;
    repeat (4) @(negedge clk);
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b1;
    repeat (2) @(negedge clk);

    // event 0 of the two frames differs in timing
    abort_frames[0][0] = make_entry(4, 4, 0, 1, 3, 1, 'hd0);
    abort_frames[0][1] = make_entry(2, 2, 0, 1, 4, 1, 'hd1);
    abort_frames[1][0] = make_entry(6, 2, 0, 1, 3, 1, 'he0);
    abort_frames[1][1] = make_entry(3, 4, 0, 0, 3, 1, 'he1);
    abort_active = 0;
    abort_errors = '{0, 0};
    cwr(Prim, RegCtrl, 32'(TrigSoftware) | (32'(RolePrimary) << 2));
    cwr(Sec, RegCtrl, 32'(TrigSoftware) | (32'(RoleSecondary) << 2));
    write_shadow_frame(0);
    cwr(Prim, RegCmd, 32'h4);
    repeat (6) @(negedge clk);
    frame_phase = 3;
    skew = 0;
    c_frames_on = 1'b1;
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);
    expect_frame_start("armed");

    // AFE reset of the secondary: its abort message in m, the primary's abort
    // and commit messages in m + 3, the secondary swaps in m + 4 and fetches in
    // m + 7, from the committed bank
    abort_last_firing(CauseSecondaryAfe, 1'b1, 1'b0, 1'b0, error_at);
    abort_errors[Prim]++;
    boundary_at = error_at + 1;
    $display("secondary AFE reset: boundary %0d/%0d, abort messages %0d/%0d, commit message %0d,",
             c_boundary_log[Sec][$], c_boundary_log[Prim][$], message_at(Sec, error_at, 0),
             message_at(Prim, error_at, 0), message_at(Prim, error_at, 1));
    $display("  swaps %0d/%0d, first reads %0d/%0d (secondary/primary)", c_swap_log[Sec][$] - 1,
             c_swap_log[Prim][$] - 1, first_read_after(Sec, boundary_at),
             first_read_after(Prim, boundary_at));
    check(c_abort_log[Sec][$] == boundary_at && c_boundary_log[Sec][$] == boundary_at,
          "secondary abort and boundary on its AFE reset");
    check(message_at(Sec, error_at, 0) == boundary_at + 1, "secondary abort message");
    check(c_abort_log[Prim][$] == boundary_at + 3 && c_boundary_log[Prim][$] == boundary_at + 3,
          "primary abort and boundary on the abort message");
    check(message_at(Prim, error_at, 0) == boundary_at + 4 &&
            message_at(Prim, error_at, 1) == boundary_at + 4,
          "primary abort and commit messages after its boundary");
    check(c_swap_log[Prim][$] == boundary_at + 4 && c_swap_log[Sec][$] == boundary_at + 6,
          "swaps at the primary's boundary and on the commit message");
    check(first_read_after(Prim, boundary_at) == boundary_at + 3 + int'(CascadePrepareDelay),
          "primary fetch after its boundary");
    check(first_read_after(Sec, boundary_at) == boundary_at + 4 + int'(CascadePrepareDelay),
          "secondary fetch after the primary's abort message");
    expect_cascade_errors(abort_errors[Prim], abort_errors[Sec], "secondary AFE reset");
    expect_frame_start("secondary AFE reset");

    // cascade error on the primary: the secondary aborts on its abort message,
    // holds the commit message that comes first and swaps at its boundary
    abort_last_firing(CausePrimarySum, 1'b1, 1'b0, 1'b0, error_at);
    abort_errors[Prim]++;
    abort_errors[Sec]++;
    boundary_at = error_at + 1;
    check(c_boundary_log[Prim][$] == boundary_at && c_boundary_log[Sec][$] == boundary_at + 3,
          "boundaries after a primary sum error");
    check(message_at(Prim, error_at, 1) == boundary_at + 1, "commit message after a sum error");
    check(c_swap_log[Prim][$] == boundary_at + 1 && c_swap_log[Sec][$] == boundary_at + 4,
          "secondary swap at its boundary");
    check(first_read_after(Prim, boundary_at) == boundary_at + int'(CascadePrepareDelay) &&
            first_read_after(Sec, boundary_at) == boundary_at + 3 + int'(CascadePrepareDelay),
          "fetches after a primary sum error");
    expect_cascade_errors(abort_errors[Prim], abort_errors[Sec], "primary sum error");
    expect_frame_start("primary sum error");

    // both chips abort in one cycle, the secondary counts from the primary's
    // abort message a cycle after its own boundary
    abort_last_firing(CauseBothRate, 1'b1, 1'b0, 1'b0, error_at);
    boundary_at = error_at + 1;
    check(c_boundary_log[Prim][$] == boundary_at && c_boundary_log[Sec][$] == boundary_at,
          "boundaries after rate errors on both chips");
    check(c_swap_log[Prim][$] == boundary_at + 1 && c_swap_log[Sec][$] == boundary_at + 3,
          "swaps after rate errors on both chips");
    check(first_read_after(Prim, boundary_at) == boundary_at + int'(CascadePrepareDelay) &&
            first_read_after(Sec, boundary_at) == boundary_at + 1 + int'(CascadePrepareDelay),
          "fetches after rate errors on both chips");
    expect_cascade_errors(abort_errors[Prim], abort_errors[Sec], "rate errors on both chips");
    expect_frame_start("rate errors on both chips");

    // no abort message from the primary: the secondary fetches AbortReplyLimit
    // cycles later than after its boundary
    abort_last_firing(CauseSecondaryAfe, 1'b0, 1'b1, 1'b0, error_at);
    abort_errors[Prim]++;
    boundary_at = error_at + 1;
    check(c_boundary_log[Sec][$] == boundary_at, "secondary boundary, primary cut off");
    check(first_read_after(Sec, boundary_at) ==
            boundary_at + AbortReplyLimit + int'(CascadePrepareDelay),
          "secondary fetch without the primary's abort message");
    expect_cascade_errors(abort_errors[Prim], abort_errors[Sec], "primary cut off");
    expect_frame_start("primary cut off");

    // STOP while the secondary waits for the abort message
    abort_last_firing(CauseSecondaryAfe, 1'b0, 1'b1, 1'b1, error_at);
    abort_errors[Prim]++;
    boundary_at = error_at + 1;
    while (c_running[Sec]) @(negedge clk);
    check(first_read_after(Sec, boundary_at) < 0, "secondary fetched after a STOP in its wait");
    cwr(Sec, RegCmd, 32'h1);
    expect_cascade_errors(abort_errors[Prim], abort_errors[Sec], "STOP in the wait");
    expect_frame_start("STOP in the wait");

    // a commit message that finds the secondary preparing event 0 waits for the
    // preparation, and a STOP written meanwhile holds it until the secondary is stopped
    begin
      int swaps;
      int commit_at;
      int stopped_at;
      cwait_prepared(Prim);
      cwait_prepared(Sec);
      prep_slow[Sec] = 1'b1;
      primary_trigger_at(cycle + 12);
      cwait_idle();
      cwr(Prim, RegCmd, 32'h2);
      while (c_running[Prim]) @(negedge clk);
      write_shadow_frame(1 - abort_active);
      swaps = c_swap_log[Sec].size();
      cwr(Prim, RegCmd, 32'h4);
      commit_at = last_complete;
      repeat (10) @(negedge clk);
      check(message_at(Prim, commit_at, 1) == commit_at + 2,
            "commit message of the stopped primary");
      check(!(&c_prep_done[Sec]) && c_swap_log[Sec].size() == swaps,
            "secondary swapped during its preparation");
      cwr(Sec, RegCmd, 32'h2);
      while (c_running[Sec]) @(negedge clk);
      stopped_at = cycle;
      repeat (4) @(negedge clk);
      check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == stopped_at + 1,
            "held commit message taken in the first stopped cycle");
      prep_slow[Sec] = 1'b0;
      abort_active = 1 - abort_active;
      cwr(Sec, RegCmd, 32'h1);
      cwr(Prim, RegCmd, 32'h1);
      expect_frame_start("commit message held in a preparation");
    end
    c_frames_on = 1'b0;
  endtask

  // Commit messages that reach a running secondary before it has fired any firing
  // of its frame: it swaps once no fetch or preparation is in flight and prepares
  // event 0 again from the new bank. Frames X and Y differ in length and in every
  // entry, and Z differs from Y in event 0 only.
  entry_t frame_x[$];
  entry_t frame_y[$];
  entry_t frame_z[$];
  entry_t unfired_active[$];

  // an entry of no lines is left unwritten, so that preparation skips it
  task automatic write_frame(entry_t frame[$]);
    for (int c = Sec; c >= Prim; c--) begin
      foreach (frame[i]) begin
        if (frame[i].lines == 0) continue;
        for (int w = 0; w < 16; w++) cwr(c, 16'(EventBase + 64 * i + 4 * w), frame[i].words[w]);
      end
      cwr(c, RegFrameLen, 32'(frame.size()));
    end
  endtask

  // both chips stopped on the old frame, the new one in both shadow banks
  task automatic unfired_setup(entry_t old_frame[$], entry_t new_frame[$]);
    cwr(Prim, RegCmd, 32'h2);
    cwr(Sec, RegCmd, 32'h2);
    while (c_running[Prim] || c_running[Sec]) @(negedge clk);
    write_frame(old_frame);
    cwr(Prim, RegCmd, 32'h4);
    repeat (6) @(negedge clk);
    write_frame(new_frame);
    for (int c = 0; c < 2; c++) begin
      cwr(c, RegIntStatus, 32'h7ff);
      cwr(c, RegCascadeErrorCount, 32'd0);
    end
    unfired_active = old_frame;
  endtask

  task automatic wait_prepare_after(int chip, int count);
    while (c_prepare_log[chip].size() <= count) @(negedge clk);
  endtask

  // one paired firing of the next prepared event, which must be the named one
  task automatic fire_pair(entry_t e, int event_index, string what);
    int fire_at;
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    check(
        c_event[Prim].event_index == 8'(event_index) && c_event[Sec].event_index == 8'(event_index)
          && entry_matches(c_event[Prim], e) && entry_matches(c_event[Sec], e),
        $sformatf("%s: both chips prepared event %0d of the active frame", what, event_index));
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    check_pair(e, fire_at, event_index, 0);
  endtask

  // the active frame from event first to its boundary, passed by both chips together
  task automatic fire_frame_from(int first, string what);
    int boundaries[2];
    for (int c = 0; c < 2; c++) boundaries[c] = c_boundary_log[c].size();
    for (int i = first; i < unfired_active.size(); i++) fire_pair(unfired_active[i], i, what);
    check(
        c_boundary_log[Prim].size() == boundaries[Prim] + 1 &&
          c_boundary_log[Sec].size() == boundaries[Sec] + 1 &&
          c_boundary_log[Prim][$] == c_boundary_log[Sec][$],
        {what, ": one frame boundary on both chips in one cycle"});
  endtask

  task automatic fire_frame(string what);
    fire_frame_from(0, what);
  endtask

  // the committed frame length and COMMIT_DONE on the secondary
  task automatic expect_committed(bit committed, string what);
    logic [31:0] rdata;
    if (committed) begin
      cexpect(Sec, RegFrameLenActive, 32'(unfired_active.size()), {what, ", FRAME_LEN_ACTIVE"});
    end
    crd(Sec, RegIntStatus, rdata);
    check(rdata[9] == committed, $sformatf("%s, COMMIT_DONE %0d", what, rdata[9]));
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
  endtask

  // Ready on old event 0 after its ARM, the secondary swaps in the cycle after the
  // message is on casc_mark_i, as when stopped, and fetches event 0 in the next
  task automatic unfired_ready();
    int commit_at;
    int swaps;
    int prepares;
    int messages;
    unfired_setup(frame_x, frame_y);
    prepares = c_prepare_log[Sec].size();
    cwr(Sec, RegCmd, 32'h1);
    wait_prepare_after(Sec, prepares);
    cwait_prepared(Sec);
    check(entry_matches(c_event[Sec], frame_x[0]), "ready: secondary prepared old event 0");
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h5);
    commit_at = last_complete;
    repeat (8) @(negedge clk);
    $display("unfired, ready: ARM with COMMIT at %0d, secondary swap at %0d", commit_at,
             c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
    check(c_swap_log[Prim][$] == commit_at + 2, "ready: primary swap on ARM with COMMIT");
    check(
        c_commit_in_log.size() == messages + 1 && c_commit_in_log[$].at == commit_at + 3 &&
          c_commit_in_state[$] == SeqReadyCode,
        "ready: commit message finds the secondary ready");
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == commit_at + 4,
          "ready: secondary swap in the cycle after the message");
    check(first_read_after(Sec, commit_at + 3) == commit_at + 4,
          "ready: secondary fetch of event 0 in the cycle after its swap");
    unfired_active = frame_y;
    expect_committed(1'b1, "ready");
    fire_frame("ready");
    fire_frame("ready, second frame");
    expect_cascade_errors(0, 0, "ready");
  endtask

  // preparing old event 0, the secondary swaps in the cycle in which that
  // preparation ends and prepares again
  task automatic unfired_preparing();
    int swaps;
    int prepares;
    int messages;
    int prep_end;
    unfired_setup(frame_y, frame_x);
    prepares = c_prepare_log[Sec].size();
    prep_slow[Sec] = 1'b1;
    cwr(Sec, RegCmd, 32'h1);
    wait_prepare_after(Sec, prepares);
    prep_slow[Sec] = 1'b0;
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h5);
    repeat (8) @(negedge clk);
    check(c_commit_in_log.size() == messages + 1 && c_commit_in_state[$] == SeqPrepWaitCode,
          "preparing: commit message finds the secondary preparing");
    while (!(&c_prep_done[Sec])) begin
      check(c_swap_log[Sec].size() == swaps, "preparing: secondary swapped during its preparation");
      @(negedge clk);
    end
    prep_end = cycle;
    repeat (4) @(negedge clk);
    $display("unfired, preparing: preparation done at %0d, secondary swap at %0d", prep_end,
             c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == prep_end + 1,
          "preparing: secondary swap in the cycle in which its preparation ends");
    check(first_read_after(Sec, prep_end) == prep_end + 1,
          "preparing: secondary fetch of event 0 in the cycle after its swap");
    check(c_prepare_log[Sec].size() == prepares + 1,
          "preparing: a second preparation before the fetch of event 0");
    unfired_active = frame_x;
    expect_committed(1'b1, "preparing");
    fire_frame("preparing");
    expect_cascade_errors(0, 0, "preparing");
  endtask

  // fetching old event 0, the secondary lets the fetch end, swaps before it
  // prepares and fetches event 0 again
  task automatic unfired_fetching();
    int commit_at;
    int swaps;
    int prepares;
    int reads;
    int messages;
    int fetched;
    int swap_at;
    unfired_setup(frame_x, frame_y);
    prepares = c_prepare_log[Sec].size();
    reads = c_read_log[Sec].size();
    cwr(Sec, RegCmd, 32'h1);
    while (int'(g_chip[Sec].u_seq.u_event_fsm.state_q) != SeqFetchCode) @(negedge clk);
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h5);
    commit_at = last_complete;
    wait_prepare_after(Sec, prepares);
    swap_at = (c_swap_log[Sec].size() > swaps) ? c_swap_log[Sec][$] - 1 : -1;
    $display("unfired, fetching: commit message at %0d, secondary swap at %0d", commit_at + 3,
             swap_at);
    check(c_commit_in_log.size() == messages + 1 && c_commit_in_state[$] == SeqFetchCode,
          "fetching: commit message finds the secondary fetching");
    check(
        c_swap_log[Sec].size() == swaps + 1 && swap_at > commit_at + 3 &&
          swap_at < c_prepare_log[Sec][$].at,
        "fetching: secondary swap after the message and before it prepares");
    fetched = 0;
    for (int r = reads; r < c_read_log[Sec].size(); r++) begin
      if (c_read_log[Sec][r] <= swap_at) fetched++;
    end
    check(fetched == int'(EventWords), $sformatf(
          "fetching: %0d table reads of the fetch in flight, expected %0d", fetched, EventWords));
    check(first_read_after(Sec, swap_at) == swap_at + 1,
          "fetching: secondary fetch of event 0 in the cycle after its swap");
    check(c_prepare_log[Sec].size() == prepares + 1 &&
            entry_matches(c_prepare_log[Sec][$].ev, frame_y[0]),
          "fetching: secondary prepared only the new event 0");
    unfired_active = frame_y;
    expect_committed(1'b1, "fetching");
    fire_frame("fetching");
    expect_cascade_errors(0, 0, "fetching");
  endtask

  // loading the geometry, the secondary swaps at once and fetches from the new bank
  task automatic unfired_loading();
    int commit_at;
    int swaps;
    int prepares;
    int messages;
    unfired_setup(frame_y, frame_x);
    prepares = c_prepare_log[Sec].size();
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h5);
    commit_at = last_complete;
    wait_prepare_after(Sec, prepares);
    check(c_commit_in_log.size() == messages + 1 && c_commit_in_state[$] == SeqLoadCode,
          "loading: commit message finds the secondary loading");
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == commit_at + 4,
          "loading: secondary swap in the cycle after the message");
    cwait_prepared(Sec);
    check(c_prepare_log[Sec].size() == prepares + 1 &&
            entry_matches(c_prepare_log[Sec][$].ev, frame_x[0]),
          "loading: secondary prepared the new event 0 once");
    unfired_active = frame_x;
    expect_committed(1'b1, "loading");
    fire_frame("loading");
    expect_cascade_errors(0, 0, "loading");
  endtask

  // after the refused start of Y event 0 both chips fire Y from event 1
  task automatic resume_on_event_one(string what);
    expect_cascade_errors(1, 1, what);
    unfired_active = frame_y;
    expect_committed(1'b1, what);
    fire_pair(frame_y[1], 1, what);
    fire_frame({what, ", next frame"});
    expect_cascade_errors(1, 1, {what, ", next frame"});
  endtask

  // A start message while the secondary prepares again is refused as in Cascade,
  // Start. The secondary then steps past the named firing of the new frame.
  task automatic unfired_refused();
    int prepares;
    int refusals;
    int fire_at;
    unfired_setup(frame_x, frame_y);
    prepares = c_prepare_log[Sec].size();
    cwr(Sec, RegCmd, 32'h1);
    wait_prepare_after(Sec, prepares);
    cwait_prepared(Sec);
    prepares = c_prepare_log[Sec].size();
    prep_slow[Sec] = 1'b1;
    cwr(Prim, RegCmd, 32'h5);
    repeat (100) @(negedge clk);
    check(c_prepare_log[Sec].size() == prepares + 1,
          "refused: secondary prepares again after the message");
    prep_slow[Sec] = 1'b0;
    cwait_prepared(Prim);
    check(!(&c_prep_done[Sec]), "refused: secondary still preparing the new event 0");
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "refused: start while the secondary prepares again");
    resume_on_event_one("refused");
  endtask

  // A secondary that has fired part of its frame holds the message while it
  // refuses no start. The primary stops after event 0 and commits Z, whose event 1
  // is that of Y. Its start of Z event 0 is refused, the secondary swaps in the
  // cycle of the refusal, steps past Z event 0 and fires Z event 1 with the primary.
  task automatic fired_held();
    int swaps;
    int messages;
    int refusals;
    int fire_at;
    unfired_setup(frame_y, frame_z);
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);
    fire_pair(frame_y[0], 0, "fired");
    cwr(Prim, RegCmd, 32'h2);
    while (c_running[Prim]) @(negedge clk);
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h4);
    repeat (200) @(negedge clk);
    check(c_commit_in_log.size() == messages + 1 && c_commit_in_state[$] == SeqReadyCode,
          "fired: commit message finds the secondary ready on event 1");
    check(c_swap_log[Sec].size() == swaps, "fired: secondary swapped in the middle of its frame");
    expect_committed(1'b0, "fired: held");
    cwr(Prim, RegCmd, 32'h1);
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    check(c_event[Prim].event_index == 0 && c_event[Sec].event_index == 1,
          "fired: primary on event 0, secondary on event 1");
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "fired: start of the committed event 0");
    expect_cascade_errors(1, 1, "fired");
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == fire_at + 1,
          "fired: secondary swap in the cycle of the refusal");
    fire_pair(frame_z[1], 1, "fired");
    check(c_swap_log[Sec].size() == swaps + 1, "fired: secondary swapped again at its boundary");
    unfired_active = frame_z;
    expect_committed(1'b1, "fired");
    fire_frame("fired, next frame");
    expect_cascade_errors(1, 1, "fired, next frame");
  endtask

  // Commit messages held by a secondary that has fired part of frame W (4 events)
  // after the primary alone was stopped there. A start of the committed frame Y
  // refused with the message held, or a message that finds a refused start still
  // pending, makes it swap as at a frame boundary and prepare Y event 0.
  entry_t frame_w[$];

  // both chips fire W events 0 and 1, the secondary then prepares event 2
  task automatic midframe_setup(bit slow, string what);
    unfired_setup(frame_w, frame_y);
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);
    fire_pair(frame_w[0], 0, what);
    prep_slow[Sec] = slow;
    fire_pair(frame_w[1], 1, what);
  endtask

  task automatic primary_stop();
    cwr(Prim, RegCmd, 32'h2);
    while (c_running[Prim]) @(negedge clk);
  endtask

  task automatic wait_commit_message(int messages);
    while (c_commit_in_log.size() == messages) @(negedge clk);
  endtask

  // the secondary swaps in its own cycle of the preparation end and fetches again
  task automatic expect_swap_at_prep_end(int swaps, string what);
    int prep_end;
    while (!(&c_prep_done[Sec])) begin
      check(c_swap_log[Sec].size() == swaps, {what, ": secondary swapped during its preparation"});
      @(negedge clk);
    end
    prep_end = cycle;
    repeat (4) @(negedge clk);
    $display("%s: preparation done at %0d, secondary swap at %0d", what, prep_end,
             c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == prep_end + 1, {
          what, ": secondary swap in the cycle in which its preparation ends"});
    check(first_read_after(Sec, prep_end) == prep_end + 1, {
          what, ": secondary fetch of event 0 in the cycle after its swap"});
  endtask

  // Ready on W event 2 with the message held, the secondary refuses the start of
  // Y event 0, swaps in the cycle of the refusal and steps past Y event 0.
  task automatic midframe_ready();
    int swaps;
    int messages;
    int refusals;
    int refused_at;
    int fire_at;
    midframe_setup(1'b0, "midframe ready");
    primary_stop();
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h5);
    wait_commit_message(messages);
    check(c_commit_in_state[$] == SeqReadyCode,
          "midframe ready: commit message finds the secondary ready on event 2");
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    check(c_event[Prim].event_index == 0 && c_event[Sec].event_index == 2,
          "midframe ready: primary on event 0, secondary on event 2");
    check(c_swap_log[Sec].size() == swaps, "midframe ready: secondary swapped before a refusal");
    expect_committed(1'b0, "midframe ready: held");
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "midframe ready: start of the committed event 0");
    refused_at = fire_at;
    $display("midframe ready: refusal at %0d, secondary swap at %0d", refused_at,
             c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == refused_at + 1,
          "midframe ready: secondary swap in the cycle of the refusal");
    check(first_read_after(Sec, refused_at) == refused_at + 1,
          "midframe ready: secondary fetch of event 0 in the cycle after its swap");
    resume_on_event_one("midframe ready");
  endtask

  // Preparing W event 2 with the message held, the secondary refuses the start of
  // Y event 0, swaps when that preparation ends and steps past Y event 0.
  task automatic midframe_preparing();
    int swaps;
    int messages;
    int refusals;
    int fire_at;
    midframe_setup(1'b1, "midframe preparing");
    primary_stop();
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h5);
    wait_commit_message(messages);
    check(c_commit_in_state[$] == SeqPrepWaitCode,
          "midframe preparing: commit message finds the secondary preparing");
    cwait_prepared(Prim);
    check(!(&c_prep_done[Sec]), "midframe preparing: secondary still preparing event 2");
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "midframe preparing: start of the committed event 0");
    prep_slow[Sec] = 1'b0;
    expect_swap_at_prep_end(swaps, "midframe preparing");
    resume_on_event_one("midframe preparing");
  endtask

  // old-frame step lengths, from the cycle in which the step starts to its end
  int step_length[string];

  function automatic int first_after(int log[$], int after);
    int found[$];
    found = log.find_first with (item > after);
    return (found.size() > 0) ? found[0] : -1;
  endfunction

  function automatic int count_between(int log[$], int first, int last);
    int found[$];
    found = log.find with (item >= first && item <= last);
    return found.size();
  endfunction

  task automatic note_step(string what, int start, int stop);
    step_length[what] = stop - start;
    $display("%s: old-frame step from %0d to %0d, %0d cycles, %0d table reads", what, start,
             stop, stop - start, count_between(c_read_log[Sec], start, stop));
  endtask

  // The secondary refuses the start of W event 2 while it prepares that event, and
  // the primary is stopped and commits. The message finds the step past W event 2
  // owed, so the secondary makes it in W when the preparation ends, swaps when it
  // has found W event 3 and prepares Y event 0 instead.
  task automatic midframe_message_late();
    int swaps;
    int messages;
    int refusals;
    int prepares;
    int fire_at;
    int message;
    int prep_end;
    int swap_at;
    event_rec_t early[$];
    midframe_setup(1'b1, "message late");
    cwait_prepared(Prim);
    check(!(&c_prep_done[Sec]), "message late: secondary still preparing event 2");
    refusals = c_refused_log[Sec].size();
    prepares = c_prepare_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "message late: start of event 2");
    primary_stop();
    swaps = c_swap_log[Sec].size();
    messages = c_commit_in_log.size();
    cwr(Prim, RegCmd, 32'h4);
    wait_commit_message(messages);
    message = c_commit_in_log[$].at;
    check(
        c_commit_in_state[$] == SeqPrepWaitCode && c_refused_log[Sec][$] < message &&
          c_prepare_log[Sec].size() == prepares && !(&c_prep_done[Sec]),
        "message late: commit message finds the secondary preparing with a refusal pending");
    prep_slow[Sec] = 1'b0;
    while (!(&c_prep_done[Sec])) begin
      check(c_swap_log[Sec].size() == swaps,
            "message late: secondary swapped during its preparation");
      @(negedge clk);
    end
    prep_end = cycle;
    while (c_swap_log[Sec].size() == swaps && cycle < prep_end + 2000) @(negedge clk);
    swap_at = (c_swap_log[Sec].size() > swaps) ? c_swap_log[Sec][$] - 1 : -1;
    note_step("message late", prep_end, swap_at);
    check(c_swap_log[Sec].size() == swaps + 1 && swap_at > prep_end,
          "message late: secondary swap at the end of the step, after its preparation");
    early = c_prepare_log[Sec].find with (item.at > fire_at && item.at <= swap_at);
    check(early.size() == 0, "message late: secondary prepared W event 3 before its swap");
    cwait_prepared(Sec);
    check(c_event[Sec].event_index == 0 && entry_matches(c_event[Sec], frame_y[0]),
          "message late: secondary prepared Y event 0");
    check(c_prepare_log[Sec].size() == prepares + 1 && c_prepare_log[Sec][$].at <= swap_at + 1000,
          "message late: Y event 0 prepared once, within 1,000 cycles of the swap");
    unfired_active = frame_y;
    expect_committed(1'b1, "message late");
    cwr(Prim, RegCmd, 32'h1);
    fire_frame("message late");
    fire_frame("message late, next frame");
    expect_cascade_errors(1, 1, "message late");
  endtask

  task automatic run_cascade_commit_unfired();
    c_frames_on = 1'b0;
    link_mode = LinkDirect;
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b0;
    repeat (4) @(negedge clk);
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b1;
    repeat (2) @(negedge clk);
    frame_phase = 3;
    skew = 0;
    c_frames_on = 1'b1;
    cwr(Prim, RegCtrl, 32'(TrigSoftware) | (32'(RolePrimary) << 2));
    cwr(Sec, RegCtrl, 32'(TrigSoftware) | (32'(RoleSecondary) << 2));
    frame_x = '{
        make_entry(4, 4, 0, 1, 3, 1, 'h70),
        make_entry(2, 2, 0, 1, 4, 1, 'h71),
        make_entry(1, 2, 0, 0, 3, 1, 'h72)
    };
    frame_y = '{make_entry(6, 2, 0, 1, 3, 1, 'h80), make_entry(3, 4, 0, 0, 3, 1, 'h81)};
    frame_z = '{make_entry(2, 2, 1, 2, 3, 1, 'h90), frame_y[1]};

    unfired_ready();
    unfired_preparing();
    unfired_fetching();
    unfired_loading();
    unfired_refused();
    fired_held();
    frame_w = '{frame_x[0], frame_x[1], frame_x[2], make_entry(2, 4, 0, 1, 3, 1, 'h73)};
    midframe_ready();
    midframe_preparing();
    midframe_message_late();
    c_frames_on = 1'b0;
  endtask

  // Old-frame step. The secondary refuses a start of the old frame before the
  // commit message and steps past it in the old frame before it swaps. Q differs
  // from X in every entry and holds every named event, R fires its last event
  // twice, V ends and S continues after entries that were never written.
  localparam int LongLoad = 1000;
  localparam int BoundaryPrepareDelay = 4;
  localparam int OldStepPlain = 0;
  localparam int OldStepRefusedNew = 1;
  localparam int OldStepStopped = 2;

  // where a case leaves the pair: with step, an old-frame step that started in
  // cycle start and its counts before the refusal, then Q fired from event first
  // and whole frames, rounds frames in all, from the frame and cascade error
  // counts given
  typedef struct {
    bit step;
    bit last;
    int start;
    int refused_at;
    int swaps;
    int boundaries;
    int prepares;
    int first;
    int rounds;
    int frames[2];
    int errors[2];
  } old_step_end_t;

  entry_t frame_q[$];
  entry_t frame_r[$];
  entry_t frame_v[$];
  entry_t frame_s[$];

  // the named firing is the last of its frame when only unwritten entries follow it
  function automatic bit last_firing(entry_t frame[$], int named);
    if (frame[named].firings > 1) return 1'b0;
    for (int i = named + 1; i < frame.size(); i++) begin
      if (frame[i].lines != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // both chips reset and stopped on the old frame, the new one in both shadow banks
  task automatic old_step_setup(entry_t old_frame[$], entry_t new_frame[$]);
    c_frames_on = 1'b0;
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b0;
    repeat (4) @(negedge clk);
    for (int c = 0; c < 2; c++) c_rst_n[c] = 1'b1;
    repeat (2) @(negedge clk);
    c_frames_on = 1'b1;
    load_length = '{LoadCycles, LoadCycles};
    prep_slow = '{1'b0, 1'b0};
    cwr(Prim, RegCtrl, 32'(TrigSoftware) | (32'(RolePrimary) << 2));
    cwr(Sec, RegCtrl, 32'(TrigSoftware) | (32'(RoleSecondary) << 2));
    write_frame(old_frame);
    cwr(Prim, RegCmd, 32'h4);
    repeat (6) @(negedge clk);
    write_frame(new_frame);
    unfired_active = old_frame;
  endtask

  task automatic expect_frame_counts(int primary_count, int secondary_count, string what);
    cexpect(Prim, RegFrameCount, 32'(primary_count), {what, ", FRAME_COUNT"});
    cexpect(Sec, RegFrameCount, 32'(secondary_count), {what, ", FRAME_COUNT"});
  endtask

  // The secondary swaps at the end of a step that started in cycle start. It
  // prepared nothing since the refusal, passed the old boundary in the swap cycle
  // if the named firing was the last, and prepares Q event 0 after the swap.
  task automatic expect_step_swap(string what, bit last, int start, int refused_at, int swaps,
                                  int boundaries, int prepares, output int swap_at);
    event_rec_t early[$];
    logic [31:0] rdata;
    while (c_swap_log[Sec].size() == swaps && cycle < start + 3000) @(negedge clk);
    swap_at = (c_swap_log[Sec].size() > swaps) ? c_swap_log[Sec][$] - 1 : -1;
    note_step(what, start, swap_at);
    check(c_swap_log[Sec].size() == swaps + 1 && swap_at > start,
          {what, ": secondary swap at the end of the old-frame step"});
    early = c_prepare_log[Sec].find with (item.at > refused_at && item.at <= swap_at);
    check(early.size() == 0, {what, ": secondary prepared an old event in its step"});
    if (last) begin
      check(c_boundary_log[Sec].size() == boundaries + 1 && c_boundary_log[Sec][$] == swap_at,
            {what, ": secondary swap in the boundary cycle of the old frame"});
    end else begin
      check(c_boundary_log[Sec].size() == boundaries, {what, ": secondary frame boundary"});
    end
    crd(Sec, RegIntStatus, rdata);
    check(rdata[0] == last && rdata[9], $sformatf(
          "%s: FRAME_DONE %0d, COMMIT_DONE %0d on the secondary", what, rdata[0], rdata[9]));
    cexpect(Sec, RegFrameLenActive, 32'(frame_q.size()), {what, ", FRAME_LEN_ACTIVE"});
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    wait_prepare_after(Sec, prepares);
    check(
        c_prepare_log[Sec][prepares].ev.event_index == 0 &&
          entry_matches(c_prepare_log[Sec][prepares].ev, frame_q[0]),
        {what, ": secondary prepared Q event 0 after its swap"});
    if (last) begin
      check(first_read_after(Sec, swap_at) == swap_at + BoundaryPrepareDelay, $sformatf(
            "%s: secondary fetch at %0d after the boundary at %0d", what,
            first_read_after(Sec, swap_at), swap_at));
    end else begin
      check(c_prepare_log[Sec][prepares].at <= swap_at + 1000,
            {what, ": Q event 0 prepared within 1,000 cycles of the swap"});
    end
  endtask

  // Both chips fire the old frame up to the named event, the secondary alone is
  // stopped and armed again with a long geometry load or a long preparation of
  // event 0, and refuses the primary's start of the named event. A named last
  // firing commits at the primary's boundary, any other on ARM|COMMIT written to
  // the stopped primary.
  task automatic old_step_refused(string what, entry_t old_frame[$], int named, bit preparing,
                                  int variant, output old_step_end_t finish);
    bit last;
    int boundaries;
    int swaps;
    int prepares;
    int refusals;
    int fire_at;
    int refused_at;
    int armed_at;
    int message;
    int start;
    int busy_log[$];

    last = last_firing(old_frame, named);
    finish.step = 1'b0;
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);
    for (int i = 0; i < named; i++) fire_pair(old_frame[i], i, what);

    // the secondary alone stopped and armed again
    cwr(Sec, RegCmd, 32'h2);
    while (c_running[Sec]) @(negedge clk);
    if (last) cwr(Prim, RegCmd, 32'h4);
    cwait_prepared(Prim);
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    swaps = c_swap_log[Sec].size();
    boundaries = c_boundary_log[Sec].size();
    prepares = c_prepare_log[Sec].size();
    if (preparing) prep_slow[Sec] = 1'b1;
    else load_length[Sec] = LongLoad;
    cwr(Sec, RegCmd, 32'h1);
    armed_at = last_complete;
    if (preparing) begin
      wait_prepare_after(Sec, prepares);
      prep_slow[Sec] = 1'b0;
      prepares++;
    end

    // refusal of the named firing, then the commit message
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    refused_at = fire_at;
    expect_refused(fire_at - 1, refusals, {what, ": start of the named firing"});
    if (!last) begin
      primary_stop();
      cwr(Prim, RegCmd, 32'h5);
    end
    while (message_at(Prim, refused_at, 1) < 0 && cycle < refused_at + 2000) @(negedge clk);
    message = message_at(Prim, refused_at, 1) + 1;
    if (preparing) busy_log = c_prep_end_log[Sec];
    else busy_log = c_load_done_log[Sec];
    start = first_after(busy_log, armed_at);
    $display("%s: refusal at %0d, commit message in cycle M %0d", what, refused_at, message);
    check(message > refused_at && (start < 0 || start >= message), {
          what, ": commit message finds the secondary ", preparing ? "preparing" : "loading",
          " with the step owed"});
    finish.errors = '{1, 1};

    // a start of Q event 0 refused while the step is owed
    if (variant == OldStepRefusedNew) begin
      cwait_prepared(Prim);
      refusals = c_refused_log[Sec].size();
      fire_at = cycle + 12;
      primary_trigger_at(fire_at);
      expect_refused(fire_at - 1, refusals, {what, ": start of Q event 0"});
      start = first_after(busy_log, armed_at);
      check(start < 0 || start > fire_at, {what, ": Q event 0 refused with the step owed"});
      finish.errors = '{2, 2};
    end

    // a STOP while the step is owed cancels it, and the secondary is armed again
    if (variant == OldStepStopped) begin
      int stopped_at;
      cwr(Sec, RegCmd, 32'h2);
      while (c_running[Sec]) @(negedge clk);
      stopped_at = cycle;
      repeat (4) @(negedge clk);
      $display("%s: secondary stopped at %0d, swap at %0d", what, stopped_at,
               c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
      check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == stopped_at + 1,
            {what, ": secondary swap in the cycle in which it stops"});
      check(c_boundary_log[Sec].size() == boundaries && c_prepare_log[Sec].size() == prepares,
            {what, ": secondary stepped or prepared after the STOP"});
      finish.frames = '{int'(last), 0};
      load_length[Sec] = LoadCycles;
      cwr(Sec, RegCmd, 32'h1);
      unfired_active = frame_q;
      expect_committed(1'b1, what);
      finish.first = 0;
      finish.rounds = 1;
    end else begin
      while (start < 0 && cycle < armed_at + 3000) begin
        @(negedge clk);
        if (preparing) busy_log = c_prep_end_log[Sec];
        else busy_log = c_load_done_log[Sec];
        start = first_after(busy_log, armed_at);
      end
      finish.step = 1'b1;
      finish.last = last;
      finish.start = start;
      finish.refused_at = refused_at;
      finish.swaps = swaps;
      finish.boundaries = boundaries;
      finish.prepares = prepares;
      finish.frames = '{int'(last), int'(last)};
      finish.first = (variant == OldStepRefusedNew) ? 1 : 0;
      finish.rounds = 2;
    end
  endtask

  // a start message on the secondary's casc_mark_i in the cycle before at
  task automatic inject_start_before(int at, int event_index, int firing);
    wait_cycle(at - 1);
    inject_event  = 8'(event_index);
    inject_firing = 8'(firing);
    inject_start  = 1'b1;
    @(negedge clk);
    inject_start = 1'b0;
  endtask

  // A start refused while the secondary is ready on X event 0 is stepped past at
  // once. The commit message is on casc_mark_i in the cycle of the refusal, so the
  // step is in progress in cycle M and ends at X event 2 as when it is owed.
  task automatic old_step_in_progress(output old_step_end_t finish);
    int swaps;
    int boundaries;
    int prepares;
    int refusals;
    int commit_at;
    int refused_at;
    cwr(Sec, RegCmd, 32'h1);
    cwait_prepared(Sec);
    check(c_event[Sec].event_index == 0 && entry_matches(c_event[Sec], frame_x[0]),
          "old_step_in_progress: secondary ready on X event 0");
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    swaps = c_swap_log[Sec].size();
    boundaries = c_boundary_log[Sec].size();
    prepares = c_prepare_log[Sec].size();
    refusals = c_refused_log[Sec].size();
    commit_at = cycle + 10;
    refused_at = commit_at + 2;
    fork
      begin
        wait_cycle(commit_at - 3);
        cwr(Prim, RegCmd, 32'h5);
        check(last_complete == commit_at, "old_step_in_progress: ARM|COMMIT write timing");
      end
      inject_start_before(refused_at, 1, 0);
    join
    wait_cycle(refused_at + 1);
    expect_refused(refused_at - 1, refusals, "old_step_in_progress: start of X event 1");
    wait_cycle(commit_at + 4);
    check(message_at(Prim, commit_at, 1) == refused_at,
          "old_step_in_progress: commit message in the cycle of the refusal");
    $display("old_step_in_progress: refusal at %0d, commit message in cycle M %0d", refused_at,
             message_at(Prim, commit_at, 1) + 1);
    finish = '{step: 1'b1, last: 1'b0, start: refused_at, refused_at: refused_at, swaps: swaps,
               boundaries: boundaries, prepares: prepares, first: 0, rounds: 2,
               frames: '{0, 0}, errors: '{0, 1}};
  endtask

  // The secondary has fired X event 0 and then stepped past a refused start of X
  // event 0 from the primary armed again. Having fired nothing since that refusal,
  // it swaps on the message in cycle M, ready on X event 1.
  task automatic old_step_done(output old_step_end_t finish);
    int swaps;
    int prepares;
    int refusals;
    int fire_at;
    int commit_at;
    int message;
    logic [31:0] rdata;
    cwr(Sec, RegCmd, 32'h1);
    cwr(Prim, RegCmd, 32'h1);
    fire_pair(frame_x[0], 0, "old_step_done");
    primary_stop();
    cwr(Prim, RegCmd, 32'h1);
    cwait_prepared(Prim);
    cwait_prepared(Sec);
    check(c_event[Prim].event_index == 0 && c_event[Sec].event_index == 1,
          "old_step_done: primary on X event 0, secondary on X event 1");
    refusals = c_refused_log[Sec].size();
    fire_at = cycle + 12;
    primary_trigger_at(fire_at);
    cwait_idle();
    expect_refused(fire_at - 1, refusals, "old_step_done: start of X event 0");
    cwait_prepared(Sec);
    check(c_event[Sec].event_index == 1 && entry_matches(c_event[Sec], frame_x[1]),
          "old_step_done: secondary stepped past X event 0 to X event 1");
    primary_stop();
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    swaps = c_swap_log[Sec].size();
    prepares = c_prepare_log[Sec].size();
    cwr(Prim, RegCmd, 32'h5);
    commit_at = last_complete;
    repeat (8) @(negedge clk);
    message = message_at(Prim, commit_at, 1) + 1;
    $display("old_step_done: commit message in cycle M %0d, secondary swap at %0d", message,
             c_swap_log[Sec].size() > swaps ? c_swap_log[Sec][$] - 1 : -1);
    check(c_swap_log[Sec].size() == swaps + 1 && c_swap_log[Sec][$] == message + 1,
          "old_step_done: secondary swap in cycle M");
    crd(Sec, RegIntStatus, rdata);
    check(!rdata[0] && rdata[9], "old_step_done: FRAME_DONE clear, COMMIT_DONE set");
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    wait_prepare_after(Sec, prepares);
    check(
        c_prepare_log[Sec][prepares].ev.event_index == 0 &&
          entry_matches(c_prepare_log[Sec][prepares].ev, frame_q[0]) &&
          c_prepare_log[Sec][prepares].at <= message + 1000,
        "old_step_done: secondary prepared Q event 0 within 1,000 cycles");
    finish = '{step: 1'b0, last: 1'b0, start: 0, refused_at: 0, swaps: 0, boundaries: 0,
               prepares: 0, first: 0, rounds: 2, frames: '{0, 0}, errors: '{1, 1}};
  endtask

  // The old frame holds one event. A start of it is refused while the secondary
  // prepares it, and a second one while the secondary steps past the first. The
  // commit message comes during that step, which passes its boundary first, and
  // the old-frame step of the second start passes one more before the swap.
  task automatic old_step_behind_step(output old_step_end_t finish);
    int swaps;
    int boundaries;
    int prepares;
    int prep_ends;
    int refusals;
    int first_at;
    int second_at;
    int commit_at;
    int swap_at;
    event_rec_t early[$];
    logic [31:0] rdata;
    string what = "old_step_behind_step";

    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    swaps = c_swap_log[Sec].size();
    boundaries = c_boundary_log[Sec].size();
    prepares = c_prepare_log[Sec].size();
    prep_ends = c_prep_end_log[Sec].size();
    prep_slow[Sec] = 1'b1;
    cwr(Sec, RegCmd, 32'h1);
    wait_prepare_after(Sec, prepares);
    prepares++;

    // first start refused during the preparation
    refusals = c_refused_log[Sec].size();
    first_at = cycle + 6;
    inject_start_before(first_at, 0, 0);
    wait_cycle(first_at + 1);
    expect_refused(first_at - 1, refusals, {what, ": first start"});
    prep_slow[Sec] = 1'b0;
    while (c_prep_end_log[Sec].size() == prep_ends && cycle < first_at + 3000) @(negedge clk);
    check(c_prep_end_log[Sec].size() > prep_ends, {what, ": preparation of event 0 ended"});

    // second start refused inside the step, commit message two cycles later
    second_at = c_prep_end_log[Sec][$] + 6;
    commit_at = second_at + 2;
    refusals = c_refused_log[Sec].size();
    fork
      begin
        wait_cycle(commit_at - 3);
        cwr(Prim, RegCmd, 32'h5);
        check(last_complete == commit_at, {what, ": ARM|COMMIT write timing"});
      end
      inject_start_before(second_at, 0, 0);
    join
    wait_cycle(commit_at + 4);
    expect_refused(second_at - 1, refusals, {what, ": second start"});
    check(message_at(Prim, commit_at, 1) == commit_at + 2 &&
            c_boundary_log[Sec].size() == boundaries,
          {what, ": commit message during the step, before its boundary"});

    // both boundaries, the swap at the second, Q event 0 after it
    while (c_swap_log[Sec].size() == swaps && cycle < commit_at + 3000) @(negedge clk);
    swap_at = (c_swap_log[Sec].size() > swaps) ? c_swap_log[Sec][$] - 1 : -1;
    $display("%s: refusals at %0d and %0d, commit message in cycle M %0d, boundaries %0d, swap at %0d",
             what, first_at, second_at, message_at(Prim, commit_at, 1) + 1,
             c_boundary_log[Sec].size() - boundaries, swap_at);
    check(c_boundary_log[Sec].size() == boundaries + 2 && c_boundary_log[Sec][$] == swap_at,
          {what, ": two boundaries on the secondary, the swap in the second"});
    early = c_prepare_log[Sec].find with (item.at > first_at && item.at <= swap_at);
    check(early.size() == 0, {what, ": secondary prepared an old event in its steps"});
    crd(Sec, RegIntStatus, rdata);
    check(rdata[0] && rdata[9], {what, ": FRAME_DONE and COMMIT_DONE on the secondary"});
    for (int c = 0; c < 2; c++) cwr(c, RegIntStatus, 32'h7ff);
    wait_prepare_after(Sec, prepares);
    check(
        c_prepare_log[Sec][prepares].ev.event_index == 0 &&
          entry_matches(c_prepare_log[Sec][prepares].ev, frame_q[0]) &&
          first_read_after(Sec, swap_at) == swap_at + BoundaryPrepareDelay,
        {what, ": secondary fetched Q event 0 after the second boundary"});
    finish = '{step: 1'b0, last: 1'b1, start: 0, refused_at: 0, swaps: 0, boundaries: 0,
               prepares: 0, first: 0, rounds: 2, frames: '{0, 2}, errors: '{0, 2}};
  endtask

  task automatic run_cascade_old_step();
    string longest;
    frame_phase = 3;
    skew = 0;
    link_mode = LinkDirect;
    frame_q = '{
        make_entry(3, 2, 0, 1, 3, 1, 'ha0),
        make_entry(2, 4, 0, 2, 3, 1, 'ha1),
        make_entry(5, 4, 0, 1, 3, 1, 'ha2),
        make_entry(1, 2, 1, 0, 4, 1, 'ha3),
        make_entry(4, 4, 1, 1, 3, 1, 'ha4)
    };
    frame_r = '{make_entry(2, 2, 0, 1, 3, 1, 'hb0), make_entry(3, 4, 0, 0, 3, 2, 'hb1)};
    frame_v = '{
        make_entry(2, 4, 0, 1, 3, 1, 'hc0),
        make_entry(4, 2, 0, 0, 4, 1, 'hc1),
        make_entry(0, 2, 0, 0, 1, 1, 'hc2),
        make_entry(0, 2, 0, 0, 1, 1, 'hc3),
        make_entry(0, 2, 0, 0, 1, 1, 'hc4)
    };
    frame_s = '{
        make_entry(2, 4, 0, 1, 3, 1, 'hd0),
        make_entry(4, 2, 0, 0, 4, 1, 'hd1),
        make_entry(0, 2, 0, 0, 1, 1, 'hd2),
        make_entry(0, 2, 0, 0, 1, 1, 'hd3),
        make_entry(1, 4, 0, 1, 3, 1, 'hd4)
    };

    // one call site each, as every call of a task is inlined in the one initial process
    for (int k = 0; k < 12; k++) begin
      static string name[12] = '{
          "old_step_loading_last",
          "old_step_loading",
          "old_step_preparing_last",
          "old_step_preparing",
          "old_step_skipped_last",
          "old_step_skipped_between",
          "old_step_repeated",
          "old_step_refused_new",
          "old_step_stopped",
          "old_step_in_progress",
          "old_step_done",
          "old_step_behind_step"
      };
      static int named[9] = '{2, 1, 2, 1, 1, 1, 1, 2, 2};
      static bit preparing[9] = '{0, 0, 1, 1, 0, 0, 0, 0, 0};
      static int variant[9] = '{
          OldStepPlain,
          OldStepPlain,
          OldStepPlain,
          OldStepPlain,
          OldStepPlain,
          OldStepPlain,
          OldStepPlain,
          OldStepRefusedNew,
          OldStepStopped
      };
      entry_t old_frame[$];
      old_step_end_t finish;
      int swap_at;
      case (k)
        4: old_frame = frame_v;
        5: old_frame = frame_s;
        6: old_frame = frame_r;
        11: old_frame = '{frame_x[2]};
        default: old_frame = frame_x;
      endcase
      old_step_setup(old_frame, frame_q);
      if (k == 9) old_step_in_progress(finish);
      else if (k == 10) old_step_done(finish);
      else if (k == 11) old_step_behind_step(finish);
      else old_step_refused(name[k], old_frame, named[k], preparing[k], variant[k], finish);

      if (finish.step) begin
        expect_step_swap(name[k], finish.last, finish.start, finish.refused_at, finish.swaps,
                         finish.boundaries, finish.prepares, swap_at);
      end
      if (finish.first == 1) begin
        wait_prepare_after(Sec, finish.prepares + 1);
        check(
            c_prepare_log[Sec][finish.prepares+1].ev.event_index == 1 &&
              entry_matches(c_prepare_log[Sec][finish.prepares+1].ev, frame_q[1]),
            {name[k], ": secondary stepped past Q event 0"});
      end

      // Q from the first event that both chips fire
      expect_frame_counts(finish.frames[Prim], finish.frames[Sec], {name[k], ": before Q"});
      unfired_active = frame_q;
      for (int round = 0; round < finish.rounds; round++) begin
        fire_frame_from((round == 0) ? finish.first : 0, name[k]);
        for (int c = 0; c < 2; c++) finish.frames[c]++;
        expect_frame_counts(finish.frames[Prim], finish.frames[Sec], name[k]);
      end
      expect_cascade_errors(finish.errors[Prim], finish.errors[Sec], name[k]);
    end

    longest = "";
    foreach (step_length[what]) begin
      if (longest == "" || step_length[what] > step_length[longest]) longest = what;
    end
    $display("old-frame step: longest %0d cycles (%s)", step_length[longest], longest);
    $display("old-frame step: %0d more cycles for 3 skipped entries at the frame end,",
             step_length["old_step_skipped_last"] - step_length["old_step_loading_last"]);
    $display("  %0d more for 2 skipped entries before the next firing",
             step_length["old_step_skipped_between"] - step_length["old_step_loading"]);
    c_frames_on = 1'b0;
  endtask

  initial begin
    logic [31:0] rdata;
    int reject_expected;
    int missed_expected;
    int afe_expected;
    int fire_at;
    int last;
    int count_before;
    void'($urandom(Seed));

    repeat (3) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;

    // the cascade variant runs the two-chip cases only
    if ($test$plusargs("cascade")) begin
      run_cascade();
      run_cascade_abort_commit();
      run_cascade_commit_unfired();
      run_cascade_old_step();
      repeat (4) @(negedge clk);
      if (errors != 0) $fatal(1, "%0d checks failed", errors);
      $display("TEST PASSED");
      $finish;
    end

    // an event table read right after reset waits for the clear and reads zero
    rd(16'(EventBase + 64 * 255 + 60), rdata);
    check(rdata == 0, "event table not cleared after reset");
    rd(16'(ActiveBase + 64 * 200), rdata);
    check(rdata == 0, "active event table not cleared after reset");

    // ARM with an empty active frame is refused
    wr(RegIntEnable, 32'h7ff);
    wr(RegCmd, 32'h1);
    repeat (3) @(negedge clk);
    check(!running && load_log.size() == 0, "ARM with an empty frame started the sequencer");
    expect_reg(RegIntStatus, 32'h80, "ARM_REFUSED");
    wr(RegIntStatus, 32'h7ff);

    // capacity check at its boundaries
    reject_expected = 0;
    begin
      static int decs[2] = '{2, 4};
      static int line_counts[6] = '{0, 1, 8, 9, 16, 17};
      entry_t accepted;
      accepted = make_entry(1, 2, 0, 0, 4, 1, 0);
      write_entry(7, accepted);
      foreach (decs[d]) begin
        for (int c = 0; c < 2; c++) begin
          foreach (line_counts[i]) begin
            entry_t candidate;
            bit ok;
            candidate = make_entry(line_counts[i], decs[d], c[0], 0, 4, 1, 0);
            ok = capacity(line_counts[i], decs[d], c[0]);
            wr(16'(EventBase + 64 * 7), candidate.words[0], !ok);
            if (ok) accepted.words[0] = candidate.words[0];
            else reject_expected++;
            expect_reg(16'(EventBase + 64 * 7), stored(0, accepted.words[0]), $sformatf(
                       "word 0 after lines %0d dec %0d ch128 %0d", line_counts[i], decs[d], c));
          end
        end
      end
      for (int w = 1; w < 16; w++) begin
        expect_reg(16'(EventBase + 64 * 7 + 4 * w), stored(w, accepted.words[w]),
                   "other words kept");
      end
      expect_reg(RegRejectCount, 32'(reject_expected), "REJECT_COUNT after capacity checks");
      wr(16'(EventBase + 64 * 7), 32'h0, 1'b1);
      reject_expected++;
      wr(16'(EventBase + 64 * 7 + 4), 32'h0);
    end

    // both banks read back, commit while stopped swaps two cycles after the write
    bank_a[0] = make_entry(2, 2, 1, 3, 5, 2, 'ha0);
    bank_a[1] = make_entry(1, 4, 0, 0, 4, 1, 'ha1);
    bank_b[0] = make_entry(4, 2, 0, 1, 3, 1, 'hb0);
    bank_a[0].words[12] = NegativeTxRef;
    for (int i = 0; i < 2; i++) write_entry(i, bank_a[i]);
    wr(RegFrameLen, 32'd3);
    for (int w = 0; w < 16; w++) begin
      expect_reg(16'(EventBase + 64 + 4 * w), stored(w, bank_a[1].words[w]), "shadow readback");
      expect_reg(16'(ActiveBase + 64 + 4 * w), 32'h0, "active before commit");
    end

    // reserved bits of a spare entry written as ones
    spare = make_entry(1, 4, 1, 0, 4, 1, 'hff);
    for (int w = 0; w < 16; w++) begin
      spare.words[w] = (w == 0) ? (spare.words[0] | ~WordMask[0]) : '1;
      wr(16'(EventBase + 64 * SpareEntry + 4 * w), spare.words[w]);
      expect_reg(16'(EventBase + 64 * SpareEntry + 4 * w), WordMask[w] & spare.words[w],
                 "reserved bits of the shadow entry");
    end
    wr(RegIntStatus, 32'h7ff);
    wr(RegCmd, 32'h4);
    repeat (4) @(negedge clk);
    check(swap_log.size() == 1 && swap_log[0] == last_complete + 2, $sformatf(
          "stopped commit swapped at %0d, write completed at edge %0d", swap_log[0], last_complete
          ));
    check(commit_done_log.size() == 1, "COMMIT_DONE pulse");
    expect_reg(RegIntStatus, 32'h200, "COMMIT_DONE bit");
    expect_reg(RegFrameLenActive, 32'd3, "FRAME_LEN_ACTIVE after commit");
    expect_reg(RegStatus, 32'h4, "STATUS after commit");
    for (int w = 0; w < 16; w++) begin
      expect_reg(16'(ActiveBase + 64 + 4 * w), stored(w, bank_a[1].words[w]), "active readback");
      expect_reg(16'(EventBase + 64 + 4 * w), 32'h0, "old active now shadow");
      expect_reg(16'(ActiveBase + 64 * SpareEntry + 4 * w), stored(w, spare.words[w]),
                 "reserved bits of the active entry");
    end
    write_entry(0, bank_b[0]);
    expect_reg(16'(EventBase + 60), stored(15, bank_b[0].words[15]), "new shadow word");
    expect_reg(16'(ActiveBase + 60), stored(15, bank_a[0].words[15]), "active unchanged");
    wr(RegIntStatus, 32'h7ff);

    // active table writes fail, run with the software trigger
    wr(16'(ActiveBase + 4), 32'h1, 1'b1);
    wr(RegCtrl, 32'(TrigSoftware));
    wr(RegCmd, 32'h1);
    wr(RegCtrl, 32'(TrigSoftware), 1'b1);
    wr(16'h0800, 32'h1, 1'b1);
    wr(RegPrfPeriod, 32'd1000);
    check(load_log.size() == 1, "ARM did not start the geometry load");
    frame_next = cycle + 7;
    frames_on  = 1'b1;
    wait_cycle(load_log[0] + LoadCycles + 100);
    check(prepare_log.size() == 1 && entry_matches(prepare_log[0].ev, bank_a[0]
          ) && prepare_log[0].ev.event_index == 0 && prepare_log[0].ev.firing == 0,
          "event 0 prepared after the load");
    check(prepare_log.size() == 1 && longint'(prepare_log[0].ev.entry.tx_ref) == -6801, $sformatf(
          "TX_REF %0d of event 0, expected -6801", longint'(prepare_log[0].ev.entry.tx_ref)));

    // frames at every phase relative to the first pulse
    missed_expected = 0;
    afe_expected = 0;
    begin
      static int order_entry[3] = '{0, 0, 1};
      static int order_firing[3] = '{0, 1, 0};
      int position;
      position = 0;
      for (int phase = 0; phase < 2 * FramePeriod; phase++) begin
        int accept_at;
        int boundaries;
        entry_t e;
        e = bank_a[order_entry[position]];
        accept_at = cycle + 12;
        while ((accept_at + 1 + FirstPulse) % FramePeriod != phase % FramePeriod) accept_at++;
        boundaries = boundary_log.size();
        soft_trigger_at(accept_at);
        wait_cycle(accept_at + 2);
        check(fire_log.size() > 0 && fire_log[$].at == accept_at + 1, "software trigger fire time");
        fire_at = fire_log[$].at;
        check(entry_matches(fire_log[$].ev, e
              ) && fire_log[$].ev.event_index == 8'(order_entry[position]) &&
                  fire_log[$].ev.firing == 8'(order_firing[position]),
              "event fired in frame order");
        check(fire_log[$].ev.last_in_frame == 1'b0, "last_in_frame with a skipped entry after it");
        wait_idle();
        last = check_firing(fire_at, e, order_entry[position], order_firing[position]);
        check(status.in_flight == 1'b0 && cycle >= last + DrainCycles, "drain time");
        if (position == 2) begin
          check(boundary_log.size() == boundaries + 1 && boundary_log[$] == last,
                "frame boundary at the last launch");
          reject_expected++;
        end
        position = (position + 1) % 3;
      end
    end
    expect_reg(RegRejectCount, 32'(reject_expected), "skipped entry counted");
    expect_reg(RegFrameCount, 32'(boundary_log.size()), "FRAME_COUNT");
    check(frame_count == 32'(boundary_log.size()), "frame_count_o");

    // a trigger before the previous firing has drained is missed and counted
    begin
      entry_t e;
      event_t ev;
      wait_cycle(cycle + 60);
      ev = next_event;
      e  = lookup(ev);
      fire_next(fire_at);
      last = predict_last_launch(fire_at, e);
      count_before = fire_log.size();
      soft_trigger_at(last + DrainCycles - 1);
      missed_expected++;
      wait_cycle(last + DrainCycles + 1);
      check(fire_log.size() == count_before, "trigger accepted before the drain");
      expect_reg(RegMissedTrigCount, 32'(missed_expected), "MISSED_TRIG_COUNT");
      rd(RegIntStatus, rdata);
      check(rdata[8] && rdata[1], "MISSED_TRIGGER and EVENT_DONE bits");
      wr(RegIntStatus, 32'h7ff);
      check(check_firing(fire_at, e, int'(ev.event_index), int'(ev.firing)) == last,
            "predicted last launch");
      wait_cycle(cycle + 60);
      ev = next_event;
      e  = lookup(ev);
      fire_next(fire_at);
      last = predict_last_launch(fire_at, e);
      count_before = fire_log.size();
      soft_trigger_at(last + DrainCycles);
      wait_cycle(last + DrainCycles + 2);
      check(fire_log.size() == count_before + 1 && fire_log[$].at == last + DrainCycles + 1,
            "trigger in the drain cycle accepted");
      check(check_firing(fire_at, e, int'(ev.event_index), int'(ev.firing)) == last,
            "predicted last launch");
      wait_idle();
      void'(check_firing(
          fire_log[$].at,
          lookup(
              fire_log[$].ev
          ),
          int'(fire_log[$].ev.event_index),
          int'(fire_log[$].ev.firing)
      ));
    end

    // commit during the last event of the frame, first, middle and last cycle
    begin
      static int when[4] = '{0, 1, 2, 3};
      foreach (when[w]) begin
        int land;
        int boundary_at;
        int prepares;
        int swaps;
        int fires;
        bit expect_new;

        // entry 1 is the last event of the running frame
        wait_cycle(cycle + 60);
        while (next_event.event_index != 1) begin
          run_next();
          wait_cycle(cycle + 60);
        end
        prepares = prepare_log.size();
        swaps = swap_log.size();
        expect_new = (when[w] != 3);
        if (when[w] == 0) begin
          wait_prepared();
          fire_at = cycle + 12;
          soft_trigger_at(fire_at - 1);
          wr(RegCmd, 32'h4);
          check(last_complete == fire_at, "commit in the fire cycle");
          wait_cycle(fire_at + 1);
          check(fire_log[$].at == fire_at, "fire with the commit");
        end else begin
          fire_next(fire_at);
        end
        check(fire_log[$].ev.event_index == 1, "last event fired");
        boundary_at = predict_last_launch(fire_at, bank_a[1]);
        if (when[w] != 0) begin
          case (when[w])
            1: land = (fire_at + boundary_at) / 2;
            2: land = boundary_at;
            default: land = boundary_at + 1;
          endcase
          wr_done_at(RegCmd, 32'h4, land);
        end
        if (when[w] < 2) begin
          wr(RegFrameLen, 32'd2, 1'b1);
          wr(16'(EventBase + 4), 32'h0, 1'b1);
          expect_reg(RegStatus, 32'h0000_010b | (32'(status.active_bank) << 2), "commit pending");
        end
        wait_idle();
        void'(check_firing(fire_at, bank_a[1], 1, 0));
        check(boundary_log[$] == boundary_at, "boundary cycle");
        if (expect_new) begin
          check(swap_log.size() == swaps + 1 && swap_log[$] == boundary_at + 1, $sformatf(
                "swap at %0d, boundary %0d", swap_log[$], boundary_at));
          check(
              prepare_log.size() > prepares && prepare_log[prepares].at > boundary_at
                && entry_matches(
              prepare_log[prepares].ev, bank_b[0]), "next frame prepared from the new bank");
          expect_reg(RegFrameLenActive, 32'd3, "FRAME_LEN_ACTIVE takes FRAME_LEN");

          // run the one-entry frame once, then swap back
          fire_next(fire_at);
          check(entry_matches(fire_log[$].ev, bank_b[0]), "new bank fired");
          wr(RegCmd, 32'h4);
          wait_idle();
          wait_cycle(cycle + 60);
          void'(check_firing(fire_at, bank_b[0], 0, 0));
        end else begin
          check(swap_log.size() == swaps, "commit after the boundary swapped at it");
          check(entry_matches(prepare_log[prepares].ev, bank_a[0]), "old bank kept for this frame");
        end
      end
    end

    // frame gap of 11 keeps the window, 12 aborts it
    begin
      int gap_frame;
      int abort_detect;
      fire_next(fire_at);
      gap_frame = predicted_frame_after(fire_at + FirstPulse + 25);
      frame_gap_at = gap_frame;
      frame_gap = 11;
      wait_idle();
      frame_gap_at = -1;
      void'(check_firing(
          fire_at,
          lookup(
              fire_log[$].ev
          ),
          int'(fire_log[$].ev.event_index),
          int'(fire_log[$].ev.firing)
      ));
      check(abort_log.size() == 0, "gap of 11 aborted");

      count_before = abort_log.size();
      fire_next(fire_at);
      gap_frame = predicted_frame_after(fire_at + FirstPulse + 25);
      frame_gap_at = gap_frame;
      frame_gap = 12;
      abort_detect = gap_frame + 12;
      wait_idle();
      frame_gap_at = -1;
      afe_expected++;
      last = check_firing(
          fire_at,
          lookup(
              fire_log[$].ev
          ),
          int'(fire_log[$].ev.event_index),
          int'(fire_log[$].ev.firing),
          abort_detect
      );
      check(abort_log.size() == count_before + 1, "one abort");
      expect_reg(RegAfeErrorCount, 32'(afe_expected), "AFE_ERROR_COUNT after a gap");
    end

    // AFE reset and ingress rate error in a window
    for (int source = 0; source < 2; source++) begin
      int error_at;
      fire_next(fire_at);
      error_at = predicted_frame_after(fire_at + FirstPulse + 20) + 2;
      wait_cycle(error_at);
      if (source == 0) afe_in_reset = 1'b1;
      else frame_rate_error = 1'b1;
      @(negedge clk);
      frame_rate_error = 1'b0;
      wait_idle();
      afe_in_reset = 1'b0;
      if (source == 0) afe_expected++;
      void'(check_firing(
          fire_at,
          lookup(
              fire_log[$].ev
          ),
          int'(fire_log[$].ev.event_index),
          int'(fire_log[$].ev.firing),
          error_at
      ));
      expect_reg(RegAfeErrorCount, 32'(afe_expected), "AFE_ERROR_COUNT");
      rd(RegIntStatus, rdata);
      check(rdata[5], "AFE_ERROR bit");
      wr(RegIntStatus, 32'h7ff);
    end

    // stop, then the external trigger
    wr(RegCmd, 32'h2);
    repeat (4) @(negedge clk);
    check(!running, "STOP with nothing in flight");
    wr(RegCtrl, 32'(TrigExternal));
    count_before = load_log.size();
    wr(RegCmd, 32'h1);
    repeat (4) @(negedge clk);
    check(load_log.size() == count_before + 1, "second ARM started a load");
    wait_prepared();
    begin
      int sample_edge;
      count_before = fire_log.size();

      // one low sample after a high one is not an edge
      rd(RegMissedTrigCount, rdata);
      missed_expected = int'(rdata);
      @(posedge clk);
      #1 trig = 1'b1;
      repeat (4) @(posedge clk);
      #1 trig = 1'b0;
      @(posedge clk);
      #1 trig = 1'b1;
      repeat (4) @(posedge clk);
      #1 trig = 1'b0;
      repeat (10) @(posedge clk);
      check(fire_log.size() == count_before + 1, "external trigger count");
      expect_reg(RegMissedTrigCount, 32'(missed_expected), "second edge after one low sample");
      if (fire_log.size() > count_before) begin
        wait_idle();
        void'(check_firing(
            fire_log[$].at,
            lookup(
                fire_log[$].ev
            ),
            int'(fire_log[$].ev.event_index),
            int'(fire_log[$].ev.firing)
        ));
      end
      count_before = fire_log.size();
      repeat (5) @(posedge clk);
      #1 trig = 1'b1;
      sample_edge = cycle + 1;
      repeat (4) @(posedge clk);
      #1 trig = 1'b0;
      wait_cycle(sample_edge + 70);
      check(fire_log.size() == count_before + 1 && fire_log[$].at == sample_edge + 3,
            "external trigger fire three cycles after the sampling edge");
      wait_idle();
    end
    wr(RegCmd, 32'h3);
    repeat (4) @(negedge clk);
    check(!running, "ARM and STOP together act as STOP");

    // commit after ARM, in every phase before the first trigger
    wr(RegCtrl, 32'(TrigSoftware));
    rd(16'(ActiveBase + 60), rdata);
    if (rdata != stored(15, bank_a[0].words[15])) begin
      wr(RegFrameLen, 32'd3);
      wr(RegCmd, 32'h4);
      repeat (4) @(negedge clk);
    end
    for (int phase = 0; phase < 4; phase++) commit_after_arm(phase);

    stop_in_preparation();

    // depth counts 0 and past 2048 reach every unit as 1 and 2048
    depth_clamp();

    rtb_fields();

    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
