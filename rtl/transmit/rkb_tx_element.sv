`include "rkb_assert.svh"

module rkb_tx_element
  import rkb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             abort_i,
    input  pulse_state_e [PatternStates-1:0] pattern_i,
    input  logic         [  PatternStateW:0] length_i,
    input  logic         [              7:0] state_last_i,
    output logic                             pos_o,
    output logic                             neg_o
);

  logic                             active_d;
  logic                             active_q;
  logic         [PatternStateW-1:0] state_d;
  logic         [PatternStateW-1:0] state_q;
  logic         [              7:0] dwell_d;
  logic         [              7:0] dwell_q;
  logic         [  PatternStateW:0] state_next;
  pulse_state_e                     level;

  assign state_next = (PatternStateW + 1)'(state_q) + 1'b1;

  // The pattern stops at its first end marker, whose index is the shared
  // pattern length, so no element looks the marker up itself.
  always_comb begin
    active_d = active_q;
    state_d  = state_q;
    dwell_d  = dwell_q;

    if (abort_i) begin
      active_d = 1'b0;
    end else if (start_i) begin
      active_d = (length_i != '0);
      state_d  = '0;
      dwell_d  = '0;
    end else if (active_q) begin
      if (dwell_q == state_last_i) begin
        dwell_d = '0;
        if (state_q == PatternStateW'(PatternStates - 1)) begin
          active_d = 1'b0;
        end else begin
          state_d  = state_q + 1'b1;
          active_d = (state_next < length_i);
        end
      end else begin
        dwell_d = dwell_q + 1'b1;
      end
    end
  end

  assign level = active_d ? pattern_i[state_d] : PulseZero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      state_q  <= '0;
      dwell_q  <= '0;
      pos_o    <= 1'b0;
      neg_o    <= 1'b0;
    end else begin
      active_q <= active_d;
      state_q  <= state_d;
      dwell_q  <= dwell_d;
      pos_o    <= (level == PulsePositive);
      neg_o    <= (level == PulseNegative);
    end
  end

  `RKB_ASSERT(NeverBothDrives, !(pos_o && neg_o))
  `RKB_ASSERT(StartWhenIdle, start_i |-> !active_q)

endmodule
