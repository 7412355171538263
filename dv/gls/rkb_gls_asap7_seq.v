// Behavioural models of the ASAP7 flops used by make gls in place of the platform's
// table-based models, which Icarus simulates three to five times slower. They keep the
// X behaviour of the tables for a clean clock: a flop takes D, X included, on its
// clock edge, a clock edge through X keeps the state only where D equals it, and an
// asynchronous control at X keeps the state only where it equals the forced value.

`timescale 1ns / 10ps

// every cell has its own always block on CLK, because a shared flop module behind a
// clock wire made the replay about a third slower in Icarus
module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(posedge CLK) begin
    if (CLK === 1'b1) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(posedge CLK) begin
    if (CLK === 1'b1) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(posedge CLK) begin
    if (CLK === 1'b1) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) begin
    if (CLK === 1'b1) Q <= D;
    else if (Q !== D) Q <= 1'bx;
  end
endmodule

module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(negedge CLK) begin
    if (CLK === 1'b0) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(negedge CLK) begin
    if (CLK === 1'b0) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  wire data = ~D;

  always @(negedge CLK) begin
    if (CLK === 1'b0) QN <= data;
    else if (QN !== data) QN <= 1'bx;
  end
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;

  always @(negedge CLK) begin
    if (CLK === 1'b0) Q <= D;
    else if (Q !== D) Q <= 1'bx;
  end
endmodule

// RESETN low forces QN to 1 and SETN low forces it to 0, SETN first
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input D, RESETN, SETN, CLK;
  reg forced;

  always @(RESETN or SETN) begin
    if (SETN === 1'b0) QN <= 1'b0;
    else if (RESETN === 1'b0) QN <= (SETN === 1'b1) ? 1'b1 : 1'bx;
    else if (RESETN !== 1'b1 || SETN !== 1'b1) begin
      forced = (SETN === 1'b1) ? 1'b1 : (RESETN === 1'b1) ? 1'b0 : 1'bx;
      if (QN !== forced) QN <= 1'bx;
    end
  end

  always @(posedge CLK) begin
    if (RESETN === 1'b1 && SETN === 1'b1) begin
      if (CLK === 1'b1) QN <= ~D;
      else if (QN !== ~D) QN <= 1'bx;
    end else if (SETN !== 1'b0 && RESETN !== 1'b0) begin
      forced = (SETN === 1'b1) ? 1'b1 : (RESETN === 1'b1) ? 1'b0 : 1'bx;
      if (CLK !== 1'b1 || ~D !== forced) QN <= 1'bx;
      else QN <= forced;
    end
  end
endmodule
