package rkb_delay_pkg;

  import rkb_pkg::*;

  // positions and ranges in 1/4096 spu (GeoFrac), wider where sums need it
  localparam int unsigned PosW = GeoW + 1;
  localparam int unsigned DirW = 32;
  localparam int unsigned DirFrac = 30;
  localparam int unsigned PointFrac = 18;
  localparam int unsigned PointW = PosW + PointFrac + 1;

  // transmit distance as lin0 + jh x lin1, LinFrac fraction bits
  localparam int unsigned LinFrac = 28;
  localparam int unsigned LinW = GeoW + 2 + LinFrac;
  localparam int unsigned SlopeW = 50;

  // output sample index in half spu steps, jh = j x dec / 2
  localparam int unsigned JhW = 16;
  localparam int unsigned StepW = 13;

  // line points of the next output samples, one bank per sample
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = $clog2(NumBanks);

  // transmit distance plus lens, and the two-way path sum
  localparam int unsigned DtxW = GeoW + 2;
  localparam int unsigned PathW = DtxW + 1;

  // front to slice, points with FineFrac and transmit distance with DtxFrac more bits
  localparam int unsigned FineFrac = 5;
  localparam int unsigned DtxFrac = FineFrac + 1;
  localparam int unsigned FinePosW = PosW + FineFrac;
  localparam int unsigned FineDtxW = DtxW + DtxFrac;

  // transmit reference and focal zone values with RefFrac more bits
  localparam int unsigned RefFrac = 6;
  localparam int unsigned RefW = GeoW + RefFrac + 2;

  // Preparation quotients and focal zone. The zone ends and their values carry
  // ZoneFrac fraction bits of the geometry unit, and the cross products that
  // divide them 2^-26 spu, because the zone slope (up to 512) multiplies any
  // error in an end's range.
  localparam int unsigned ZoneFrac = RefFrac + 6;
  localparam int unsigned DivQuoW = 54;
  localparam int unsigned QuoW = DivQuoW + 1;
  localparam int unsigned DistW = QuoW + 1;
  localparam int unsigned DiffW = QuoW + 2;
  localparam int unsigned NormTopBit = 39;
  localparam int unsigned NormShiftW = 5;
  localparam int unsigned JhShift = 11;
  localparam int unsigned RangeShift = JhShift + ZoneFrac;
  localparam int unsigned SigmaW = 38;
  localparam int unsigned PlaneW = 60;

  // lens: 2 x LENS_DELAY / 16 x 0.02125 spu = LENS_DELAY x 87.04 / 32768 spu,
  // applied as 4 LENS_DELAY x 22817014 / 2^18 in the fine unit through the converter
  localparam int unsigned LensScale = 22817014;
  localparam int unsigned LensShift = FineFrac - 3;

  typedef struct packed {
    logic signed [PointW-1:0] p0_x;
    logic signed [PointW-1:0] p0_z;
    logic signed [DirW-1:0]   u_x;
    logic signed [DirW-1:0]   u_z;
  } line_geo_t;

  typedef struct packed {
    logic signed [LinW-1:0] lin0;
    logic signed [SlopeW-1:0] lin1;
    logic signed [JhW-1:0] zone_lo;
    logic signed [JhW-1:0] zone_hi;
    logic signed [JhW-1:0] sign_from;
    logic zone;
  } line_tx_t;

  typedef struct packed {
    tx_mode_e mode;
    logic [LineCountW-1:0] lines;
    logic ch128;
    logic dec4;
    logic [DepthCountW-1:0] depth_count;
    logic signed [GeoW-1:0] focus_x;
    logic signed [GeoW-1:0] focus_z;
    logic signed [FineDtxW-1:0] tx_base;
  } event_param_t;

  // preparation steps, each issued for every line unless noted
  localparam int unsigned IdxW = 6;
  localparam int unsigned NumConversions = 9;

  typedef enum logic [4:0] {
    StepIdle,
    StepConvert,
    StepRotate,
    StepPointX,
    StepPointZ,
    StepCrossUW,
    StepDotUW,
    StepNormU,
    StepPlane,
    StepPlaneSlope,
    StepFoot,
    StepWaitRef,
    StepEndSquares,
    StepEndLengths,
    StepCrossA,
    StepCrossB,
    StepAlongA,
    StepAlongB,
    StepAreaA,
    StepAreaB,
    StepLambdaA,
    StepLambdaB,
    StepRangeA,
    StepRangeB,
    StepDistA,
    StepDistB,
    StepZone,
    StepSlope,
    StepLin,
    StepFinal,
    StepDone
  } step_e;

  typedef enum logic [2:0] {
    UnitNone,
    UnitConvert,
    UnitDot,
    UnitDiv,
    UnitRoot,
    UnitAlu
  } unit_e;

  typedef struct packed {
    step_e step;
    logic [IdxW-1:0] index;
  } prep_tag_t;

  // line registers of the preparation passed between its units
  localparam int unsigned PrepCrossW = 46;
  localparam int unsigned EndCrossExtra = 6;
  localparam int unsigned EndCrossW = PrepCrossW + EndCrossExtra;
  localparam int unsigned PrepAreaW = 58;
  localparam int unsigned PrepProjW = 62;
  localparam int unsigned PrepNormW = 36;
  localparam int unsigned PrepNumW = 78;
  localparam int unsigned DivNumW = PrepNumW + ZoneFrac - RefFrac + EndCrossExtra;
  localparam int unsigned EndSquareW = 68;
  localparam int unsigned EndLengthW = EndSquareW / 2;

  // field groups of the shadow parameters, each written through its own line select
  localparam int unsigned ParamGroups = 10;

  typedef line_geo_t [MaxLines-1:0] line_geo_vec_t;
  typedef line_tx_t [MaxLines-1:0] line_tx_vec_t;

endpackage
