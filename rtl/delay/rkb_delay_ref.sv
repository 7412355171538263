`include "rkb_assert.svh"

module rkb_delay_ref
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // event, with the focus or virtual source converted
    input logic                          start_i,
    input tx_mode_e                      mode_i,
    input logic                          ch128_i,
    input logic        [   ElementW-1:0] first_i,
    input logic        [   ElementW-1:0] last_i,
    input logic        [NumChannels-1:0] dead_mask_i,
    input logic signed [       GeoW-1:0] focus_x_i,
    input logic signed [       GeoW-1:0] focus_z_i,
    input logic signed [           15:0] steer_sin_i,
    input logic signed [           15:0] steer_cos_i,

    // element of a channel, one cycle after the read
    output logic        [ChannelW-1:0] read_channel_o,
    input  logic        [ElementW-1:0] element_i,
    input  logic signed [    GeoW-1:0] element_x_i,
    input  logic signed [    GeoW-1:0] element_z_i,

    // R or M in 2^-RefFrac of the geometry unit
    output logic                   done_o,
    output logic signed [RefW-1:0] reference_o
);

  localparam int unsigned OperandW = GeoW + 1;
  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned LowW = SumW / 2;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned MultLatency = 3;
  localparam int unsigned RootInW = 2 * (SumW / 2 + RefFrac + 3);
  localparam int unsigned RootW = RootInW / 2;
  localparam int unsigned ProjectionShift = 15 - RefFrac;

  // channel sweep
  logic active_q;
  logic [ChannelW-1:0] channel_q;
  logic last_channel;

  assign last_channel = ch128_i ? (channel_q == ChannelW'(NumChannels - 1))
                                : (channel_q == ChannelW'(NumLanes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      channel_q <= '0;
    end else if (start_i) begin
      active_q  <= 1'b1;
      channel_q <= '0;
    end else if (active_q) begin
      channel_q <= channel_q + ChannelW'(1);
      active_q  <= !last_channel;
    end
  end

  assign read_channel_o = channel_q;

  // element read, last flag one cycle behind
  logic read_valid_q;
  logic read_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= active_q && !start_i;
      read_last_q  <= active_q && !start_i && last_channel;
    end
  end

  // operands: offsets from the focus, or the position and the steering vector
  logic plane;
  logic fires;
  logic operand_valid_q;
  logic operand_last_q;
  logic operand_fires_q;
  logic signed [OperandW-1:0] a1_q;
  logic signed [OperandW-1:0] b1_q;
  logic signed [OperandW-1:0] a2_q;
  logic signed [OperandW-1:0] b2_q;

  assign plane = mode_i == ModePlane;
  assign fires = element_i >= first_i && element_i <= last_i && !dead_mask_i[element_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      operand_last_q  <= 1'b0;
    end else begin
      operand_valid_q <= read_valid_q;
      operand_last_q  <= read_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_fires_q <= fires;
    if (plane) begin
      a1_q <= OperandW'(element_x_i);
      b1_q <= OperandW'(steer_sin_i);
      a2_q <= OperandW'(element_z_i);
      b2_q <= OperandW'(steer_cos_i);
    end else begin
      a1_q <= OperandW'(element_x_i) - OperandW'(focus_x_i);
      b1_q <= OperandW'(element_x_i) - OperandW'(focus_x_i);
      a2_q <= OperandW'(element_z_i) - OperandW'(focus_z_i);
      b2_q <= OperandW'(element_z_i) - OperandW'(focus_z_i);
    end
  end

  // squared distance or projection, exact
  logic signed [ProductW-1:0] product1;
  logic signed [ProductW-1:0] product2;

  rkb_delay_mult #(
      .AW(OperandW),
      .BW(OperandW)
  ) u_product1 (
      .clk_i(clk_i),
      .a_i  (a1_q),
      .b_i  (b1_q),
      .p_o  (product1)
  );

  rkb_delay_mult #(
      .AW(OperandW),
      .BW(OperandW)
  ) u_product2 (
      .clk_i(clk_i),
      .a_i  (a2_q),
      .b_i  (b2_q),
      .p_o  (product2)
  );

  logic [MultLatency-1:0] mult_valid_q;
  logic [MultLatency-1:0] mult_last_q;
  logic [MultLatency-1:0] mult_fires_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_valid_q <= '0;
      mult_last_q  <= '0;
    end else begin
      mult_valid_q <= {mult_valid_q[MultLatency-2:0], operand_valid_q};
      mult_last_q  <= {mult_last_q[MultLatency-2:0], operand_valid_q && operand_last_q};
    end
  end

  always_ff @(posedge clk_i) begin
    mult_fires_q <= {mult_fires_q[MultLatency-2:0], operand_fires_q};
  end

  // sum of the products, low half and its carry first
  logic low_valid_q;
  logic low_last_q;
  logic low_fires_q;
  logic [LowW:0] low_sum;
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [HighW-1:0] high1_q;
  logic [HighW-1:0] high2_q;
  logic sum_valid_q;
  logic sum_last_q;
  logic sum_fires_q;
  logic signed [SumW-1:0] sum_q;

  assign low_sum = (LowW + 1)'(product1[LowW-1:0]) + (LowW + 1)'(product2[LowW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_last_q  <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
    end else begin
      low_valid_q <= mult_valid_q[MultLatency-1];
      low_last_q  <= mult_last_q[MultLatency-1];
      sum_valid_q <= low_valid_q;
      sum_last_q  <= low_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    low_fires_q <= mult_fires_q[MultLatency-1];
    low_q <= low_sum[LowW-1:0];
    low_carry_q <= low_sum[LowW];
    high1_q <= HighW'(SumW'(product1) >>> LowW);
    high2_q <= HighW'(SumW'(product2) >>> LowW);
    sum_fires_q <= low_fires_q;
    sum_q <= {high1_q + high2_q + HighW'(low_carry_q), low_q};
  end

  // farthest element for a focus, nearest otherwise
  logic seen_q;
  logic best_done_q;
  logic signed [SumW-1:0] best_q;
  logic better;

  assign better = (mode_i == ModeFocused) ? (sum_q > best_q) : (sum_q < best_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      best_q <= '0;
      best_done_q <= 1'b0;
    end else begin
      best_done_q <= sum_valid_q && sum_last_q;
      if (start_i) begin
        seen_q <= 1'b0;
        best_q <= '0;
      end else if (sum_valid_q && sum_fires_q && (!seen_q || better)) begin
        seen_q <= 1'b1;
        best_q <= sum_q;
      end
    end
  end

  // distance and projection rounded to RefFrac more bits
  logic [RootInW-1:0] radicand;
  logic [RootW-1:0] root;
  logic root_valid;
  // the root pipe is used once per event, its tag is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic root_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SumW:0] projection_sum;
  logic signed [RefW-1:0] projection;

  assign radicand = RootInW'(best_q) << (2 * RefFrac + 2);
  assign projection_sum = (SumW + 1)'(best_q) + (SumW + 1)'(2 ** (ProjectionShift - 1));
  assign projection = RefW'(projection_sum >>> ProjectionShift);

  rkb_sqrt_pipe #(
      .InW (RootInW),
      .TagW(1)
  ) u_root (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (best_done_q && !plane),
      .radicand_i(radicand),
      .tag_i     (1'b0),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      reference_o <= '0;
    end else if (start_i) begin
      done_o <= 1'b0;
    end else if (best_done_q && plane) begin
      done_o <= 1'b1;
      reference_o <= projection;
    end else if (root_valid) begin
      done_o <= 1'b1;
      reference_o <= RefW'(({1'b0, root} + (RootW + 1)'(1)) >> 1);
    end
  end

  `RKB_ASSERT(RefStartIdle, start_i |-> !active_q)
  `RKB_ASSERT_INIT(RefRootFits, RootW <= RefW + 2)
  `RKB_ASSERT_KNOWN(RefDoneKnown, done_o)

endmodule
