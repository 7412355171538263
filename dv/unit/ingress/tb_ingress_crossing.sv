module tb_ingress_crossing;
  import rkb_pkg::*;

  localparam longint ClkPeriod = 2352;
  localparam longint ClkHalf = ClkPeriod / 2;
  localparam longint EdgeMargin = 300;
  localparam int MaxFrames = 8192;
  localparam int SerialW = 13;
  localparam int WatchdogCycles = 400000;
  localparam int Slots = ChPerAfeLane;

  // clocks and resets
  logic clk = 1'b0;
  logic afe_clk = 1'b0;
  logic rst_n_raw = 1'b1;
  logic afe_rst_n_raw = 1'b1;
  logic core_rst_n;
  logic afe_rst_n;

  always #(ClkHalf) clk = !clk;

  rkb_reset_sync u_core_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n_raw),
      .rst_no(core_rst_n)
  );

  rkb_reset_sync u_afe_reset_sync (
      .clk_i (afe_clk),
      .rst_ni(afe_rst_n_raw),
      .rst_no(afe_rst_n)
  );

  // device under test
  logic                                       afe_valid = 1'b0;
  afe_frame_t                                 afe_data = '0;
  table_req_t                                 table_req;
  table_rsp_t                                 table_rsp;
  logic                                       frame_entry;
  logic                                       frame_valid;
  frame_t                                     frame;
  logic                                       afe_in_reset;
  logic                                       afe_in_reset_last = 1'b0;
  logic                                       rate_error;
  logic       [NumChannels-1:0][ElementW-1:0] element_map;
  logic       [NumAfeLanes-1:0][        15:0] pattern_errors;
  count_t                                     count;

  assign table_req = '0;

  rkb_afe_ingress dut (
      .clk_i           (clk),
      .rst_ni          (core_rst_n),
      .afe_clk_i       (afe_clk),
      .afe_rst_ni      (afe_rst_n),
      .afe_valid_i     (afe_valid),
      .afe_data_i      (afe_data),
      .test_pattern_i  (PatternOff),
      .table_req_i     (table_req),
      .table_rsp_o     (table_rsp),
      .frame_entry_o   (frame_entry),
      .frame_valid_o   (frame_valid),
      .frame_o         (frame),
      .afe_in_reset_o  (afe_in_reset),
      .rate_error_o    (rate_error),
      .element_map_o   (element_map),
      .pattern_errors_o(pattern_errors),
      .count_o         (count)
  );

  // scoreboard of frames sent on afe edges
  afe_frame_t sent_data     [MaxFrames];
  longint     sent_time     [MaxFrames];
  int         sent_entry    [MaxFrames];
  bit         sent_delivered[MaxFrames];
  int         serial = 0;
  int         errors = 0;
  longint     cycle = -1;

  // core edge n rises at ClkHalf + n x ClkPeriod
  function automatic longint edge_time(longint n);
    return ClkHalf + n * ClkPeriod;
  endfunction

  function automatic longint edge_before(longint t);
    return (t - ClkHalf) / ClkPeriod;
  endfunction

  function automatic afe_frame_t make_frame(int number);
    afe_frame_t data;
    for (int c = 0; c < NumChannels; c++) data[c] = adc_t'($urandom);
    data[0] = adc_t'(number);
    return data;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // afe edge bookkeeping
  always @(posedge afe_clk) begin
    if (afe_valid) begin
      if (serial >= MaxFrames) $fatal(1, "frame store overflow");
      sent_data[serial] = afe_data;
      sent_time[serial] = $time;
      sent_entry[serial] = -1;
      sent_delivered[serial] = 1'b0;
      serial++;
      afe_data <= make_frame(serial);
    end
  end

  // entry and output monitor
  typedef struct {
    int     number;
    longint entry;
    longint start;
  } open_t;

  longint entry_queue          [$];
  longint entries              [$];
  open_t  open_frames          [$];
  int     frames_cut = 0;
  longint previous_entry = -1;
  int     deliveries = 0;
  int     occupancy_max = 0;
  int     rate_errors_seen = 0;
  int     expected_serial = 0;
  bit     expect_order = 1'b0;

  // a later entry in cycles E + 1 to E + 1 + j drops slot j of the frame entered in E
  function automatic bit slot_dropped(longint entry, int slot);
    foreach (entries[i]) begin
      if (entries[i] > entry && entries[i] <= entry + 1 + slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slot_matches(int number, int slot);
    for (int k = 0; k < NumAfeLanes; k++) begin
      if (frame[k*Slots+slot] != sample_t'(sent_data[number][k*Slots+slot])) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    longint entry_cycle;
    int     number;
    bit     expect_error;
    open_t  still_open   [$];

    // nothing leaves a side that is in reset
    if (!core_rst_n && (frame_entry || frame_valid || rate_error)) begin
      $error("output during core reset at cycle %0d", cycle);
      errors++;
    end
    // a frame read out as the flush starts enters in its first cycle
    if (afe_in_reset && afe_in_reset_last && frame_entry) begin
      $error("entry while the AFE side is in reset at cycle %0d", cycle);
      errors++;
    end
    afe_in_reset_last = afe_in_reset;

    // frame-rate rule from the observed entries
    if (!core_rst_n || afe_in_reset) previous_entry = -1;
    if (!core_rst_n) begin
      entry_queue.delete();
      open_frames.delete();
    end
    `include "rkb_dv_rate_check.svh"
    if (frame_entry) begin
      previous_entry = cycle;
      entry_queue.push_back(cycle);
      entries.push_back(cycle);
      if (entries.size() > 16) void'(entries.pop_front());
    end

    if (frame_valid) begin
      if (entry_queue.size() == 0) begin
        $error("frame_valid_o without entry at cycle %0d", cycle);
        errors++;
      end else begin
        entry_cycle = entry_queue.pop_front();
        number = int'(frame[0]) & ((1 << SerialW) - 1);
        if (cycle != entry_cycle + IngressDepth) begin
          $error("output at cycle %0d for entry %0d", cycle, entry_cycle);
          errors++;
        end
        if (number >= serial || sent_delivered[number]) begin
          $error("unexpected or repeated frame %0d", number);
          errors++;
        end else begin
          if (expect_order && number < expected_serial) begin
            $error("frame %0d out of order", number);
            errors++;
          end
          expected_serial = number + 1;
          expect_order = 1'b1;
          sent_delivered[number] = 1'b1;
          sent_entry[number] = int'(entry_cycle);
          deliveries++;
          open_frames.push_back('{number: number, entry: entry_cycle, start: cycle});
        end
      end
    end

    // slot j of every lane is out from j cycles after frame_valid_o
    still_open.delete();
    foreach (open_frames[i]) begin
      int slot;
      slot = int'(cycle - open_frames[i].start);
      if (slot_dropped(open_frames[i].entry, slot)) begin
        frames_cut++;
      end else begin
        if (!slot_matches(open_frames[i].number, slot)) begin
          $error("frame %0d slot %0d differs at cycle %0d", open_frames[i].number, slot, cycle);
          errors++;
        end
        if (slot < Slots - 1) still_open.push_back(open_frames[i]);
      end
    end
    open_frames = still_open;
  end

  // entry cycle against the crossing rule, frames first..last
  task automatic check_crossing(int first, int last, bit exact);
    longint edge_prev;
    longint edge_next;
    longint distance;
    longint expected;
    for (int n = first; n < last; n++) begin
      edge_prev = edge_before(sent_time[n]);
      edge_next = edge_prev + 1;
      distance  = sent_time[n] - edge_time(edge_prev);
      expected  = edge_next + 2;
      if (!sent_delivered[n]) begin
        $error("frame %0d lost", n);
        errors++;
      end else if (distance >= EdgeMargin && distance <= ClkPeriod - EdgeMargin) begin
        if (sent_entry[n] != expected) begin
          $error("frame %0d at %0d ps after edge %0d entered in cycle %0d, expected %0d", n,
                 distance, edge_prev, sent_entry[n], expected);
          errors++;
        end
      end else if (exact) begin
        $error("frame %0d edge too close to a clk edge for this check", n);
        errors++;
      end else if (sent_entry[n] != expected && sent_entry[n] != expected + 1) begin
        $error("frame %0d near a clk edge entered in cycle %0d, expected %0d or %0d", n,
               sent_entry[n], expected, expected + 1);
        errors++;
      end
    end
  endtask

  // run frames on afe edges spaced by period, the first one phase after a clk edge
  task automatic run_frames(int frames, longint period, longint phase);
    longint start;
    @(posedge clk);
    start = $time + phase;
    afe_valid = 1'b1;
    afe_data = make_frame(serial);
    for (int i = 0; i < frames; i++) begin
      #(start + i * period - $time);
      afe_clk = 1'b1;
      #(period / 2);
      afe_clk = 1'b0;
    end
    afe_valid = 1'b0;
  endtask

  // free-running afe clock with no frames
  task automatic idle_afe(int edges, longint period);
    for (int i = 0; i < edges; i++) begin
      #(period / 2);
      afe_clk = 1'b1;
      #(period - period / 2);
      afe_clk = 1'b0;
    end
  endtask

  task automatic drain();
    repeat (12) @(posedge clk);
  endtask

  // occupancy seen from outside: frames written minus frames entered
  int written_count = 0;
  int entered_count = 0;
  int write_view_max = 0;
  always @(posedge afe_clk) if (afe_valid && dut.u_fifo.wready_o) written_count++;

  // occupancy as the write side sees it through the synchronized read pointer
  always @(posedge afe_clk) begin
    logic [2:0] read_gray;
    logic [2:0] read_bin;
    int         used;
    read_gray = dut.u_fifo.rptr_gray_w;
    read_bin = {
      read_gray[2], read_gray[2] ^ read_gray[1], read_gray[2] ^ read_gray[1] ^ read_gray[0]
    };
    used = int'(3'(dut.u_fifo.wptr_bin - read_bin));
    if (dut.u_fifo.wready_o && used > write_view_max) write_view_max = used;
  end
  always @(posedge clk) begin
    if (!core_rst_n || afe_in_reset) begin
      written_count = 0;
      entered_count = 0;
    end else begin
      if (frame_entry) entered_count++;
      if (written_count - entered_count > occupancy_max)
        occupancy_max = written_count - entered_count;
    end
  end

  // reset in mid-traffic
  // Frames sampled while a reset is asserted must never arrive. Frames well
  // before the reset and from the fourth afe edge after its release must.
  task automatic reset_case(bit core_side, longint period, int hold_edges);
    int     first;
    int     serial_assert;
    longint assert_time;
    longint release_time;
    longint start;
    int     first_after;
    int     first_taken;
    first = serial;
    afe_valid = 1'b1;
    afe_data = make_frame(serial);
    @(posedge clk);
    start = $time + ClkHalf;
    assert_time = -1;
    release_time = -1;
    for (int i = 0; i < 40 + hold_edges + 20; i++) begin
      #(start + i * period - $time);
      afe_clk = 1'b1;
      if (i == 20) begin
        #(period / 3);
        assert_time   = $time;
        serial_assert = serial;
        if (core_side) rst_n_raw = 1'b0;
        else afe_rst_n_raw = 1'b0;
        #(period / 2 - period / 3);
      end else if (i == 20 + hold_edges) begin
        // release so that the first free core cycle holds an afe edge
        #(period / 2);
        if (core_side) begin
          #(start + (i + 1) * period - 2 * ClkPeriod - ClkHalf / 2 - $time);
          rst_n_raw = 1'b1;
        end else begin
          afe_rst_n_raw = 1'b1;
        end
        release_time = $time;
      end else begin
        #(period / 2);
      end
      afe_clk = 1'b0;
    end
    afe_valid = 1'b0;
    drain();

    for (int n = first; n < serial; n++) begin
      bit during;
      bit must;
      during = sent_time[n] >= assert_time
             && (sent_time[n] <= release_time + (core_side ? 2 * ClkPeriod : period));
      must = (sent_time[n] + 8 * ClkPeriod < assert_time)
           || (sent_time[n] > release_time + 6 * period);
      if (during && sent_delivered[n]) begin
        $error("frame %0d sampled during reset was delivered", n);
        errors++;
      end
      if (must && !sent_delivered[n]) begin
        $error("frame %0d lost around the reset", n);
        errors++;
      end
      if (sent_delivered[n] && sent_time[n] > release_time) check_crossing(n, n + 1, 1'b0);
    end
    first_after = -1;
    first_taken = -1;
    for (int n = first; n < serial; n++) begin
      if (first_after < 0 && sent_time[n] > release_time) first_after = n;
      if (first_after >= 0 && first_taken < 0 && sent_delivered[n]) first_taken = n;
    end
    $display("%s reset: frames %0d, delivered %0d, first taken on afe edge %0d after release",
             core_side ? "core" : "afe", serial - first, count_delivered(first, serial),
             first_taken - first_after + 1);
    expect_order = 1'b0;
  endtask

  // core reset between two frame edges
  // The raw core reset falls offset after a frame edge and is held for hold. Frames
  // well before it and from the fourth frame edge after the core leaves reset must
  // arrive.
  task automatic short_reset_case(bit with_afe, longint offset, longint hold);
    longint period = 10 * ClkPeriod;
    longint start;
    longint assert_time;
    longint release_time;
    int     first;
    string  label;
    label = with_afe ? "core and afe reset" : "core reset";
    first = serial;
    afe_valid = 1'b1;
    afe_data = make_frame(serial);
    @(posedge clk);
    start = $time + ClkHalf;
    assert_time = start + 20 * period + offset;
    fork
      begin
        #(assert_time - $time);
        rst_n_raw = 1'b0;
        if (with_afe) afe_rst_n_raw = 1'b0;
        #(hold);
        rst_n_raw = 1'b1;
        afe_rst_n_raw = 1'b1;
        @(posedge core_rst_n);
        release_time = $time;
      end
    join_none
    for (int i = 0; i < 40; i++) begin
      #(start + i * period - $time);
      afe_clk = 1'b1;
      #(period / 2);
      afe_clk = 1'b0;
    end
    afe_valid = 1'b0;
    drain();

    for (int n = first; n < serial; n++) begin
      if (sent_time[n] > assert_time && sent_time[n] < release_time) begin
        $error("frame edge %0d inside the short core reset", n);
        errors++;
      end
      if ((sent_time[n] + 8 * ClkPeriod < assert_time || sent_time[n] > release_time + 3 * period)
          && !sent_delivered[n]) begin
        $error("frame %0d lost around the short core reset", n);
        errors++;
      end
      if (sent_delivered[n] && sent_time[n] > release_time) check_crossing(n, n + 1, 1'b0);
    end
    $display("short %s of %0d ps: frames %0d, delivered %0d", label, hold, serial - first,
             count_delivered(first, serial));
    expect_order = 1'b0;
  endtask

  function automatic int count_delivered(int first, int last);
    int total = 0;
    for (int n = first; n < last; n++) total += int'(sent_delivered[n]);
    return total;
  endfunction

  // afe in reset is seen by the sequencer two synchronizer stages later
  int afe_reset_edges = 0;

  always @(posedge clk) begin
    afe_reset_edges = (u_afe_reset_sync.rst_no || !core_rst_n) ? 0 : afe_reset_edges + 1;
    if (afe_reset_edges > 2 && !afe_in_reset) begin
      $error("afe_in_reset_o low %0d cycles into an AFE reset", afe_reset_edges);
      errors++;
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int first;
    longint phases[] = '{300, 700, 1176, 1600, 2052};
    longint drift[] = '{
        9 * ClkPeriod + 881,
        10 * ClkPeriod + 1176,
        11 * ClkPeriod - 1,
        9 * ClkPeriod + 17
    };

    void'($urandom(32'h5eed_0001));
    afe_data = make_frame(0);
    #1;
    rst_n_raw = 1'b0;
    afe_rst_n_raw = 1'b0;

    // both resets released
    fork
      idle_afe(8, 10 * ClkPeriod);
    join_none
    repeat (4) @(posedge clk);
    rst_n_raw = 1'b1;
    afe_rst_n_raw = 1'b1;
    wait fork;
    idle_afe(4, 10 * ClkPeriod);

    // accuracy phase, every period
    for (int period = MinFramePeriod; period <= MaxFramePeriod; period++) begin
      first = serial;
      run_frames(150, period * ClkPeriod, ClkHalf);
      drain();
      check_crossing(first, serial, 1'b1);
      expect_order = 1'b0;
      $display("period %0d cycles, accuracy phase: %0d frames", period, serial - first);
    end

    // phase sweep
    for (int period = MinFramePeriod; period <= MaxFramePeriod; period++) begin
      foreach (phases[p]) begin
        first = serial;
        run_frames(60, period * ClkPeriod, phases[p]);
        drain();
        check_crossing(first, serial, 1'b1);
        expect_order = 1'b0;
      end
    end
    $display("phase sweep done, %0d frames so far", serial);

    // drifting frame clock
    foreach (drift[d]) begin
      first = serial;
      run_frames(300, drift[d], 400);
      drain();
      check_crossing(first, serial, 1'b0);
      expect_order = 1'b0;
      $display("period %0d ps: %0d frames", drift[d], serial - first);
    end
    if (rate_errors_seen != 0 || frames_cut != 0) begin
      $error("frame-rate errors or frames cut at legal periods");
      errors++;
    end

    // frames too fast
    first = serial;
    run_frames(20, 8 * ClkPeriod, ClkHalf);
    drain();
    check_crossing(first, serial, 1'b1);
    expect_order = 1'b0;
    if (rate_errors_seen != 19 || frames_cut != 19) begin
      $error("%0d frame-rate errors and %0d frames cut at 8 cycles, expected 19", rate_errors_seen,
             frames_cut);
      errors++;
    end
    idle_afe(2, 10 * ClkPeriod);

    // each reset alone
    for (int period = MinFramePeriod; period <= MaxFramePeriod; period++) begin
      reset_case(1'b0, period * ClkPeriod, 3 + period);
      idle_afe(2, period * ClkPeriod);
      reset_case(1'b1, period * ClkPeriod, 2 + period);
      idle_afe(2, period * ClkPeriod);
    end

    // core resets shorter than a core cycle, one in each cycle after a frame edge
    for (int cycle_after = 0; cycle_after < 6; cycle_after++) begin
      short_reset_case(1'b0, ClkHalf + cycle_after * ClkPeriod + EdgeMargin,
                       ClkPeriod - 2 * EdgeMargin);
      idle_afe(2, 10 * ClkPeriod);
    end

    // core resets of 3 to 8 cycles with no frame edge inside
    for (int hold = 3; hold <= 8; hold++) begin
      short_reset_case(1'b0, ClkHalf / 2, hold * ClkPeriod);
      idle_afe(2, 10 * ClkPeriod);
      short_reset_case(1'b1, ClkHalf / 2, hold * ClkPeriod);
      idle_afe(2, 10 * ClkPeriod);
    end

    $display("frames sent %0d, delivered %0d", serial, deliveries);
    $display("largest FIFO occupancy of 4 entries: %0d held, %0d seen by the write side",
             occupancy_max, write_view_max);
    if (write_view_max > 3) begin
      $error("FIFO occupancy %0d leaves no free entry", write_view_max);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
