`include "rkb_assert.svh"

module rkb_pattern_check
  import rkb_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  test_pattern_e                         mode_i,
    input  logic                                  restart_i,
    input  logic                                  entry_i,
    input  afe_frame_t                            sample_i,
    output logic          [NumAfeLanes-1:0][15:0] errors_o
);

  localparam int unsigned ErrorW = 16;
  localparam logic [ErrorW-1:0] ErrorMax = '1;

  // ramp and x^14 + x^13 + x^12 + x^2 + 1 Fibonacci LFSR steps
  function automatic adc_t next_sample(test_pattern_e mode, adc_t previous);
    if (mode == PatternPrbs) begin
      return {previous[AdcW-2:0], previous[13] ^ previous[12] ^ previous[11] ^ previous[1]};
    end
    return previous + adc_t'(1);
  endfunction

  test_pattern_e                               mode_q;
  logic                                        mode_change;
  logic                                        checking;
  logic                                        armed_q;
  afe_frame_t                                  previous_q;
  logic          [NumChannels-1:0]             mismatch;
  logic          [NumAfeLanes-1:0]             lane_mismatch;
  logic                                        result_valid_q;
  logic          [NumAfeLanes-1:0]             result_q;
  logic          [NumAfeLanes-1:0][ErrorW-1:0] count_q;

  assign mode_change = (mode_i != mode_q);
  assign checking = (mode_q == PatternRamp) || (mode_q == PatternPrbs);

  // mode tracking
  // Any change of the mode clears the counts and skips the next frame, which
  // only seeds the per-channel history.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= PatternOff;
      armed_q <= 1'b0;
    end else begin
      mode_q <= mode_i;
      if (mode_change || restart_i) begin
        armed_q <= 1'b0;
      end else if (entry_i) begin
        armed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_i) begin
      previous_q <= sample_i;
    end
  end

  // compare at entry
  for (genvar c = 0; c < NumChannels; c++) begin : gen_compare
    assign mismatch[c] = (sample_i[c] != next_sample(mode_q, previous_q[c]));
  end

  for (genvar k = 0; k < NumAfeLanes; k++) begin : gen_lane_mismatch
    assign lane_mismatch[k] = |mismatch[k*ChPerAfeLane+:ChPerAfeLane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      result_valid_q <= entry_i && armed_q && checking && !mode_change && !restart_i;
      result_q       <= lane_mismatch;
    end
  end

  // error counts
  for (genvar k = 0; k < NumAfeLanes; k++) begin : gen_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else if (mode_change) begin
        count_q[k] <= '0;
      end else if (result_valid_q && result_q[k] && count_q[k] != ErrorMax) begin
        count_q[k] <= count_q[k] + ErrorW'(1);
      end
    end
  end

  assign errors_o = count_q;

  // checks
  `RKB_ASSERT(PatternCountClear, $past(mode_change) |-> count_q == '0)
  `RKB_ASSERT_KNOWN(PatternModeKnown, mode_i)

endmodule
