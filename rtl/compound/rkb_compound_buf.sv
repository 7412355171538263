`include "rkb_assert.svh"

module rkb_compound_buf
  import rkb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     abort_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic     refused_i,
    // verilator lint_on UNUSEDSIGNAL
    // the vector follows its slot word by one cycle
    input  out_vec_t sum_i,
    input  slot_t    slot_i,
    output out_vec_t out_o,
    output slot_t    slot_o,
    output record_lines_t record_lines_o,
    output count_t   count_o,
    output irq_src_t irq_o
);

  localparam int unsigned SampleBits = $bits(out_sample_t);
  localparam int unsigned VectorBits = $bits(out_vec_t);
  localparam int unsigned AbortHoldW = $clog2(CompoundOutOffset + 1);

  // An abort reaches this stage before any slot that was launched ahead of it,
  // so a first event's last slot counts as aborted if an abort came within one
  // pipeline length before it leaves. The hold counts from the port register.
  localparam logic [AbortHoldW-1:0] AbortHold = AbortHoldW'(CompoundOutOffset);

  localparam logic signed [OutW:0] SampleMax = (OutW + 1)'(2 ** (OutW - 1) - 1);
  localparam logic signed [OutW:0] SampleMin = -(OutW + 1)'(2 ** (OutW - 1));

  function automatic logic signed [OutW-1:0] sat_add(
      logic signed [OutW-1:0] a, logic signed [OutW-1:0] b, output logic saturated);
    logic signed [OutW:0] sum;
    sum = {a[OutW-1], a} + {b[OutW-1], b};
    saturated = (sum > SampleMax) || (sum < SampleMin);
    if (sum > SampleMax) return SampleMax[OutW-1:0];
    if (sum < SampleMin) return SampleMin[OutW-1:0];
    return sum[OutW-1:0];
  endfunction

  // Every input is taken into a flop at the port, because the accumulators
  // are placed away from the die edge and a port path has no time for logic.
  logic     abort_in_q;
  slot_t    slot_in_q;
  out_vec_t sum_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_in_q <= 1'b0;
      slot_in_q  <= '0;
    end else begin
      abort_in_q <= abort_i;
      slot_in_q  <= slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_in_q <= sum_i;
  end

  // input decode
  logic in_beam;
  logic in_first_slot;
  logic in_reads;
  logic in_group_start;
  logic in_last_start;

  assign in_beam = slot_in_q.valid && slot_in_q.beam;
  assign in_first_slot = in_beam && (slot_in_q.depth == '0);
  assign in_reads = in_beam && (slot_in_q.compound inside {CompoundAccumulate, CompoundLast});
  assign in_group_start = in_first_slot && (slot_in_q.compound == CompoundFirst);
  assign in_last_start = in_first_slot && (slot_in_q.compound == CompoundLast);

  // group state
  logic                  group_valid_q;
  logic                  last_active_q;
  logic                  last_drop_q;
  logic [AbortHoldW-1:0] abort_hold_q;
  logic                  group_invalid_q;
  logic                  start_drop;
  logic                  abort_drop;
  logic                  in_drop;
  logic                  first_drained;

  assign start_drop = in_last_start && (!group_valid_q || abort_in_q);
  assign abort_drop = abort_in_q && last_active_q && !last_drop_q && !in_last_start;

  always_comb begin
    in_drop = slot_in_q.drop;
    if (in_beam && slot_in_q.compound == CompoundLast) begin
      in_drop = slot_in_q.drop || (in_first_slot ? start_drop : (last_drop_q || abort_in_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q   <= 1'b0;
      last_active_q   <= 1'b0;
      last_drop_q     <= 1'b0;
      abort_hold_q    <= '0;
      group_invalid_q <= 1'b0;
    end else begin
      group_invalid_q <= start_drop || abort_drop;

      if (abort_in_q) begin
        abort_hold_q <= AbortHold;
      end else if (abort_hold_q != '0) begin
        abort_hold_q <= abort_hold_q - 1'b1;
      end

      // the flag belongs to one group, so a new first event clears it and a
      // last event uses it up
      if (abort_in_q || in_group_start || in_last_start) begin
        group_valid_q <= 1'b0;
      end else if (first_drained) begin
        group_valid_q <= 1'b1;
      end

      if (in_last_start) begin
        last_active_q <= 1'b1;
        last_drop_q   <= start_drop;
      end else begin
        if (in_beam && slot_in_q.last) begin
          last_active_q <= 1'b0;
        end
        if (abort_drop) begin
          last_drop_q <= 1'b1;
        end
      end
    end
  end

  // accumulator read
  logic                  ram_req;
  logic                  ram_we;
  logic     [DepthW-1:0] ram_addr;
  out_vec_t              ram_rdata;
  out_vec_t              acc_vec;

  // slot stages
  slot_t                 slot_mid_q;
  slot_t                 slot_out_q;
  out_vec_t              result_q;
  logic                  saturated_q;
  out_vec_t              result_d;
  logic                  saturated_d;

  assign acc_vec = ram_rdata;

  always_comb begin
    logic [MaxLines-1:0] line_sat_i;
    logic [MaxLines-1:0] line_sat_q;
    result_d = sum_in_q;
    saturated_d = 1'b0;
    line_sat_i = '0;
    line_sat_q = '0;
    if (slot_mid_q.valid && slot_mid_q.beam
        && slot_mid_q.compound inside {CompoundAccumulate, CompoundLast}) begin
      for (int l = 0; l < MaxLines; l++) begin
        result_d[l].i = sat_add(acc_vec[l].i, sum_in_q[l].i, line_sat_i[l]);
        result_d[l].q = sat_add(acc_vec[l].q, sum_in_q[l].q, line_sat_q[l]);
      end
      saturated_d = |{line_sat_i, line_sat_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_mid_q  <= '0;
      slot_out_q  <= '0;
      saturated_q <= 1'b0;
    end else begin
      slot_mid_q      <= slot_in_q;
      slot_mid_q.drop <= in_drop;
      slot_out_q      <= slot_mid_q;
      saturated_q     <= saturated_d;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // accumulator write at the end of the slot
  logic out_beam;
  logic out_writes;
  logic out_records;

  assign out_beam = slot_out_q.valid && slot_out_q.beam;
  assign out_writes = out_beam && (slot_out_q.compound inside {CompoundFirst, CompoundAccumulate});
  assign out_records = slot_out_q.compound inside {CompoundNone, CompoundLast};
  assign first_drained = out_beam && slot_out_q.last && (slot_out_q.compound == CompoundFirst)
                      && (abort_hold_q == '0) && !abort_in_q;

  assign ram_req = in_reads || out_writes;
  assign ram_we = out_writes;
  assign ram_addr = out_writes ? slot_out_q.depth : slot_in_q.depth;

  rkb_ram_sp #(
      .Depth(MaxDepths),
      .Width(VectorBits)
  ) u_accumulators (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(result_q),
      .rdata_o(ram_rdata)
  );

  // outputs
  assign out_o  = out_records ? result_q : '0;
  assign slot_o = slot_out_q;
  assign record_lines_o = '0;

  always_comb begin
    count_o = '0;
    count_o.saturation = saturated_q;
    irq_o = '0;
    irq_o.group_invalid = group_invalid_q;
  end

  `RKB_ASSERT_INIT(CompoundLineBits, VectorBits == MaxLines * SampleBits)
  `RKB_ASSERT_INIT(CompoundStages, CompoundOutOffset == SumSlotOffset + 3)
  `RKB_ASSERT(CompoundPortConflict, !(in_reads && out_writes))
  `RKB_ASSERT(CompoundSlotKnown, !$isunknown(slot_i.valid))
  `RKB_ASSERT(CompoundBeamKnown, slot_i.valid |-> !$isunknown({slot_i.beam, slot_i.compound,
                                                               slot_i.depth, slot_i.last}))
  `RKB_ASSERT(CompoundOutputKnown, out_beam |-> !$isunknown(out_o))

endmodule
