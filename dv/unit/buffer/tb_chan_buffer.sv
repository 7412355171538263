module tb_chan_buffer;
  import rkb_pkg::*;

  localparam int ClkHalf = 1176;
  localparam int IqOffset = DemodDepth;
  localparam int ReadLatency = 2;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClkHalf) clk = !clk;

  // device under test
  logic                        iq_valid = 1'b0;
  iq_frame_t                   iq_data = '0;
  logic       [SampleIdxW-1:0] iq_index = '0;
  slot_t                       slot = '0;
  delay_vec_t                  delay = '0;
  lane_tag_t                   tag = '0;
  tap_set_t   [  NumLanes-1:0] taps;

  rkb_chan_buffer dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .iq_valid_i(iq_valid),
      .iq_i      (iq_data),
      .iq_index_i(iq_index),
      .slot_i    (slot),
      .delay_i   (delay),
      .tag_i     (tag),
      .taps_o    (taps)
  );

  int     errors = 0;
  longint cycle = -1;

  always @(posedge clk) cycle <= cycle + 1;

  // reference ring per channel
  iq_t ring[NumChannels][RingSamples];
  bit ring_written[NumChannels][RingSamples];

  // slots in flight
  typedef struct {
    longint     launch;
    int sample;
    int         late;
    bit         dec4;
    iq_frame_t  data;
  } slot_rec_t;

  typedef struct {
    longint                  due;
    tap_set_t [NumLanes-1:0] taps;
  } read_rec_t;

  slot_rec_t slots             [$];
  read_rec_t reads             [$];
  int        reads_checked = 0;
  int        negative_taps = 0;
  int        wrapped_reads = 0;

  // output check
  always @(posedge clk) begin
    read_rec_t r;
    if (reads.size() != 0 && reads[0].due == cycle) begin
      r = reads.pop_front();
      for (int k = 0; k < NumLanes; k++) begin
        for (int m = 0; m < LagrangeTaps; m++) begin
          if (taps[k][m] != r.taps[k][m]) begin
            $error("cycle %0d lane %0d tap %0d: %08x, expected %08x", cycle, k, m, taps[k][m],
                   r.taps[k][m]);
            errors++;
          end
        end
      end
      reads_checked++;
    end
  end

  // base for lane k that keeps every tap negative or inside the written window
  function automatic int pick_base(int newest);
    int lowest;
    int choice;
    lowest = (newest >= RingSamples - 1) ? newest - (RingSamples - 1) : -8;
    choice = $urandom_range(7);
    if (choice == 0 && newest >= 2) return -int'($urandom_range(32768, 1));
    if (choice == 1) return lowest;
    if (choice == 2) return newest - 3;
    return lowest + int'($urandom_range(newest - 3 - lowest));
  endfunction

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    longint c;
    longint next_slot;
    int     sample;
    int     slot_count;
    bit     dec4;

    void'($urandom(32'h5eed_0004));
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    next_slot = cycle + 5;
    sample = 0;
    slot_count = 0;
    dec4 = 1'b0;
    while (slot_count < 1600 || slots.size() != 0) begin
      @(posedge clk);
      c = cycle + 1;
      slot <= '0;
      tag <= '0;
      iq_valid <= 1'b0;

      // slot launch
      if (c == next_slot && slot_count < 1600) begin
        slot_rec_t s;
        if (slot_count % 400 == 0) dec4 = !dec4;
        // in a cascade the launch waits up to CascadeSkewLimit cycles for the
        // partner's frame, and the IQ sample waits in the demodulator output
        s.launch = c;
        s.sample = sample;
        s.dec4   = dec4;
        s.late   = ($urandom_range(2) == 0) ? 0 : $urandom_range(CascadeSkewLimit);
        for (int ch = 0; ch < NumChannels; ch++) s.data[ch] = iq_t'($urandom);
        slots.push_back(s);
        begin
          slot_t word;
          word = '0;
          word.valid = 1'b1;
          word.sample = SampleIdxW'(sample);
          word.dec4 = dec4;
          slot <= word;
        end
        next_slot = c +
            (dec4 ? 2 * (BufWriteOffset + $urandom_range(2)) : BufWriteOffset + $urandom_range(4));
        if (slot_count % 7 == 3) next_slot = c + (dec4 ? 2 * BufWriteOffset : BufWriteOffset);
        sample ++;
        slot_count++;
      end

      foreach (slots[i]) begin
        longint offset;
        offset = c - slots[i].launch;

        // demodulator output, held until the next one
        if (offset == IqOffset - slots[i].late) begin
          iq_valid <= 1'b1;
          iq_data  <= slots[i].data;
          iq_index <= SampleIdxW'(slots[i].sample);
        end

        // buffer writes land before the first read
        if (offset == BufWriteOffset) begin
          for (int ch = 0; ch < NumChannels; ch++) begin
            ring[ch][slots[i].sample%RingSamples] = slots[i].data[ch];
            ring_written[ch][slots[i].sample%RingSamples] = 1'b1;
          end
        end

        // reads
        if (offset >= GenWordOffset
            && offset < GenWordOffset + (slots[i].dec4 ? SlotLanesDec4 : SlotLanesDec2)) begin
          read_rec_t  r;
          delay_vec_t words;
          bit         phase;
          phase = $urandom_range(1);
          words = '0;
          for (int k = 0; k < NumLanes; k++) begin
            int base;
            int channel;
            base = pick_base(slots[i].sample);
            channel = k + NumLanes * int'(phase);
            words[k].base = SampleIdxW'(base);
            words[k].live = 1'b1;
            for (int m = 0; m < LagrangeTaps; m++) begin
              int index;
              index = base + m;
              if (index < 0) begin
                r.taps[k][m] = '0;
                negative_taps++;
              end else begin
                if (!ring_written[channel][index%RingSamples]) begin
                  $fatal(1, "testbench read an unwritten sample %0d", index);
                end
                if (index >= RingSamples) wrapped_reads++;
                r.taps[k][m] = ring[channel][index%RingSamples];
              end
            end
          end
          r.due = c + ReadLatency;
          reads.push_back(r);
          delay <= words;
          tag <= '{
              valid: 1'b1,
              phase: phase,
              cycle: SlotCycleW'(offset - GenWordOffset),
              default: '0
          };
        end
      end

      while (slots.size() != 0 && c - slots[0].launch >= GenWordOffset + SlotLanesDec4) begin
        void'(slots.pop_front());
      end
    end
    repeat (6) @(posedge clk);

    if (reads.size() != 0) begin
      $error("%0d reads not checked", reads.size());
      errors++;
    end
    $display("%0d slots, %0d read cycles checked, %0d negative taps, %0d taps past index 511",
             slot_count, reads_checked, negative_taps, wrapped_reads);
    if (negative_taps == 0 || wrapped_reads == 0) begin
      $error("negative or wrapped indices not exercised");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
