`include "rkb_formal_async_fifo.sv"

module tb_formal_async_fifo;

  localparam int Width = 2;
  localparam int AddrW = 2;
  localparam int WriteHalf = 7;
  localparam int ReadHalf = 5;
  localparam int Rounds = 40;
  localparam int RoundCycles = 500;
  localparam int MinReads = 4000;
  localparam longint MaxTime = 2_000_000;

  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic wrst_n = 1'b1;
  logic rrst_n = 1'b1;
  logic wvalid = 1'b0;
  logic [Width-1:0] wdata = '0;
  logic rready = 1'b0;
  logic track = 1'b0;
  logic wready;
  logic rvalid;
  logic [Width-1:0] rdata;
  int unsigned reads = 0;

  always #(WriteHalf) wclk = ~wclk;
  always #(ReadHalf) rclk = ~rclk;

  initial begin
    #(MaxTime);
    $fatal(1, "watchdog expired at %0t", $time);
  end

  rkb_formal_async_fifo #(
      .Width(Width),
      .AddrW(AddrW)
  ) u_formal (
      .wclk_i  (wclk),
      .wrst_ni (wrst_n),
      .wvalid_i(wvalid),
      .wdata_i (wdata),
      .rclk_i  (rclk),
      .rrst_ni (rrst_n),
      .rready_i(rready),
      .track_i (track),
      .wready_o(wready),
      .rvalid_o(rvalid),
      .rdata_o (rdata)
  );

  // random traffic, inputs change after the edges
  always @(posedge wclk) begin
    wvalid <= #1 ($urandom_range(99) < 60);
    wdata  <= #1 Width'($urandom);
    track  <= #1 ($urandom_range(99) < 30);
  end

  always @(posedge rclk) begin
    rready <= #1 ($urandom_range(99) < 50);
    if (rvalid && rready) reads <= reads + 1;
  end

  // rounds end in a reset of one side or both, released on its own clock
  initial begin
    void'($urandom(31));

    // a falling edge at start, so the asynchronous resets take effect at once
    #1 wrst_n = 1'b0;
    rrst_n = 1'b0;
    repeat (3) @(posedge wclk);
    @(posedge rclk);
    #1 rrst_n = 1'b1;
    @(posedge wclk);
    #1 wrst_n = 1'b1;
    for (int round = 0; round < Rounds; round++) begin
      repeat (RoundCycles) @(posedge wclk);
      case ($urandom_range(
          2
      ))
        0: begin
          #1 wrst_n = 1'b0;
          repeat ($urandom_range(4, 1)) @(posedge wclk);
          #1 wrst_n = 1'b1;
        end
        1: begin
          @(posedge rclk);
          #1 rrst_n = 1'b0;
          repeat ($urandom_range(4, 1)) @(posedge rclk);
          #1 rrst_n = 1'b1;
        end
        default: begin
          #1 wrst_n = 1'b0;
          rrst_n = 1'b0;
          repeat (2) @(posedge wclk);
          @(posedge rclk);
          #1 rrst_n = 1'b1;
          @(posedge wclk);
          #1 wrst_n = 1'b1;
        end
      endcase
    end
    if (reads < MinReads) $fatal(1, "only %0d reads", reads);
    $display("%0d reads checked", reads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
