`include "rkb_formal_dma_ring.sv"

module tb_formal_dma_ring
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
;

  localparam int Cycles = 120000;
  localparam int ResetPeriod = 40000;
  localparam int DrainLimit = 20000;
  localparam int MinRestarts = 100;
  localparam int MinEdgeRestarts = 40;
  localparam int MinLoadedRestarts = 40;
  localparam int MinRecords = 200;
  localparam int MinStops = 5;
  localparam int MinAborts = 20;
  localparam int MinResets = 2;
  localparam int MaxRingPages = 7;
  localparam int PageBytes = 4096;
  localparam int HalfPeriod = 5;
  localparam logic [AxiAddrW-1:0] RingBases[4] = '{
      40'h00_0000_0000,
      40'h00_1234_5000,
      40'h12_3450_0000,
      40'hFF_FFFF_0000
  };

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  cfg_t                              cfg = '0;
  cmd_t                              cmd = '0;
  event_t                            event_next = '0;
  logic                              ring_restart = 1'b0;
  logic                              seq_stopped = 1'b1;
  logic                              fire = 1'b0;
  logic            [           31:0] frame_count = '0;
  logic                              abort = 1'b0;
  out_vec_t                          data = '0;
  slot_t                             slot = '0;
  logic                              awvalid;
  logic                              awready;
  logic            [     AxiIdW-1:0] awid;
  logic            [   AxiAddrW-1:0] awaddr;
  logic            [            7:0] awlen;
  logic            [            2:0] awsize;
  logic            [            1:0] awburst;
  logic            [            3:0] awcache;
  logic            [            2:0] awprot;
  logic                              wvalid;
  logic                              wready;
  logic            [   AxiDataW-1:0] wdata;
  logic            [   AxiStrbW-1:0] wstrb;
  logic                              wlast;
  logic                              bvalid;
  logic                              bready;
  logic            [     AxiIdW-1:0] bid;
  logic            [            1:0] bresp;
  logic            [RingOffsetW-1:0] ring_write;
  logic                              dma_stopped;
  logic                              dma_busy;
  longint unsigned                   cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(64'(Cycles + 2 * DrainLimit))
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_formal_dma_ring u_formal (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .event_i       (event_next),
      .ring_restart_i(ring_restart),
      .seq_stopped_i (seq_stopped),
      .fire_i        (fire),
      .frame_count_i (frame_count),
      .abort_i       (abort),
      .data_i        (data),
      .slot_i        (slot),
      .awvalid_o     (awvalid),
      .awready_i     (awready),
      .awid_o        (awid),
      .awaddr_o      (awaddr),
      .awlen_o       (awlen),
      .awsize_o      (awsize),
      .awburst_o     (awburst),
      .awcache_o     (awcache),
      .awprot_o      (awprot),
      .wvalid_o      (wvalid),
      .wready_i      (wready),
      .wdata_o       (wdata),
      .wstrb_o       (wstrb),
      .wlast_o       (wlast),
      .bvalid_i      (bvalid),
      .bready_o      (bready),
      .bid_i         (bid),
      .bresp_i       (bresp),
      .ring_write_o  (ring_write),
      .dma_stopped_o (dma_stopped),
      .dma_busy_o    (dma_busy)
  );

  rkb_dv_axi_mem u_memory (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp)
  );

  int restarts = 0;
  int edge_restarts = 0;
  int loaded_restarts = 0;
  int records = 0;
  int stops = 0;
  int rearms = 0;
  int aborts = 0;
  int resets = 0;
  bit consuming = 1'b1;

  // one clock cycle, inputs change just after the edge
  task automatic step();
    logic [RingOffsetW-1:0] last_write;
    logic last_stopped;
    bit error_free;
    last_write   = ring_write;
    last_stopped = dma_stopped;
    @(posedge clk);
    #1;
    fire = 1'b0;
    abort = 1'b0;
    slot = '0;
    ring_restart = 1'b0;
    cmd = '0;
    if (rst_n && ring_write != last_write && ring_write != '0) records++;
    if (rst_n && dma_stopped && !last_stopped) stops++;

    // firmware reads the ring up to RING_WRITE, and rearms a stopped DMA
    if (consuming && $urandom_range(99) < 10) cfg.ring_read = ring_write;
    if (dma_stopped && $urandom_range(99) < 3) begin
      cmd.ring_rearm = 1'b1;
      rearms++;
    end else if ($urandom_range(999) < 2) begin
      cmd.ring_rearm = 1'b1;
    end

    // an error response a few bursts ahead, once the last one has passed
    error_free = u_memory.error_bursts.size() == 0
        || u_memory.error_bursts[0] < longint'(u_memory.aw_count);
    if (error_free && $urandom_range(2999) == 0) begin
      u_memory.error_bursts.delete();
      u_memory.error_bursts.push_back(longint'(u_memory.aw_count + 64'($urandom_range(1, 20))));
    end
  endtask

  task automatic beam_slot(int depth, int count);
    slot = '0;
    slot.valid = 1'b1;
    slot.beam = 1'b1;
    slot.first = depth == 0;
    slot.last = depth == count - 1;
    slot.depth = DepthW'(depth);
    slot.drop = $urandom_range(199) == 0;
    for (int l = 0; l < MaxLines; l++) begin
      data[l].i = OutW'($urandom);
      data[l].q = OutW'($urandom);
    end
  endtask

  // one firing from fire to its last slot, possibly aborted
  task automatic run_firing();
    int count;
    int abort_at;
    int sent;
    int length_kind;
    length_kind = $urandom_range(3);
    case (length_kind)
      0: count = $urandom_range(1, 8);
      1: count = 8 * $urandom_range(1, 6);
      default: count = $urandom_range(9, 60);
    endcase
    abort_at = $urandom_range(99) < 8 ? $urandom_range(count) : -1;
    sent = count;

    step();
    event_next = '0;
    event_next.entry.ctrl.lines = LineCountW'($urandom_range(1, MaxLines));
    event_next.entry.ctrl.compound = compound_e'($urandom_range(3));
    event_next.entry.depth_count = DepthCountW'(count);
    event_next.event_index = EventW'($urandom);
    fire = 1'b1;
    frame_count = $urandom;
    repeat ($urandom_range(20, 40)) step();
    slot.valid = 1'b1;
    repeat (2) step();

    for (int j = 0; j < sent; j++) begin
      if (j == abort_at) begin
        abort = 1'b1;
        aborts++;
        sent = j + $urandom_range(0, 2);
        if (sent > count) sent = count;
        step();
        if (j == sent) break;
      end
      beam_slot(j, count);
      repeat ($urandom_range(1, 4)) step();
    end
    repeat ($urandom_range(20, 30)) step();
  endtask

  // the sequencer stops, the DMA drains and firmware may write the ring
  task automatic ring_change();
    int waited;
    bit at_edge;
    logic [RingOffsetW-1:0] write_before;
    seq_stopped = 1'b1;
    waited = 0;
    while (dma_busy) begin
      step();
      waited++;
      if (waited > DrainLimit) $fatal(1, "DMA still busy %0d cycles after the stop", waited);
    end
    at_edge = waited > 0;
    if ($urandom_range(99) < 30) begin
      repeat ($urandom_range(1, 5)) step();
      at_edge = 1'b0;
    end
    write_before = ring_write;

    // the write whose access cycle saw STATUS.DMA busy clear restarts the ring
    step();
    if ($urandom_range(99) < 85) begin
      ring_restart  = 1'b1;
      cfg.ring_size = RingOffsetW'($urandom_range(MaxRingPages) * PageBytes);
      if (cfg.ring_size == '0 && $urandom_range(3) != 0) cfg.ring_size = RingOffsetW'(PageBytes);
      cfg.ring_base = RingBases[$urandom_range(3)];
      cfg.ring_read = '0;
      restarts++;
      if (at_edge) edge_restarts++;
      if (write_before != '0) loaded_restarts++;
      step();
      if (ring_write != '0) $fatal(1, "RING_WRITE %0h after a ring restart", ring_write);
    end
    consuming   = $urandom_range(99) < 90;
    seq_stopped = 1'b0;
  endtask

  task automatic core_reset();
    seq_stopped = 1'b1;
    step();
    rst_n = 1'b0;
    u_memory.error_bursts.delete();
    cfg.ring_base = '0;
    cfg.ring_size = '0;
    cfg.ring_read = '0;
    resets++;
    repeat ($urandom_range(3, 1)) step();
    rst_n = 1'b1;
    step();
  endtask

  longint unsigned next_reset = 64'(ResetPeriod);

  initial begin
    void'($urandom(21));
    u_memory.set_stall(0, 30, 20);
    u_memory.set_stall(1, 30, 20);
    u_memory.set_stall(2, 40, 40);

    // a falling edge at start, so the asynchronous reset takes effect at once
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    while (cycle < 64'(Cycles)) begin
      if (cycle >= next_reset) begin
        core_reset();
        next_reset += 64'(ResetPeriod);
      end
      ring_change();
      repeat ($urandom_range(1, 6)) run_firing();
    end
    ring_change();

    $display(
        "%0d ring restarts, %0d in the first cycle after busy cleared, %0d with RING_WRITE set",
        restarts, edge_restarts, loaded_restarts);
    $display("%0d RING_WRITE steps, %0d stops on AXI errors, %0d rearms, %0d aborts, %0d resets",
             records, stops, rearms, aborts, resets);
    if (restarts < MinRestarts || edge_restarts < MinEdgeRestarts
        || loaded_restarts < MinLoadedRestarts || records < MinRecords || stops < MinStops
        || rearms < MinStops || aborts < MinAborts || resets < MinResets) begin
      $fatal(1, "too few cases");
    end
    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
