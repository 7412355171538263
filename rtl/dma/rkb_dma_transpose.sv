`include "rkb_assert.svh"

module rkb_dma_transpose
  import rkb_pkg::*;
  import rkb_dma_pkg::HalfLines;
#(
    parameter  int unsigned Slots = 8,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned BeatW = $clog2(Slots / 2)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  logic                    write_pair_i,
    input  logic                    write_bank_i,
    input  logic     [   SlotW-1:0] write_slot_i,
    input  out_vec_t                write_data_i,
    input  logic                    read_bank_i,
    input  logic     [   LineW-1:0] read_line_i,
    input  logic     [   BeatW-1:0] read_beat_i,
    input  logic     [     SlotW:0] read_count_i,
    output logic     [AxiDataW-1:0] beat_o
);

  localparam int unsigned WordW = AxiDataW / 4;

  typedef out_sample_t [1:0][Slots-1:0] line_store_t;

  line_store_t [MaxLines-1:0] line_sample;

  // one small array per line keeps every store well under a RAM's size
  for (genvar l = 0; l < MaxLines; l++) begin : gen_line
    line_store_t store_q;

    // a packed entry holds the even slot in its lower lines and the odd one above
    if (l < HalfLines) begin : gen_pair
      always_ff @(posedge clk_i) begin
        if (write_i) begin
          store_q[write_bank_i][write_slot_i] <= write_data_i[l];
          if (write_pair_i) begin
            store_q[write_bank_i][write_slot_i|SlotW'(1)] <= write_data_i[l+HalfLines];
          end
        end
      end
    end else begin : gen_single
      always_ff @(posedge clk_i) begin
        if (write_i && !write_pair_i) begin
          store_q[write_bank_i][write_slot_i] <= write_data_i[l];
        end
      end
    end

    assign line_sample[l] = store_q;
  end

  // two samples per beat, I then Q, sign-extended
  always_comb begin
    beat_o = '0;
    for (int s = 0; s < 2; s++) begin
      logic [SlotW:0] slot;
      out_sample_t sample;
      slot   = {read_beat_i, 1'b0} + (SlotW + 1)'(s);
      sample = line_sample[read_line_i][read_bank_i][slot[SlotW-1:0]];
      if (slot < read_count_i) begin
        beat_o[2*s*WordW+:WordW] = {{(WordW - OutW) {sample.i[OutW-1]}}, sample.i};
        beat_o[(2*s+1)*WordW+:WordW] = {{(WordW - OutW) {sample.q[OutW-1]}}, sample.q};
      end
    end
  end

  `RKB_ASSERT_INIT(TransposeSlotsEven, Slots == 2 ** SlotW && Slots >= 2)
  `RKB_ASSERT(TransposeCountRange, read_count_i <= (SlotW + 1)'(Slots))
  `RKB_ASSERT(TransposePairEven, (write_i && write_pair_i) |-> !write_slot_i[0])

endmodule
