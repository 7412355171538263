`include "rkb_assert.svh"

module rkb_formal_dma_ring
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_t                       cfg_i,
    input  cmd_t                       cmd_i,
    input  event_t                     event_i,
    input  logic                       ring_restart_i,
    input  logic                       seq_stopped_i,
    input  logic                       fire_i,
    input  logic     [           31:0] frame_count_i,
    input  logic                       abort_i,
    input  out_vec_t                   data_i,
    input  slot_t                      slot_i,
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
    output logic                       dma_stopped_o,
    output logic                       dma_busy_o
);

  // record lines of the firing as the compounding buffer gives them with every slot bit set
  event_t        fired_q;
  logic [MaxLines-1:0] fired_earlier;
  logic [MaxLines-1:0] fired_prefix;
  record_lines_t record_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= '0;
    end else if (fire_i) begin
      fired_q <= event_i;
    end
  end

  rkb_line_roles u_roles (
      .rtb_i     (fired_q.entry.ctrl.rtb),
      .compound_i(fired_q.entry.ctrl.compound),
      .lines_i   (fired_q.entry.ctrl.lines),
      .step_i    (fired_q.entry.line_step),
      .covered_o (),
      .earlier_o (fired_earlier),
      .later_o   (),
      .prefix_o  (fired_prefix)
  );

  assign record_lines.prefix = fired_prefix;
  assign record_lines.keep = fired_prefix;
  assign record_lines.earlier = fired_earlier & fired_prefix;

  rkb_out_dma u_dma (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .event_i       (event_i),
      .ring_restart_i(ring_restart_i),
      .fire_i        (fire_i),
      .frame_count_i (frame_count_i),
      .abort_i       (abort_i),
      .data_i        (data_i),
      .slot_i        (slot_i),
      .record_lines_i(record_lines),
      .awvalid_o     (awvalid_o),
      .awready_i     (awready_i),
      .awid_o        (awid_o),
      .awaddr_o      (awaddr_o),
      .awlen_o       (awlen_o),
      .awsize_o      (awsize_o),
      .awburst_o     (awburst_o),
      .awcache_o     (awcache_o),
      .awprot_o      (awprot_o),
      .wvalid_o      (wvalid_o),
      .wready_i      (wready_i),
      .wdata_o       (wdata_o),
      .wstrb_o       (wstrb_o),
      .wlast_o       (wlast_o),
      .bvalid_i      (bvalid_i),
      .bready_o      (bready_o),
      .bid_i         (bid_i),
      .bresp_i       (bresp_i),
      .ring_write_o  (ring_write_o),
      .sequence_o    (),
      .dma_stopped_o (dma_stopped_o),
      .dma_busy_o    (dma_busy_o),
      .count_o       (),
      .irq_o         ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalDmaStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalDmaStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // previous cycle
  logic                   past_valid_q;
  logic                   past_restart_q;
  logic                   past_quiet_q;
  logic [   AxiAddrW-1:0] past_base_q;
  logic [RingOffsetW-1:0] past_size_q;
  logic [RingOffsetW-1:0] past_alloc_size_q;
  logic                   past_zero_rearm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_restart_q    <= ring_restart_i;
    past_quiet_q      <= seq_stopped_i && !dma_busy_o;
    past_base_q       <= cfg_i.ring_base;
    past_size_q       <= cfg_i.ring_size;
    past_alloc_size_q <= u_dma.u_ring_alloc.ring_size_i;
    past_zero_rearm_q <= u_dma.alloc_rearm && u_dma.alloc_rearm_offset == '0 && !u_dma.rollback;
  end

  // register file, as proved by ring_lock
  FormalDmaRingReset :
  assume property (@(posedge clk_i) rst_ni || (cfg_i.ring_base == '0 && cfg_i.ring_size == '0));
  FormalDmaRingHeld :
  assume property (@(posedge clk_i)
      !started_q || !rst_ni || ring_restart_i
      || (cfg_i.ring_base == past_base_q && cfg_i.ring_size == past_size_q));
  FormalDmaRestartQuiet :
  assume property (@(posedge clk_i)
      !ring_restart_i || (past_valid_q && past_quiet_q && seq_stopped_i));

  // a stopped sequencer fires nothing and has no slot left in flight
  FormalDmaStoppedQuiet :
  assume property (@(posedge clk_i) !seq_stopped_i || (!fire_i && !slot_i.valid));

  // The AXI writer is cut from the proof, so its responses are free. They are
  // held to the rule that the writer keeps by its in-order burst queue.
  FormalDmaResponse :
  assume property (@(posedge clk_i)
      !rst_ni || !u_dma.resp_valid || u_dma.desc_outstanding_q[u_dma.resp_tag] != '0);

  // descriptor window from the retire pointer
  logic [DescW:0] held;
  logic [DescW:0] filled;
  logic [NumDesc-1:0] in_window;
  logic [NumDesc-1:0] counted;

  assign held   = u_dma.head_q - u_dma.ack_ptr_q;
  assign filled = u_dma.u_fill.fill_ptr_q - u_dma.ack_ptr_q;

  always_comb begin
    for (int d = 0; d < NumDesc; d++) begin
      in_window[d] = {1'b0, desc_t'(d) - u_dma.ack_ptr_q[DescW-1:0]} < held;
      counted[d]   = u_dma.desc_outstanding_q[d] != '0;
    end
  end

  // the DMA holds no part of a firing, the drain's idle state is zero
  logic empty;

  assign empty = u_dma.head_q == u_dma.ack_ptr_q && !u_dma.alloc_busy
      && u_dma.fifo_count == '0 && !u_dma.half_valid_q && !u_dma.fifo_write
      && u_dma.u_fill.bank_full_q == '0 && !u_dma.u_fill.land_valid_q
      && !u_dma.u_fill.filling_q && u_dma.u_drain.drain_state_q == '0
      && counted == '0 && !u_dma.cur_has_desc_q;

  // properties
  FormalDmaIdleEmpty :
  assert property (@(posedge clk_i) !rst_ni || dma_busy_o || empty);
  FormalDmaRestartIdle :
  assert property (@(posedge clk_i)
      !rst_ni || !ring_restart_i
      || (empty && !dma_busy_o && !u_dma.rollback && !u_dma.first_accept));
  FormalDmaRearmZero :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !past_restart_q
      || (u_dma.alloc_offset == '0 && ring_write_o == '0 && !u_dma.alloc_busy
      && u_dma.u_ring_alloc.ring_size_i == past_size_q && u_dma.u_drain.ring_size_i == past_size_q
      && u_dma.u_drain.ring_base_i == past_base_q));
  FormalDmaSizeRestart :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || u_dma.u_ring_alloc.ring_size_i == past_alloc_size_q
      || past_zero_rearm_q);
  FormalDmaRearmIdle :
  assert property (@(posedge clk_i) !rst_ni || !u_dma.alloc_rearm || !u_dma.alloc_busy);

  // lemmas
  FormalDmaRingCopy :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dma.ring_size_q == past_size_q && u_dma.ring_base_q == past_base_q));
  FormalDmaWindow :
  assert property (@(posedge clk_i)
      !rst_ni || (held <= (DescW + 1)'(NumDesc) && filled <= held
      && u_dma.desc_valid_q == in_window && (counted & ~in_window) == '0));
  FormalDmaFillHeld :
  assert property (@(posedge clk_i)
      !rst_ni || ((!u_dma.u_fill.bank_full_q[0] || in_window[u_dma.u_fill.bank_desc_q[0]])
      && (!u_dma.u_fill.bank_full_q[1] || in_window[u_dma.u_fill.bank_desc_q[1]])
      && (!u_dma.u_fill.land_valid_q || in_window[u_dma.u_fill.land_desc_q])
      && (!u_dma.u_fill.filling_q || filled != held)));
  FormalDmaDrainBank :
  assert property (@(posedge clk_i)
      !rst_ni || u_dma.u_drain.drain_state_q == '0
      || u_dma.u_fill.bank_full_q[u_dma.u_drain.drain_bank_q]);
  FormalDmaCurrentHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dma.cur_has_desc_q || in_window[u_dma.cur_desc_q]);
  FormalDmaAllocHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dma.alloc_busy || (held != '0 && filled != held
      && u_dma.alloc_desc_q == desc_t'(u_dma.head_q - 1'b1)
      && !u_dma.desc_alloc_done_q[u_dma.alloc_desc_q]
      && !u_dma.desc_killed_q[u_dma.alloc_desc_q] && !u_dma.stopped_q));

endmodule
