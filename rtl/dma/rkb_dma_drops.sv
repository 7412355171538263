`include "rkb_assert.svh"

module rkb_dma_drops
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
#(
    parameter int unsigned DropPendingW = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [DropPendingW-1:0] kill_lines_i,
    input  logic                    whole_drop_i,
    input  logic [  LineCountW-1:0] lines_i,
    input  logic [  LineCountW-1:0] masked_lines_i,
    input  logic                    alloc_full_i,
    input  logic [  LineCountW-1:0] alloc_full_lines_i,
    input  logic                    overflow_i,
    input  logic                    axi_error_i,
    input  logic                    group_invalid_i,
    output count_t                  count_o,
    output irq_src_t                irq_o
);

  localparam int unsigned DropOutW = $bits(count_o.drop);
  localparam logic [DropOutW-1:0] DropOutMax = '1;

  // dropped line count, paid out at most DropOutMax per cycle
  // The lines found dropped are added a cycle later, because their sum depends
  // on the slot input through the kill decision. The masked lines of a firing
  // arrive in the cycle after its first slot and its allocation ends three or
  // more cycles after it, so the two share one adder input.
  logic [DropPendingW-1:0] drop_found;
  logic [DropPendingW-1:0] drop_found_q;
  logic [DropPendingW-1:0] drop_add;
  logic [DropPendingW-1:0] drop_pending_q;
  logic [    DropOutW-1:0] drop_out;
  logic [  LineCountW-1:0] alloc_lines;

  assign alloc_lines = alloc_full_i ? alloc_full_lines_i : masked_lines_i;

  always_comb begin
    drop_found = kill_lines_i;
    if (whole_drop_i) drop_found = drop_found + DropPendingW'(lines_i);
    drop_found = drop_found + DropPendingW'(alloc_lines);
  end

  assign drop_add = drop_found_q;

  assign drop_out = (drop_pending_q > DropPendingW'(DropOutMax)) ? DropOutMax
                                                                 : drop_pending_q[DropOutW-1:0];

  // counters and interrupts
  logic overflow_q;
  logic ring_full_q;
  logic axi_error_q;
  logic group_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_found_q    <= '0;
      drop_pending_q  <= '0;
      overflow_q      <= 1'b0;
      ring_full_q     <= 1'b0;
      axi_error_q     <= 1'b0;
      group_invalid_q <= 1'b0;
    end else begin
      drop_found_q    <= drop_found;
      drop_pending_q  <= drop_pending_q + drop_add - DropPendingW'(drop_out);
      overflow_q      <= overflow_i;
      ring_full_q     <= alloc_full_i;
      axi_error_q     <= axi_error_i;
      group_invalid_q <= group_invalid_i;
    end
  end

  always_comb begin
    count_o = '0;
    count_o.drop = drop_out;
    count_o.overflow = overflow_q;
    irq_o = '0;
    irq_o.drop = ring_full_q;
    irq_o.overflow = overflow_q;
    irq_o.axi_error = axi_error_q;
    irq_o.group_invalid = group_invalid_q;
  end

  `RKB_ASSERT(DmaMaskedBesideFull, alloc_full_i |-> masked_lines_i == '0)
  `RKB_ASSERT(DmaDropPendingBound, drop_pending_q < DropPendingW'(2 ** (DropPendingW - 1)))

endmodule
