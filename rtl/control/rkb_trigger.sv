`include "rkb_assert.svh"

module rkb_trigger
  import rkb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  trig_source_e        source_i,
    input  logic                trig_i,
    input  logic                soft_i,
    input  logic                timer_run_i,
    input  logic                timer_restart_i,
    input  logic         [31:0] prf_period_i,
    output logic                trigger_early_o,
    output logic                trigger_o
);

  // external pin
  // The synchronizer and the history reset high, so a pin that is already
  // high when reset ends is not taken as an edge.
  logic pin;
  logic pin_last_q;
  logic pin_before_q;
  logic pin_rise;

  rkb_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_trig_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trig_i),
      .q_o   (pin)
  );

  assign pin_rise = pin && !pin_last_q && !pin_before_q;

  // PRF timer
  logic [31:0] timer_count_q;
  logic        timer_hit;

  assign timer_hit = timer_run_i && !timer_restart_i && (prf_period_i != '0)
                  && (timer_count_q == prf_period_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_count_q <= '0;
    end else if (timer_restart_i || !timer_run_i || timer_hit) begin
      timer_count_q <= '0;
    end else begin
      timer_count_q <= timer_count_q + 1'b1;
    end
  end

  // source select
  logic external_q;
  logic soft_q;
  logic timer_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_last_q    <= 1'b1;
      pin_before_q  <= 1'b1;
      external_q    <= 1'b0;
      soft_q        <= 1'b0;
      timer_pulse_q <= 1'b0;
    end else begin
      pin_last_q    <= pin;
      pin_before_q  <= pin_last_q;
      external_q    <= pin_rise;
      soft_q        <= soft_i;
      timer_pulse_q <= timer_hit;
    end
  end

  // A primary decides one cycle ahead, on the unregistered pulse, so that its
  // start message can lead the first pulse by CascadeStartLead cycles.
  always_comb begin
    unique case (source_i)
      TrigExternal: begin
        trigger_early_o = pin_rise;
        trigger_o       = external_q;
      end
      TrigTimer: begin
        trigger_early_o = timer_hit;
        trigger_o       = timer_pulse_q;
      end
      TrigSoftware: begin
        trigger_early_o = soft_i;
        trigger_o       = soft_q;
      end
      default: begin
        trigger_early_o = 1'b0;
        trigger_o       = 1'b0;
      end
    endcase
  end

  `RKB_ASSERT(TriggerPulse, external_q |=> !external_q)
  `RKB_ASSERT(EarlyLeadsTrigger, trigger_o |-> $past(trigger_early_o) || $past(source_i)
                                 != source_i)

endmodule
