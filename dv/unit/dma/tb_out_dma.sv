`include "rkb_dv_dma_slave.svh"

module tb_out_dma;
  import rkb_pkg::*;

  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam logic [AxiAddrW-1:0] RingBase = 40'h12_3450_0000;
  localparam logic [31:0] Poison = 32'hDEAD_BEEF;
  localparam int unsigned FireToFirstSlot = 90;
  localparam int unsigned StallRunMax = 850;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #2 clk_i = ~clk_i;

  // DUT inputs
  cfg_t                       cfg;
  cmd_t                       cmd;
  event_t                     event_next;
  logic                       fire;
  logic     [           31:0] frame_count;
  logic                       ring_restart;
  logic                       abort;
  out_vec_t                   data;
  slot_t                      slot;
  record_lines_t              record_lines;

  // AXI
  logic                       awvalid;
  logic                       awready;
  logic     [     AxiIdW-1:0] awid;
  logic     [   AxiAddrW-1:0] awaddr;
  logic     [            7:0] awlen;
  logic     [            2:0] awsize;
  logic     [            1:0] awburst;
  logic     [            3:0] awcache;
  logic     [            2:0] awprot;
  logic                       wvalid;
  logic                       wready;
  logic     [   AxiDataW-1:0] wdata;
  logic     [   AxiStrbW-1:0] wstrb;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic     [     AxiIdW-1:0] bid;
  logic     [            1:0] bresp;

  // DUT outputs
  logic     [RingOffsetW-1:0] ring_write;
  logic     [           31:0] sequence_number;
  logic                       dma_stopped;
  logic                       dma_busy;
  count_t                     count;
  irq_src_t                   irq;

  rkb_out_dma dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .event_i       (event_next),
      .ring_restart_i(ring_restart),
      .fire_i        (fire),
      .frame_count_i (frame_count),
      .abort_i       (abort),
      .data_i        (data),
      .slot_i        (slot),
      .record_lines_i(record_lines),
      .awvalid_o     (awvalid),
      .awready_i     (awready),
      .awid_o        (awid),
      .awaddr_o      (awaddr),
      .awlen_o       (awlen),
      .awsize_o      (awsize),
      .awburst_o     (awburst),
      .awcache_o     (awcache),
      .awprot_o      (awprot),
      .wvalid_o      (wvalid),
      .wready_i      (wready),
      .wdata_o       (wdata),
      .wstrb_o       (wstrb),
      .wlast_o       (wlast),
      .bvalid_i      (bvalid),
      .bready_o      (bready),
      .bid_i         (bid),
      .bresp_i       (bresp),
      .ring_write_o  (ring_write),
      .sequence_o    (sequence_number),
      .dma_stopped_o (dma_stopped),
      .dma_busy_o    (dma_busy),
      .count_o       (count),
      .irq_o         (irq)
  );

  rkb_dv_dma_slave slave (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // firings, keyed by a serial number that travels as the angle tag
  typedef struct {
    int          event_index;
    int          firing;
    int          lines;
    int          count;
    int          first_sample;
    bit          records;
    bit          rtb;
    logic [7:0]  line_base;
    logic [4:0]  line_step;
    logic [15:0] prefix;
    logic [15:0] keep;
    logic [15:0] earlier;
    logic [15:0] last_role;
    bit          ensemble;
    bit          cascade;
    logic [31:0] frame;
    int          expect_lines;
    int          delivered;
    int          fifo_writes;
  } firing_t;

  firing_t firings            [int];
  int      serial_next = 1;
  int      current_serial = 0;

  // sample data is a hash of its position, so nothing needs storing
  function automatic logic signed [OutW-1:0] sample_value(int serial, int line, int depth,
                                                          bit quadrature);
    /* verilator no_inline_task */
    logic [31:0] h;
    h = (32'(serial) * 32'h9E37_79B1) ^ (32'(line) * 32'h85EB_CA6B)
      ^ (32'(depth) * 32'hC2B2_AE35) ^ (quadrature ? 32'h27D4_EB2F : 32'h1656_67B1);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    h = h ^ (h >> 15);
    case (h[31:29])
      3'd0: return 24'sh7F_FFFF;
      3'd1: return -24'sh80_0000;
      default: return h[OutW-1:0];
    endcase
  endfunction

  function automatic int record_units(int depth_count);
    /* verilator no_inline_task */
    return 1 + (depth_count + 7) / 8;
  endfunction

  // ring consumer, in the way firmware would read the ring
  bit          consumer_enabled = 1'b1;
  logic [31:0] ring_read_sw = '0;
  int          next_sequence = 0;
  int          last_serial = 0;
  int          last_line = -1;
  int          records_seen = 0;

  function automatic logic [31:0] wrap_in(logic [31:0] offset, int unsigned increment,
                                          logic [31:0] size);
    /* verilator no_inline_task */
    longint unsigned sum;
    sum = longint'(offset) + longint'(increment);
    if (sum >= longint'(size)) sum -= longint'(size);
    return sum[31:0];
  endfunction

  function automatic logic [31:0] ring_wrap(logic [31:0] offset, int unsigned increment);
    return wrap_in(offset, increment, cfg.ring_size);
  endfunction

  // one 64-byte unit of the ring as sixteen words
  typedef logic [31:0] unit_words_t[16];

  function automatic void fetch_unit(logic [31:0] offset, output unit_words_t words);
    for (int b = 0; b < 4; b++) begin
      logic [AxiDataW-1:0] beat;
      beat = slave.read_word(RingBase + AxiAddrW'(offset + 32'(16 * b)));
      for (int w = 0; w < 4; w++) words[4*b+w] = beat[32*w+:32];
    end
  endfunction

  function automatic void poison_unit(logic [31:0] offset);
    for (int b = 0; b < 4; b++) begin
      slave.write_word(RingBase + AxiAddrW'(offset + 32'(16 * b)), {4{Poison}});
    end
  endfunction

  function automatic void check_header(logic [31:0] offset, unit_words_t words, output int serial,
                                       output int line, output int record_length);
    firing_t f;
    serial = 0;
    line = 0;
    record_length = 1;
    if (words[0] != 32'h524B_4231) begin
      fail($sformatf("no record magic at offset %h: %h", offset, words[0]));
      return;
    end
    serial = int'(words[4][15:0]);
    if (!firings.exists(serial)) begin
      fail($sformatf("record with unknown serial %0d", serial));
      serial = 0;
      return;
    end
    f = firings[serial];
    record_length = record_units(f.count);

    // the header carries the image line, the line of the event plus its base
    line = int'(8'(words[1][15:8] - base_of(f)));
    if (line != kept_line(f, f.delivered)) begin
      fail($sformatf("record %0d of firing %0d has line %0d, expected %0d", f.delivered, serial,
                     line, kept_line(f, f.delivered)));
    end

    // order and sequence
    if (serial < last_serial || (serial == last_serial && line <= last_line)) begin
      fail($sformatf(
           "record %0d/%0d out of order after %0d/%0d", serial, line, last_serial, last_line));
    end
    last_serial = serial;
    last_line   = line;
    if (words[2] != 32'(next_sequence)) begin
      fail($sformatf(
           "record %0d/%0d sequence %0d, expected %0d", serial, line, words[2], next_sequence));
    end
    next_sequence++;

    // header fields
    if (words[1] != {5'b0, f.cascade, f.ensemble, f.earlier[line[3:0]], 8'(f.firing),
                     8'(line) + base_of(f), 8'(f.event_index)}) begin
      fail($sformatf("record %0d/%0d word 1 %h", serial, line, words[1]));
    end
    if (words[3] != f.frame) fail($sformatf("record %0d frame %h", serial, words[3]));
    if (words[4] != {16'(f.count), 16'(serial)}) begin
      fail($sformatf("record %0d/%0d word 4 %h", serial, line, words[4]));
    end
    if (words[5] != {16'(record_length), 16'(f.first_sample)}) begin
      fail($sformatf("record %0d/%0d word 5 %h", serial, line, words[5]));
    end
    for (int w = 6; w < 16; w++) begin
      if (words[w] != '0)
        fail($sformatf("record %0d/%0d header word %0d %h", serial, line, w, words[w]));
    end
  endfunction

  // samples of one unit, with zero padding past the sample count
  function automatic void check_samples(int serial, int line, int unit, unit_words_t words);
    firing_t f;
    f = firings[serial];
    for (int s = 0; s < 8; s++) begin
      int depth;
      logic [31:0] i_expected;
      logic [31:0] q_expected;
      depth = 8 * (unit - 1) + s;
      i_expected = '0;
      q_expected = '0;
      if (depth < f.count) begin
        i_expected = 32'(sample_value(serial, line, depth, 1'b0));
        q_expected = 32'(sample_value(serial, line, depth, 1'b1));
      end
      if (words[2*s] != i_expected || words[2*s+1] != q_expected) begin
        fail($sformatf(
             "record %0d/%0d depth %0d: %h %h, expected %h %h",
             serial,
             line,
             depth,
             words[2*s],
             words[2*s+1],
             i_expected,
             q_expected
             ));
        break;
      end
    end
  endfunction

  // Firmware clears what it has read, so a missing write shows up later.
  function automatic void check_record(logic [31:0] offset, output int record_length);
    int serial;
    int line;
    record_length = 1;
    for (int u = 0; u < record_length; u++) begin
      unit_words_t words;
      logic [31:0] unit_offset;
      unit_offset = ring_wrap(offset, 64 * u);
      fetch_unit(unit_offset, words);
      if (u == 0) begin
        check_header(offset, words, serial, line, record_length);
        if (serial == 0) return;
      end else begin
        check_samples(serial, line, u, words);
      end
      poison_unit(unit_offset);
    end
    firings[serial].delivered++;
    records_seen++;
  endfunction

  function automatic void consume();
    int record_length;
    int guard;
    guard = 0;
    while (ring_read_sw != ring_write && guard < 4096) begin
      check_record(ring_read_sw, record_length);
      ring_read_sw = ring_wrap(ring_read_sw, 64 * record_length);
      guard++;
    end
    cfg.ring_read = ring_read_sw;
  endfunction

  // the only call of consume, so that the checker is built once
  bit consume_request = 1'b0;
  int consume_timer = 200;

  always @(negedge clk_i) begin
    if (consume_timer != 0) consume_timer--;
    if (rst_ni && (consume_request || (consumer_enabled && consume_timer == 0))) begin
      consume();
      consume_timer = $urandom_range(100, 400);
    end
    consume_request = 1'b0;
  end

  task automatic consume_now();
    consume_request = 1'b1;
    @(negedge clk_i);
    #0;
  endtask

  // counters and interrupts
  int drop_total = 0;
  int overflow_total = 0;
  int irq_drop = 0;
  int irq_overflow = 0;
  int irq_axi_error = 0;
  int irq_group_invalid = 0;
  int fifo_peak = 0;
  slot_t slot_at_edge;

  always @(posedge clk_i) slot_at_edge <= slot;

  always @(negedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      count_t   others;
      irq_src_t irq_others;
      drop_total += int'(count.drop);
      overflow_total += int'(count.overflow);
      irq_drop += int'(irq.drop);
      irq_overflow += int'(irq.overflow);
      irq_axi_error += int'(irq.axi_error);
      irq_group_invalid += int'(irq.group_invalid);
      others = count;
      others.drop = '0;
      others.overflow = 1'b0;
      if (others != '0) fail("unexpected counter field");
      irq_others = irq;
      irq_others.drop = 1'b0;
      irq_others.overflow = 1'b0;
      irq_others.axi_error = 1'b0;
      irq_others.group_invalid = 1'b0;
      if (irq_others != '0) fail("unexpected interrupt");
      if (int'(dut.fifo_count) > fifo_peak) fifo_peak = int'(dut.fifo_count);

      // every FIFO write is one cycle after its beam slot
      if (dut.fifo_write) begin
        if (!(slot_at_edge.valid && slot_at_edge.beam)
            || dut.fifo_depth != slot_at_edge.depth) begin
          fail($sformatf("FIFO write of depth %0d without its slot", dut.fifo_depth));
        end
        if (firings.exists(current_serial)) firings[current_serial].fifo_writes++;
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "watchdog expired");
  end

  // stimulus
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // Record lines and roles from the line count, the step and the compound
  // field, as the specification gives them. A line has an earlier
  // contribution if the group has earlier events and l + S <= M - 1, and a
  // later one if the group has later events and l >= S. Records are the lines
  // without a later contribution, and those with an earlier one have role last.
  function automatic void set_roles(ref firing_t f, input compound_e compound);
    bit group_earlier;
    bit group_later;
    int step;
    group_earlier = compound inside {CompoundAccumulate, CompoundLast};
    group_later = compound inside {CompoundFirst, CompoundAccumulate};
    step = f.rtb ? int'(f.line_step) : 0;
    f.prefix = '0;
    f.earlier = '0;
    f.last_role = '0;
    for (int l = 0; l < f.lines; l++) begin
      bit earlier;
      bit later;
      earlier = group_earlier && (l + step <= f.lines - 1);
      later = group_later && (l >= step);
      f.prefix[l] = !later;
      f.earlier[l] = earlier;
      f.last_role[l] = earlier && !later;
    end
    f.keep = f.prefix;
    f.records = (f.prefix != '0);
  endfunction

  function automatic logic [7:0] base_of(firing_t f);
    return f.rtb ? f.line_base : 8'd0;
  endfunction

  function automatic int kept_count(firing_t f);
    return $countones(f.keep);
  endfunction

  // line of the k-th kept record, -1 past the last one
  function automatic int kept_line(firing_t f, int k);
    int found;
    found = 0;
    for (int l = 0; l < MaxLines; l++) begin
      if (f.keep[l]) begin
        if (found == k) return l;
        found++;
      end
    end
    return -1;
  endfunction

  function automatic int new_firing(int lines, int depth_count, compound_e compound, bit ensemble,
                                    bit cascade);
    firing_t f;
    f.event_index = $urandom_range(0, NumEvents - 1);
    f.firing = ensemble ? $urandom_range(0, 11) : 0;
    f.lines = lines;
    f.count = depth_count;
    f.first_sample = $urandom_range(0, 65535);
    f.rtb = 1'b0;
    f.line_base = '0;
    f.line_step = '0;
    set_roles(f, compound);
    f.ensemble = ensemble;
    f.cascade = cascade;
    f.frame = $urandom;
    f.expect_lines = kept_count(f);
    f.delivered = 0;
    f.fifo_writes = 0;
    firings[serial_next] = f;
    return serial_next++;
  endfunction

  // An RTB firing. Each line of role last loses its slot bit with the given
  // chance in percent, and such a line is taken out of the keep mask.
  function automatic int new_rtb_firing(int lines, int depth_count, compound_e compound,
                                        logic [7:0] line_base, logic [4:0] line_step,
                                        int clear_percent);
    int serial;
    firing_t f;
    serial = new_firing(lines, depth_count, compound, 1'b0, 1'b0);
    f = firings[serial];
    f.rtb = 1'b1;
    f.line_base = line_base;
    f.line_step = line_step;
    set_roles(f, compound);
    for (int l = 0; l < MaxLines; l++) begin
      if (f.last_role[l] && $urandom_range(0, 99) < clear_percent) f.keep[l] = 1'b0;
    end
    f.expect_lines = kept_count(f);
    firings[serial] = f;
    return serial;
  endfunction

  task automatic fire_firing(int serial, compound_e compound);
    firing_t f;
    f = firings[serial];
    @(negedge clk_i);
    event_next = '0;
    event_next.event_index = EventW'(f.event_index);
    event_next.firing = FiringW'(f.firing);
    event_next.entry.ctrl.lines = LineCountW'(f.lines);
    event_next.entry.ctrl.compound = compound;
    event_next.entry.ctrl.ensemble = f.ensemble;
    event_next.entry.ctrl.dec4 = 1'b1;
    event_next.entry.depth_count = DepthCountW'(f.count);
    event_next.entry.first_sample = SampleIdxW'(f.first_sample);
    event_next.entry.angle = 16'(serial);
    event_next.entry.ctrl.rtb = f.rtb;
    event_next.entry.line_base = f.line_base;
    event_next.entry.line_step = f.line_step;
    cfg.role = f.cascade ? RolePrimary : RoleSingle;
    frame_count = f.frame;
    fire = 1'b1;
    current_serial = serial;
    @(negedge clk_i);
    fire = 1'b0;
    event_next = '0;
    frame_count = $urandom;
    cfg.role = RoleSingle;
  endtask

  function automatic out_vec_t slot_data(int serial, int depth);
    /* verilator no_inline_task */
    out_vec_t vector;
    for (int l = 0; l < MaxLines; l++) begin
      vector[l].i = sample_value(serial, l, depth, 1'b0);
      vector[l].q = sample_value(serial, l, depth, 1'b1);
    end
    return vector;
  endfunction

  // beam slot of depth j, one cycle long
  task automatic send_slot(int serial, compound_e compound, int j, bit drop);
    firing_t f;
    f = firings[serial];
    @(negedge clk_i);
    slot = '0;
    slot.valid = 1'b1;
    slot.beam = 1'b1;
    slot.first = (j == 0);
    slot.last = (j == f.count - 1);
    slot.depth = DepthW'(j);
    slot.sample = SampleIdxW'(f.first_sample + j);
    slot.lines = LineCountW'(f.lines);
    slot.compound = compound;
    slot.rtb = f.rtb;
    slot.line_step = f.rtb ? f.line_step : '0;
    slot.drop = drop;
    data = slot_data(serial, j);
    record_lines.prefix = f.prefix;
    record_lines.keep = f.keep;
    record_lines.earlier = f.earlier;
    @(negedge clk_i);
    slot = '0;
    data = '0;
    record_lines = '0;
  endtask

  // Slots from the first beam slot on. The abort comes after abort_after slots,
  // and in_flight more slots still arrive after it because they were launched
  // before. A negative abort_after means no abort.
  task automatic send_slots(int serial, compound_e compound, int spacing_min, int spacing_max,
                            bit drop, int abort_after, int in_flight);
    firing_t f;
    int last_sent;
    f = firings[serial];
    last_sent = (abort_after < 0) ? f.count : abort_after + in_flight;
    if (last_sent > f.count) last_sent = f.count;
    for (int j = 0; j < last_sent; j++) begin
      if (j == abort_after) begin
        @(negedge clk_i);
        abort = 1'b1;
        @(negedge clk_i);
        abort = 1'b0;
      end
      send_slot(serial, compound, j, drop);
      idle($urandom_range(spacing_min, spacing_max) - 2);
    end
    if (abort_after >= last_sent && abort_after >= 0) begin
      @(negedge clk_i);
      abort = 1'b1;
      @(negedge clk_i);
      abort = 1'b0;
    end
  endtask

  // one whole firing with a non-beam slot ahead of the first beam slot
  task automatic run_firing(int serial, compound_e compound, int spacing_min, int spacing_max);
    fire_firing(serial, compound);
    idle(FireToFirstSlot);
    @(negedge clk_i);
    slot = '0;
    slot.valid = 1'b1;
    @(negedge clk_i);
    slot = '0;
    idle(30);
    send_slots(serial, compound, spacing_min, spacing_max, 1'b0, -1, 0);
    idle($urandom_range(20, 60));
  endtask

  function automatic bit dma_idle();
    return (dut.head_q == dut.ack_ptr_q) && (dut.fifo_count == '0) && !dut.alloc_busy
        && (dut.u_drops.drop_found_q == '0) && (dut.u_drops.drop_pending_q == '0);
  endfunction

  // wait for the DMA to empty and read the ring up to RING_WRITE
  task automatic settle();
    int guard;
    guard = 0;
    do begin
      idle(50);
      consume_now();
      guard++;
    end while (!(dma_idle() && ring_read_sw == ring_write) && guard < 4000);
    if (guard >= 4000) fail("DMA did not settle");
    idle(5);
  endtask

  // core reset between phases, because RING_WRITE only returns to zero there
  task automatic restart(logic [31:0] ring_size);
    settle();
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle(3);
    cfg.ring_size = ring_size;
    cfg.ring_read = '0;
    ring_read_sw = '0;
    next_sequence = 0;
    rst_ni = 1'b1;
    idle(3);
    if (ring_write != '0 || sequence_number != '0 || dma_stopped) fail("reset values");
  endtask

  task automatic set_stalls(int unsigned ready_percent, int unsigned run_chance,
                            int unsigned run_max);
    slave.ready_percent = ready_percent;
    slave.run_chance = run_chance;
    slave.run_max = run_max;
  endtask

  // bytes used in the ring as the DMA sees it after a settle
  function automatic int lines_that_fit(int lines, int record_length, ref longint used);
    int fitted;
    fitted = 0;
    for (int l = 0; l < lines; l++) begin
      if (used + 64 * record_length <= longint'(cfg.ring_size) - 64) begin
        used += 64 * record_length;
        fitted++;
      end else begin
        break;
      end
    end
    return fitted;
  endfunction

  // phases
  task automatic phase_records();
    int serial;
    int lines;
    int depth_count;
    compound_e compound;
    $display("phase: records");
    set_stalls(50, 30, StallRunMax);
    for (int n = 0; n < 30; n++) begin
      lines = $urandom_range(1, MaxLines);
      case ($urandom_range(
          0, 5
      ))
        0: depth_count = $urandom_range(1, 9);
        1: depth_count = 8 * $urandom_range(1, 12);
        default: depth_count = $urandom_range(10, 300);
      endcase
      if (n == 7) depth_count = MaxDepths;
      compound = ($urandom_range(0, 2) == 0) ? CompoundLast : CompoundNone;
      serial = new_firing(lines, depth_count, compound, $urandom_range(0, 1) == 1,
                          $urandom_range(0, 3) == 0);
      run_firing(serial, compound, 18, 44);
    end
    settle();
  endtask

  task automatic phase_wrap();
    int serial;
    $display("phase: wrap at the ring end");
    restart(32'h0000_3000);
    for (int n = 0; n < 40; n++) begin
      serial = new_firing($urandom_range(1, 8), $urandom_range(1, 40), CompoundNone, 1'b0, 1'b0);
      run_firing(serial, CompoundNone, 18, 30);
      settle();
    end
  endtask

  task automatic phase_ring_full();
    int serial[4];
    longint used;
    $display("phase: ring full at allocation");
    restart(32'h0000_4000);

    // place the allocation offset so that the next firing wraps and the
    // offset ends below RING_READ
    serial[0] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(serial[0], CompoundNone, 18, 30);
    serial[0] = new_firing(2, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(serial[0], CompoundNone, 18, 30);
    settle();
    consumer_enabled = 1'b0;
    used = 0;
    for (int n = 0; n < 3; n++) begin
      serial[n] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
      firings[serial[n]].expect_lines = lines_that_fit(MaxLines, record_units(64), used);
      run_firing(serial[n], CompoundNone, 18, 30);
    end
    if (firings[serial[1]].expect_lines == MaxLines || firings[serial[1]].expect_lines == 0) begin
      fail("ring full case does not split a firing");
    end
    idle(2000);
    consumer_enabled = 1'b1;
    settle();
    serial[3] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(serial[3], CompoundNone, 18, 30);
    settle();
  endtask

  task automatic phase_abort();
    int older;
    int aborted;
    int early;
    int later;
    int last_aborted;
    $display("phase: abort while an older firing drains");
    restart(32'h0004_0000);
    slave.hold_ready = 1'b1;
    older = new_firing(MaxLines, 24, CompoundNone, 1'b0, 1'b0);
    run_firing(older, CompoundNone, 36, 36);

    // aborted in mid-firing with slots still in flight
    aborted = new_firing(MaxLines, 20, CompoundNone, 1'b1, 1'b0);
    firings[aborted].expect_lines = 0;
    fire_firing(aborted, CompoundNone);
    idle(FireToFirstSlot);
    send_slots(aborted, CompoundNone, 36, 36, 1'b0, 5, 2);
    idle(100);

    // a packed firing aborted with an even depth waiting for its partner
    aborted = new_firing(MaxLines / 2, 20, CompoundNone, 1'b0, 1'b0);
    firings[aborted].expect_lines = 0;
    fire_firing(aborted, CompoundNone);
    idle(FireToFirstSlot);
    send_slots(aborted, CompoundNone, 36, 36, 1'b0, 5, 0);
    idle(100);

    // aborted before its first slot
    early = new_firing(4, 20, CompoundNone, 1'b0, 1'b0);
    firings[early].expect_lines = 0;
    fire_firing(early, CompoundNone);
    idle(40);
    send_slots(early, CompoundNone, 36, 36, 1'b0, 0, 0);
    idle(100);

    // a last event aborted before its first slot sets GROUP_INVALID here
    last_aborted = new_firing(3, 20, CompoundLast, 1'b0, 1'b0);
    firings[last_aborted].expect_lines = 0;
    fire_firing(last_aborted, CompoundLast);
    idle(40);
    send_slots(last_aborted, CompoundLast, 36, 36, 1'b0, 0, 0);
    idle(100);

    later = new_firing(MaxLines, 24, CompoundNone, 1'b0, 1'b0);
    run_firing(later, CompoundNone, 36, 36);
    if (dut.fifo_count == '0) fail("older firing was not held in the FIFO");
    slave.hold_ready = 1'b0;
    settle();
    if (irq_group_invalid != 1) fail($sformatf("group_invalid pulses %0d", irq_group_invalid));

    // aborted after its last slot reached the DMA, still unacknowledged
    slave.hold_ready = 1'b1;
    aborted = new_firing(5, 12, CompoundNone, 1'b0, 1'b0);
    firings[aborted].expect_lines = 0;
    run_firing(aborted, CompoundNone, 20, 30);
    @(negedge clk_i);
    abort = 1'b1;
    @(negedge clk_i);
    abort = 1'b0;
    idle(300);
    slave.hold_ready = 1'b0;
    settle();
  endtask

  // an error on the burst at the given record offset
  task automatic phase_axi_error(string name, int lines, int depth_count, int error_line,
                                 int error_unit, bit second_firing);
    int failing;
    int follower;
    int stopped_firing;
    int after;
    logic [31:0] start;
    logic [31:0] write_before;
    int sequence_before;
    $display("phase: AXI error on %s", name);
    settle();
    start = ring_write;
    write_before = ring_write;
    sequence_before = int'(sequence_number);
    failing = new_firing(lines, depth_count, CompoundNone, 1'b0, 1'b0);
    firings[failing].expect_lines = 0;
    slave.error_addr = RingBase +
        AxiAddrW'(ring_wrap(start, 64 * (error_line * record_units(depth_count) + error_unit)));
    slave.error_armed = 1'b1;
    if (second_firing) slave.hold_ready = 1'b1;
    run_firing(failing, CompoundNone, 18, 30);

    // a later firing that is allocated before the error arrives
    if (second_firing) begin
      follower = new_firing(6, 30, CompoundNone, 1'b0, 1'b0);
      firings[follower].expect_lines = 0;
      run_firing(follower, CompoundNone, 18, 30);
      slave.hold_ready = 1'b0;
    end
    while (!dma_stopped) idle(1);
    if (slave.error_armed) fail("error was not injected");

    // while stopped every new firing is dropped
    stopped_firing = new_firing(7, 20, CompoundNone, 1'b0, 1'b0);
    firings[stopped_firing].expect_lines = 0;
    run_firing(stopped_firing, CompoundNone, 18, 30);
    idle(500);
    consume_now();
    if (ring_write != write_before) fail("RING_WRITE moved past an unacknowledged firing");
    if (int'(sequence_number) != sequence_before) fail("sequence not rolled back");
    if (!dma_idle()) fail("stopped DMA did not drain");

    // rearm restarts at RING_WRITE
    @(negedge clk_i);
    cmd.ring_rearm = 1'b1;
    @(negedge clk_i);
    cmd.ring_rearm = 1'b0;
    if (dma_stopped) fail("rearm did not restart the DMA");
    after = new_firing(lines, depth_count, CompoundNone, 1'b0, 1'b0);
    run_firing(after, CompoundNone, 18, 30);
    settle();
  endtask

  task automatic phase_overflow();
    int first;
    int overflowing;
    int refused;
    int after;
    $display("phase: FIFO overflow");
    settle();
    slave.hold_ready = 1'b1;
    first = new_firing(MaxLines, DmaFifoDepth - 4, CompoundNone, 1'b0, 1'b0);
    run_firing(first, CompoundNone, 36, 36);
    overflowing = new_firing(MaxLines, DmaFifoDepth * 5 / 8, CompoundNone, 1'b0, 1'b0);
    firings[overflowing].expect_lines = 0;
    run_firing(overflowing, CompoundNone, 36, 36);
    refused = new_firing(9, 10, CompoundLast, 1'b0, 1'b0);
    firings[refused].expect_lines = 0;
    run_firing(refused, CompoundLast, 36, 36);
    slave.hold_ready = 1'b0;
    settle();
    after = new_firing(MaxLines, 40, CompoundNone, 1'b0, 1'b0);
    run_firing(after, CompoundNone, 36, 36);
    settle();
  endtask

  task automatic phase_group();
    int invalid;
    int partial;
    int serial;
    $display("phase: group drops and compounding modes");
    settle();

    // a last event of an invalid group arrives with drop set
    invalid = new_firing(10, 30, CompoundLast, 1'b0, 1'b0);
    firings[invalid].expect_lines = 0;
    fire_firing(invalid, CompoundLast);
    idle(FireToFirstSlot);
    send_slots(invalid, CompoundLast, 18, 30, 1'b1, -1, 0);
    idle(100);

    // a last event aborted in mid-firing
    partial = new_firing(10, 30, CompoundLast, 1'b0, 1'b0);
    firings[partial].expect_lines = 0;
    fire_firing(partial, CompoundLast);
    idle(FireToFirstSlot);
    send_slots(partial, CompoundLast, 18, 30, 1'b0, 12, 1);
    idle(100);

    // first and accumulate events write nothing
    serial = new_firing(10, 30, CompoundFirst, 1'b0, 1'b0);
    run_firing(serial, CompoundFirst, 18, 30);
    serial = new_firing(10, 30, CompoundAccumulate, 1'b0, 1'b0);
    run_firing(serial, CompoundAccumulate, 18, 30);
    serial = new_firing(10, 30, CompoundLast, 1'b0, 1'b0);
    run_firing(serial, CompoundLast, 18, 30);
    settle();
  endtask

  // responses held until the DMA stops at the outstanding burst limit
  task automatic phase_outstanding();
    int serial;
    $display("phase: outstanding burst limit");
    settle();
    set_stalls(100, 0, 0);
    slave.hold_responses = 1'b1;
    serial = new_firing(MaxLines, 16, CompoundNone, 1'b0, 1'b0);
    run_firing(serial, CompoundNone, 18, 30);
    idle(200);
    if (slave.outstanding != AxiMaxOutstanding) begin
      fail($sformatf(
           "%0d bursts outstanding with responses held, expected %0d",
           slave.outstanding,
           AxiMaxOutstanding
           ));
    end
    slave.hold_responses = 1'b0;
    settle();
    set_stalls(50, 30, StallRunMax);
  endtask

  // A core reset resets the slave with it, as the integration rule asks. The
  // reset comes while bursts wait for their responses and one burst has only
  // part of its W data accepted.
  task automatic phase_core_reset();
    int cut;
    int after;
    int drops_before;
    int axi_errors_before;
    logic [31:0] write_before;
    bit in_flight;
    $display("phase: core reset with bursts outstanding");
    settle();
    drops_before = drop_total;
    axi_errors_before = irq_axi_error;
    write_before = ring_write;
    set_stalls(40, 0, 0);
    slave.hold_responses = 1'b1;
    cut = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    firings[cut].records = 1'b0;
    firings[cut].expect_lines = 0;
    fire_firing(cut, CompoundNone);
    idle(FireToFirstSlot);

    // slots until two bursts are outstanding and a third is part way through W
    in_flight = 1'b0;
    for (int j = 0; j < 64 && !in_flight; j++) begin
      send_slot(cut, CompoundNone, j, 1'b0);
      repeat (34) begin
        @(negedge clk_i);
        if (slave.outstanding >= 2 && slave.w_queue.size() % 4 != 0) begin
          in_flight = 1'b1;
          break;
        end
      end
    end
    if (!in_flight) fail("no burst part way through W for the core reset");
    $display("core reset with %0d addresses accepted and %0d W beats of an unfinished burst",
             slave.outstanding, slave.w_queue.size() % 4);
    if (ring_write != write_before) fail("RING_WRITE moved with responses held");

    rst_ni = 1'b0;
    slave.hold_responses = 1'b0;
    ring_read_sw = '0;
    cfg.ring_read = '0;
    next_sequence = 0;
    repeat (4) begin
      #1;
      if (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0) begin
        fail("awvalid, wvalid or bready high in reset");
      end
      @(negedge clk_i);
    end
    rst_ni = 1'b1;
    idle(2);
    if (ring_write != '0 || sequence_number != '0 || dma_stopped) fail("reset values");
    if (!dma_idle()) fail("DMA not idle after the reset");

    // the next firing is written whole, with no AXI error and no drop
    set_stalls(50, 30, StallRunMax);
    after = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(after, CompoundNone, 36, 36);
    settle();
    if (irq_axi_error != axi_errors_before) fail("AXI error after the core reset");
    if (drop_total != drops_before) fail("records dropped across the core reset");
    if (dma_stopped) fail("DMA stopped after the core reset");
  endtask

  task automatic phase_throughput();
    int serial;
    $display("phase: throughput at 16 lines, dec 4, 9-cycle frames");
    set_stalls(50, 40, StallRunMax);
    fifo_peak = 0;
    for (int n = 0; n < 8; n++) begin
      serial = new_firing(MaxLines, 400, CompoundNone, 1'b0, 1'b0);
      fork
        run_firing(serial, CompoundNone, 36, 36);
        begin
          // clustered stalls of the full length at fixed points as well
          idle(FireToFirstSlot + 2000 + 1500 * (n % 3));
          slave.hold_ready = 1'b1;
          idle(StallRunMax);
          slave.hold_ready = 1'b0;
        end
      join
    end
    settle();
    $display("throughput: FIFO peak %0d entries, stall cycles %0d, bursts %0d", fifo_peak,
             slave.stall_cycles, slave.bursts);
  endtask

  // 8 lines at dec 2, the byte rate of 16 lines at dec 4, with every channel
  // stalled on about half of the cycles in alternating runs of up to 2 us
  task automatic phase_dec2();
    int serial;
    $display("phase: 8 lines at dec 2, slots 20 cycles apart, alternating stall runs");
    set_stalls(100, 0, StallRunMax);
    slave.alternate = 1'b1;
    fifo_peak = 0;
    for (int n = 0; n < 4; n++) begin
      serial = new_firing(MaxLines / 2, 2048, CompoundNone, 1'b0, 1'b0);
      run_firing(serial, CompoundNone, 20, 20);
    end
    settle();
    slave.alternate = 1'b0;
    $display("dec 2: FIFO peak %0d entries, stall cycles %0d, bursts %0d", fifo_peak,
             slave.stall_cycles, slave.bursts);
  endtask

  // Busy falls a fixed number of cycles after the last write response, and
  // a restart with a smaller ring puts the next record at offset zero.
  localparam int unsigned ResponseToIdle = 3;

  // cycles numbered at the rising edge that ends them
  longint unsigned edge_cycle = 0;
  longint unsigned last_response_cycle = 0;
  longint unsigned busy_fall_cycle = 0;
  logic busy_before = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && bvalid && bready) last_response_cycle <= edge_cycle;
    if (rst_ni && busy_before && !dma_busy) busy_fall_cycle <= edge_cycle;
    busy_before <= dma_busy;
    edge_cycle  <= edge_cycle + 1;
  end

  task automatic phase_ring_restart();
    int serial;
    logic [31:0] old_size;
    $display("phase: busy flag and ring restart");
    settle();
    if (dma_busy) fail("DMA busy after it settled");

    // busy from the first slot to the last response
    slave.hold_responses = 1'b1;
    serial = new_firing(MaxLines, 40, CompoundNone, 1'b0, 1'b0);
    fire_firing(serial, CompoundNone);
    idle(FireToFirstSlot);
    send_slot(serial, CompoundNone, 0, 1'b0);
    if (!dma_busy) fail("DMA not busy in the cycle after its first slot");
    for (int j = 1; j < 40; j++) begin
      send_slot(serial, CompoundNone, j, 1'b0);
      idle(34);
    end
    idle(300);
    if (!dma_busy) fail("DMA not busy with responses held");
    slave.hold_responses = 1'b0;
    while (dma_busy) idle(1);
    idle(2);
    if (busy_fall_cycle - last_response_cycle != longint'(ResponseToIdle)) begin
      fail($sformatf(
           "busy fell %0d cycles after the last response, expected %0d",
           busy_fall_cycle - last_response_cycle,
           ResponseToIdle
           ));
    end
    consume_now();
    if (ring_read_sw != ring_write) fail("ring not read to RING_WRITE before the restart");

    // a smaller ring than the allocation offset
    while (ring_write < 32'h0000_3000) begin
      serial = new_firing(MaxLines, 40, CompoundNone, 1'b0, 1'b0);
      run_firing(serial, CompoundNone, 18, 30);
      settle();
    end
    old_size = cfg.ring_size;
    @(negedge clk_i);
    cfg.ring_size = 32'h0000_2000;
    cfg.ring_read = '0;
    ring_read_sw  = '0;
    ring_restart  = 1'b1;
    @(negedge clk_i);
    ring_restart = 1'b0;
    @(negedge clk_i);
    if (ring_write != '0) fail($sformatf("RING_WRITE 0x%0h after the restart", ring_write));
    if (dut.alloc_offset != '0) fail("allocation offset not zero after the restart");
    for (int n = 0; n < 6; n++) begin
      serial = new_firing(MaxLines, 20, CompoundNone, 1'b0, 1'b0);
      run_firing(serial, CompoundNone, 18, 30);
      settle();
    end
    if (dut.alloc_offset >= cfg.ring_size) fail("allocation offset outside the new ring");

    // back to the previous size
    @(negedge clk_i);
    cfg.ring_size = old_size;
    cfg.ring_read = '0;
    ring_read_sw  = '0;
    ring_restart  = 1'b1;
    @(negedge clk_i);
    ring_restart = 1'b0;
    serial = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(serial, CompoundNone, 18, 30);
    settle();
  endtask

  // slot bits cleared for the given lines, each of which must have role last
  function automatic void clear_lines(int serial, logic [15:0] lines);
    firing_t f;
    f = firings[serial];
    if ((lines & ~f.last_role) != '0) begin
      fail($sformatf("lines %h of firing %0d do not have role last", lines, serial));
    end
    f.keep = f.prefix & ~lines;
    f.expect_lines = kept_count(f);
    firings[serial] = f;
  endfunction

  // RTB firings: image lines past 255, partial keep masks and earlier flags
  task automatic phase_rtb();
    int serial;
    int lines;
    int drops_before;
    int group_invalid_before;
    int ring_full_before;
    compound_e compound;
    $display("phase: RTB records");
    restart(32'h0010_0000);
    set_stalls(50, 30, StallRunMax);
    drops_before = drop_total;
    group_invalid_before = irq_group_invalid;
    ring_full_before = irq_drop;

    // a group of six 8-line events stepping by 2 across line 255
    for (int k = 0; k < 6; k++) begin
      compound = (k == 0) ? CompoundFirst : (k == 5) ? CompoundLast : CompoundAccumulate;
      serial = new_rtb_firing(8, $urandom_range(10, 80), compound, 8'(250 + 2 * k), 5'd2, 30);
      run_firing(serial, compound, 18, 30);
    end

    // any line count, step and role, bits cleared at random
    for (int n = 0; n < 40; n++) begin
      case ($urandom_range(0, 3))
        0: compound = CompoundFirst;
        1: compound = CompoundAccumulate;
        2: compound = CompoundLast;
        default: compound = CompoundNone;
      endcase
      lines = $urandom_range(1, MaxLines);
      serial = new_rtb_firing(lines, $urandom_range(1, 120), compound, 8'($urandom),
                              5'($urandom_range(0, 31)), $urandom_range(0, 100));
      run_firing(serial, compound, 18, 44);
    end

    // every record line is last and finds its bit clear, so nothing is allocated
    serial = new_rtb_firing(12, 30, CompoundLast, 8'd200, 5'd0, 100);
    if (firings[serial].expect_lines != 0) fail("last event kept a line");
    run_firing(serial, CompoundLast, 18, 30);

    // an RTB firing dropped whole at its first slot counts its record lines once
    serial = new_rtb_firing(10, 30, CompoundAccumulate, 8'd17, 5'd3, 50);
    firings[serial].expect_lines = 0;
    fire_firing(serial, CompoundAccumulate);
    idle(FireToFirstSlot);
    send_slots(serial, CompoundAccumulate, 18, 30, 1'b1, -1, 0);
    idle(100);

    // CTRL.rtb clear leaves LINE_BASE and LINE_STEP out
    serial = new_firing(6, 30, CompoundLast, 1'b0, 1'b0);
    firings[serial].line_base = 8'd99;
    firings[serial].line_step = 5'd3;
    run_firing(serial, CompoundLast, 18, 30);
    settle();
    if (irq_group_invalid != group_invalid_before) fail("masked lines set GROUP_INVALID");
    if (irq_drop != ring_full_before) fail("masked lines set DROP");

    // aborted before the first slot, with and without a line of role last
    serial = new_rtb_firing(8, 20, CompoundAccumulate, 8'd40, 5'd2, 0);
    firings[serial].expect_lines = 0;
    fire_firing(serial, CompoundAccumulate);
    idle(40);
    send_slots(serial, CompoundAccumulate, 36, 36, 1'b0, 0, 0);
    idle(100);
    serial = new_rtb_firing(8, 20, CompoundAccumulate, 8'd40, 5'd8, 0);
    firings[serial].expect_lines = 0;
    fire_firing(serial, CompoundAccumulate);
    idle(40);
    send_slots(serial, CompoundAccumulate, 36, 36, 1'b0, 0, 0);
    idle(100);
    settle();
    if (irq_group_invalid != group_invalid_before + 1) begin
      fail($sformatf("group_invalid pulses %0d for one aborted event with a last line",
                     irq_group_invalid - group_invalid_before));
    end

    // an abort while the kept lines are still being allocated
    serial = new_rtb_firing(MaxLines, 40, CompoundLast, 8'd120, 5'd1, 0);
    clear_lines(serial, 16'h0104);
    firings[serial].expect_lines = 0;
    fire_firing(serial, CompoundLast);
    idle(FireToFirstSlot);
    send_slot(serial, CompoundLast, 0, 1'b0);
    idle(4);
    if (!dut.alloc_busy) fail("allocation not in progress at the abort");
    @(negedge clk_i);
    abort = 1'b1;
    @(negedge clk_i);
    abort = 1'b0;
    idle(100);
    serial = new_rtb_firing(MaxLines, 40, CompoundLast, 8'd120, 5'd1, 20);
    run_firing(serial, CompoundLast, 18, 30);
    settle();
    if (irq_group_invalid != group_invalid_before + 1) begin
      fail("GROUP_INVALID from the DMA for an abort after the first slot");
    end
  endtask

  // a ring-full drop inside a masked firing, then the same after an abort
  task automatic phase_rtb_ring_full();
    int serial[4];
    longint used;
    int kept;
    int ring_full_before;
    $display("phase: RTB ring full and rollback");
    restart(32'h0000_4000);
    ring_full_before = irq_drop;
    serial[0] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    run_firing(serial[0], CompoundNone, 18, 30);
    settle();
    consumer_enabled = 1'b0;
    used = 0;

    // 16 records of 9 units leave room for 12 of the 13 kept lines
    serial[0] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    firings[serial[0]].expect_lines = lines_that_fit(MaxLines, record_units(64), used);
    run_firing(serial[0], CompoundNone, 18, 30);
    serial[1] = new_rtb_firing(MaxLines, 64, CompoundLast, 8'd248, 5'd2, 0);
    clear_lines(serial[1], 16'h0052);
    kept = kept_count(firings[serial[1]]);
    firings[serial[1]].expect_lines = lines_that_fit(kept, record_units(64), used);
    if (firings[serial[1]].keep == firings[serial[1]].prefix) begin
      fail("ring full case keeps every line");
    end
    if (firings[serial[1]].expect_lines == kept || firings[serial[1]].expect_lines == 0) begin
      fail("ring full case does not split the kept lines");
    end
    run_firing(serial[1], CompoundLast, 18, 30);
    idle(1500);
    if (irq_drop != ring_full_before + 1) fail("no DROP for the ring full lines");
    consumer_enabled = 1'b1;
    settle();

    // the same split, aborted after its allocation
    consumer_enabled = 1'b0;
    used = 0;
    serial[2] = new_firing(MaxLines, 64, CompoundNone, 1'b0, 1'b0);
    firings[serial[2]].expect_lines = lines_that_fit(MaxLines, record_units(64), used);
    run_firing(serial[2], CompoundNone, 18, 30);
    serial[3] = new_rtb_firing(MaxLines, 64, CompoundLast, 8'd3, 5'd4, 0);
    clear_lines(serial[3], 16'h0021);
    kept = kept_count(firings[serial[3]]);
    if (lines_that_fit(kept, record_units(64), used) == kept) fail("aborted case fits whole");
    firings[serial[3]].expect_lines = 0;
    fire_firing(serial[3], CompoundLast);
    idle(FireToFirstSlot);
    send_slots(serial[3], CompoundLast, 18, 30, 1'b0, 20, 1);
    idle(1500);
    consumer_enabled = 1'b1;
    settle();
    if (irq_drop != ring_full_before + 2) fail("no DROP for the aborted ring full lines");
    serial[0] = new_rtb_firing(MaxLines, 64, CompoundLast, 8'd3, 5'd4, 25);
    run_firing(serial[0], CompoundLast, 18, 30);
    settle();
  endtask

  // final accounting against the expectations
  task automatic check_totals();
    int expected_drop;
    int lines_written;
    expected_drop = 0;
    lines_written = 0;
    foreach (firings[s]) begin
      firing_t f;
      f = firings[s];
      if (f.records) expected_drop += $countones(f.prefix) - f.expect_lines;
      lines_written += f.expect_lines;
      if (f.delivered != f.expect_lines) begin
        fail($sformatf(
             "firing %0d delivered %0d of %0d lines, expected %0d",
             s,
             f.delivered,
             f.lines,
             f.expect_lines
             ));
      end
      if (f.expect_lines == kept_count(f) && f.expect_lines != 0 && f.fifo_writes != f.count) begin
        fail($sformatf("firing %0d wrote %0d FIFO entries for %0d slots", s, f.fifo_writes, f.count
             ));
      end
    end
    if (drop_total != expected_drop) begin
      fail($sformatf("DROP_COUNT %0d, expected %0d", drop_total, expected_drop));
    end
    if (int'(sequence_number) != next_sequence || records_seen != lines_written) begin
      fail($sformatf(
           "sequence %0d, records %0d, expected %0d", sequence_number, records_seen, lines_written
           ));
    end
    if (slave.protocol_errors != 0) fail("AXI protocol errors");
    if (slave.max_outstanding > AxiMaxOutstanding) fail("too many bursts outstanding");
    $display("records %0d, drops %0d, overflows %0d, peak outstanding %0d", records_seen,
             drop_total, overflow_total, slave.max_outstanding);
  endtask

  initial begin
    string phase;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    if (!$value$plusargs("phase=%s", phase)) phase = "functional";
    void'($urandom(seed));
    #1 rst_ni = 1'b0;

    cfg = '0;
    cfg.ring_base = RingBase;
    cfg.ring_size = 32'h0010_0000;
    cmd = '0;
    ring_restart = 1'b0;
    event_next = '0;
    fire = 1'b0;
    frame_count = '0;
    abort = 1'b0;
    data = '0;
    slot = '0;
    record_lines = '0;

    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    idle(5);

    if (phase == "throughput") begin
      phase_throughput();
      if (overflow_total != 0 || drop_total != 0) fail("throughput run dropped records");
    end else if (phase == "dec2") begin
      phase_dec2();
      if (overflow_total != 0 || drop_total != 0) fail("dec 2 run dropped records");
    end else begin
      phase_records();
      phase_wrap();
      phase_ring_full();
      if (irq_drop != 2) fail($sformatf("ring full interrupts %0d, expected 2", irq_drop));
      phase_abort();
      set_stalls(50, 30, StallRunMax);
      phase_axi_error("the first data burst", 8, 40, 0, 1, 1'b0);
      phase_axi_error("a mid-event burst", 12, 200, 9, 3, 1'b0);
      phase_axi_error("the last header", 10, 33, 9, 0, 1'b1);
      if (irq_axi_error != 3) fail($sformatf("AXI error interrupts %0d", irq_axi_error));
      phase_overflow();
      if (overflow_total != 2 || irq_overflow != 2) begin
        fail($sformatf("overflows %0d, interrupts %0d, expected 2", overflow_total, irq_overflow));
      end
      phase_group();
      phase_outstanding();
      phase_core_reset();
      phase_ring_restart();
      phase_rtb();
      phase_rtb_ring_full();
    end
    settle();
    check_totals();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
