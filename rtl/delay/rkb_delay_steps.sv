`include "rkb_assert.svh"

module rkb_delay_steps
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  prepare_i,
    input logic [LineCountW-1:0] lines_i,
    input logic                  focused_i,
    input logic                  ref_ready_i,

    // one retire flag per unit
    input logic [4:0] retire_i,

    output step_e            step_o,
    output logic  [IdxW-1:0] index_o,
    output unit_e            unit_o,
    output logic             go_o,
    output logic             issue_o,
    output logic             prep_done_o
);

  step_e step_q;
  logic [IdxW-1:0] index_q;
  logic [IdxW-1:0] count;
  logic barrier;
  unit_e unit;
  logic hold;
  logic go;
  logic issue;
  logic last_issue;
  logic [IdxW:0] in_flight_q;
  logic [2:0] retire_count;

  always_comb begin
    count = IdxW'(lines_i);
    barrier = 1'b1;
    unit = UnitDot;
    case (step_q)
      StepConvert: begin
        count = IdxW'(NumConversions);
        unit  = UnitConvert;
      end
      StepRotate: count = IdxW'({lines_i, 1'b0});
      StepPointZ, StepCrossUW, StepDotUW, StepNormU, StepPlaneSlope: barrier = 1'b0;
      StepFoot: unit = UnitDiv;
      StepEndSquares: count = IdxW'(2);
      StepEndLengths: begin
        count = IdxW'(2);
        unit  = UnitRoot;
      end
      StepCrossB, StepAlongA, StepAlongB, StepAreaA, StepAreaB, StepLambdaA, StepLambdaB:
      barrier = 1'b0;
      StepRangeA: unit = UnitDiv;
      StepRangeB, StepDistA, StepDistB: begin
        unit = UnitDiv;
        barrier = 1'b0;
      end
      StepZone: unit = UnitAlu;
      StepSlope: unit = UnitDiv;
      StepFinal: unit = UnitAlu;
      StepIdle, StepWaitRef, StepDone: begin
        count = '0;
        unit  = UnitNone;
      end
      default: ;
    endcase
  end

  // a step with a barrier waits for every earlier result before its first
  // issue, and each rotation waits for the line before it
  assign hold = (step_q == StepRotate) ? !index_q[0] : (barrier && index_q == '0);
  assign go = (unit != UnitNone) && (!hold || in_flight_q == '0);
  assign issue = go && !(step_q == StepRotate && index_q < IdxW'(2));

  assign last_issue = index_q == count - IdxW'(1);

  function automatic step_e next_step(step_e step, logic focused_event);
    case (step)
      StepConvert: return StepRotate;
      StepRotate: return StepPointX;
      StepPointX: return StepPointZ;
      StepPointZ: return StepCrossUW;
      StepCrossUW: return StepDotUW;
      StepDotUW: return StepNormU;
      StepNormU: return StepPlane;
      StepPlane: return StepPlaneSlope;
      StepPlaneSlope: return StepFoot;
      StepFoot: return StepWaitRef;
      StepWaitRef: return focused_event ? StepEndSquares : StepFinal;
      StepEndSquares: return StepEndLengths;
      StepEndLengths: return StepCrossA;
      StepCrossA: return StepCrossB;
      StepCrossB: return StepAlongA;
      StepAlongA: return StepAlongB;
      StepAlongB: return StepAreaA;
      StepAreaA: return StepAreaB;
      StepAreaB: return StepLambdaA;
      StepLambdaA: return StepLambdaB;
      StepLambdaB: return StepRangeA;
      StepRangeA: return StepRangeB;
      StepRangeB: return StepDistA;
      StepDistA: return StepDistB;
      StepDistB: return StepZone;
      StepZone: return StepSlope;
      StepSlope: return StepLin;
      StepLin: return StepFinal;
      StepFinal: return StepDone;
      default: return StepIdle;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
      index_q <= '0;
      prep_done_o <= 1'b0;
    end else if (prepare_i) begin
      step_q <= StepConvert;
      index_q <= '0;
      prep_done_o <= 1'b0;
    end else begin
      case (step_q)
        StepIdle: ;
        StepWaitRef: begin
          if (ref_ready_i && in_flight_q == '0) begin
            step_q <= next_step(step_q, focused_i);
          end
        end
        StepDone: begin
          if (in_flight_q == '0) begin
            prep_done_o <= 1'b1;
            step_q <= StepIdle;
          end
        end
        default: begin
          if (go) begin
            index_q <= index_q + IdxW'(1);
            if (last_issue) begin
              index_q <= '0;
              step_q  <= next_step(step_q, focused_i);
            end
          end
        end
      endcase
    end
  end

  // operations in flight
  assign retire_count = 3'(retire_i[0]) + 3'(retire_i[1]) + 3'(retire_i[2]) + 3'(retire_i[3])
                      + 3'(retire_i[4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (prepare_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (IdxW + 1)'(issue) - (IdxW + 1)'(retire_count);
    end
  end

  assign step_o  = step_q;
  assign index_o = index_q;
  assign unit_o  = unit;
  assign go_o    = go;
  assign issue_o = issue;

  `RKB_ASSERT(PrepOneOpRetires, retire_count <= 3'd1)
  `RKB_ASSERT(PrepNoUnderflow, !(in_flight_q == '0 && retire_count != '0))
  `RKB_ASSERT(PrepareWhenDrained, prepare_i |-> (step_q == StepIdle) && (in_flight_q == '0))
  `RKB_ASSERT_KNOWN(StepKnown, step_q)

endmodule
