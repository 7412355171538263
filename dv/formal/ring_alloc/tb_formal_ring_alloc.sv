`include "rkb_formal_ring_alloc.sv"

module tb_formal_ring_alloc
  import rkb_pkg::*;
;

  localparam int RecordBytesW = 9;
  localparam int RingSize = 12288;
  localparam int BurstBytes = 64;
  localparam int MaxRecordBursts = 7;
  localparam int Cycles = 80000;
  localparam int MinAllocations = 5000;
  localparam int MinFull = 100;
  localparam int MinResizes = 10;
  localparam int HalfPeriod = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [RingOffsetW-1:0] ring_size = RingOffsetW'(RingSize);
  logic [RingOffsetW-1:0] ring_read = '0;
  logic start = 1'b0;
  logic [LineCountW-1:0] lines = '0;
  logic [RecordBytesW-1:0] record_bytes = RecordBytesW'(BurstBytes);
  logic rollback = 1'b0;
  logic [RingOffsetW-1:0] rollback_offset = '0;
  logic [31:0] rollback_sequence = '0;
  logic rearm = 1'b0;
  logic [RingOffsetW-1:0] rearm_offset = '0;
  logic busy;
  logic done;
  logic [LineCountW-1:0] allocated;
  logic full;
  logic [LineCountW-1:0] full_lines;
  logic [RingOffsetW-1:0] offset;
  logic [31:0] sequence_number;
  longint unsigned cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(Cycles + 1000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_formal_ring_alloc #(
      .RecordBytesW(RecordBytesW)
  ) u_formal (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ring_size_i        (ring_size),
      .ring_read_i        (ring_read),
      .start_i            (start),
      .lines_i            (lines),
      .record_bytes_i     (record_bytes),
      .rollback_i         (rollback),
      .rollback_offset_i  (rollback_offset),
      .rollback_sequence_i(rollback_sequence),
      .rearm_i            (rearm),
      .rearm_offset_i     (rearm_offset),
      .busy_o             (busy),
      .done_o             (done),
      .allocated_o        (allocated),
      .full_o             (full),
      .full_lines_o       (full_lines),
      .offset_o           (offset),
      .sequence_o         (sequence_number)
  );

  function automatic logic [RingOffsetW-1:0] random_offset();
    return RingOffsetW'($urandom_range(ring_size / BurstBytes - 1) * BurstBytes);
  endfunction

  // a new size follows a restart at offset zero, as the register file and DMA give it
  localparam int MaxRingPages = 7;
  localparam int PageBytes = 4096;

  bit resize_pending = 1'b0;
  int resizes = 0;

  int allocations = 0;
  int full_count = 0;

  always @(posedge clk) begin
    if (rst_n && done) begin
      allocations <= allocations + int'(allocated);
      if (full) full_count <= full_count + 1;
    end
  end

  // software reads up to the write offset now and then, the drain starts, rolls back and rearms
  always @(posedge clk) begin
    #1;
    if (resize_pending) begin
      ring_size = RingOffsetW'($urandom_range(MaxRingPages, 1) * PageBytes);
      resize_pending = 1'b0;
      resizes++;
    end
    if ($urandom_range(99) < 3) ring_read = offset;
    start = rst_n && !busy && ($urandom_range(99) < 30);
    lines = LineCountW'($urandom_range(MaxLines));
    record_bytes = RecordBytesW'($urandom_range(MaxRecordBursts, 1) * BurstBytes);
    rollback = rst_n && ($urandom_range(999) < 5);
    rollback_offset = random_offset();
    rollback_sequence = $urandom;
    rearm = rst_n && !busy && ($urandom_range(999) < 5);
    rearm_offset = random_offset();
    if (rst_n && !busy && !rearm && $urandom_range(9999) < 5) begin
      start = 1'b0;
      rollback = 1'b0;
      rearm = 1'b1;
      rearm_offset = '0;
      ring_read = '0;
      resize_pending = 1'b1;
    end
  end

  initial begin
    void'($urandom(5));
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (allocations < MinAllocations || full_count < MinFull || resizes < MinResizes) begin
      $fatal(1, "only %0d allocations, %0d full firings and %0d new ring sizes", allocations,
             full_count, resizes);
    end
    $display("%0d allocations, %0d firings ended full, %0d new ring sizes", allocations,
             full_count, resizes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
