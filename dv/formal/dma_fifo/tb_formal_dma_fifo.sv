`include "rkb_formal_dma_fifo.sv"

module tb_formal_dma_fifo
  import rkb_pkg::*;
;

  localparam int Cycles = 60000;
  localparam int ResetPeriod = 20000;
  localparam int Depth = DmaFifoDepth;
  localparam int Width = $bits(out_vec_t);
  localparam int CountW = $clog2(Depth) + 1;
  localparam int MinFullCycles = 2000;
  localparam int MinFullWrites = 300;
  localparam int MinEmptyCycles = 2000;
  localparam int MinTracked = 500;
  localparam int MinResets = 2;
  localparam int HalfPeriod = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic write = 1'b0;
  logic [Width-1:0] wdata = '0;
  logic read = 1'b0;
  logic track = 1'b0;
  logic [Width-1:0] rdata;
  logic [CountW-1:0] count;
  longint unsigned cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(Cycles + 1000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_formal_dma_fifo u_formal (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .write_i(write),
      .wdata_i(wdata),
      .read_i (read),
      .track_i(track),
      .rdata_o(rdata),
      .count_o(count)
  );

  // reference queue of the entries held
  logic [Width-1:0] queue[$];
  logic [Width-1:0] expected;
  bit check = 1'b0;

  // write and read rates change every 500 cycles, so the FIFO fills, runs full and empties
  int write_rate = 50;
  int read_rate = 50;
  int full_cycles = 0;
  int full_writes = 0;
  int empty_cycles = 0;
  int tracked = 0;
  int reads = 0;
  int resets = 0;

  always @(posedge clk) begin
    if (rst_n && u_formal.track_read) tracked++;
    #1;
    // a reset cuts off a read driven before it
    if (check && rst_n && rdata !== expected) begin
      $fatal(1, "read %0d: data differs from the entry written", reads);
    end
    check = 1'b0;
    write = 1'b0;
    read  = 1'b0;
    track = 1'b0;
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (cycle % 500 == 0) begin
        write_rate = $urandom_range(100);
        read_rate  = $urandom_range(100);
      end
      if (queue.size() == Depth) full_cycles++;
      if (queue.size() == 0) empty_cycles++;
      read  = queue.size() != 0 && $urandom_range(99) < read_rate;
      write = (queue.size() < Depth || read) && $urandom_range(99) < write_rate;
      track = $urandom_range(99) < 5;
      for (int w = 0; w < Width; w += 32) wdata[w+:32] = $urandom;
      if (read) begin
        expected = queue.pop_front();
        check = 1'b1;
        reads++;
      end
      if (write) begin
        if (queue.size() == Depth - 1 && read) full_writes++;
        queue.push_back(wdata);
      end
    end
  end

  // the queue already holds the effect of the write and read driven for the next edge
  int held;

  always @(negedge clk) begin
    held = queue.size() - int'(write) + int'(read);
    if (rst_n && count != CountW'(held)) begin
      $fatal(1, "count_o is %0d with %0d entries held", count, held);
    end
  end

  initial begin
    void'($urandom(15));

    // a falling edge at start, so the asynchronous reset takes effect at once
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    while (cycle < Cycles) begin
      @(posedge clk);
      if (cycle % ResetPeriod == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    if (full_cycles < MinFullCycles || full_writes < MinFullWrites || empty_cycles < MinEmptyCycles
        || tracked < MinTracked || resets < MinResets) begin
      $fatal(1, "too few cases: %0d full, %0d written full, %0d empty, %0d tracked, %0d resets",
             full_cycles, full_writes, empty_cycles, tracked, resets);
    end
    $display("%0d reads, %0d cycles full, %0d writes at full with a read, %0d cycles empty",
             reads, full_cycles, full_writes, empty_cycles);
    $display("%0d tracked entries read, %0d resets", tracked, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
