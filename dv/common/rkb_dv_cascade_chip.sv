module rkb_dv_cascade_chip
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  longint unsigned       cycle_i,
  input  int unsigned           chip_i,
  input  logic                  trig_i,
  output logic                  trig_o,
  input  casc_sum_t             casc_sum_i,
  output casc_sum_t             casc_sum_o,
  input  casc_mark_t            casc_mark_i,
  output casc_mark_t            casc_mark_o,
  output logic                  frame_entry_o,
  output logic                  fifo_write_o,
  output logic [SampleIdxW-1:0] fifo_depth_o,

  // AXI master, served by the memory model of this chip outside the wrapper
  output logic                  awvalid_o,
  input  logic                  awready_i,
  output logic [AxiIdW-1:0]     awid_o,
  output logic [AxiAddrW-1:0]   awaddr_o,
  output logic [7:0]            awlen_o,
  output logic [2:0]            awsize_o,
  output logic [1:0]            awburst_o,
  output logic [3:0]            awcache_o,
  output logic [2:0]            awprot_o,
  output logic                  wvalid_o,
  input  logic                  wready_i,
  output logic [AxiDataW-1:0]   wdata_o,
  output logic [AxiStrbW-1:0]   wstrb_o,
  output logic                  wlast_o,
  input  logic                  bvalid_i,
  output logic                  bready_o,
  input  logic [AxiIdW-1:0]     bid_i,
  input  logic [1:0]            bresp_i
);

  // kept out of line and without parameters, so both chips share one C++ model of the
  // wrapper and its rkb_top; a parameter would give each chip its own copy of both
  /* verilator no_inline_module */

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

  logic irq;
  logic [NumChannels-1:0] tx_pos;
  logic [NumChannels-1:0] tx_neg;
  logic tr;
  logic tgc_start;

  // observation points
  assign frame_entry_o = u_dut.u_afe_ingress.frame_entry_o;
  assign fifo_write_o = u_dut.u_out_dma.fifo_write;
  assign fifo_depth_o = SampleIdxW'(u_dut.u_out_dma.fifo_depth);

  rkb_dv_afe_bfm u_afe (
    .clk_i      (clk_i),
    .cycle_i    (cycle_i),
    .afe_clk_o  (afe_clk),
    .afe_rst_no (afe_rst_n),
    .afe_valid_o(afe_valid),
    .afe_data_o (afe_data)
  );

  rkb_dv_firmware u_fw (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cycle_i  (cycle_i),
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

  rkb_dv_pulser_mon u_pulser (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cycle_i    (cycle_i),
    .tx_pos_i   (tx_pos),
    .tx_neg_i   (tx_neg),
    .tr_i       (tr),
    .tgc_start_i(tgc_start),
    .trig_i     (trig_o)
  );

  rkb_dv_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cycle_i      (cycle_i),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .prdata_i     (prdata),
    .pready_i     (pready),
    .pslverr_i    (pslverr),
    .bvalid_i     (bvalid_i),
    .bready_i     (bready_o),
    .bresp_i      (bresp_i),
    .afe_rst_ni   (afe_rst_n),
    .trig_i       (trig_o),
    .frame_entry_i(frame_entry_o),
    .casc_sum_i   (casc_sum_i),
    .casc_sum_o   (casc_sum_o),
    .casc_mark_i  (casc_mark_i)
  );

  rkb_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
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
    .m_axi_awvalid_o(awvalid_o),
    .m_axi_awready_i(awready_i),
    .m_axi_awid_o   (awid_o),
    .m_axi_awaddr_o (awaddr_o),
    .m_axi_awlen_o  (awlen_o),
    .m_axi_awsize_o (awsize_o),
    .m_axi_awburst_o(awburst_o),
    .m_axi_awcache_o(awcache_o),
    .m_axi_awprot_o (awprot_o),
    .m_axi_wvalid_o (wvalid_o),
    .m_axi_wready_i (wready_i),
    .m_axi_wdata_o  (wdata_o),
    .m_axi_wstrb_o  (wstrb_o),
    .m_axi_wlast_o  (wlast_o),
    .m_axi_bvalid_i (bvalid_i),
    .m_axi_bready_o (bready_o),
    .m_axi_bid_i    (bid_i),
    .m_axi_bresp_i  (bresp_i),
    .irq_o          (irq),
    .trig_i         (trig_i),
    .trig_o         (trig_o),
    .tx_pos_o       (tx_pos),
    .tx_neg_o       (tx_neg),
    .tr_o           (tr),
    .tgc_start_o    (tgc_start),
    .casc_sum_i     (casc_sum_i),
    .casc_sum_o     (casc_sum_o),
    .casc_mark_i    (casc_mark_i),
    .casc_mark_o    (casc_mark_o)
  );

  // event table accesses may wait for its clear after every core reset
  always @(posedge rst_ni) u_fw.event_clear_end = cycle_i + 2 + EventClearCycles;

  // frame entry rule: a frame sampled between core edges c - 1 and c enters in cycle c + 2
  bit entry_check = 1'b0;
  int unsigned entry_errors = 0;

  always @(posedge clk_i) begin
    if (rst_ni && entry_check && frame_entry_o === 1'b1 &&
        !(u_afe.sampled_frame.exists(cycle_i - FrameEntryDelay) ||
          (u_afe.sampled_frame.exists(cycle_i - FrameEntryDelay - 1) &&
           !u_afe.sampled_clean[cycle_i - FrameEntryDelay - 1]))) begin
      entry_errors++;
      dv_error($sformatf("chip %0d: frame entry in cycle %0d without a frame sampled before edge %0d",
                         chip_i, cycle_i, cycle_i - FrameEntryDelay));
    end
    if (rst_ni && entry_check && frame_entry_o !== 1'b1 &&
        u_afe.sampled_frame.exists(cycle_i - FrameEntryDelay) &&
        u_afe.sampled_clean[cycle_i - FrameEntryDelay]) begin
      entry_errors++;
      dv_error($sformatf("chip %0d: frame %0d sampled before edge %0d did not enter in cycle %0d",
                         chip_i, u_afe.sampled_frame[cycle_i - FrameEntryDelay],
                         cycle_i - FrameEntryDelay, cycle_i));
    end
  end

  // register accesses are queued to one process per chip, so the APB tasks are compiled
  // once here rather than at every call site of the testbench
  typedef struct {
    bit write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
    longint unsigned start_edge;
  } apb_request_t;

  typedef struct {
    logic [31:0] data;
    logic err;
    longint unsigned done_edge;
  } apb_reply_t;

  apb_request_t apb_requests[$];
  apb_reply_t apb_replies[$];
  int unsigned apb_requested = 0;
  int unsigned apb_served = 0;

  initial begin
    apb_request_t request;
    apb_reply_t reply;
    forever begin
      wait (apb_requested != apb_served);
      request = apb_requests.pop_front();
      u_fw.u_host.apb_transfer(request.write, request.addr, request.data, reply.data, reply.err,
                               request.start_edge);
      reply.done_edge = u_fw.u_host.last_done_edge;
      u_fw.check_wait(request.addr, !request.write);
      apb_replies.push_back(reply);
      apb_served++;
    end
  end

  // every entry of this chip since reset, for the pairing of frames across the chips
  longint entries[$];

  always @(posedge clk_i) begin
    if (!rst_ni) entries.delete();
    else if (frame_entry_o === 1'b1) entries.push_back(longint'(cycle_i));
  end

endmodule
