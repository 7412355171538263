`include "rkb_assert.svh"

module rkb_delay_front
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // current event, of which the line count of the slot side is not needed
    // verilator lint_off UNUSEDSIGNAL
    input event_param_t  event_i,
    // verilator lint_on UNUSEDSIGNAL
    input line_geo_vec_t line_geo_i,
    input line_tx_vec_t  line_tx_i,

    // passes over every line of one output sample, banks emptied by clear_i
    input  logic                clear_i,
    input  logic                pass_i,
    input  logic [  DepthW-1:0] pass_depth_i,
    input  logic [   BankW-1:0] pass_bank_i,
    output logic                busy_o,
    output logic [NumBanks-1:0] bank_ready_o,

    // line point and transmit distance, one cycle after the read
    input  logic        [   BankW-1:0] read_bank_i,
    input  logic        [   LineW-1:0] read_line_i,
    output logic signed [FinePosW-1:0] point_x_o,
    output logic signed [FinePosW-1:0] point_z_o,
    output logic signed [FineDtxW-1:0] dtx_o
);

  localparam int unsigned BankEntries = NumBanks * MaxLines;
  localparam int unsigned BankAddrW = $clog2(BankEntries);
  localparam int unsigned MultLatency = 3;
  localparam int unsigned OffsetW = FinePosW + 1;
  localparam int unsigned SquareW = 2 * OffsetW;
  localparam int unsigned RootInW = SquareW + 2;
  localparam int unsigned RootW = RootInW / 2;
  localparam int unsigned RootLatency = RootInW / 4;
  localparam int unsigned SumStages = 2;
  localparam int unsigned RootStage = 6 + MultLatency + SumStages;
  localparam int unsigned WriteStage = RootStage + RootLatency;
  localparam int unsigned ProdW = StepW + DirW;
  localparam int unsigned LinProdW = StepW + SlopeW;
  localparam int unsigned SumW = FineDtxW + 2;
  localparam int unsigned PointShift = PointFrac - FineFrac;
  localparam int unsigned WholeW = PointW - PointShift + 1;
  localparam int unsigned LowW = RootInW / 2;
  localparam int unsigned HighW = RootInW - LowW;
  localparam int unsigned LinLowW = (LinW + 1) / 2;
  localparam int unsigned LinHighW = LinW + 1 - LinLowW;

  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [LineW-1:0] line;
    logic last;
  } pass_tag_t;

  // pass sequencing, one line per cycle
  logic active_q;
  logic [LineW-1:0] line_q;
  logic [DepthW-1:0] depth_q;
  logic [BankW-1:0] bank_q;
  logic last_line;

  assign last_line = LineCountW'(line_q) == event_i.lines - LineCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      line_q   <= '0;
      depth_q  <= '0;
      bank_q   <= '0;
    end else if (pass_i) begin
      active_q <= 1'b1;
      line_q   <= '0;
      depth_q  <= pass_depth_i;
      bank_q   <= pass_bank_i;
    end else if (active_q) begin
      line_q   <= line_q + LineW'(1);
      active_q <= !last_line;
    end
  end

  assign busy_o = active_q;

  // stage 1: line parameters
  logic [StepW-1:0] step;
  logic valid1_q;
  pass_tag_t tag1_q;
  line_geo_t geo1_q;
  line_tx_t tx1_q;
  logic signed [StepW:0] step1_q;

  assign step = event_i.dec4 ? StepW'({depth_q, 1'b0}) : StepW'(depth_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag1_q  <= '{bank: bank_q, line: line_q, last: last_line};
    geo1_q  <= line_geo_i[line_q];
    tx1_q   <= line_tx_i[line_q];
    step1_q <= {1'b0, step};
  end

  // stages 2 to 4: step products, range decisions
  logic signed [ProdW:0] along_x;
  logic signed [ProdW:0] along_z;
  // the interpolated distance keeps LinW + 1 bits of the product
  // verilator lint_off UNUSEDSIGNAL
  logic signed [LinProdW:0] along_lin;
  // verilator lint_on UNUSEDSIGNAL
  logic [MultLatency-1:0] valid_m_q;
  pass_tag_t [MultLatency-1:0] tag_m_q;
  logic [MultLatency-1:0][PointW-1:0] base_x_m_q;
  logic [MultLatency-1:0][PointW-1:0] base_z_m_q;
  logic [MultLatency-1:0][LinW-1:0] lin0_m_q;
  logic [MultLatency-1:0] in_zone_m_q;
  logic [MultLatency-1:0] beyond_m_q;

  rkb_delay_mult #(
      .AW(StepW + 1),
      .BW(DirW)
  ) u_along_x (
      .clk_i(clk_i),
      .a_i  (step1_q),
      .b_i  (geo1_q.u_x),
      .p_o  (along_x)
  );

  rkb_delay_mult #(
      .AW(StepW + 1),
      .BW(DirW)
  ) u_along_z (
      .clk_i(clk_i),
      .a_i  (step1_q),
      .b_i  (geo1_q.u_z),
      .p_o  (along_z)
  );

  rkb_delay_mult #(
      .AW(StepW + 1),
      .BW(SlopeW)
  ) u_along_lin (
      .clk_i(clk_i),
      .a_i  (step1_q),
      .b_i  (tx1_q.lin1),
      .p_o  (along_lin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_m_q <= '0;
    end else begin
      valid_m_q <= {valid_m_q[MultLatency-2:0], valid1_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_m_q <= {tag_m_q[MultLatency-2:0], tag1_q};
    base_x_m_q <= {base_x_m_q[MultLatency-2:0], geo1_q.p0_x};
    base_z_m_q <= {base_z_m_q[MultLatency-2:0], geo1_q.p0_z};
    lin0_m_q <= {lin0_m_q[MultLatency-2:0], tx1_q.lin0};
    in_zone_m_q <= {
      in_zone_m_q[MultLatency-2:0],
      tx1_q.zone && (JhW'(step1_q) >= tx1_q.zone_lo) && (JhW'(step1_q) <= tx1_q.zone_hi)
    };
    beyond_m_q <= {beyond_m_q[MultLatency-2:0], JhW'(step1_q) >= tx1_q.sign_from};
  end

  // stage 5: points and the low half of the interpolated distance
  // the step products are in 2^-19 of the point unit, hence the one-bit shift
  logic valid5_q;
  pass_tag_t tag5_q;
  logic signed [PointW:0] point_x5_q;
  logic signed [PointW:0] point_z5_q;
  logic [LinLowW:0] lin_low5_q;
  logic [LinHighW-1:0] lin_base5_q;
  logic [LinHighW-1:0] lin_along5_q;
  logic in_zone5_q;
  logic beyond5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid_m_q[MultLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    tag5_q <= tag_m_q[MultLatency-1];
    point_x5_q <= (PointW + 1)'($signed(base_x_m_q[MultLatency-1])) + (PointW + 1)'(along_x >>> 1);
    point_z5_q <= (PointW + 1)'($signed(base_z_m_q[MultLatency-1])) + (PointW + 1)'(along_z >>> 1);
    lin_low5_q <= (LinLowW + 1)'(lin0_m_q[MultLatency-1][LinLowW-1:0])
                + (LinLowW + 1)'(along_lin[LinLowW-1:0]);
    lin_base5_q <= LinHighW'($signed(lin0_m_q[MultLatency-1]) >>> LinLowW);
    lin_along5_q <= along_lin[LinW:LinLowW];
    in_zone5_q <= in_zone_m_q[MultLatency-1];
    beyond5_q <= beyond_m_q[MultLatency-1];
  end

  // stage 6: points to the fine unit, offset from the focus, interpolated distance
  function automatic logic signed [FinePosW-1:0] sat_pos(logic signed [WholeW-1:0] value);
    if (value > WholeW'((2 ** (FinePosW - 1)) - 1)) return FinePosW'((2 ** (FinePosW - 1)) - 1);
    if (value < -WholeW'(2 ** (FinePosW - 1))) return FinePosW'(-(2 ** (FinePosW - 1)));
    return FinePosW'(value);
  endfunction

  function automatic logic signed [FineDtxW-1:0] sat_dtx(logic signed [SumW-1:0] value);
    if (value > SumW'((2 ** (FineDtxW - 1)) - 1)) return FineDtxW'((2 ** (FineDtxW - 1)) - 1);
    if (value < -SumW'(2 ** (FineDtxW - 1))) return FineDtxW'(-(2 ** (FineDtxW - 1)));
    return FineDtxW'(value);
  endfunction

  logic signed [FinePosW-1:0] point_x;
  logic signed [FinePosW-1:0] point_z;
  logic valid6_q;
  pass_tag_t tag6_q;
  logic signed [FinePosW-1:0] point_x6_q;
  logic signed [FinePosW-1:0] point_z6_q;
  logic signed [OffsetW-1:0] offset_x6_q;
  logic signed [OffsetW-1:0] offset_z6_q;
  logic signed [FineDtxW-1:0] lin6_q;
  logic in_zone6_q;
  logic beyond6_q;

  logic signed [LinW:0] lin5;

  assign lin5 = {
    lin_base5_q + lin_along5_q + LinHighW'(lin_low5_q[LinLowW]), lin_low5_q[LinLowW-1:0]
  };
  assign point_x = sat_pos(WholeW'(point_x5_q >>> PointShift));
  assign point_z = sat_pos(WholeW'(point_z5_q >>> PointShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag6_q <= tag5_q;
    point_x6_q <= point_x;
    point_z6_q <= point_z;
    offset_x6_q <= OffsetW'(point_x) - (OffsetW'(event_i.focus_x) <<< FineFrac);
    offset_z6_q <= OffsetW'(point_z) - (OffsetW'(event_i.focus_z) <<< FineFrac);
    lin6_q <= sat_dtx(SumW'(lin5 >>> (LinFrac - DtxFrac)));
    in_zone6_q <= in_zone5_q;
    beyond6_q <= beyond5_q;
  end

  // stages 7 to 9: squares
  logic signed [SquareW-1:0] square_x;
  logic signed [SquareW-1:0] square_z;
  logic [RootInW-1:0] radicand_q;

  rkb_delay_mult #(
      .AW(OffsetW),
      .BW(OffsetW)
  ) u_square_x (
      .clk_i(clk_i),
      .a_i  (offset_x6_q),
      .b_i  (offset_x6_q),
      .p_o  (square_x)
  );

  rkb_delay_mult #(
      .AW(OffsetW),
      .BW(OffsetW)
  ) u_square_z (
      .clk_i(clk_i),
      .a_i  (offset_z6_q),
      .b_i  (offset_z6_q),
      .p_o  (square_z)
  );

  // stages 10 and 11: sum of the squares, low half and its carry first
  logic [LowW:0] low_sum;
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [HighW-1:0] high_x_q;
  logic [HighW-1:0] high_z_q;

  assign low_sum = (LowW + 1)'(square_x[LowW-1:0]) + (LowW + 1)'(square_z[LowW-1:0]);

  always_ff @(posedge clk_i) begin
    low_q <= low_sum[LowW-1:0];
    low_carry_q <= low_sum[LowW];
    high_x_q <= HighW'(square_x >>> LowW);
    high_z_q <= HighW'(square_z >>> LowW);
    radicand_q <= {high_x_q + high_z_q + HighW'(low_carry_q), low_q};
  end

  // control from stage 6 to the root output
  localparam int unsigned CarryStages = WriteStage - 6;

  typedef struct packed {
    pass_tag_t tag;
    logic signed [FinePosW-1:0] point_x;
    logic signed [FinePosW-1:0] point_z;
    logic signed [FineDtxW-1:0] lin;
    logic in_zone;
    logic beyond;
  } carry_t;

  logic [CarryStages-1:0] carry_valid_q;
  carry_t [CarryStages-1:0] carry_q;
  carry_t carry_in;

  assign carry_in = '{
          tag: tag6_q,
          point_x: point_x6_q,
          point_z: point_z6_q,
          lin: lin6_q,
          in_zone: in_zone6_q,
          beyond: beyond6_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= '0;
    end else begin
      carry_valid_q <= {carry_valid_q[CarryStages-2:0], valid6_q};
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q <= {carry_q[CarryStages-2:0], carry_in};
  end

  // distance from the focus or virtual source
  logic [RootW-1:0] root;
  logic root_valid;
  // the tag of the root pipe is not needed, the carry stages hold the line
  // verilator lint_off UNUSEDSIGNAL
  logic root_tag;
  // verilator lint_on UNUSEDSIGNAL

  rkb_sqrt_pipe #(
      .InW (RootInW),
      .TagW(1)
  ) u_root (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (carry_valid_q[MultLatency+SumStages-1]),
      .radicand_i(radicand_q),
      .tag_i     (1'b0),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  // Transmit distance. Both roots are truncated, so a path away from the
  // focus gets one fine unit back, and a path toward it loses and regains
  // about the same.
  carry_t done;
  logic signed [SumW-1:0] base;
  logic signed [SumW-1:0] toward;
  logic signed [SumW-1:0] away;
  logic signed [SumW-1:0] dtx;

  assign done = carry_q[CarryStages-1];
  assign base = SumW'(event_i.tx_base);
  assign toward = base - (SumW'({1'b0, root}) <<< (DtxFrac - FineFrac));
  assign away   = base + (SumW'({1'b0, root}) <<< (DtxFrac - FineFrac)) + SumW'(2 ** (DtxFrac - FineFrac));

  always_comb begin
    case (event_i.mode)
      ModePlane: dtx = SumW'(done.lin);
      ModeFocused: begin
        if (done.in_zone) begin
          dtx = SumW'(done.lin);
        end else if (done.beyond) begin
          dtx = away;
        end else begin
          dtx = toward;
        end
      end
      default:   dtx = away;
    endcase
  end

  // banks
  logic signed [FinePosW-1:0] bank_x_q[BankEntries];
  logic signed [FinePosW-1:0] bank_z_q[BankEntries];
  logic signed [FineDtxW-1:0] bank_dtx_q[BankEntries];
  logic [BankAddrW-1:0] write_addr;
  logic [BankAddrW-1:0] read_addr;

  assign write_addr = {done.tag.bank, done.tag.line};
  assign read_addr  = {read_bank_i, read_line_i};

  always_ff @(posedge clk_i) begin
    if (carry_valid_q[CarryStages-1]) begin
      bank_x_q[write_addr]   <= done.point_x;
      bank_z_q[write_addr]   <= done.point_z;
      bank_dtx_q[write_addr] <= sat_dtx(dtx);
    end
    point_x_o <= bank_x_q[read_addr];
    point_z_o <= bank_z_q[read_addr];
    dtx_o <= bank_dtx_q[read_addr];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ready_o <= '0;
    end else if (clear_i) begin
      bank_ready_o <= '0;
    end else begin
      if (pass_i) begin
        bank_ready_o[pass_bank_i] <= 1'b0;
      end
      if (carry_valid_q[CarryStages-1] && done.tag.last) begin
        bank_ready_o[done.tag.bank] <= 1'b1;
      end
    end
  end

  `RKB_ASSERT_INIT(FrontRootAligned, RootLatency == CarryStages - MultLatency - SumStages)
  `RKB_ASSERT(FrontRootValid, carry_valid_q[CarryStages-1] == root_valid)
  `RKB_ASSERT(FrontPassIdle, pass_i |-> !active_q)

endmodule
