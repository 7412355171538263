package rkb_apod_pkg;

  import rkb_pkg::*;

  // line geometry, 1/4096 spu
  localparam int unsigned PosW = GeoW + 2;
  localparam int unsigned DiffW = PosW + 1;
  localparam int unsigned PointW = PosW + 1;
  localparam int unsigned EdgeW = PointW + 1;
  localparam int unsigned RangeW = GeoW + 1;
  localparam int unsigned DistW = GeoW;
  localparam int unsigned StepW = GeoW;

  // line directions, Q1.30
  localparam int unsigned DirW = 32;
  localparam int unsigned DirFrac = 30;

  // probe-end lateral offsets, 2^-24 spu
  localparam int unsigned OffsetW = 40;
  localparam int unsigned OffsetFrac = 24;
  localparam int unsigned OffsetDrop = DirFrac + GeoFrac - OffsetFrac;
  localparam int unsigned OffsetLowW = 8;

  // The aperture scale 4 F / D is carried as a mantissa Recip = floor(Fn 2^43 / Dn)
  // with F and D normalized (Fn = F << zf, Dn = D << zd) and an exponent
  // ExpBias + zf - zd. A slice index is floor(y / 2^(SliceShift + exponent)) with
  // y = dx A - dz B, and A, B the direction times Recip over 2^(DirFrac - SlopeExtra).
  // The extra slope bits matter for lines from a virtual apex, where dx and dz are
  // large and the aperture near the surface is small.
  localparam int unsigned FnumW = 8;
  localparam int unsigned FnumShiftW = 3;
  localparam int unsigned DistShiftW = 5;
  localparam int unsigned RecipW = 26;
  localparam int unsigned RecipNumShift = 43;
  localparam int unsigned ExpW = 6;
  localparam int unsigned ExpBias = 25;
  localparam int unsigned SlopeExtra = 8;
  localparam int unsigned SlopeW = 28 + SlopeExtra;
  localparam int unsigned SliceShift = 16 + SlopeExtra;
  localparam int unsigned OffsetShift = 16 + OffsetFrac - GeoFrac;

  // window sums and gain
  localparam int unsigned CumW = WeightW - 1 + $clog2(WindowTaps);
  localparam logic [WeightW-1:0] WeightMax = 16'd32767;
  localparam logic [GainW-1:0] GainUnity = 16'd16384;

  // per-depth results kept ahead of the slots
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingIdxW = $clog2(RingDepth);

  // directivity cutoff squared
  localparam int unsigned CutW = 32;

  typedef weight_t [WindowTaps-1:0] window_t;
  typedef logic [CumW-1:0] cum_t;
  typedef cum_t [WindowTaps-1:0] cum_table_t;
  typedef logic signed [DirW-1:0] dir_t;
  typedef dir_t [MaxLines-1:0] dir_vec_t;
  typedef logic signed [OffsetW-1:0] offset_t;
  typedef offset_t [MaxLines-1:0] offset_vec_t;
  typedef logic [MaxLines-1:0][LineWeightW-1:0] line_weight_vec_t;

  // scalar part of a prepared event
  typedef struct packed {
    logic [LineCountW-1:0] lines;
    logic dec4;
    logic ch128;
    logic rtb;
    logic [1:0] window;
    logic [DepthCountW-1:0] depth_count;
    logic [GeoW-1:0] start_range;
    logic [GeoW-1:0] surface_range;
    logic [FnumW-1:0] fnum_norm;
    logic [FnumShiftW-1:0] fnum_shift;
    logic [CutW-1:0] cut_squared;
    logic signed [GeoW-1:0] origin_x;
    logic signed [GeoW-1:0] origin_z;
    logic signed [StepW-1:0] step_x;
    logic signed [StepW-1:0] step_z;
  } event_params_t;

  // aperture scale of one depth
  typedef struct packed {
    logic open;
    logic [RecipW-1:0] recip;
    logic [ExpW-1:0] exponent;
  } aperture_t;

  // one lane cycle, broadcast from the front to every slice
  typedef struct packed {
    logic valid;
    logic open;
    logic phase;
    logic [ExpW-1:0] exponent;
    logic signed [PosW-1:0] origin_x;
    logic signed [PosW-1:0] origin_z;
    logic signed [PointW-1:0] point_x;
    logic signed [PointW-1:0] point_z;
    logic signed [SlopeW-1:0] slope_x;
    logic signed [SlopeW-1:0] slope_z;
  } line_word_t;

endpackage
