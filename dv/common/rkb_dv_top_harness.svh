  import rkb_pkg::*;
  import rkb_dv_pkg::*;
  import rkb_dv_geometry_pkg::*;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic afe_clk;
  logic afe_rst_n;
  logic afe_valid;
  afe_frame_t afe_data;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  logic awvalid;
  logic awready;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;

  logic irq;
  logic trig_in;
  logic trig_out;
  logic [NumChannels-1:0] tx_pos;
  logic [NumChannels-1:0] tx_neg;
  logic tr;
  logic tgc_start;

  casc_sum_t casc_sum_in;
  casc_sum_t casc_sum_out;
  casc_mark_t casc_mark_in;
  casc_mark_t casc_mark_out;

  // observation points
  logic frame_entry;
  logic fifo_write;
  logic [SampleIdxW-1:0] fifo_depth;

  assign frame_entry = u_dut.u_afe_ingress.frame_entry_o;
  assign fifo_write = u_dut.u_out_dma.fifo_write;
  assign fifo_depth = SampleIdxW'(u_dut.u_out_dma.fifo_depth);

  rkb_dv_core_clock u_clock (
    .clk_o  (clk),
    .rst_no (rst_n),
    .cycle_o(cycle)
  );

  rkb_dv_watchdog #(
    .DefaultLimit(WatchdogCycles)
  ) u_watchdog (
    .clk_i  (clk),
    .cycle_i(cycle)
  );

  rkb_dv_afe_bfm u_afe (
    .clk_i      (clk),
    .cycle_i    (cycle),
    .afe_clk_o  (afe_clk),
    .afe_rst_no (afe_rst_n),
    .afe_valid_o(afe_valid),
    .afe_data_o (afe_data)
  );

  rkb_dv_firmware u_fw (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .cycle_i  (cycle),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  rkb_dv_axi_mem u_mem (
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

  rkb_dv_casc_bfm u_casc (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .local_sum_i (casc_sum_out),
    .local_mark_i(casc_mark_out),
    .casc_sum_o  (casc_sum_in),
    .casc_mark_o (casc_mark_in)
  );

  rkb_dv_pulser_mon u_pulser (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cycle_i    (cycle),
    .tx_pos_i   (tx_pos),
    .tx_neg_i   (tx_neg),
    .tr_i       (tr),
    .tgc_start_i(tgc_start),
    .trig_i     (trig_out)
  );

  rkb_dv_latency_mon u_latency (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .trig_i       (trig_out),
    .frame_entry_i(frame_entry),
    .fifo_write_i (fifo_write),
    .fifo_depth_i (fifo_depth)
  );

  rkb_dv_ring_checker u_ring ();

  rkb_dv_cover u_cover (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .prdata_i     (prdata),
    .pready_i     (pready),
    .pslverr_i    (pslverr),
    .bvalid_i     (bvalid),
    .bready_i     (bready),
    .bresp_i      (bresp),
    .afe_rst_ni   (afe_rst_n),
    .trig_i       (trig_out),
    .frame_entry_i(frame_entry),
    .casc_sum_i   (casc_sum_in),
    .casc_sum_o   (casc_sum_out),
    .casc_mark_i  (casc_mark_in)
  );

  rkb_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .afe_clk_i      (afe_clk),
    .afe_rst_ni     (afe_rst_n),
    .afe_valid_i    (afe_valid),
    .afe_data_i     (afe_data),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .irq_o          (irq),
    .trig_i         (trig_in),
    .trig_o         (trig_out),
    .tx_pos_o       (tx_pos),
    .tx_neg_o       (tx_neg),
    .tr_o           (tr),
    .tgc_start_o    (tgc_start),
    .casc_sum_i     (casc_sum_in),
    .casc_sum_o     (casc_sum_out),
    .casc_mark_i    (casc_mark_in),
    .casc_mark_o    (casc_mark_out)
  );

  initial trig_in = 1'b0;

  // event table accesses may wait for its clear after every core reset
  always @(posedge rst_n) u_fw.event_clear_end = cycle + 2 + EventClearCycles;

  // frame entry rule: a frame sampled between core edges c - 1 and c enters in cycle c + 2
  bit entry_check = 1'b0;
  int unsigned entry_errors = 0;
  longint unsigned entries_seen = 0;
  longint last_entry = -1;
  int entry_period_min = 0;
  int entry_period_max = 0;

  always @(posedge clk) begin
    if (rst_n && frame_entry === 1'b1) begin
      entries_seen++;
      if (entry_check && !(u_afe.sampled_frame.exists(cycle - FrameEntryDelay) ||
                           (u_afe.sampled_frame.exists(cycle - FrameEntryDelay - 1) &&
                            !u_afe.sampled_clean[cycle - FrameEntryDelay - 1]))) begin
        entry_errors++;
        dv_error($sformatf("frame entry in cycle %0d without a frame sampled before edge %0d",
                           cycle, cycle - FrameEntryDelay));
      end
      if (last_entry >= 0) begin
        if (entry_period_min == 0 || int'(longint'(cycle) - last_entry) < entry_period_min)
          entry_period_min = int'(longint'(cycle) - last_entry);
        if (int'(longint'(cycle) - last_entry) > entry_period_max)
          entry_period_max = int'(longint'(cycle) - last_entry);
      end
      last_entry = longint'(cycle);
    end
    if (rst_n && entry_check && frame_entry !== 1'b1 &&
        u_afe.sampled_frame.exists(cycle - FrameEntryDelay) &&
        u_afe.sampled_clean[cycle - FrameEntryDelay]) begin
      entry_errors++;
      dv_error($sformatf("frame %0d sampled before edge %0d did not enter in cycle %0d",
                         u_afe.sampled_frame[cycle - FrameEntryDelay], cycle - FrameEntryDelay,
                         cycle));
    end
  end

  // common start: clocks, AFE stream and a core reset
  task automatic harness_start(int unsigned reset_cycles = 20);
    u_afe.start();
    u_clock.reset_core(reset_cycles);
    u_afe.reset_release();
    repeat (100) @(posedge clk);
  endtask

  // ends the run: prints the result and returns
  task automatic harness_finish();
    if (u_pulser.both_high_errors != 0)
      dv_error($sformatf("pulser drove both levels in %0d cycles", u_pulser.both_high_errors));
    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  endtask
