// AXI4 write slave with a sparse memory, random and clustered stalls, error
// injection by address and protocol checks for the DMA unit tests
module rkb_dv_dma_slave
  import rkb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic [         3:0] awcache_i,
    input  logic [         2:0] awprot_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o
);

  localparam int unsigned Beats = 4;
  localparam int unsigned MaxOutstanding = AxiMaxOutstanding;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // stall settings, written by the testbench
  int unsigned                ready_percent = 100;
  int unsigned                run_chance = 0;  // per 100,000 cycles
  int unsigned                run_max = 0;
  int unsigned                response_delay_max = 6;
  bit                         hold_ready = 1'b0;
  bit                         hold_responses = 1'b0;

  // error injection: the next burst to this address answers SLVERR
  bit                         error_armed = 1'b0;
  logic        [AxiAddrW-1:0] error_addr;
  int unsigned                errors_sent = 0;

  // memory, one entry per 16-byte word
  logic        [AxiDataW-1:0] mem                                   [longint unsigned];

  // statistics
  int unsigned                bursts = 0;
  int unsigned                beats = 0;
  int unsigned                max_outstanding = 0;
  int unsigned                stall_cycles = 0;
  int unsigned                protocol_errors = 0;

  int unsigned                run_left = 0;
  bit                         stall_now;

  // alternating stall and free runs of 1 to run_max cycles each, as in the
  // top-level memory model
  bit                         alternate = 1'b0;
  bit                         alternate_stalled = 1'b0;
  int unsigned                alternate_left = 0;

  typedef struct {logic [AxiAddrW-1:0] addr;} aw_entry_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } b_entry_t;

  aw_entry_t                      aw_queue        [$];
  logic            [AxiDataW-1:0] w_queue         [$];
  b_entry_t                       b_queue         [$];
  longint unsigned                cycle = 0;
  int unsigned                    outstanding = 0;

  function automatic logic [AxiDataW-1:0] read_word(logic [AxiAddrW-1:0] addr);
    longint unsigned key;
    key = longint'(addr) >> 4;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void write_word(logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data);
    mem[longint'(addr)>>4] = data;
  endfunction

  // stall pattern
  always @(posedge clk_i) begin
    if (run_left != 0) begin
      run_left--;
    end else if (run_chance != 0 && $urandom_range(0, 99_999) < run_chance) begin
      run_left = $urandom_range(1, run_max);
    end
    if (alternate) begin
      if (alternate_left == 0) begin
        alternate_stalled = !alternate_stalled;
        alternate_left = $urandom_range(1, run_max);
      end
      alternate_left--;
    end
    stall_now = hold_ready || (alternate && alternate_stalled) || (run_left != 0)
             || ($urandom_range(0, 99) >= ready_percent);
    if (stall_now) stall_cycles++;
  end

  // previous-cycle values for the stability rules
  logic                aw_wait_q;
  logic [AxiAddrW-1:0] awaddr_q;
  logic                w_wait_q;
  logic [AxiDataW-1:0] wdata_q;
  logic                wlast_q;

  function automatic void protocol_error(string what);
    $error("axi slave: %s", what);
    protocol_errors++;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni && (awvalid_i !== 1'b0 || wvalid_i !== 1'b0)) begin
      protocol_error("valid asserted in reset");
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= RespOkay;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      outstanding = 0;
    end else begin
      cycle++;

      // handshakes of the cycle that just ended
      if (awvalid_i && awready_o) begin
        if (awid_i != '0 || awlen_i != 8'(Beats - 1) || awsize_i != 3'd4 || awburst_i != 2'b01
            || awcache_i != 4'b0011 || awprot_i != 3'b000) begin
          protocol_error($sformatf(
                         "burst attributes id %0d len %0d size %0d burst %0d",
                         awid_i,
                         awlen_i,
                         awsize_i,
                         awburst_i
                         ));
        end
        if (awaddr_i[5:0] != '0) protocol_error($sformatf("unaligned burst %h", awaddr_i));
        aw_queue.push_back('{addr: awaddr_i});
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > MaxOutstanding) begin
          protocol_error($sformatf("more than %0d bursts outstanding", MaxOutstanding));
        end
      end
      if (wvalid_i && wready_o) begin
        if (wstrb_i != '1) protocol_error("partial strobe");
        w_queue.push_back(wdata_i);
        beats++;
        if (wlast_i != (w_queue.size() % Beats == 0)) protocol_error("wlast misplaced");
      end

      // valid held with a stable payload until accepted
      if (aw_wait_q && (!awvalid_i || awaddr_i != awaddr_q))
        protocol_error("aw dropped or changed");
      if (w_wait_q && (!wvalid_i || wdata_i != wdata_q || wlast_i != wlast_q)) begin
        protocol_error("w dropped or changed");
      end
      aw_wait_q <= awvalid_i && !awready_o;
      awaddr_q  <= awaddr_i;
      w_wait_q  <= wvalid_i && !wready_o;
      wdata_q   <= wdata_i;
      wlast_q   <= wlast_i;
      if (bready_i !== 1'b1) protocol_error("bready low out of reset");

      // complete bursts in address order
      while (aw_queue.size() != 0 && w_queue.size() >= Beats) begin
        aw_entry_t aw;
        logic [1:0] resp;
        aw   = aw_queue.pop_front();
        resp = RespOkay;
        if (error_armed && aw.addr == error_addr) begin
          error_armed = 1'b0;
          resp = RespSlvErr;
          errors_sent++;
        end
        for (int b = 0; b < Beats; b++) begin
          logic [AxiDataW-1:0] data;
          data = w_queue.pop_front();
          if (resp == RespOkay) write_word(aw.addr + AxiAddrW'(16 * b), data);
        end
        bursts++;
        b_queue.push_back('{due: cycle + longint'($urandom_range(1, response_delay_max)),
                          resp: resp});
      end

      // responses in order
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        outstanding--;
      end
      if (!hold_responses && (!bvalid_o || bready_i) && b_queue.size() != 0
          && b_queue[0].due <= cycle) begin
        b_entry_t b;
        b = b_queue.pop_front();
        bvalid_o <= 1'b1;
        bresp_o  <= b.resp;
        bid_o    <= '0;
      end

      awready_o <= !stall_now;
      wready_o  <= !stall_now;
    end
  end

endmodule
