`include "rkb_assert.svh"

module rkb_chan_buffer
  import rkb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        iq_valid_i,
    input  iq_frame_t                   iq_i,
    input  logic       [SampleIdxW-1:0] iq_index_i,
    // only the slot's valid flag and sample index and the tag's valid flag and
    // phase concern the buffer
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t                       slot_i,
    input  delay_vec_t                  delay_i,
    input  lane_tag_t                   tag_i,
    // verilator lint_on UNUSEDSIGNAL
    output tap_set_t   [  NumLanes-1:0] taps_o
);

  localparam int unsigned WriteStages = BufWriteOffset + NumPhases - 1;

  typedef struct packed {
    logic                          valid;
    logic [SampleIdxW-1:0] sample;
  } write_slot_t;

  write_slot_t [ WriteStages:1] write_slot_q;
  write_slot_t                  write_first;
  write_slot_t                  write_second;
  logic                         write;
  logic                         write_phase;
  logic        [ RingAddrW-1:0] write_sample;
  logic        [SampleIdxW-1:0] index_q;

  // sample index of the IQ frame on iq_i, which is held until the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (iq_valid_i) begin
      index_q <= iq_index_i;
    end
  end

  // slot delay to the two write cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
    end else begin
      write_slot_q[1] <= '{valid: slot_i.valid, sample : slot_i.sample};
      for (int s = 2; s <= WriteStages; s++) begin
        write_slot_q[s] <= write_slot_q[s-1];
      end
    end
  end

  assign write_first = write_slot_q[BufWriteOffset];
  assign write_second = write_slot_q[WriteStages];
  assign write = write_first.valid || write_second.valid;
  assign write_phase = !write_first.valid;
  assign write_sample = write_first.valid ? write_first.sample[RingAddrW-1:0]
                                          : write_second.sample[RingAddrW-1:0];

  // lanes, channels k and k + 64
  for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
    rkb_buffer_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .write_i       (write),
        .write_phase_i (write_phase),
        .write_sample_i(write_sample),
        .write_data_i  (write_phase ? iq_i[k+NumLanes] : iq_i[k]),
        .read_i        (tag_i.valid),
        .read_phase_i  (tag_i.phase),
        .read_base_i   (delay_i[k].base),
        .taps_o        (taps_o[k])
    );
  end

  // checks
  `RKB_ASSERT(BufWriteIndex, write_first.valid |-> write_first.sample == index_q)
  `RKB_ASSERT(BufWritesApart, write_first.valid |-> !write_second.valid)
  `RKB_ASSERT(BufNoReadOnWrite, !(write && tag_i.valid))
  `RKB_ASSERT(BufNoIqDuringWrite, write_second.valid |-> !$past(iq_valid_i))

endmodule
