`include "rkb_assert.svh"

module rkb_ring_alloc
  import rkb_pkg::*;
#(
    parameter int unsigned RecordBytesW = 15
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [ RingOffsetW-1:0] ring_size_i,
    input  logic [ RingOffsetW-1:0] ring_read_i,
    input  logic                    start_i,
    input  logic [  LineCountW-1:0] lines_i,
    input  logic [RecordBytesW-1:0] record_bytes_i,
    input  logic                    rollback_i,
    input  logic [ RingOffsetW-1:0] rollback_offset_i,
    input  logic [            31:0] rollback_sequence_i,
    input  logic                    rearm_i,
    input  logic [ RingOffsetW-1:0] rearm_offset_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic [  LineCountW-1:0] allocated_o,
    output logic                    full_o,
    output logic [  LineCountW-1:0] full_lines_o,
    output logic [ RingOffsetW-1:0] offset_o,
    output logic [            31:0] sequence_o
);

  localparam int unsigned SumW = RingOffsetW + 2;
  localparam logic signed [SumW-1:0] HeaderBytes = SumW'(RecordHeaderBytes);

  typedef enum logic [1:0] {
    StateIdle,
    StateUsed,
    StateSpace,
    StateLines
  } state_e;

  state_e                         state_q;
  logic        [ RingOffsetW-1:0] offset_q;
  logic        [            31:0] sequence_q;
  logic signed [        SumW-1:0] space_q;
  logic        [  LineCountW-1:0] lines_q;
  logic        [  LineCountW-1:0] index_q;
  logic        [RecordBytesW-1:0] record_bytes_q;
  logic signed [        SumW-1:0] record_less_size_q;
  logic signed [        SumW-1:0] usable_q;
  logic signed [        SumW-1:0] size;
  logic signed [        SumW-1:0] record_bytes;
  logic                           fits;
  logic        [ RingOffsetW-1:0] next_sum;
  logic        [        SumW-1:0] next_wrapped;
  logic        [ RingOffsetW-1:0] next_offset;

  assign size = SumW'(ring_size_i);
  assign record_bytes = SumW'(record_bytes_q);
  assign fits = (space_q >= record_bytes);

  // offset after one record, wrapped at the ring end
  assign next_sum = offset_q + RingOffsetW'(record_bytes_q);
  assign next_wrapped = SumW'(offset_q) + record_less_size_q;
  assign next_offset = next_wrapped[SumW-1] ? next_sum : next_wrapped[RingOffsetW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= StateIdle;
      offset_q           <= '0;
      sequence_q         <= '0;
      space_q            <= '0;
      lines_q            <= '0;
      index_q            <= '0;
      record_bytes_q     <= '0;
      record_less_size_q <= '0;
      usable_q           <= '0;
    end else if (rollback_i) begin
      state_q    <= StateIdle;
      offset_q   <= rollback_offset_i;
      sequence_q <= rollback_sequence_i;
    end else if (rearm_i) begin
      offset_q <= rearm_offset_i;
    end else begin
      case (state_q)
        StateIdle: begin
          if (start_i) begin
            space_q            <= SumW'(offset_q) - SumW'(ring_read_i);
            lines_q            <= lines_i;
            record_bytes_q     <= record_bytes_i;
            record_less_size_q <= SumW'(record_bytes_i) - size;
            usable_q           <= size - HeaderBytes;
            index_q            <= '0;
            state_q            <= StateUsed;
          end
        end

        // used bytes, then the space left below the one-burst guard
        StateUsed: begin
          if (space_q < 0) space_q <= space_q + size;
          state_q <= StateSpace;
        end

        StateSpace: begin
          space_q <= (ring_size_i == '0) ? -HeaderBytes : usable_q - space_q;
          state_q <= StateLines;
        end

        // one line per cycle, in line order
        default: begin
          if (index_q == lines_q || !fits) begin
            state_q <= StateIdle;
          end else begin
            offset_q   <= next_offset;
            sequence_q <= sequence_q + 1'b1;
            space_q    <= space_q - record_bytes;
            index_q    <= index_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign busy_o = (state_q != StateIdle);
  assign done_o = (state_q == StateLines) && (index_q == lines_q || !fits) && !rollback_i;
  assign allocated_o = index_q;
  assign full_o = done_o && !fits && (index_q != lines_q);
  assign full_lines_o = lines_q - index_q;
  assign offset_o = offset_q;
  assign sequence_o = sequence_q;

  `RKB_ASSERT(AllocStartIdle, start_i |-> !busy_o)
  `RKB_ASSERT(AllocRearmIdle, rearm_i |-> !busy_o)

endmodule
