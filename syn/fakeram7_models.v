// Simulation models of the fake RAM macros for gate-level runs. The read word
// is defined only in the cycle after a read, and is X after a write, an idle
// cycle or an unknown control, so that the netlist cannot rely on it. Every
// word starts at X.

`timescale 1ns / 1ps

module rkb_fakeram_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR = 8
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [ADDR-1:0]  addr_in,
    input      [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // A cycle that may write with unknown control makes the word X, or every word when the
  // address is unknown. A read with unknown control only loses the read word.
  always @(posedge clk) begin
    rd_out <= {WIDTH{1'bx}};
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
      end else begin
        mem[addr_in] <= {WIDTH{1'bx}};
      end
    end
  end
endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);
  rkb_fakeram_model #(256, 32, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
  rkb_fakeram_model #(2048, 39, 11) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_128x64 (
    output [63:0] rd_out,
    input  [ 6:0] addr_in,
    input         we_in,
    input  [63:0] wd_in,
    input         clk,
    input         ce_in
);
  rkb_fakeram_model #(128, 64, 7) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

// A read of the word written on the same edge returns the old word.
module fakeregfile_64x64 (
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out
);
  reg [63:0] mem[0:63];
  integer i;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= ({64{1'bx}} & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < 64; i = i + 1) mem[i] <= 64'bx;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else rdata_out <= 64'bx;
  end
endmodule
