`include "rkb_assert.svh"

module rkb_delay_slice
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // element positions of channels Lane and Lane + 64, normals unused here
    // verilator lint_off UNUSEDSIGNAL
    input geo_beat_t geo_i,
    // verilator lint_on UNUSEDSIGNAL

    // stored element and position of each phase's channel
    output logic        [ElementW-1:0] element_o  [NumPhases],
    output logic signed [    GeoW-1:0] element_x_o[NumPhases],
    output logic signed [    GeoW-1:0] element_z_o[NumPhases],

    // line point for one lane cycle
    input logic                       calc_phase_i,
    input logic signed [FinePosW-1:0] calc_x_i,
    input logic signed [FinePosW-1:0] calc_z_i,

    // path sum store, CalcLatency cycles after the point
    input logic                         store_i,
    input logic        [SlotCycleW-1:0] store_cycle_i,
    input logic signed [  FineDtxW-1:0] store_dtx_i,

    // word of one lane cycle, the decimation, offset and threshold one cycle
    // after the read and each later input one cycle after the one before
    input  logic        [ SlotCycleW-1:0] read_cycle_i,
    input  logic                          read_dec4_i,
    input  logic signed [        TcW+4:0] read_offset_i,
    input  logic        [            3:0] read_tenths_i,
    input  logic        [GroupDelayW-1:0] group_delay_i,
    input  logic        [       NcoW-1:0] nco_increment_i,
    input  logic signed [     DelayW+1:0] window_lo_i,
    input  logic signed [     DelayW+1:0] window_hi_i,
    input  logic                          round_dec4_i,
    input  logic                          live_i,
    output delay_word_t                   delay_o
);

  localparam int unsigned CalcLatency = 20;
  localparam int unsigned HalfW = GeoW + FineFrac;
  localparam int unsigned ElemDiffW = FinePosW + 1;
  localparam int unsigned LowW = 15;
  localparam int unsigned SquareW = 2 * HalfW;
  localparam int unsigned RootFrac = FineFrac;
  localparam int unsigned RootInW = SquareW + 2;
  localparam int unsigned RootW = RootInW / 2;
  localparam int unsigned FineW = PathW + DtxFrac;
  localparam int unsigned RingDepth = 2 ** SlotCycleW;
  localparam int unsigned ChunkW = 15;
  localparam int unsigned PhaseW = 37;
  localparam int unsigned PhaseHighW = PhaseW - 2 * ChunkW;
  localparam int unsigned PosReadW = DelayW + 1;
  localparam int unsigned LowBitsW = DelayFrac + 1 + DtxFrac + 1;
  localparam logic signed [HalfW-1:0] DiffMax = HalfW'((2 ** (HalfW - 1)) - 1);

  // element positions
  logic [ElementW-1:0] elem_q[NumPhases];
  logic signed [GeoW-1:0] elem_x_q[NumPhases];
  logic signed [GeoW-1:0] elem_z_q[NumPhases];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        elem_q[phase]   <= '0;
        elem_x_q[phase] <= '0;
        elem_z_q[phase] <= '0;
      end
    end else if (geo_i.valid && geo_i.channel[LaneW-1:0] == LaneW'(Lane)) begin
      elem_q[geo_i.channel[ChannelW-1]]   <= geo_i.element;
      elem_x_q[geo_i.channel[ChannelW-1]] <= geo_i.x;
      elem_z_q[geo_i.channel[ChannelW-1]] <= geo_i.z;
    end
  end

  assign element_o   = elem_q;
  assign element_x_o = elem_x_q;
  assign element_z_o = elem_z_q;

  // offset from the element in the fine unit
  function automatic logic signed [HalfW-1:0] sat_diff(logic signed [ElemDiffW-1:0] value);
    if (value > ElemDiffW'(DiffMax)) return DiffMax;
    if (value < -ElemDiffW'(DiffMax)) return -DiffMax;
    return HalfW'(value);
  endfunction

  logic signed [HalfW-1:0] diff_x_q;
  logic signed [HalfW-1:0] diff_z_q;

  always_ff @(posedge clk_i) begin
    diff_x_q <= sat_diff(ElemDiffW'(calc_x_i) - (ElemDiffW'(elem_x_q[calc_phase_i]) <<< FineFrac));
    diff_z_q <= sat_diff(ElemDiffW'(calc_z_i) - (ElemDiffW'(elem_z_q[calc_phase_i]) <<< FineFrac));
  end

  // Squares in two stages. With the offset split as h 2^15 + l the square is
  // {h^2, l^2} + h l 2^16, one add after the products.
  logic signed [15:0] high_x;
  logic signed [15:0] high_z;
  logic signed [15:0] low_x;
  logic signed [15:0] low_z;
  logic [SquareW-2*LowW-1:0] high_square_x_q;
  logic [SquareW-2*LowW-1:0] high_square_z_q;
  logic [2*LowW-1:0] low_square_x_q;
  logic [2*LowW-1:0] low_square_z_q;
  logic signed [31:0] cross_x_q;
  logic signed [31:0] cross_z_q;
  logic [SquareW-1:0] square_x_q;
  logic [SquareW-1:0] square_z_q;

  assign high_x = 16'($signed(diff_x_q[HalfW-1:LowW]));
  assign high_z = 16'($signed(diff_z_q[HalfW-1:LowW]));
  assign low_x  = {1'b0, diff_x_q[LowW-1:0]};
  assign low_z  = {1'b0, diff_z_q[LowW-1:0]};

  always_ff @(posedge clk_i) begin
    high_square_x_q <= (SquareW - 2 * LowW)'(high_x * high_x);
    high_square_z_q <= (SquareW - 2 * LowW)'(high_z * high_z);
    low_square_x_q <= (2 * LowW)'(low_x * low_x);
    low_square_z_q <= (2 * LowW)'(low_z * low_z);
    cross_x_q <= high_x * low_x;
    cross_z_q <= high_z * low_z;
  end

  always_ff @(posedge clk_i) begin
    square_x_q <= {high_square_x_q, low_square_x_q} + SquareW'($signed(
        {cross_x_q, {(LowW + 1) {1'b0}}}
    ));
    square_z_q <= {high_square_z_q, low_square_z_q} + SquareW'($signed(
        {cross_z_q, {(LowW + 1) {1'b0}}}
    ));
  end

  // receive distance in the fine unit
  logic [RootInW-1:0] radicand_q;
  logic [RootW-1:0] root;
  // the root pipe runs every cycle, so its valid and tag outputs are left unused
  // verilator lint_off UNUSEDSIGNAL
  logic root_valid;
  logic root_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    radicand_q <= RootInW'(square_x_q) + RootInW'(square_z_q);
  end

  rkb_sqrt_pipe #(
      .InW (RootInW),
      .TagW(1)
  ) u_root (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .radicand_i(radicand_q),
      .tag_i     (1'b0),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  // path sums of one slot in 2^-DtxFrac of the geometry unit, indexed by lane cycle
  logic signed [FineW-1:0] ring_q[RingDepth];

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      ring_q[store_cycle_i] <= FineW'(store_dtx_i) + (FineW'({1'b0, root}) <<< (DtxFrac - RootFrac));
    end
  end

  // read
  logic signed [FineW-1:0] path_q;

  always_ff @(posedge clk_i) begin
    path_q <= ring_q[read_cycle_i];
  end

  // Delay in 1/64 sample. The time correction is split into a whole offset and
  // tenths m of a step, which carry when the bits dropped by the decimation
  // scale reach ceil(2^s (10 - m) / 10), so it stays exact.
  typedef logic [1:0][15:0][LowBitsW-1:0] threshold_table_t;

  function automatic threshold_table_t threshold_table();
    threshold_table_t table_value;
    int unsigned scale;
    for (int dec4 = 0; dec4 < 2; dec4++) begin
      scale = 2 ** (DtxFrac + DelayFrac + dec4);
      for (int m = 0; m < 16; m++) begin
        table_value[dec4][m] = LowBitsW'(scale);
        if (m > 0 && m < 10) table_value[dec4][m] = LowBitsW'((scale * (10 - m) + 9) / 10);
      end
    end
    return table_value;
  endfunction

  localparam threshold_table_t Thresholds = threshold_table();

  logic signed [PathW-1:0] path_scaled;
  logic [LowBitsW-1:0] path_low;
  logic signed [PathW:0] offset_sum_q;
  logic carry_q;
  logic signed [DelayW-1:0] delay_q;
  logic signed [PathW:0] delay_full;

  assign path_scaled = PathW'(read_dec4_i ? (path_q >>> (DtxFrac + 7)) : (path_q >>> (DtxFrac + 6)));
  assign path_low = read_dec4_i ? {1'b0, path_q[DtxFrac+DelayFrac:0]}
                                : {2'b0, path_q[DtxFrac+DelayFrac-1:0]};

  always_ff @(posedge clk_i) begin
    offset_sum_q <= (PathW + 1)'(path_scaled) + (PathW + 1)'(read_offset_i);
    carry_q <= path_low >= Thresholds[read_dec4_i][read_tenths_i];
  end

  assign delay_full = offset_sum_q + (PathW + 1)'({1'b0, carry_q});

  always_ff @(posedge clk_i) begin
    if (delay_full > (PathW + 1)'((2 ** (DelayW - 1)) - 1)) begin
      delay_q <= DelayW'((2 ** (DelayW - 1)) - 1);
    end else if (delay_full < -(PathW + 1)'(2 ** (DelayW - 1))) begin
      delay_q <= DelayW'(-(2 ** (DelayW - 1)));
    end else begin
      delay_q <= DelayW'(delay_full);
    end
  end

  // read position and rotation partial products
  logic signed [PosReadW-1:0] position_q;
  logic signed [31:0] part00_q;
  logic signed [31:0] part01_q;
  logic signed [31:0] part10_q;
  logic signed [31:0] part11_q;
  logic signed [31:0] part20_q;
  logic signed [15:0] nco0;
  logic signed [15:0] nco1;
  logic signed [15:0] nco2;
  logic signed [15:0] delay0;
  logic signed [15:0] delay1;

  assign nco0   = {1'b0, nco_increment_i[ChunkW-1:0]};
  assign nco1   = {1'b0, nco_increment_i[2*ChunkW-1:ChunkW]};
  assign nco2   = 16'(nco_increment_i[NcoW-1:2*ChunkW]);
  assign delay0 = {1'b0, delay_q[ChunkW-1:0]};
  assign delay1 = 16'($signed(delay_q[DelayW-1:ChunkW]));

  always_ff @(posedge clk_i) begin
    position_q <= PosReadW'(delay_q) + PosReadW'({1'b0, group_delay_i});
    part00_q   <= nco0 * delay0;
    part01_q   <= nco0 * delay1;
    part10_q   <= nco1 * delay0;
    part11_q   <= nco1 * delay1;
    part20_q   <= nco2 * delay0;
  end

  // tap base, fraction and window, first partial sums
  logic signed [PosReadW-DelayFrac-1:0] base_full;
  logic signed [SampleIdxW-1:0] base_q;
  logic [DelayFrac-1:0] frac_q;
  logic oow_q;
  logic [PhaseW-1:0] phase_low_q;
  logic [PhaseHighW-1:0] phase_high_q;

  assign base_full = (PosReadW - DelayFrac)'(position_q >>> DelayFrac) - (PosReadW - DelayFrac)'(1);

  always_ff @(posedge clk_i) begin
    if (base_full > (PosReadW - DelayFrac)'((2 ** (SampleIdxW - 1)) - 1)) begin
      base_q <= SampleIdxW'((2 ** (SampleIdxW - 1)) - 1);
    end else if (base_full < -(PosReadW - DelayFrac)'(2 ** (SampleIdxW - 1))) begin
      base_q <= SampleIdxW'(-(2 ** (SampleIdxW - 1)));
    end else begin
      base_q <= SampleIdxW'(base_full);
    end
    frac_q <= position_q[DelayFrac-1:0];
    oow_q <= ((DelayW + 2)'(position_q) < window_lo_i) || ((DelayW + 2)'(position_q) >= window_hi_i);
    phase_low_q <= PhaseW'(part00_q) + (PhaseW'(part01_q + part10_q) << ChunkW);
    phase_high_q <= PhaseHighW'(part11_q + part20_q);
  end

  // rotation phase, rounded at bit 26 of the phase times the decimation
  localparam int unsigned PhaseLow = PhaseW - RotIdxW - 1;

  logic [PhaseW-1:PhaseLow] phase_q;
  logic signed [SampleIdxW-1:0] base2_q;
  logic [DelayFrac-1:0] frac2_q;
  logic oow2_q;
  logic [PhaseW-1:0] phase_round;

  // the bits below the index only carry into it
  // verilator lint_off UNUSEDSIGNAL
  logic [PhaseW-1:0] phase_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign phase_round = round_dec4_i ? PhaseW'(2 ** (PhaseLow - 1)) : PhaseW'(2 ** PhaseLow);
  assign phase_sum   = phase_low_q + {phase_high_q, {(2 * ChunkW) {1'b0}}} + phase_round;

  always_ff @(posedge clk_i) begin
    phase_q <= phase_sum[PhaseW-1:PhaseLow];
    base2_q <= base_q;
    frac2_q <= frac_q;
    oow2_q  <= oow_q;
  end

  // output word
  logic dec4_q;

  always_ff @(posedge clk_i) begin
    dec4_q <= round_dec4_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_o <= '0;
    end else if (live_i) begin
      delay_o.live <= 1'b1;
      delay_o.out_of_window <= oow2_q;
      delay_o.base <= base2_q;
      delay_o.frac <= frac2_q;
      delay_o.phase <= dec4_q ? phase_q[PhaseW-2:PhaseLow] : phase_q[PhaseW-1:PhaseLow+1];
    end else begin
      delay_o <= '0;
    end
  end

  `RKB_ASSERT_INIT(SliceCalcLatency, CalcLatency == 4 + RootInW / 4)
  `RKB_ASSERT_KNOWN(SliceLiveKnown, delay_o.live)

endmodule
