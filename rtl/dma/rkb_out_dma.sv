`include "rkb_assert.svh"

module rkb_out_dma
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // only the ring and role settings and the rearm command are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                       cfg_i,
    input  cmd_t                       cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  event_t                     event_i,
    input  logic                       ring_restart_i,
    input  logic                       fire_i,
    input  logic     [           31:0] frame_count_i,
    input  logic                       abort_i,
    input  out_vec_t                   data_i,
    // only the beam marks, depth and drop flag of the slot are used here
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t                      slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  record_lines_t              record_lines_i,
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
    output logic                       dma_busy_o,
    output count_t                     count_o,
    output irq_src_t                   irq_o
);

  localparam int unsigned DropPendingW = 16;

  // bursts the writer holds from the first beat to the response
  localparam int unsigned WriterBursts = 2 * AxiMaxOutstanding;
  localparam int unsigned BurstCountW = $clog2(WriterBursts + 1);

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
  logic         [NumDesc-1:0][BurstCountW-1:0] desc_outstanding_q;
  logic         [    DescW:0]                  head_q;
  logic         [    DescW:0]                  ack_ptr_q;
  logic                                        desc_full;

  assign desc_full = (head_q - ack_ptr_q) == (DescW + 1)'(NumDesc);

  // current firing
  desc_t cur_desc_q;
  logic  cur_has_desc_q;
  logic  stopped_q;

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
  logic                      fifo_pack;
  logic                      fifo_last;
  logic                      entry_write;
  logic                      half_valid_q;
  out_vec_t                  entry_wdata;
  logic                      write_d;
  logic                      slot_kill;
  logic                      slot_overflow;
  logic                      cur_kill;

  // an open half entry holds a place in the FIFO
  assign fifo_full = (fifo_count + FifoCountW'(fifo_write) + FifoCountW'(half_valid_q))
                  >= FifoCountW'(DmaFifoDepth);

  // firing capture and first slot
  header_info_t                  cur_info;
  logic         [LineCountW-1:0] cur_lines;
  logic                          cur_records;
  logic                          cur_last_role;
  logic                          cur_active;
  logic                          in_beam;
  logic                          in_first;
  logic                          first_accept;
  logic                          first_drop;
  logic                          first_overflow;
  logic                          wait_abort;
  logic         [LineCountW-1:0] keep_count;
  logic         [LineCountW-1:0] masked_lines;

  rkb_dma_firing u_firing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cascade_i       (cfg_i.role == RolePrimary),
      .event_i         (event_i),
      .slot_i          (slot_i),
      .fire_i          (fire_i),
      .frame_count_i   (frame_count_i),
      .abort_i         (abort_i),
      .record_lines_i  (record_lines_i),
      .stop_i          (stop_now),
      .fifo_full_i     (fifo_full),
      .desc_full_i     (desc_full),
      .info_o          (cur_info),
      .lines_o         (cur_lines),
      .records_o       (cur_records),
      .last_role_o     (cur_last_role),
      .active_o        (cur_active),
      .in_beam_o       (in_beam),
      .in_first_o      (in_first),
      .first_accept_o  (first_accept),
      .first_drop_o    (first_drop),
      .first_overflow_o(first_overflow),
      .wait_abort_o    (wait_abort),
      .keep_count_o    (keep_count),
      .masked_lines_o  (masked_lines)
  );

  // later slots and aborts of a firing that holds a descriptor
  logic cur_live;

  assign cur_live = cur_active && cur_has_desc_q && !desc_killed_q[cur_desc_q];
  assign slot_overflow = cur_live && in_beam && !in_first && fifo_full && !abort_i
                      && !slot_i.drop && !stop_now;
  assign slot_kill = cur_live && (abort_i || (in_beam && !in_first && (slot_i.drop || fifo_full)));
  assign cur_kill = slot_kill;
  assign write_d = first_accept || (cur_live && in_beam && !in_first && !slot_kill && !stop_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write <= 1'b0;
      fifo_depth <= '0;
      fifo_pack  <= 1'b0;
      fifo_last  <= 1'b0;
    end else begin
      fifo_write <= write_d;
      fifo_depth <= slot_i.depth;
      fifo_pack  <= cur_info.pack;
      fifo_last  <= (DepthCountW'(slot_i.depth) + 1'b1 == cur_info.count);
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

  // Line packing. An even slot waits in half_q for its odd partner. It is
  // written alone when it is the firing's last slot or the firing is killed,
  // so that every entry counted for a killed firing reaches the FIFO.
  out_sample_t [HalfLines-1:0] half_q;
  logic                        pair_first;
  logic                        flush;

  assign pair_first = fifo_write && fifo_pack && !fifo_depth[0];
  assign flush = kill_mask[cur_desc_q];

  always_comb begin
    entry_write = fifo_write;
    entry_wdata = fifo_wdata;
    if (pair_first) begin
      entry_write = fifo_last || flush;
    end else if (fifo_write && fifo_pack) begin
      entry_wdata = {fifo_wdata[HalfLines-1:0], half_q};
    end else if (!fifo_write) begin
      entry_write = half_valid_q && flush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q <= 1'b0;
    end else if (pair_first && !fifo_last && !flush) begin
      half_valid_q <= 1'b1;
    end else if (entry_write) begin
      half_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_first) half_q <= fifo_wdata[HalfLines-1:0];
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

  // The allocator and the drain see the ring one cycle after the register
  // file, so that a new size arrives together with the offset reset of the
  // restart and the allocation offset is never outside the ring.
  logic [   AxiAddrW-1:0] ring_base_q;
  logic [RingOffsetW-1:0] ring_size_q;
  logic                   alloc_rearm;
  logic [RingOffsetW-1:0] alloc_rearm_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
    end else begin
      ring_base_q <= cfg_i.ring_base;
      ring_size_q <= cfg_i.ring_size;
    end
  end

  assign alloc_rearm = rearm || ring_restart_i;
  assign alloc_rearm_offset = ring_restart_i ? '0 : ring_write_q;

  rkb_ring_alloc #(
      .RecordBytesW(RecordBytesW)
  ) u_ring_alloc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_size_i        (ring_size_q),
      .ring_read_i        (cfg_i.ring_read),
      .start_i            (first_accept),
      .lines_i            (keep_count),
      .record_bytes_i     (cur_info.record_bytes),
      .rollback_i         (rollback),
      .rollback_offset_i  (desc_start_q[rollback_desc]),
      .rollback_sequence_i(desc_sequence_q[rollback_desc]),
      .rearm_i            (alloc_rearm),
      .rearm_offset_i     (alloc_rearm_offset),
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
      .write_i(entry_write),
      .wdata_i(entry_wdata),
      .read_i (fifo_read),
      .rdata_o(fifo_rdata),
      .count_o(fifo_count)
  );

  // fill, banks and transpose
  logic  [     DescW:0]                  fill_ptr;
  logic                                  land_valid;
  desc_t                                 land_desc;
  logic  [         1:0]                  bank_full;
  desc_t [         1:0]                  bank_desc;
  logic  [         1:0]                  bank_first;
  logic  [         1:0]                  bank_last;
  logic  [ NumDesc-1:0][DepthCountW-1:0] desc_count;
  logic  [ NumDesc-1:0]                  desc_pack;
  logic                                  drain_bank;
  logic                                  drain_release;
  logic  [   LineW-1:0]                  read_line;
  logic  [   BeatW-1:0]                  read_beat;
  logic  [AxiDataW-1:0]                  data_beat;

  always_comb begin
    for (int d = 0; d < NumDesc; d++) begin
      desc_count[d] = desc_info_q[d].count;
      desc_pack[d]  = desc_info_q[d].pack;
    end
  end

  rkb_dma_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_i           (head_q),
      .desc_killed_i    (desc_killed_q),
      .desc_alloc_done_i(desc_alloc_done_q),
      .desc_allocated_i (desc_allocated_q),
      .desc_entries_i   (desc_entries_q),
      .desc_count_i     (desc_count),
      .desc_pack_i      (desc_pack),
      .fill_ptr_o       (fill_ptr),
      .fifo_count_i     (fifo_count),
      .fifo_rdata_i     (fifo_rdata),
      .fifo_read_o      (fifo_read),
      .land_valid_o     (land_valid),
      .land_desc_o      (land_desc),
      .bank_full_o      (bank_full),
      .bank_desc_o      (bank_desc),
      .bank_first_o     (bank_first),
      .bank_last_o      (bank_last),
      .drain_release_i  (drain_release),
      .drain_bank_i     (drain_bank),
      .read_line_i      (read_line),
      .read_beat_i      (read_beat),
      .beat_o           (data_beat)
  );

  // drain, bursts and headers
  logic                 beat_space;
  logic                 burst_space;
  logic                 beat_valid;
  logic                 beat_first;
  logic                 beat_last;
  logic  [AxiDataW-1:0] beat_data;
  logic  [AxiAddrW-1:0] beat_addr;
  desc_t                beat_tag;

  rkb_dma_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_base_i     (ring_base_q),
      .ring_size_i     (ring_size_q),
      .stopped_i       (stopped_q),
      .desc_killed_i   (desc_killed_q),
      .desc_allocated_i(desc_allocated_q),
      .desc_info_i     (desc_info_q),
      .desc_start_i    (desc_start_q),
      .desc_sequence_i (desc_sequence_q),
      .bank_full_i     (bank_full),
      .bank_desc_i     (bank_desc),
      .bank_first_i    (bank_first),
      .bank_last_i     (bank_last),
      .drain_bank_o    (drain_bank),
      .drain_release_o (drain_release),
      .read_line_o     (read_line),
      .read_beat_o     (read_beat),
      .data_beat_i     (data_beat),
      .beat_space_i    (beat_space),
      .burst_space_i   (burst_space),
      .beat_valid_o    (beat_valid),
      .beat_first_o    (beat_first),
      .beat_last_o     (beat_last),
      .beat_data_o     (beat_data),
      .beat_addr_o     (beat_addr),
      .beat_tag_o      (beat_tag)
  );

  rkb_axi_writer #(
      .TagW      (DescW),
      .BurstDepth(WriterBursts)
  ) u_axi_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid),
      .beat_first_i (beat_first),
      .beat_last_i  (beat_last),
      .beat_data_i  (beat_data),
      .beat_addr_i  (beat_addr),
      .beat_tag_i   (beat_tag),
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
  assign retire = (ack_ptr_q != fill_ptr)
               && desc_outstanding_q[ack_desc] == '0
               && !(bank_full[0] && bank_desc[0] == ack_desc)
               && !(bank_full[1] && bank_desc[1] == ack_desc)
               && !(land_valid && land_desc == ack_desc);

  // descriptor and input state updates
  logic  first_push;
  desc_t head_desc;

  assign head_desc  = head_q[DescW-1:0];
  assign first_push = beat_valid && beat_first;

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
        desc_info_q[head_desc]        <= cur_info;
        desc_start_q[head_desc]       <= alloc_offset;
        desc_sequence_q[head_desc]    <= alloc_sequence;
        desc_allocated_q[head_desc]   <= '0;
        desc_uncounted_q[head_desc]   <= keep_count;
        desc_entries_q[head_desc]     <= '0;
        desc_outstanding_q[head_desc] <= '0;
        head_q                        <= head_q + 1'b1;
        alloc_desc_q                  <= head_desc;
        cur_desc_q                    <= head_desc;
        cur_has_desc_q                <= 1'b1;
      end
      if (entry_write) desc_entries_q[cur_desc_q] <= desc_entries_q[cur_desc_q] + 1'b1;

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
        if (first_push && beat_tag == desc_t'(d) && !(resp_valid && resp_tag == desc_t'(d))) begin
          desc_outstanding_q[d] <= desc_outstanding_q[d] + 1'b1;
        end else if (resp_valid && resp_tag == desc_t'(d)
                     && !(first_push && beat_tag == desc_t'(d))) begin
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

      if (fire_i) cur_has_desc_q <= 1'b0;

      if (ring_restart_i) ring_write_q <= '0;

      // stop and rearm
      if (axi_error_now) begin
        stopped_q <= 1'b1;
      end else if (rearm) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // drop count, counters and interrupts
  rkb_dma_drops #(
      .DropPendingW(DropPendingW)
  ) u_drops (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .kill_lines_i      (kill_lines),
      .whole_drop_i      (first_drop || first_overflow || (wait_abort && cur_records)),
      .lines_i           (cur_lines),
      .masked_lines_i    (masked_lines),
      .alloc_full_i      (alloc_full),
      .alloc_full_lines_i(alloc_full_lines),
      .overflow_i        (first_overflow || slot_overflow),
      .axi_error_i       (axi_error_now),
      .group_invalid_i   (wait_abort && cur_records && cur_last_role),
      .count_o           (count_o),
      .irq_o             (irq_o)
  );

  // busy while a firing is held anywhere from the input register to its last
  // write response
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= (head_q != ack_ptr_q) || alloc_busy || (fifo_count != '0) || half_valid_q
             || fifo_write || in_beam;
    end
  end

  assign ring_write_o = ring_write_q;
  assign sequence_o = alloc_sequence;
  assign dma_stopped_o = stopped_q;
  assign dma_busy_o = busy_q;

  `RKB_ASSERT_INIT(DmaBurstSlots, SlotsPerBurst == 8)
  `RKB_ASSERT(DmaFirstAllocIdle, first_accept |-> !alloc_busy)
  `RKB_ASSERT(DmaFireBetweenFirings, fire_i |-> !(in_beam && !slot_i.last))
  `RKB_ASSERT(DmaFifoNoOverrun, entry_write |-> fifo_count < FifoCountW'(DmaFifoDepth))
  `RKB_ASSERT(DmaPackPairOrder, (fifo_write && fifo_pack && fifo_depth[0]) |-> half_valid_q)
  `RKB_ASSERT(DmaPackHalfFree, pair_first |-> !half_valid_q)
  `RKB_ASSERT(DmaRetireOrder, retire |-> desc_valid_q[ack_desc])
  `RKB_ASSERT(DmaBurstCountBound,
              first_push |-> desc_outstanding_q[beat_tag] < BurstCountW'(WriterBursts))
  `RKB_ASSERT_KNOWN(DmaFifoWriteKnown, fifo_write)
  `RKB_ASSERT(DmaRestartIdle, ring_restart_i |-> !busy_q && !alloc_busy && (head_q == ack_ptr_q))
  `RKB_ASSERT(DmaRestartNoRearm, ring_restart_i |-> !rearm)
  `RKB_ASSERT(DmaIdleNoBursts, !busy_q |-> !(beat_valid || awvalid_o || wvalid_o))

  // every record line of a descriptor is either still held or counted, never both
  logic [NumDesc-1:0] desc_count_ok;

  always_comb begin
    for (int d = 0; d < NumDesc; d++) begin
      logic [LineCountW-1:0] held;
      held = desc_alloc_done_q[d] ? desc_allocated_q[d] : line_count(desc_info_q[d].keep);
      if (desc_killed_q[d]) held = '0;
      desc_count_ok[d] = !desc_valid_q[d] || (desc_uncounted_q[d] == held);
    end
  end

  `RKB_ASSERT(DmaLinesCountedOnce, &desc_count_ok)
  `RKB_ASSERT(DmaAllocKeepCount,
              alloc_done |-> alloc_lines + (alloc_full ? alloc_full_lines : '0)
                             == line_count(desc_info_q[alloc_desc_q].keep))
  `RKB_ASSERT(DmaAcceptKeeps, first_accept |-> keep_count != '0)

endmodule
