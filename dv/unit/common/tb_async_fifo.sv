module tb_async_fifo;

  localparam int NumDuts = 2;
  localparam int DutWidth[NumDuts] = '{1792, 16};
  localparam int DutAddrW[NumDuts] = '{2, 3};
  localparam int DutWriteHalf[NumDuts] = '{23, 4};
  localparam int DutReadHalf[NumDuts] = '{3, 11};
  localparam int Rounds = 60;
  localparam longint MaxTime = 4_000_000;

  // the peer reset outputs follow the other side's reset through two stages
  localparam int PeerResetEdges = 2;

  logic [NumDuts-1:0] done;

  initial begin
    #(MaxTime);
    $fatal(1, "watchdog expired at %0t", $time);
  end

  for (genvar i = 0; i < NumDuts; i++) begin : gen_dut
    localparam int Width = DutWidth[i];
    localparam int AddrW = DutAddrW[i];
    localparam int WriteHalf = DutWriteHalf[i];
    localparam int ReadHalf = DutReadHalf[i];

    logic wclk = 1'b0;
    logic rclk = 1'b0;
    logic wrst_raw_n = 1'b1;
    logic rrst_raw_n = 1'b1;
    logic wrst_n;
    logic rrst_n;
    logic wrun;
    logic wvalid = 1'b0;
    logic wready;
    logic [Width-1:0] wdata = '0;
    logic rvalid;
    logic rready = 1'b0;
    logic [Width-1:0] rdata;
    logic wpeer_reset;
    logic rpeer_reset;

    always #(WriteHalf) wclk = ~wclk;
    always #(ReadHalf) rclk = ~rclk;

    // resets as the top level delivers them
    rkb_reset_sync u_wreset_sync (
        .clk_i (wclk),
        .rst_ni(wrst_raw_n),
        .rst_no(wrst_n)
    );

    rkb_reset_sync u_rreset_sync (
        .clk_i (rclk),
        .rst_ni(rrst_raw_n),
        .rst_no(rrst_n)
    );

    rkb_async_fifo #(
        .Width(Width),
        .AddrW(AddrW)
    ) u_dut (
        .wclk_i       (wclk),
        .wrst_ni      (wrst_n),
        .wrun_o       (wrun),
        .wvalid_i     (wvalid),
        .wready_o     (wready),
        .wdata_i      (wdata),
        .rclk_i       (rclk),
        .rrst_ni      (rrst_n),
        .rvalid_o     (rvalid),
        .rready_i     (rready),
        .rdata_o      (rdata),
        .wpeer_reset_o(wpeer_reset),
        .rpeer_reset_o(rpeer_reset)
    );

    typedef struct {
      int unsigned index;
      logic [Width-1:0] data;
    } entry_t;

    entry_t expected[$];
    int unsigned write_index = 0;
    int unsigned write_index_stage[2];
    int write_budget = -1;
    int write_percent = 50;
    int read_percent = 50;
    int written = 0;
    int read = 0;
    int full_cycles = 0;
    int write_edges = 0;
    bit ready_idle = 1'b0;
    int write_idle_edges = 0;
    int read_idle_edges = 0;
    int read_reset_edges = 0;
    int write_reset_edges = 0;
    bit started = 1'b0;

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word = '0;
      for (int b = 0; b < Width; b += 32) word = (word << 32) | Width'($urandom);
      return word;
    endfunction

    // write side
    always @(posedge wclk) begin
      write_edges++;

      // Only a write fills the FIFO, so a write side that runs keeps wready_o
      // after an edge with no write. A read-side reset between two edges shows
      // at the next one in the run state alone.
      if (wrun && ready_idle && !wready) $fatal(1, "dut %0d: wready_o fell with no write", i);
      ready_idle = wready && !wvalid;

      if (!wrst_raw_n || !rrst_raw_n) begin
        write_idle_edges = 0;
        if (started && wready) $fatal(1, "dut %0d: wready_o during reset", i);
      end else begin
        if (wready && write_idle_edges < 1) $fatal(1, "dut %0d: wready_o too early", i);
        write_idle_edges++;
      end
      read_reset_edges = (rrst_raw_n || !wrst_n) ? 0 : read_reset_edges + 1;
      if (started && read_reset_edges > PeerResetEdges && !wpeer_reset) begin
        $fatal(1, "dut %0d: wpeer_reset_o low %0d edges into a read-side reset", i,
               read_reset_edges);
      end

      if (wvalid && wready) begin
        expected.push_back('{write_index, wdata});
        write_index <= write_index + 1;
        written++;
        if (write_budget > 0) write_budget--;
      end
      if (wvalid && !wready && wrst_raw_n && rrst_raw_n) full_cycles++;

      wvalid <= ($urandom_range(99) < write_percent) && write_budget != 0;
      wdata  <= random_word();
    end

    // the write count as the read side's flush sees it, two stages late
    always @(posedge rclk or negedge rrst_n) begin
      if (!rrst_n) write_index_stage <= '{0, 0};
      else write_index_stage <= '{write_index, write_index_stage[0]};
    end

    // read side
    always @(posedge rclk) begin
      if (rpeer_reset) begin
        if (rvalid) $fatal(1, "dut %0d: rvalid_o in a flush", i);
        while (expected.size() != 0 && expected[0].index < write_index_stage[1]) begin
          void'(expected.pop_front());
        end
      end
      // entries written before a write reset can be read until the flush
      if (!rrst_raw_n) begin
        read_idle_edges = 0;
        if (started && rvalid) $fatal(1, "dut %0d: rvalid_o in a core reset", i);
      end else begin
        if (rvalid && read_idle_edges < 1) $fatal(1, "dut %0d: rvalid_o too early", i);
        read_idle_edges++;
      end
      write_reset_edges = (wrst_raw_n || !rrst_n) ? 0 : write_reset_edges + 1;
      if (started && write_reset_edges > PeerResetEdges && !rpeer_reset) begin
        $fatal(1, "dut %0d: rpeer_reset_o low %0d edges into a write-side reset", i,
               write_reset_edges);
      end

      if (rvalid && rready) begin
        if (expected.size() == 0) $fatal(1, "dut %0d: data out of an empty FIFO", i);
        if (rdata !== expected[0].data) $fatal(1, "dut %0d: word %0d mismatch", i, read);
        void'(expected.pop_front());
        read++;
      end

      rready <= ($urandom_range(99) < read_percent);
    end

    // The core reset flushes the FIFO at once. The write reset flushes it
    // through the read side, up to the write count seen there.
    always @(negedge rrst_raw_n) begin
      expected.delete();
      write_index <= 0;
    end

    // Resets change between clock edges of both domains to keep the
    // scoreboard free of races.
    task automatic off_edge();
      do #1; while ($time % 64'(WriteHalf) == 0 || $time % 64'(ReadHalf) == 0);
    endtask

    task automatic wait_time(int ticks);
      repeat (ticks) #1;
    endtask

    // read-side reset between two wclk edges, one entry short of full
    task automatic short_read_reset();
      int edges_at_assert;
      write_percent = 0;
      read_percent  = 100;
      wait_time(50 * (WriteHalf + ReadHalf));
      read_percent = 0;
      wait_time(4 * ReadHalf);
      write_budget  = (1 << AddrW) - 1;
      write_percent = 100;
      wait (write_budget == 0);
      write_percent = 0;
      wait_time(8 * WriteHalf);
      if (!wready || expected.size() != (1 << AddrW) - 1) begin
        $fatal(1, "dut %0d: %0d words held before the short reset, wready_o %b", i,
               expected.size(), wready);
      end

      @(posedge wclk);
      off_edge();
      $display("dut %0d: short read-side reset at %0t", i, $time);
      edges_at_assert = write_edges;
      rrst_raw_n = 1'b0;
      off_edge();
      rrst_raw_n = 1'b1;
      @(posedge rrst_n);
      if (write_edges != edges_at_assert) $fatal(1, "dut %0d: wclk edge inside the short reset", i);

      // the write side leaves reset through its own synchronizer
      repeat (PeerResetEdges) begin
        @(posedge wclk);
        #1;
        if (wready) $fatal(1, "dut %0d: wready_o early after the short reset", i);
      end
      @(posedge wclk);
      #1;
      if (!wready) $fatal(1, "dut %0d: wready_o late after the short reset", i);
      write_budget = -1;
    endtask

    initial begin
      off_edge();
      wrst_raw_n = 1'b0;
      rrst_raw_n = 1'b0;
      wait_time(10 * WriteHalf);
      started = 1'b1;
      off_edge();
      wrst_raw_n = 1'b1;
      rrst_raw_n = 1'b1;

      for (int round = 0; round < Rounds; round++) begin
        write_percent = (round % 3 == 0) ? 100 : int'($urandom_range(90, 10));
        read_percent  = (round % 4 == 1) ? 100 : int'($urandom_range(90, 10));
        wait_time($urandom_range(1000 * (WriteHalf + ReadHalf), 200 * (WriteHalf + ReadHalf)));
        off_edge();
        case (round % 3)
          0: wrst_raw_n = 1'b0;
          1: rrst_raw_n = 1'b0;
          default: begin
            wrst_raw_n = 1'b0;
            wait_time($urandom_range(3 * ReadHalf));
            off_edge();
            rrst_raw_n = 1'b0;
          end
        endcase

        // short pulses are narrower than a period of the other clock
        if (round % 2 == 0) begin
          wait_time($urandom_range(2 * ReadHalf, 1));
        end else begin
          wait_time($urandom_range(20 * (WriteHalf + ReadHalf), 1));
        end
        off_edge();
        wrst_raw_n = 1'b1;
        rrst_raw_n = 1'b1;
      end

      // The read-side reset is shorter than a write period only where the read
      // clock is the faster one.
      if (3 * ReadHalf < WriteHalf) short_read_reset();

      // drain
      write_percent = 0;
      read_percent  = 100;
      wait_time(50 * (WriteHalf + ReadHalf));
      if (expected.size() != 0) $fatal(1, "dut %0d: %0d words left", i, expected.size());
      $display("dut %0d: %0d words written, %0d read, %0d cycles full", i, written, read,
               full_cycles);
      if (read < 100 * Rounds || full_cycles < Rounds) $fatal(1, "dut %0d: too little traffic", i);
      done[i] = 1'b1;
    end

    initial done[i] = 1'b0;
  end

  initial begin
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
