`include "rkb_assert.svh"

module rkb_formal_ring_alloc
  import rkb_pkg::*;
#(
    parameter int unsigned RecordBytesW = 9,
    parameter int unsigned SizeW = 15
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

  localparam int unsigned BurstBytes = 64;
  localparam int unsigned AlignW = $clog2(BurstBytes);
  localparam int unsigned PageW = 12;

  rkb_ring_alloc #(
      .RecordBytesW(RecordBytesW)
  ) u_alloc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_size_i        (ring_size_i),
      .ring_read_i        (ring_read_i),
      .start_i            (start_i),
      .lines_i            (lines_i),
      .record_bytes_i     (record_bytes_i),
      .rollback_i         (rollback_i),
      .rollback_offset_i  (rollback_offset_i),
      .rollback_sequence_i(rollback_sequence_i),
      .rearm_i            (rearm_i),
      .rearm_offset_i     (rearm_offset_i),
      .busy_o             (busy_o),
      .done_o             (done_o),
      .allocated_o        (allocated_o),
      .full_o             (full_o),
      .full_lines_o       (full_lines_o),
      .offset_o           (offset_o),
      .sequence_o         (sequence_o)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalAllocStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalAllocStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // offsets inside the ring and 64-byte aligned
  function automatic logic in_ring(logic [RingOffsetW-1:0] offset);
    return offset[AlignW-1:0] == '0 && (ring_size_i == '0 ? offset == '0 : offset < ring_size_i);
  endfunction

  FormalAllocSize :
  assume property (@(posedge clk_i)
      ring_size_i[PageW-1:0] == '0 && ring_size_i[RingOffsetW-1:SizeW] == '0);

  // A new size is written only while the DMA is drained, and it reaches the
  // allocator in the cycle after the restart that sets the offset to zero.
  logic                   past_restart_q;
  logic [RingOffsetW-1:0] past_size_q;

  always_ff @(posedge clk_i) begin
    past_restart_q <= rearm_i && rearm_offset_i == '0 && !rollback_i;
    past_size_q    <= ring_size_i;
  end

  FormalAllocSizeRestart :
  assume property (@(posedge clk_i) !started_q || ring_size_i == past_size_q || past_restart_q);
  FormalAllocRead :
  assume property (@(posedge clk_i) in_ring(ring_read_i));
  FormalAllocRollbackOffset :
  assume property (@(posedge clk_i) !rollback_i || in_ring(rollback_offset_i));
  FormalAllocRearmOffset :
  assume property (@(posedge clk_i) !rearm_i || (in_ring(rearm_offset_i) && !busy_o));
  FormalAllocStartIdle :
  assume property (@(posedge clk_i) !start_i || !busy_o);
  FormalAllocRecord :
  assume property (@(posedge clk_i) record_bytes_i[AlignW-1:0] == '0 && record_bytes_i != '0);
  FormalAllocLines :
  assume property (@(posedge clk_i) lines_i <= LineCountW'(MaxLines));

  // firing state captured when the allocator takes a start
  logic accept;
  logic [RingOffsetW-1:0] read_q;
  logic [RingOffsetW-1:0] record_bytes_q;
  logic [LineCountW-1:0] lines_q;
  logic [31:0] sequence_base_q;

  assign accept = start_i && !busy_o && !rollback_i && !rearm_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q          <= '0;
      record_bytes_q  <= '0;
      lines_q         <= '0;
      sequence_base_q <= '0;
    end else if (accept) begin
      read_q          <= ring_read_i;
      record_bytes_q  <= RingOffsetW'(record_bytes_i);
      lines_q         <= lines_i;
      sequence_base_q <= sequence_o;
    end
  end

  // previous cycle
  logic past_valid_q;
  logic past_hold_q;
  logic [RingOffsetW-1:0] past_offset_q;
  logic [31:0] past_sequence_q;
  logic [LineCountW-1:0] past_allocated_q;
  logic past_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q     <= 1'b0;
      past_hold_q      <= 1'b0;
      past_offset_q    <= '0;
      past_sequence_q  <= '0;
      past_allocated_q <= '0;
      past_busy_q      <= 1'b0;
    end else begin
      past_valid_q     <= 1'b1;
      past_hold_q      <= rollback_i || rearm_i;
      past_offset_q    <= offset_o;
      past_sequence_q  <= sequence_o;
      past_allocated_q <= allocated_o;
      past_busy_q      <= busy_o;
    end
  end

  // bytes in use from the read offset, and the offset after one record
  function automatic logic [RingOffsetW-1:0] used(logic [RingOffsetW-1:0] offset);
    return offset >= read_q ? offset - read_q : offset + ring_size_i - read_q;
  endfunction

  logic allocation;
  logic [RingOffsetW-1:0] past_end;
  logic [RingOffsetW-1:0] past_next;

  assign allocation = past_valid_q && !past_hold_q && past_busy_q
      && allocated_o == past_allocated_q + 1'b1;
  assign past_end = past_offset_q + record_bytes_q;
  assign past_next = past_end >= ring_size_i ? past_end - ring_size_i : past_end;

  // properties
  FormalAllocInRing :
  assert property (@(posedge clk_i) !rst_ni || in_ring(offset_o));
  FormalAllocFits :
  assert property (@(posedge clk_i) !rst_ni || !allocation || used(
      past_offset_q
  ) + record_bytes_q <= ring_size_i - RingOffsetW'(RecordHeaderBytes));
  FormalAllocOffsetStep :
  assert property (@(posedge clk_i) !rst_ni || !allocation || offset_o == past_next);
  FormalAllocOffsetHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || past_hold_q || allocation || offset_o == past_offset_q);
  FormalAllocSequenceStep :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || past_hold_q
      || sequence_o == past_sequence_q + (allocation ? 32'd1 : 32'd0));
  FormalAllocSequenceBase :
  assert property (@(posedge clk_i)
      !rst_ni || !busy_o || sequence_o == sequence_base_q + 32'(allocated_o));
  FormalAllocDropOnlyWhenFull :
  assert property (@(posedge clk_i) !rst_ni || !(done_o && allocated_o != lines_q) || used(
      offset_o
  ) + record_bytes_q > ring_size_i - RingOffsetW'(RecordHeaderBytes) || ring_size_i == '0);
  FormalAllocNoRing :
  assert property (@(posedge clk_i) !rst_ni || !allocation || ring_size_i != '0);
  FormalAllocDoneLines :
  assert property (@(posedge clk_i)
      !rst_ni || !done_o || (allocated_o <= lines_q && full_o == (allocated_o != lines_q)));

  // firing phase as seen on the ports, encoded in the order of the allocator's states
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseUsed,
    PhaseSpace,
    PhaseLines
  } phase_e;

  phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
    end else if (rollback_i) begin
      phase_q <= PhaseIdle;
    end else begin
      case (phase_q)
        PhaseIdle:  if (accept) phase_q <= PhaseUsed;
        PhaseUsed:  phase_q <= PhaseSpace;
        PhaseSpace: phase_q <= PhaseLines;
        default:    if (done_o) phase_q <= PhaseIdle;
      endcase
    end
  end

  // cycles since the start, a firing is busy for at most its line count plus 3
  localparam int unsigned CyclesW = LineCountW + 1;

  logic [CyclesW-1:0] firing_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firing_cycles_q <= '0;
    end else if (accept) begin
      firing_cycles_q <= '0;
    end else if (busy_o && firing_cycles_q != '1) begin
      firing_cycles_q <= firing_cycles_q + 1'b1;
    end
  end

  FormalAllocFiringTime :
  assert property (@(posedge clk_i)
      !rst_ni || !busy_o || firing_cycles_q <= CyclesW'(lines_q) + CyclesW'(2));

  // lemmas on the ports
  FormalAllocCycleCount :
  assert property (@(posedge clk_i)
      !rst_ni || ((phase_q != PhaseUsed || firing_cycles_q == '0)
      && (phase_q != PhaseSpace || firing_cycles_q == CyclesW'(1))
      && (phase_q != PhaseLines || firing_cycles_q == CyclesW'(allocated_o) + CyclesW'(2))));
  FormalAllocPhaseStart :
  assert property (@(posedge clk_i)
      !rst_ni || !(phase_q == PhaseUsed || phase_q == PhaseSpace) || allocated_o == '0);
  FormalAllocPhaseBusy :
  assert property (@(posedge clk_i) !rst_ni || busy_o == (phase_q != PhaseIdle));
  FormalAllocPhaseDone :
  assert property (@(posedge clk_i) !rst_ni || !done_o || phase_q == PhaseLines);
  FormalAllocLineCount :
  assert property (@(posedge clk_i)
      !rst_ni || (lines_q <= LineCountW'(MaxLines) && (!busy_o
      || (allocated_o <= lines_q && allocated_o + full_lines_o == lines_q))));
  FormalAllocCapture :
  assert property (@(posedge clk_i) !rst_ni || !busy_o || (in_ring(
      read_q
  ) && record_bytes_q[AlignW-1:0] == '0 && record_bytes_q != '0 &&
      record_bytes_q < RingOffsetW'(2 ** RecordBytesW)));

  // lemmas on the allocator's registers, by hierarchical reference
  localparam int unsigned SumW = RingOffsetW + 2;

  logic signed [SumW-1:0] size_sum;
  logic signed [SumW-1:0] used_sum;

  assign size_sum = SumW'(ring_size_i);
  assign used_sum = SumW'(used(offset_o));

  FormalAllocStateCopy :
  assert property (@(posedge clk_i) !rst_ni || 2'(u_alloc.state_q) == 2'(phase_q));
  FormalAllocFiringCopy :
  assert property (@(posedge clk_i)
      !rst_ni || !busy_o || (u_alloc.lines_q == lines_q
      && RingOffsetW'(u_alloc.record_bytes_q) == record_bytes_q
      && u_alloc.record_less_size_q == SumW'(record_bytes_q) - size_sum
      && u_alloc.usable_q == size_sum - SumW'(RecordHeaderBytes)));

  // the allocator keeps no copy of the read offset of the start, so its space
  // register is related to the copy taken here
  FormalAllocSpaceUsed :
  assert property (@(posedge clk_i)
      !rst_ni || phase_q != PhaseUsed || u_alloc.space_q == SumW'(offset_o) - SumW'(read_q));
  FormalAllocSpaceSpace :
  assert property (@(posedge clk_i)
      !rst_ni || phase_q != PhaseSpace || u_alloc.space_q == used_sum);
  FormalAllocSpaceLines :
  assert property (@(posedge clk_i)
      !rst_ni || phase_q != PhaseLines
      || u_alloc.space_q == size_sum - SumW'(RecordHeaderBytes) - used_sum);

  // top two bits of the wrapped sum agree
  FormalAllocWrapSign :
  assert property (@(posedge clk_i)
      !rst_ni || phase_q != PhaseLines
      || u_alloc.next_wrapped[SumW-1] == u_alloc.next_wrapped[SumW-2]);

endmodule
