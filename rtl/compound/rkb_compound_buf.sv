`include "rkb_assert.svh"

module rkb_compound_buf
  import rkb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          abort_i,
    input  logic          refused_i,
    // the vector follows its slot word by one cycle
    input  out_vec_t      sum_i,
    input  slot_t         slot_i,
    output out_vec_t      out_o,
    output slot_t         slot_o,
    output record_lines_t record_lines_o,
    output count_t        count_o,
    output irq_src_t      irq_o
);

  localparam int unsigned SampleBits = $bits(out_sample_t);
  localparam int unsigned VectorBits = $bits(out_vec_t);

  localparam logic signed [OutW:0] SampleMax = (OutW + 1)'(2 ** (OutW - 1) - 1);
  localparam logic signed [OutW:0] SampleMin = -(OutW + 1)'(2 ** (OutW - 1));

  typedef logic [MaxLines-1:0] line_mask_t;

  function automatic logic signed [OutW-1:0] sat_add(
      logic signed [OutW-1:0] a, logic signed [OutW-1:0] b, output logic saturated);
    logic signed [OutW:0] sum;
    sum = {a[OutW-1], a} + {b[OutW-1], b};
    saturated = (sum > SampleMax) || (sum < SampleMin);
    if (sum > SampleMax) return SampleMax[OutW-1:0];
    if (sum < SampleMin) return SampleMin[OutW-1:0];
    return sum[OutW-1:0];
  endfunction

  // line l of an event sits in slot (base + l) mod MaxLines
  function automatic out_vec_t slots_to_lines(out_vec_t word, logic [LineW-1:0] base);
    out_vec_t lines;
    for (int l = 0; l < MaxLines; l++) begin
      lines[l] = word[LineW'(LineW'(l) + base)];
    end
    return lines;
  endfunction

  function automatic out_vec_t lines_to_slots(out_vec_t lines, logic [LineW-1:0] base);
    out_vec_t word;
    for (int s = 0; s < MaxLines; s++) begin
      word[s] = lines[LineW'(LineW'(s) - base)];
    end
    return word;
  endfunction

  function automatic line_mask_t mask_to_lines(line_mask_t slots, logic [LineW-1:0] base);
    line_mask_t lines;
    for (int l = 0; l < MaxLines; l++) begin
      lines[l] = slots[LineW'(LineW'(l) + base)];
    end
    return lines;
  endfunction

  // Every input is taken into a flop at the port, because the accumulators
  // are placed away from the die edge and a port path has no time for logic.
  logic     abort_in_q;
  logic     refused_in_q;
  slot_t    slot_in_q;
  out_vec_t sum_in_q;

  // later slot stages
  slot_t            slot_mid_q;
  slot_t            slot_out_q;
  logic [LineW-1:0] out_base;

  assign out_base = slot_out_q.rtb ? slot_out_q.slot_base : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_in_q   <= 1'b0;
      refused_in_q <= 1'b0;
      slot_in_q    <= '0;
    end else begin
      abort_in_q   <= abort_i;
      refused_in_q <= refused_i;
      slot_in_q    <= slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_in_q <= sum_i;
  end

  // input decode
  logic in_beam;
  logic in_first_slot;
  logic in_reads;

  logic [LineW-1:0] in_base;

  assign in_beam = slot_in_q.valid && slot_in_q.beam;
  assign in_base = slot_in_q.rtb ? slot_in_q.slot_base : '0;
  assign in_first_slot = in_beam && (slot_in_q.depth == '0);
  assign in_reads = in_beam && (slot_in_q.compound inside {CompoundAccumulate, CompoundLast});

  // line roles
  line_mask_t in_covered;
  line_mask_t in_earlier;
  line_mask_t in_later;
  line_mask_t in_prefix;
  line_mask_t in_last_lines;
  line_mask_t in_first_lines;

  rkb_line_roles #(
      .Lines(MaxLines),
      .StepW(LineStepW)
  ) u_line_roles (
      .rtb_i     (slot_in_q.rtb),
      .compound_i(slot_in_q.compound),
      .lines_i   (slot_in_q.lines),
      .step_i    (slot_in_q.rtb ? slot_in_q.line_step : '0),
      .covered_o (in_covered),
      .earlier_o (in_earlier),
      .later_o   (in_later),
      .prefix_o  (in_prefix)
  );

  assign in_last_lines = in_covered & in_earlier & ~in_later;
  assign in_first_lines = in_covered & in_later & ~in_earlier;

  // An abort reaches this stage before any slot that was launched ahead of it,
  // so a drain within one pipeline length after an abort or a refused start
  // sets no bit. The hold counts from the port register.
  logic       bits_clear;
  logic       out_beam;
  logic       out_drain;
  line_mask_t out_first_lines;
  line_mask_t start_keep;
  line_mask_t slot_valid;

  assign bits_clear = abort_in_q || refused_in_q;

  rkb_slot_valid #(
      .Slots(MaxLines),
      .Hold (CompoundOutOffset)
  ) u_slot_valid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (bits_clear),
      .start_i      (in_first_slot),
      .start_group_i(slot_in_q.compound == CompoundFirst),
      .start_base_i (in_base),
      .start_last_i (in_last_lines),
      .start_keep_o (start_keep),
      .drain_i      (out_drain),
      .drain_base_i (out_base),
      .drain_first_i(out_first_lines),
      .valid_o      (slot_valid)
  );

  // record lines of the firing, taken at its first slot
  line_mask_t    start_dropped;
  record_lines_t start_record;
  record_lines_t record_mid_q;
  record_lines_t record_out_q;

  assign start_dropped = in_prefix & in_last_lines & ~start_keep;
  assign start_record.prefix = in_prefix;
  assign start_record.keep = in_prefix & ~start_dropped;
  assign start_record.earlier = in_earlier & in_covered;

  // firing state
  logic in_last_records;
  logic last_active_q;
  logic last_drop_q;
  logic last_invalid_q;
  logic group_invalid_q;
  logic start_drop;
  logic start_invalid;
  logic abort_drop;
  logic in_drop;

  assign in_last_records = in_beam && ((in_prefix & in_last_lines) != '0);
  assign start_drop = in_first_slot && (in_prefix != '0) && (start_record.keep == '0);
  assign start_invalid = in_first_slot && (start_dropped != '0);
  assign abort_drop = abort_in_q && last_active_q && !last_invalid_q
                   && !(in_first_slot && in_last_records);

  always_comb begin
    in_drop = slot_in_q.drop;
    if (in_last_records) begin
      in_drop = slot_in_q.drop
             || (in_first_slot ? start_drop : (last_drop_q || (abort_in_q && last_active_q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_active_q   <= 1'b0;
      last_drop_q     <= 1'b0;
      last_invalid_q  <= 1'b0;
      group_invalid_q <= 1'b0;
      record_mid_q    <= '0;
      record_out_q    <= '0;
    end else begin
      group_invalid_q <= start_invalid || abort_drop;

      if (in_first_slot && in_last_records) begin
        last_active_q  <= (start_record.keep & in_last_lines) != '0;
        last_drop_q    <= start_drop;
        last_invalid_q <= start_invalid;
      end else begin
        if (in_beam && slot_in_q.last) begin
          last_active_q <= 1'b0;
        end
        if (abort_in_q && last_active_q) begin
          last_drop_q <= 1'b1;
        end
        if (abort_drop) begin
          last_invalid_q <= 1'b1;
        end
      end

      if (in_first_slot) begin
        record_mid_q <= start_record;
      end
      record_out_q <= record_mid_q;
    end
  end

  // accumulator read
  logic                  ram_req;
  logic                  ram_we;
  logic     [DepthW-1:0] ram_addr;
  out_vec_t              ram_rdata;
  out_vec_t              acc_vec;

  // slot stages
  line_mask_t            covered_mid_q;
  line_mask_t            earlier_mid_q;
  line_mask_t            prefix_mid_q;
  line_mask_t            first_mid_q;
  line_mask_t            prefix_out_q;
  line_mask_t            first_out_q;
  out_vec_t              result_q;
  logic                  saturated_q;
  out_vec_t              result_d;
  logic                  saturated_d;
  logic                  mid_beam;
  logic                  mid_reads;
  logic     [ LineW-1:0] mid_base;

  // the read word turns into line order on its way to the adders
  assign acc_vec = slots_to_lines(ram_rdata, mid_base);

  assign mid_base = slot_mid_q.rtb ? slot_mid_q.slot_base : '0;
  assign mid_beam = slot_mid_q.valid && slot_mid_q.beam;
  assign mid_reads = mid_beam && (slot_mid_q.compound inside {CompoundAccumulate, CompoundLast});

  always_comb begin
    logic [MaxLines-1:0] line_sat_i;
    logic [MaxLines-1:0] line_sat_q;
    result_d = sum_in_q;
    line_sat_i = '0;
    line_sat_q = '0;
    if (mid_beam) begin
      for (int l = 0; l < MaxLines; l++) begin
        if (covered_mid_q[l] && earlier_mid_q[l]) begin
          result_d[l].i = sat_add(acc_vec[l].i, sum_in_q[l].i, line_sat_i[l]);
          result_d[l].q = sat_add(acc_vec[l].q, sum_in_q[l].q, line_sat_q[l]);
        end else if (!covered_mid_q[l]) begin
          result_d[l] = mid_reads ? acc_vec[l] : '0;
        end
      end
    end
    saturated_d = |{line_sat_i, line_sat_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_mid_q    <= '0;
      slot_out_q    <= '0;
      covered_mid_q <= '0;
      earlier_mid_q <= '0;
      prefix_mid_q  <= '0;
      first_mid_q   <= '0;
      prefix_out_q  <= '0;
      first_out_q   <= '0;
      saturated_q   <= 1'b0;
    end else begin
      slot_mid_q      <= slot_in_q;
      slot_mid_q.drop <= in_drop;
      slot_out_q      <= slot_mid_q;
      covered_mid_q   <= in_covered;
      earlier_mid_q   <= in_earlier;
      prefix_mid_q    <= in_prefix;
      first_mid_q     <= in_first_lines;
      prefix_out_q    <= prefix_mid_q;
      first_out_q     <= first_mid_q;
      saturated_q     <= saturated_d;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // accumulator write, one cycle after the slot leaves
  logic       out_writes;
  logic       out_records;
  logic       wb_write_q;
  logic [DepthW-1:0] wb_depth_q;
  out_vec_t   wb_word_q;

  assign out_beam = slot_out_q.valid && slot_out_q.beam;
  assign out_writes = out_beam && (slot_out_q.compound inside {CompoundFirst, CompoundAccumulate});
  assign out_records = slot_out_q.compound inside {CompoundNone, CompoundLast};
  assign out_drain = out_beam && slot_out_q.last;
  assign out_first_lines = first_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_write_q <= 1'b0;
      wb_depth_q <= '0;
    end else begin
      wb_write_q <= out_writes;
      wb_depth_q <= slot_out_q.depth;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_word_q <= lines_to_slots(result_q, out_base);
  end

  assign ram_req = in_reads || wb_write_q;
  assign ram_we = wb_write_q;
  assign ram_addr = wb_write_q ? wb_depth_q : slot_in_q.depth;

  rkb_ram_sp #(
      .Depth(MaxDepths),
      .Width(VectorBits)
  ) u_accumulators (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wb_word_q),
      .rdata_o(ram_rdata)
  );

  // outputs
  line_mask_t out_lines;

  assign out_lines = slot_out_q.rtb ? prefix_out_q : {MaxLines{out_records}};

  always_comb begin
    for (int l = 0; l < MaxLines; l++) begin
      out_o[l] = out_lines[l] ? result_q[l] : '0;
    end
  end

  assign slot_o = slot_out_q;
  assign record_lines_o = record_out_q;

  always_comb begin
    count_o = '0;
    count_o.saturation = saturated_q;
    irq_o = '0;
    irq_o.group_invalid = group_invalid_q;
  end

  `RKB_ASSERT_INIT(CompoundLineBits, VectorBits == MaxLines * SampleBits)
  `RKB_ASSERT_INIT(CompoundStages, CompoundOutOffset == SumSlotOffset + 3)
  `RKB_ASSERT(CompoundPortConflict, !(in_reads && wb_write_q))
  `RKB_ASSERT(CompoundSlotKnown, !$isunknown(slot_i.valid))
  `RKB_ASSERT(CompoundBeamKnown, slot_i.valid |-> !$isunknown({slot_i.beam, slot_i.compound,
                                                               slot_i.depth, slot_i.last}))
  `RKB_ASSERT(CompoundOutputKnown, out_beam |-> !$isunknown(out_o))
  `RKB_ASSERT(CompoundRolesCovered, ((in_earlier | in_later) & ~in_covered) == '0)
  `RKB_ASSERT(CompoundPrefixCovered, (in_prefix & ~(in_covered & ~in_later)) == '0)
  `RKB_ASSERT(CompoundLastInPrefix, slot_in_q.rtb |-> (in_last_lines & ~in_prefix) == '0)
  `RKB_ASSERT(CompoundKeepPrefix, (record_lines_o.keep & ~record_lines_o.prefix) == '0)
  `RKB_ASSERT(CompoundKeptLastValid,
              in_first_slot |-> (start_record.keep & in_last_lines
                                 & ~mask_to_lines(slot_valid, in_base)) == '0)
  `RKB_ASSERT(CompoundSlotOnce, in_beam |=> !in_beam)
  `RKB_ASSERT(CompoundReadAtSlot, (ram_req && !ram_we) |-> in_reads)
  `RKB_ASSERT(CompoundWriteAfterSlot, ram_we |-> $past(out_writes))
  `RKB_ASSERT(CompoundStartNotDrain, !(in_first_slot && out_drain))

endmodule
