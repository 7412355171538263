`include "rkb_assert.svh"

module rkb_dma_fill
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic     [       DescW:0]                  head_i,
    input  logic     [   NumDesc-1:0]                  desc_killed_i,
    input  logic     [   NumDesc-1:0]                  desc_alloc_done_i,
    input  logic     [   NumDesc-1:0][ LineCountW-1:0] desc_allocated_i,
    input  logic     [   NumDesc-1:0][DepthCountW-1:0] desc_entries_i,
    input  logic     [   NumDesc-1:0][DepthCountW-1:0] desc_count_i,
    input  logic     [   NumDesc-1:0]                  desc_pack_i,
    output logic     [       DescW:0]                  fill_ptr_o,
    input  logic     [FifoCountW-1:0]                  fifo_count_i,
    input  out_vec_t                                   fifo_rdata_i,
    output logic                                       fifo_read_o,
    output logic                                       land_valid_o,
    output desc_t                                      land_desc_o,
    output logic     [           1:0]                  bank_full_o,
    output desc_t    [           1:0]                  bank_desc_o,
    output logic     [           1:0]                  bank_first_o,
    output logic     [           1:0]                  bank_last_o,
    input  logic                                       drain_release_i,
    input  logic                                       drain_bank_i,
    input  logic     [     LineW-1:0]                  read_line_i,
    input  logic     [     BeatW-1:0]                  read_beat_i,
    output logic     [  AxiDataW-1:0]                  beat_o
);

  // fill: FIFO entries of one firing into the transpose banks, eight at a time
  desc_t                            fill_desc;
  logic                             fill_desc_valid;
  logic                             fill_desc_ready;
  logic                             fill_discard;
  logic                             fill_pack;
  logic  [DepthCountW-1:0]          fill_total;
  logic  [DepthCountW-1:0]          fill_remaining;
  logic  [DepthCountW-1:0]          fill_slots_left;
  logic  [        SlotW:0]          fill_step;
  logic  [        DescW:0]          fill_ptr_q;
  logic  [DepthCountW-1:0]          fill_consumed_q;
  logic                             filling_q;
  logic  [        SlotW:0]          fill_target_q;
  logic  [      SlotW-1:0]          fill_slot_q;
  logic                             fill_bank_q;
  logic                             fill_first_q;
  logic                             fill_last_q;
  logic                             fill_start;
  logic                             fill_advance;
  logic                             fill_pop;

  // landing of the read one cycle later
  logic                             land_valid_q;
  logic                             land_bank_q;
  logic  [      SlotW-1:0]          land_slot_q;
  logic                             land_done_q;
  desc_t                            land_desc_q;
  logic  [        SlotW:0]          land_target_q;
  logic                             land_first_q;
  logic                             land_last_q;
  logic                             land_pair_q;

  // banks
  logic  [            1:0]          bank_full_q;
  desc_t [            1:0]          bank_desc_q;
  logic  [            1:0][SlotW:0] bank_count_q;
  logic  [            1:0]          bank_first_q;
  logic  [            1:0]          bank_last_q;

  assign fill_desc = fill_ptr_q[DescW-1:0];
  assign fill_desc_valid = (fill_ptr_q != head_i);
  assign fill_desc_ready = fill_desc_valid
                        && (desc_killed_i[fill_desc] || desc_alloc_done_i[fill_desc]);
  assign fill_discard = desc_killed_i[fill_desc] || (desc_allocated_i[fill_desc] == '0);
  // entries of the firing, and its slots not yet read
  assign fill_pack = desc_pack_i[fill_desc];

  always_comb begin
    fill_total = desc_count_i[fill_desc];
    fill_slots_left = desc_count_i[fill_desc] - fill_consumed_q;
    fill_step = (SlotW + 1)'(1);
    if (fill_pack) begin
      fill_total = (desc_count_i[fill_desc] + 1'b1) >> 1;
      fill_slots_left = desc_count_i[fill_desc] - (fill_consumed_q << 1);
      fill_step = (SlotW + 1)'(2);
    end
    if (desc_killed_i[fill_desc]) fill_total = desc_entries_i[fill_desc];
  end
  assign fill_remaining = fill_total - fill_consumed_q;

  always_comb begin
    fill_start = 1'b0;
    fill_advance = 1'b0;
    fill_pop = 1'b0;
    if (filling_q) begin
      fill_pop = !desc_killed_i[fill_desc] && (fifo_count_i != '0);
    end else if (fill_desc_ready) begin
      if (fill_remaining == '0) begin
        fill_advance = 1'b1;
      end else if (fill_discard) begin
        fill_pop = (fifo_count_i != '0);
      end else if (!bank_full_q[fill_bank_q]) begin
        fill_start = 1'b1;
      end
    end
  end

  assign fifo_read_o = fill_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q      <= '0;
      fill_consumed_q <= '0;
      filling_q       <= 1'b0;
      fill_target_q   <= '0;
      fill_slot_q     <= '0;
      fill_bank_q     <= 1'b0;
      fill_first_q    <= 1'b0;
      fill_last_q     <= 1'b0;
      land_valid_q    <= 1'b0;
      land_bank_q     <= 1'b0;
      land_slot_q     <= '0;
      land_done_q     <= 1'b0;
      land_desc_q     <= '0;
      land_target_q   <= '0;
      land_first_q    <= 1'b0;
      land_last_q     <= 1'b0;
      land_pair_q     <= 1'b0;
    end else begin
      land_valid_q <= fill_pop && filling_q;
      land_done_q  <= 1'b0;
      if (fill_pop) fill_consumed_q <= fill_consumed_q + 1'b1;

      if (fill_advance) begin
        fill_ptr_q      <= fill_ptr_q + 1'b1;
        fill_consumed_q <= '0;
      end

      if (fill_start) begin
        filling_q <= 1'b1;
        fill_slot_q <= '0;
        fill_first_q <= (fill_consumed_q == '0);
        fill_last_q <= (fill_slots_left <= DepthCountW'(SlotsPerBurst));
        fill_target_q <= (fill_slots_left < DepthCountW'(SlotsPerBurst))
                       ? fill_slots_left[SlotW:0] : (SlotW + 1)'(SlotsPerBurst);
      end

      // a killed firing leaves its bank half filled and unused
      if (filling_q && desc_killed_i[fill_desc]) begin
        filling_q <= 1'b0;
      end else if (fill_pop && filling_q) begin
        land_bank_q   <= fill_bank_q;
        land_slot_q   <= fill_slot_q;
        land_desc_q   <= fill_desc;
        land_target_q <= fill_target_q;
        land_first_q  <= fill_first_q;
        land_last_q   <= fill_last_q;
        land_pair_q   <= fill_pack;
        fill_slot_q   <= fill_slot_q + SlotW'(fill_step);
        if ((SlotW + 1)'(fill_slot_q) + fill_step >= fill_target_q) begin
          filling_q   <= 1'b0;
          land_done_q <= 1'b1;
          fill_bank_q <= !fill_bank_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_full_q  <= '0;
      bank_desc_q  <= '0;
      bank_count_q <= '0;
      bank_first_q <= '0;
      bank_last_q  <= '0;
    end else begin
      if (drain_release_i) bank_full_q[drain_bank_i] <= 1'b0;
      if (land_valid_q && land_done_q) begin
        bank_full_q[land_bank_q]  <= 1'b1;
        bank_desc_q[land_bank_q]  <= land_desc_q;
        bank_count_q[land_bank_q] <= land_target_q;
        bank_first_q[land_bank_q] <= land_first_q;
        bank_last_q[land_bank_q]  <= land_last_q;
      end
    end
  end

  rkb_dma_transpose #(
      .Slots(SlotsPerBurst)
  ) u_transpose (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (land_valid_q),
      .write_pair_i(land_pair_q),
      .write_bank_i(land_bank_q),
      .write_slot_i(land_slot_q),
      .write_data_i(fifo_rdata_i),
      .read_bank_i (drain_bank_i),
      .read_line_i (read_line_i),
      .read_beat_i (read_beat_i),
      .read_count_i(bank_count_q[drain_bank_i]),
      .beat_o      (beat_o)
  );

  assign fill_ptr_o   = fill_ptr_q;
  assign land_valid_o = land_valid_q;
  assign land_desc_o  = land_desc_q;
  assign bank_full_o  = bank_full_q;
  assign bank_desc_o  = bank_desc_q;
  assign bank_first_o = bank_first_q;
  assign bank_last_o  = bank_last_q;

  `RKB_ASSERT(FillPopHasData, fill_pop |-> (fifo_count_i != '0))
  `RKB_ASSERT(FillBankFree, fill_start |-> !bank_full_q[fill_bank_q])
  `RKB_ASSERT(FillLandFreeBank, (land_valid_q && land_done_q) |-> !bank_full_q[land_bank_q])

endmodule
