`include "rkb_assert.svh"

module rkb_out_dma
  import rkb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // only the ring and role settings, the rearm command, the record fields of
    // the event and the beam marks of the slot are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                       cfg_i,
    input  cmd_t                       cmd_i,
    input  event_t                     event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       fire_i,
    input  logic     [           31:0] frame_count_i,
    input  logic                       abort_i,
    input  out_vec_t                   data_i,
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t                      slot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       awvalid_o,
    input  logic                       awready_i,
    output logic     [     AxiIdW-1:0] awid_o,
    output logic     [   AxiAddrW-1:0] awaddr_o,
    output logic     [            7:0] awlen_o,
    output logic     [            2:0] awsize_o,
    output logic     [            1:0] awburst_o,
    output logic     [            3:0] awcache_o,
    output logic     [            2:0] awprot_o,
    output logic                       wvalid_o,
    input  logic                       wready_i,
    output logic     [   AxiDataW-1:0] wdata_o,
    output logic     [   AxiStrbW-1:0] wstrb_o,
    output logic                       wlast_o,
    input  logic                       bvalid_i,
    output logic                       bready_o,
    input  logic     [     AxiIdW-1:0] bid_i,
    input  logic     [            1:0] bresp_i,
    output logic     [RingOffsetW-1:0] ring_write_o,
    output logic     [           31:0] sequence_o,
    output logic                       dma_stopped_o,
    output count_t                     count_o,
    output irq_src_t                   irq_o
);

  // record geometry
  localparam int unsigned BeatsPerBurst = 4;
  localparam int unsigned BurstBytes = BeatsPerBurst * AxiStrbW;
  localparam int unsigned SlotsPerBurst = BurstBytes / RecordSampleBytes;
  localparam int unsigned SlotW = $clog2(SlotsPerBurst);
  localparam int unsigned BeatW = $clog2(BeatsPerBurst);
  localparam int unsigned UnitsW = DepthCountW - SlotW + 1;
  localparam int unsigned RecordBytesW = UnitsW + $clog2(BurstBytes);
  localparam logic [31:0] RecordMagic = 32'h524B_4231;

  // firing descriptors
  localparam int unsigned NumDesc = 8;
  localparam int unsigned DescW = $clog2(NumDesc);
  localparam int unsigned FifoCountW = $clog2(DmaFifoDepth) + 1;
  localparam int unsigned DropPendingW = 16;
  localparam int unsigned DropOutW = $bits(count_o.drop);
  localparam logic [DropOutW-1:0] DropOutMax = '1;
  localparam int unsigned OffsetSumW = RingOffsetW + 1;

  typedef logic [DescW-1:0] desc_t;

  typedef struct packed {
    logic [EventW-1:0]       event_index;
    logic [FiringW-1:0]      firing;
    logic [DepthCountW-1:0]  count;
    logic [SampleIdxW-1:0]   first_sample;
    logic [15:0]             angle;
    logic                    compounded;
    logic                    ensemble;
    logic                    cascade;
    logic [31:0]             frame;
    logic [UnitsW-1:0]       record_length;
    logic [RecordBytesW-1:0] record_bytes;
  } header_info_t;

  // offset plus an increment below the ring size, wrapped at the ring end;
  // the increment less the ring size comes precomputed so that both sums run
  // side by side
  function automatic logic [RingOffsetW-1:0] ring_add(logic [RingOffsetW-1:0] offset,
                                                      logic [RecordBytesW-1:0] increment,
                                                      logic [OffsetSumW:0] increment_less_size);
    logic [RingOffsetW-1:0] sum;
    logic [   OffsetSumW:0] wrapped;
    sum = offset + RingOffsetW'(increment);
    wrapped = (OffsetSumW + 1)'(offset) + increment_less_size;
    return wrapped[OffsetSumW] ? sum : wrapped[RingOffsetW-1:0];
  endfunction

  // firing capture
  header_info_t                  cur_info_q;
  logic         [LineCountW-1:0] cur_lines_q;
  logic                          cur_records_q;
  logic         [    UnitsW-1:0] event_length;

  assign event_length = UnitsW'(1) + UnitsW'((event_i.entry.depth_count
                                             + DepthCountW'(SlotsPerBurst - 1)) >> SlotW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_info_q    <= '0;
      cur_lines_q   <= '0;
      cur_records_q <= 1'b0;
    end else if (fire_i) begin
      cur_info_q.event_index <= event_i.event_index;
      cur_info_q.firing <= event_i.firing;
      cur_lines_q <= event_i.entry.ctrl.lines;
      cur_info_q.count <= event_i.entry.depth_count;
      cur_info_q.first_sample <= event_i.entry.first_sample;
      cur_info_q.angle <= event_i.entry.angle;
      cur_info_q.compounded <= (event_i.entry.ctrl.compound == CompoundLast);
      cur_info_q.ensemble <= event_i.entry.ctrl.ensemble;
      cur_info_q.cascade <= (cfg_i.role == RolePrimary);
      cur_info_q.frame <= frame_count_i;
      cur_info_q.record_length <= event_length;
      cur_info_q.record_bytes <= RecordBytesW'(event_length) << $clog2(BurstBytes);
      cur_records_q <= (event_i.entry.ctrl.compound inside {CompoundNone, CompoundLast});
    end
  end

  // descriptor table
  logic         [NumDesc-1:0]                  desc_valid_q;
  logic         [NumDesc-1:0]                  desc_killed_q;
  logic         [NumDesc-1:0]                  desc_alloc_done_q;
  header_info_t [NumDesc-1:0]                  desc_info_q;
  logic         [NumDesc-1:0][RingOffsetW-1:0] desc_start_q;
  logic         [NumDesc-1:0][           31:0] desc_sequence_q;
  logic         [NumDesc-1:0][RingOffsetW-1:0] desc_end_q;
  logic         [NumDesc-1:0][ LineCountW-1:0] desc_allocated_q;
  logic         [NumDesc-1:0][ LineCountW-1:0] desc_uncounted_q;
  logic         [NumDesc-1:0][DepthCountW-1:0] desc_entries_q;
  logic         [NumDesc-1:0][        DescW:0] desc_outstanding_q;
  logic         [    DescW:0]                  head_q;
  logic         [    DescW:0]                  fill_ptr_q;
  logic         [    DescW:0]                  ack_ptr_q;
  logic                                        desc_full;

  assign desc_full = (head_q - ack_ptr_q) == (DescW + 1)'(NumDesc);

  // input state of the current firing
  typedef enum logic [1:0] {
    InIdle,
    InWait,
    InActive,
    InDead
  } in_state_e;

  in_state_e in_state_q;
  desc_t     cur_desc_q;
  logic      cur_has_desc_q;
  logic      stopped_q;

  // AXI response events
  logic      resp_valid;
  logic      resp_error;
  desc_t     resp_tag;
  logic      axi_error_now;
  logic      stop_now;

  assign axi_error_now = resp_valid && resp_error && !stopped_q;
  assign stop_now = stopped_q || axi_error_now;

  // FIFO write point
  logic     [FifoCountW-1:0] fifo_count;
  logic                      fifo_full;
  logic                      fifo_write;
  // the testbench measures the FIFO write latency on these two signals
  // verilator lint_off UNUSEDSIGNAL
  logic     [    DepthW-1:0] fifo_depth;
  // verilator lint_on UNUSEDSIGNAL
  out_vec_t                  fifo_wdata;
  logic                      write_d;
  logic                      in_beam;
  logic                      in_first;
  logic                      first_accept;
  logic                      first_drop;
  logic                      first_overflow;
  logic                      slot_kill;
  logic                      slot_overflow;
  logic                      wait_abort;
  logic                      cur_kill;

  assign fifo_full = (fifo_count + FifoCountW'(fifo_write)) >= FifoCountW'(DmaFifoDepth);
  assign in_beam   = slot_i.valid && slot_i.beam;
  assign in_first  = in_beam && (slot_i.depth == '0);

  // first slot of a record-writing firing
  always_comb begin
    first_accept = 1'b0;
    first_drop = 1'b0;
    first_overflow = 1'b0;
    if (in_state_q == InWait && in_first && cur_records_q) begin
      if (abort_i || slot_i.drop || stop_now) begin
        first_drop = 1'b1;
      end else if (fifo_full || desc_full) begin
        first_overflow = 1'b1;
      end else begin
        first_accept = 1'b1;
      end
    end
  end

  // later slots and aborts of a firing that holds a descriptor
  logic cur_live;

  assign cur_live = (in_state_q == InActive) && cur_has_desc_q && !desc_killed_q[cur_desc_q];
  assign slot_overflow = cur_live && in_beam && !in_first && fifo_full && !abort_i
                      && !slot_i.drop && !stop_now;
  assign slot_kill = cur_live && (abort_i || (in_beam && !in_first && (slot_i.drop || fifo_full)));
  assign wait_abort = (in_state_q == InWait) && abort_i && !in_first;
  assign cur_kill = slot_kill;
  assign write_d = first_accept || (cur_live && in_beam && !in_first && !slot_kill && !stop_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write <= 1'b0;
      fifo_depth <= '0;
    end else begin
      fifo_write <= write_d;
      fifo_depth <= slot_i.depth;
    end
  end

  always_ff @(posedge clk_i) begin
    fifo_wdata <= data_i;
  end

  // an AXI error kills the failing firing and every later one, an abort or
  // an overflow only the current firing
  logic  [         DescW:0] resp_age;
  logic  [     NumDesc-1:0] kill_mask;
  logic  [DropPendingW-1:0] kill_lines;
  logic                     rollback;
  desc_t                    rollback_desc;

  assign resp_age = {1'b0, resp_tag - ack_ptr_q[DescW-1:0]};

  always_comb begin
    kill_mask  = '0;
    kill_lines = '0;
    for (int d = 0; d < NumDesc; d++) begin
      logic [DescW:0] age;
      age = {1'b0, desc_t'(d) - ack_ptr_q[DescW-1:0]};
      if (axi_error_now && age >= resp_age) kill_mask[d] = 1'b1;
      if (cur_kill && cur_desc_q == desc_t'(d)) kill_mask[d] = 1'b1;
      kill_mask[d] = kill_mask[d] && desc_valid_q[d] && !desc_killed_q[d];
      if (kill_mask[d]) kill_lines = kill_lines + DropPendingW'(desc_uncounted_q[d]);
    end
  end

  assign rollback = axi_error_now || cur_kill;
  assign rollback_desc = axi_error_now ? resp_tag : cur_desc_q;

  // ring allocation
  logic                    alloc_busy;
  logic                    alloc_done;
  logic  [ LineCountW-1:0] alloc_lines;
  logic                    alloc_full;
  logic  [ LineCountW-1:0] alloc_full_lines;
  logic  [RingOffsetW-1:0] alloc_offset;
  logic  [           31:0] alloc_sequence;
  logic  [RingOffsetW-1:0] ring_write_q;
  logic                    rearm;
  desc_t                   alloc_desc_q;

  assign rearm = cmd_i.ring_rearm && stopped_q;

  rkb_ring_alloc #(
      .RecordBytesW(RecordBytesW)
  ) u_ring_alloc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_size_i        (cfg_i.ring_size),
      .ring_read_i        (cfg_i.ring_read),
      .start_i            (first_accept),
      .lines_i            (cur_lines_q),
      .record_bytes_i     (cur_info_q.record_bytes),
      .rollback_i         (rollback),
      .rollback_offset_i  (desc_start_q[rollback_desc]),
      .rollback_sequence_i(desc_sequence_q[rollback_desc]),
      .rearm_i            (rearm),
      .rearm_offset_i     (ring_write_q),
      .busy_o             (alloc_busy),
      .done_o             (alloc_done),
      .allocated_o        (alloc_lines),
      .full_o             (alloc_full),
      .full_lines_o       (alloc_full_lines),
      .offset_o           (alloc_offset),
      .sequence_o         (alloc_sequence)
  );

  // DMA FIFO
  logic     fifo_read;
  out_vec_t fifo_rdata;

  rkb_dma_fifo #(
      .Depth(DmaFifoDepth),
      .Width($bits(out_vec_t))
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(fifo_write),
      .wdata_i(fifo_wdata),
      .read_i (fifo_read),
      .rdata_o(fifo_rdata),
      .count_o(fifo_count)
  );

  // fill: FIFO entries of one firing into the transpose banks, eight at a time
  desc_t                            fill_desc;
  logic                             fill_desc_valid;
  logic                             fill_desc_ready;
  logic                             fill_discard;
  logic  [DepthCountW-1:0]          fill_total;
  logic  [DepthCountW-1:0]          fill_remaining;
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

  // banks
  logic  [            1:0]          bank_full_q;
  desc_t [            1:0]          bank_desc_q;
  logic  [            1:0][SlotW:0] bank_count_q;
  logic  [            1:0]          bank_first_q;
  logic  [            1:0]          bank_last_q;
  logic                             drain_bank_q;
  logic                             drain_release;

  assign fill_desc = fill_ptr_q[DescW-1:0];
  assign fill_desc_valid = (fill_ptr_q != head_q);
  assign fill_desc_ready = fill_desc_valid
                        && (desc_killed_q[fill_desc] || desc_alloc_done_q[fill_desc]);
  assign fill_discard = desc_killed_q[fill_desc] || (desc_allocated_q[fill_desc] == '0);
  assign fill_total = desc_killed_q[fill_desc] ? desc_entries_q[fill_desc]
                                               : desc_info_q[fill_desc].count;
  assign fill_remaining = fill_total - fill_consumed_q;

  always_comb begin
    fill_start = 1'b0;
    fill_advance = 1'b0;
    fill_pop = 1'b0;
    if (filling_q) begin
      fill_pop = !desc_killed_q[fill_desc] && (fifo_count != '0);
    end else if (fill_desc_ready) begin
      if (fill_remaining == '0) begin
        fill_advance = 1'b1;
      end else if (fill_discard) begin
        fill_pop = (fifo_count != '0);
      end else if (!bank_full_q[fill_bank_q]) begin
        fill_start = 1'b1;
      end
    end
  end

  assign fifo_read = fill_pop;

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
        fill_last_q <= (fill_remaining <= DepthCountW'(SlotsPerBurst));
        fill_target_q <= (fill_remaining < DepthCountW'(SlotsPerBurst))
                       ? fill_remaining[SlotW:0] : (SlotW + 1)'(SlotsPerBurst);
      end

      // a killed firing leaves its bank half filled and unused
      if (filling_q && desc_killed_q[fill_desc]) begin
        filling_q <= 1'b0;
      end else if (fill_pop && filling_q) begin
        land_bank_q   <= fill_bank_q;
        land_slot_q   <= fill_slot_q;
        land_desc_q   <= fill_desc;
        land_target_q <= fill_target_q;
        land_first_q  <= fill_first_q;
        land_last_q   <= fill_last_q;
        fill_slot_q   <= fill_slot_q + 1'b1;
        if ((SlotW + 1)'(fill_slot_q) + 1'b1 == fill_target_q) begin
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
      if (drain_release) bank_full_q[drain_bank_q] <= 1'b0;
      if (land_valid_q && land_done_q) begin
        bank_full_q[land_bank_q]  <= 1'b1;
        bank_desc_q[land_bank_q]  <= land_desc_q;
        bank_count_q[land_bank_q] <= land_target_q;
        bank_first_q[land_bank_q] <= land_first_q;
        bank_last_q[land_bank_q]  <= land_last_q;
      end
    end
  end

  // drain: line-major bursts from the full bank, headers after the last data
  typedef enum logic [1:0] {
    DrainIdle,
    DrainSetup,
    DrainRun
  } drain_state_e;

  drain_state_e                    drain_state_q;
  desc_t                           drain_desc;
  header_info_t                    drain_info;
  logic         [  LineCountW-1:0] drain_line_q;
  logic         [       BeatW-1:0] drain_beat_q;
  logic                            drain_header_q;
  logic         [ RingOffsetW-1:0] data_offset_q;
  logic         [ RingOffsetW-1:0] header_offset_q;
  logic         [ RingOffsetW-1:0] group_offset_q;
  logic         [ RingOffsetW-1:0] group_next_q;
  logic         [            31:0] line_sequence_q;
  logic                            drain_stop;
  logic                            drain_push;
  logic                            burst_end;
  logic                            bank_end;
  logic                            beat_space;
  logic                            burst_space;
  logic         [    AxiDataW-1:0] data_beat;
  logic         [    AxiDataW-1:0] header_beat;
  logic         [    AxiDataW-1:0] beat_data;
  logic         [    AxiAddrW-1:0] beat_addr;

  // increments less the ring size, for ring_add
  logic         [    OffsetSumW:0] burst_less_size_q;
  logic         [RecordBytesW-1:0] record_bytes_q;
  logic         [    OffsetSumW:0] record_less_size_q;

  assign drain_desc = bank_desc_q[drain_bank_q];
  assign drain_info = desc_info_q[drain_desc];
  assign drain_stop = desc_killed_q[drain_desc] || stopped_q;

  always_comb begin
    drain_push = 1'b0;
    if (drain_state_q == DrainRun && beat_space) begin
      drain_push = (drain_beat_q != '0) || (burst_space && !drain_stop);
    end
  end

  assign burst_end = drain_push && (drain_beat_q == BeatW'(BeatsPerBurst - 1));
  assign bank_end = burst_end && (drain_header_q || !bank_last_q[drain_bank_q])
                 && (drain_line_q + 1'b1 == desc_allocated_q[drain_desc]);
  assign drain_release = (drain_state_q == DrainIdle && bank_full_q[drain_bank_q] && drain_stop)
                      || (drain_state_q == DrainRun && drain_beat_q == '0 && drain_stop)
                      || bank_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q   <= DrainIdle;
      drain_bank_q    <= 1'b0;
      drain_line_q    <= '0;
      drain_beat_q    <= '0;
      drain_header_q  <= 1'b0;
      data_offset_q   <= '0;
      header_offset_q <= '0;
      group_offset_q  <= '0;
      group_next_q    <= '0;
      line_sequence_q <= '0;
      burst_less_size_q <= '0;
      record_bytes_q <= '0;
      record_less_size_q <= '0;
    end else begin
      burst_less_size_q <= (OffsetSumW + 1)'(BurstBytes) - (OffsetSumW + 1)'(cfg_i.ring_size);
      group_next_q <= ring_add(group_offset_q, RecordBytesW'(BurstBytes), burst_less_size_q);

      case (drain_state_q)
        DrainIdle: begin
          if (bank_full_q[drain_bank_q]) begin
            if (drain_stop) begin
              drain_bank_q <= !drain_bank_q;
            end else begin
              drain_state_q <= DrainSetup;
            end
          end
        end

        DrainSetup: begin
          drain_line_q <= '0;
          drain_beat_q <= '0;
          drain_header_q <= 1'b0;
          header_offset_q <= desc_start_q[drain_desc];
          line_sequence_q <= desc_sequence_q[drain_desc];
          record_bytes_q <= drain_info.record_bytes;
          record_less_size_q <= (OffsetSumW + 1)'(drain_info.record_bytes)
                              - (OffsetSumW + 1)'(cfg_i.ring_size);
          if (bank_first_q[drain_bank_q]) begin
            group_offset_q <= ring_add(
                desc_start_q[drain_desc], RecordBytesW'(BurstBytes), burst_less_size_q
            );
            data_offset_q <= ring_add(
                desc_start_q[drain_desc], RecordBytesW'(BurstBytes), burst_less_size_q
            );
          end else begin
            group_offset_q <= group_next_q;
            data_offset_q  <= group_next_q;
          end
          drain_state_q <= DrainRun;
        end

        default: begin
          if (drain_release) begin
            drain_state_q <= DrainIdle;
            drain_bank_q  <= !drain_bank_q;
          end
          if (drain_push) drain_beat_q <= drain_beat_q + 1'b1;
          if (burst_end) begin
            if (bank_last_q[drain_bank_q] && !drain_header_q) begin
              drain_header_q <= 1'b1;
            end else begin
              drain_header_q <= 1'b0;
              drain_line_q <= drain_line_q + 1'b1;
              data_offset_q <= ring_add(data_offset_q, record_bytes_q, record_less_size_q);
              header_offset_q <= ring_add(header_offset_q, record_bytes_q, record_less_size_q);
              line_sequence_q <= line_sequence_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  rkb_dma_transpose #(
      .Slots(SlotsPerBurst)
  ) u_transpose (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (land_valid_q),
      .write_bank_i(land_bank_q),
      .write_slot_i(land_slot_q),
      .write_data_i(fifo_rdata),
      .read_bank_i (drain_bank_q),
      .read_line_i (drain_line_q[LineW-1:0]),
      .read_beat_i (drain_beat_q),
      .read_count_i(bank_count_q[drain_bank_q]),
      .beat_o      (data_beat)
  );

  // record header, two beats of fields and two of zeros
  always_comb begin
    logic [7:0] flags;
    flags = {5'b0, drain_info.cascade, drain_info.ensemble, drain_info.compounded};
    header_beat = '0;
    if (drain_beat_q == '0) begin
      header_beat = {
        drain_info.frame,
        line_sequence_q,
        flags,
        drain_info.firing,
        8'(drain_line_q),
        drain_info.event_index,
        RecordMagic
      };
    end else if (drain_beat_q == BeatW'(1)) begin
      header_beat[63:0] = {
        16'(drain_info.record_length),
        drain_info.first_sample,
        16'(drain_info.count),
        drain_info.angle
      };
    end
  end

  assign beat_data = drain_header_q ? header_beat : data_beat;
  assign beat_addr = cfg_i.ring_base + AxiAddrW'(drain_header_q ? header_offset_q : data_offset_q);

  rkb_axi_writer #(
      .TagW(DescW)
  ) u_axi_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (drain_push),
      .beat_first_i (drain_beat_q == '0),
      .beat_last_i  (burst_end),
      .beat_data_i  (beat_data),
      .beat_addr_i  (beat_addr),
      .beat_tag_i   (drain_desc),
      .beat_space_o (beat_space),
      .burst_space_o(burst_space),
      .resp_valid_o (resp_valid),
      .resp_error_o (resp_error),
      .resp_tag_o   (resp_tag),
      .awvalid_o    (awvalid_o),
      .awready_i    (awready_i),
      .awid_o       (awid_o),
      .awaddr_o     (awaddr_o),
      .awlen_o      (awlen_o),
      .awsize_o     (awsize_o),
      .awburst_o    (awburst_o),
      .awcache_o    (awcache_o),
      .awprot_o     (awprot_o),
      .wvalid_o     (wvalid_o),
      .wready_i     (wready_i),
      .wdata_o      (wdata_o),
      .wstrb_o      (wstrb_o),
      .wlast_o      (wlast_o),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready_o),
      .bid_i        (bid_i),
      .bresp_i      (bresp_i)
  );

  // retire in order once the fill has passed, no bank holds the firing and
  // every response is back
  desc_t ack_desc;
  logic  retire;

  assign ack_desc = ack_ptr_q[DescW-1:0];
  assign retire = (ack_ptr_q != fill_ptr_q)
               && desc_outstanding_q[ack_desc] == '0
               && !(bank_full_q[0] && bank_desc_q[0] == ack_desc)
               && !(bank_full_q[1] && bank_desc_q[1] == ack_desc)
               && !(land_valid_q && land_desc_q == ack_desc);

  // descriptor and input state updates
  logic                     first_push;
  logic  [DropPendingW-1:0] drop_add;
  logic  [DropPendingW-1:0] drop_pending_q;
  logic  [    DropOutW-1:0] drop_out;
  desc_t                    head_desc;

  assign head_desc  = head_q[DescW-1:0];
  assign first_push = drain_push && (drain_beat_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q       <= '0;
      desc_killed_q      <= '0;
      desc_alloc_done_q  <= '0;
      desc_info_q        <= '0;
      desc_start_q       <= '0;
      desc_sequence_q    <= '0;
      desc_end_q         <= '0;
      desc_allocated_q   <= '0;
      desc_uncounted_q   <= '0;
      desc_entries_q     <= '0;
      desc_outstanding_q <= '0;
      head_q             <= '0;
      ack_ptr_q          <= '0;
      alloc_desc_q       <= '0;
      in_state_q         <= InIdle;
      cur_desc_q         <= '0;
      cur_has_desc_q     <= 1'b0;
      stopped_q          <= 1'b0;
      ring_write_q       <= '0;
    end else begin
      // new descriptor at the first slot
      if (first_accept) begin
        desc_valid_q[head_desc]       <= 1'b1;
        desc_killed_q[head_desc]      <= 1'b0;
        desc_alloc_done_q[head_desc]  <= 1'b0;
        desc_info_q[head_desc]        <= cur_info_q;
        desc_start_q[head_desc]       <= alloc_offset;
        desc_sequence_q[head_desc]    <= alloc_sequence;
        desc_allocated_q[head_desc]   <= '0;
        desc_uncounted_q[head_desc]   <= cur_lines_q;
        desc_entries_q[head_desc]     <= DepthCountW'(1);
        desc_outstanding_q[head_desc] <= '0;
        head_q                        <= head_q + 1'b1;
        alloc_desc_q                  <= head_desc;
        cur_desc_q                    <= head_desc;
        cur_has_desc_q                <= 1'b1;
      end else if (write_d) begin
        desc_entries_q[cur_desc_q] <= desc_entries_q[cur_desc_q] + 1'b1;
      end

      // allocation result
      if (alloc_done) begin
        desc_alloc_done_q[alloc_desc_q] <= 1'b1;
        desc_allocated_q[alloc_desc_q]  <= alloc_lines;
        desc_end_q[alloc_desc_q]        <= alloc_offset;
        if (alloc_full) desc_uncounted_q[alloc_desc_q] <= alloc_lines;
      end

      // kills
      for (int d = 0; d < NumDesc; d++) begin
        if (kill_mask[d]) begin
          desc_killed_q[d]    <= 1'b1;
          desc_uncounted_q[d] <= '0;
        end
      end

      // outstanding bursts per firing
      for (int d = 0; d < NumDesc; d++) begin
        if (first_push && drain_desc == desc_t'(d) && !(resp_valid && resp_tag == desc_t'(d))) begin
          desc_outstanding_q[d] <= desc_outstanding_q[d] + 1'b1;
        end else if (resp_valid && resp_tag == desc_t'(d)
                     && !(first_push && drain_desc == desc_t'(d))) begin
          desc_outstanding_q[d] <= desc_outstanding_q[d] - 1'b1;
        end
      end

      // retire
      if (retire) begin
        desc_valid_q[ack_desc] <= 1'b0;
        ack_ptr_q              <= ack_ptr_q + 1'b1;
        if (!desc_killed_q[ack_desc]) ring_write_q <= desc_end_q[ack_desc];
        if (cur_has_desc_q && cur_desc_q == ack_desc && !first_accept) cur_has_desc_q <= 1'b0;
      end

      // input state
      if (fire_i) begin
        in_state_q     <= InWait;
        cur_has_desc_q <= 1'b0;
      end else if (first_accept) begin
        in_state_q <= InActive;
      end else if (first_drop || first_overflow || wait_abort) begin
        in_state_q <= InDead;
      end

      // stop and rearm
      if (axi_error_now) begin
        stopped_q <= 1'b1;
      end else if (rearm) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // dropped line count, paid out at most DropOutMax per cycle
  always_comb begin
    drop_add = kill_lines;
    if (first_drop || first_overflow || (wait_abort && cur_records_q)) begin
      drop_add = drop_add + DropPendingW'(cur_lines_q);
    end
    if (alloc_full) drop_add = drop_add + DropPendingW'(alloc_full_lines);
  end

  assign drop_out = (drop_pending_q > DropPendingW'(DropOutMax)) ? DropOutMax
                                                                 : drop_pending_q[DropOutW-1:0];

  // counters and interrupts
  logic overflow_q;
  logic ring_full_q;
  logic axi_error_q;
  logic group_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q  <= '0;
      overflow_q      <= 1'b0;
      ring_full_q     <= 1'b0;
      axi_error_q     <= 1'b0;
      group_invalid_q <= 1'b0;
    end else begin
      drop_pending_q  <= drop_pending_q + drop_add - DropPendingW'(drop_out);
      overflow_q      <= first_overflow || slot_overflow;
      ring_full_q     <= alloc_full;
      axi_error_q     <= axi_error_now;
      group_invalid_q <= wait_abort && cur_records_q && cur_info_q.compounded;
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

  assign ring_write_o = ring_write_q;
  assign sequence_o = alloc_sequence;
  assign dma_stopped_o = stopped_q;

  `RKB_ASSERT_INIT(DmaBurstSlots, SlotsPerBurst == 8)
  `RKB_ASSERT(DmaFirstAllocIdle, first_accept |-> !alloc_busy)
  `RKB_ASSERT(DmaFireBetweenFirings, fire_i |-> !(in_beam && !slot_i.last))
  `RKB_ASSERT(
      DmaDepthInOrder,
      (write_d && !first_accept) |-> (DepthCountW'(slot_i.depth) == desc_entries_q[cur_desc_q]))
  `RKB_ASSERT(DmaFifoNoOverrun, fifo_write |-> fifo_count < FifoCountW'(DmaFifoDepth))
  `RKB_ASSERT(DmaOutstandingBound, drain_push |-> beat_space)
  `RKB_ASSERT(DmaRetireOrder, retire |-> desc_valid_q[ack_desc])
  `RKB_ASSERT(DmaDropPendingBound, drop_pending_q < DropPendingW'(2 ** (DropPendingW - 1)))
  `RKB_ASSERT_KNOWN(DmaFifoWriteKnown, fifo_write)

endmodule
