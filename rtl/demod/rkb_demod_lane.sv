`include "rkb_assert.svh"

module rkb_demod_lane
  import rkb_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  sample_t     [        ChPerAfeLane-1:0]            samples_i,
    input  logic        [$clog2(ChPerAfeLane)-1:0]            select_i,
    input  logic signed [               TrigW-1:0]            cos_i,
    input  logic signed [               TrigW-1:0]            sin_i,
    input  logic        [        ChPerAfeLane-1:0][CoefW-1:0] coef_i,
    input  logic        [        ChPerAfeLane-1:0]            row_read_i,
    input  logic        [        ChPerAfeLane-1:0]            row_write_i,
    input  logic                                              row_shift_i,
    input  logic        [        ChPerAfeLane-1:0]            collect_write_i,
    output iq_t         [        ChPerAfeLane-1:0]            iq_o
);

  localparam int unsigned Slots = ChPerAfeLane;
  localparam int unsigned SelectW = $clog2(Slots);
  localparam int unsigned MixW = SampleW + TrigW;
  localparam int unsigned MixRoundW = MixW + 1;
  localparam int unsigned FirFrac = 15;
  localparam int unsigned TapProductW = IqW + CoefW;
  localparam int unsigned AccW = TapProductW + $clog2(Fir4Taps);
  localparam int unsigned RoundW = AccW - FirFrac;

  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [MixRoundW-1:0] mix_round_t;
  typedef logic signed [TapProductW-1:0] tap_product_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef acc_t [Slots-1:0] acc_row_t;

  localparam logic signed [IqW-1:0] IqMax = 16'sh7FFF;
  localparam logic signed [IqW-1:0] IqMin = 16'sh8000;
  localparam mix_round_t MixHalf = mix_round_t'(1) <<< (FirFrac - 1);
  localparam acc_t AccHalf = acc_t'(1) <<< (FirFrac - 1);

  function automatic logic signed [IqW-1:0] sat_mix(mix_round_t value);
    logic signed [MixRoundW-FirFrac-1:0] shifted;
    shifted = (MixRoundW - FirFrac)'(value >>> FirFrac);
    if (shifted > (MixRoundW - FirFrac)'(IqMax)) return IqMax;
    if (shifted < (MixRoundW - FirFrac)'(IqMin)) return IqMin;
    return shifted[IqW-1:0];
  endfunction

  function automatic logic signed [IqW-1:0] sat_out(acc_t value);
    logic signed [RoundW-1:0] shifted;
    shifted = RoundW'((value + AccHalf) >>> FirFrac);
    if (shifted > RoundW'(IqMax)) return IqMax;
    if (shifted < RoundW'(IqMin)) return IqMin;
    return shifted[IqW-1:0];
  endfunction

  logic         [SelectW-1:0]            select_q;
  logic         [  Slots-1:0][CoefW-1:0] coef_q;
  sample_t                               channel_q;
  mix_t                                  mix_cos_q;
  mix_t                                  mix_sin_q;
  iq_t                                   mixed_q;
  tap_product_t [  Slots-1:0]            tap_i_q;
  tap_product_t [  Slots-1:0]            tap_q_q;
  logic         [  Slots-1:0]            read_q;
  logic         [  Slots-1:0]            write_q;
  logic                                  shift_q;
  logic         [  Slots-1:0]            collect_q;
  acc_row_t     [  Slots-1:0]            row_i_q;
  acc_row_t     [  Slots-1:0]            row_q_q;
  acc_row_t                              head_i;
  acc_row_t                              head_q;
  acc_row_t                              sum_i;
  acc_row_t                              sum_q;
  acc_row_t                              next_i;
  acc_row_t                              next_q;
  acc_t                                  out_i_q;
  acc_t                                  out_q_q;
  iq_t          [  Slots-1:0]            collect_iq_q;

  // channel select and coefficients, registered in every lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= select_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else begin
      coef_q <= coef_i;
    end
  end

  // channel in the mixer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
    end else begin
      channel_q <= samples_i[select_q];
    end
  end

  // mixer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_cos_q <= '0;
      mix_sin_q <= '0;
    end else begin
      mix_cos_q <= channel_q * cos_i;
      mix_sin_q <= channel_q * sin_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mixed_q <= '0;
    end else begin
      mixed_q.i <= sat_mix(mix_round_t'(mix_cos_q) + MixHalf);
      mixed_q.q <= sat_mix(MixHalf - mix_round_t'(mix_sin_q));
    end
  end

  // tap products, one per accumulator slot
  for (genvar j = 0; j < Slots; j++) begin : gen_tap
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_i_q[j] <= '0;
        tap_q_q[j] <= '0;
      end else begin
        tap_i_q[j] <= mixed_q.i * $signed(coef_q[j]);
        tap_q_q[j] <= mixed_q.q * $signed(coef_q[j]);
      end
    end
  end

  // row control
  // The controls arrive one cycle ahead and are registered in every lane, so
  // that each register drives only this lane's 592 accumulator bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      write_q   <= '0;
      shift_q   <= 1'b0;
      collect_q <= '0;
    end else begin
      read_q    <= row_read_i;
      write_q   <= row_write_i;
      shift_q   <= row_shift_i;
      collect_q <= collect_write_i;
    end
  end

  // accumulators
  // Each channel owns one row, and slot j of the row collects IQ sample a + j
  // while the frames of group a arrive. The group's last frame completes slot
  // 0, and the row moves down. A row read with no select bit set is the
  // cleared row of sample 0. The rows reset to that cleared value, so that the
  // frames ahead of the first sample 0 collect known samples.
  always_comb begin
    head_i = '0;
    head_q = '0;
    for (int row = 0; row < Slots; row++) begin
      if (read_q[row]) begin
        head_i = head_i | row_i_q[row];
        head_q = head_q | row_q_q[row];
      end
    end
  end

  for (genvar j = 0; j < Slots; j++) begin : gen_sum
    assign sum_i[j] = head_i[j] + acc_t'(tap_i_q[j]);
    assign sum_q[j] = head_q[j] + acc_t'(tap_q_q[j]);
  end

  always_comb begin
    if (shift_q) begin
      next_i = {acc_t'(0), sum_i[Slots-1:1]};
      next_q = {acc_t'(0), sum_q[Slots-1:1]};
    end else begin
      next_i = sum_i;
      next_q = sum_q;
    end
  end

  for (genvar row = 0; row < Slots; row++) begin : gen_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_i_q[row] <= '0;
        row_q_q[row] <= '0;
      end else if (write_q[row]) begin
        row_i_q[row] <= next_i;
        row_q_q[row] <= next_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_i_q <= '0;
      out_q_q <= '0;
    end else begin
      out_i_q <= sum_i[0];
      out_q_q <= sum_q[0];
    end
  end

  // output rounding and collection
  for (genvar j = 0; j < Slots; j++) begin : gen_collect
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        collect_iq_q[j] <= '0;
      end else if (collect_q[j]) begin
        collect_iq_q[j] <= {sat_out(out_i_q), sat_out(out_q_q)};
      end
    end
  end

  assign iq_o = collect_iq_q;

  // checks
  `RKB_ASSERT(LaneOneRowRead, $onehot0(read_q))
  `RKB_ASSERT(LaneOneRowWritten, $onehot0(write_q))
  `RKB_ASSERT(LaneReadWithinWrite, (read_q & ~write_q) == '0)
  `RKB_ASSERT(LaneShiftAccumulates, shift_q |-> write_q != '0)
  `RKB_ASSERT(LaneOneSlotCollected, $onehot0(collect_q))
  `RKB_ASSERT(LaneOutputKnown, collect_q != '0 |-> !$isunknown({out_i_q, out_q_q}))

endmodule
