`include "rkb_formal_int_status.sv"

module tb_formal_int_status
  import rkb_pkg::*;
;

  localparam int Cycles = 40000;
  localparam int ResetPeriod = 10000;
  localparam int MinSameCycle = 200;
  localparam int MinCleared = 500;
  localparam int MinHeld = 500;
  localparam int MinReads = 1000;
  localparam int MinIrq = 1000;
  localparam int MinResets = 3;
  localparam int HalfPeriod = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  table_rsp_t table_rsp = '0;
  logic tables_locked = 1'b0;
  logic shadow_locked = 1'b0;
  status_t status = '0;
  logic dma_busy = 1'b0;
  logic [EventCountW-1:0] active_length = '0;
  count_t count = '0;
  logic [NumAfeLanes-1:0][15:0] pattern_errors = '0;
  irq_src_t irq_src = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  cmd_t cmd;
  logic ring_restart;
  table_req_t table_req;
  logic irq;
  longint unsigned cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(Cycles + 1000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_dv_apb_driver u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  rkb_formal_int_status u_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hf),
      .pprot_i         (3'b000),
      .table_rsp_i     (table_rsp),
      .tables_locked_i (tables_locked),
      .shadow_locked_i (shadow_locked),
      .status_i        (status),
      .dma_busy_i      (dma_busy),
      .active_length_i (active_length),
      .count_i         (count),
      .pattern_errors_i(pattern_errors),
      .irq_src_i       (irq_src),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .cmd_o           (cmd),
      .ring_restart_o  (ring_restart),
      .table_req_o     (table_req),
      .irq_o           (irq)
  );

  // interrupt sources pulse at a rate that changes every 1,000 cycles, so that bits
  // both stay clear and meet a clearing write in the same cycle
  int event_rate = 10;

  always @(posedge clk) begin
    #1;
    if (cycle % 1000 == 0) event_rate = $urandom_range(30);
    irq_src = '0;
    for (int b = 0; b < NumIrq; b++) begin
      if ($urandom_range(99) < event_rate) irq_src[b] = 1'b1;
    end
    if ($urandom_range(99) < 4) tables_locked = !tables_locked;
    if ($urandom_range(99) < 4) dma_busy = !dma_busy;
    status = status_t'({$urandom, $urandom, $urandom});
    status.running = tables_locked;
    count = '0;
    if ($urandom_range(99) < 10) count = count_t'({$urandom, $urandom});
  end

  // tables answer once, one to four cycles after the request, on the falling edge
  int table_wait = 0;
  bit table_answered = 1'b0;

  always @(negedge clk) begin
    table_rsp = '0;
    if (!table_req.valid) begin
      table_wait = $urandom_range(4, 1);
      table_answered = 1'b0;
    end else if (!table_answered && table_wait > 1) begin
      table_wait--;
    end else if (!table_answered) begin
      table_rsp.ready = 1'b1;
      table_rsp.error = $urandom_range(99) < 5;
      table_rsp.rdata = $urandom;
      table_answered  = 1'b1;
    end
  end

  // outcome of every bit of every accepted INT_STATUS write
  int same_cycle = 0;
  int cleared = 0;
  int held = 0;
  int reads = 0;
  int irq_cycles = 0;
  int resets = 0;

  always @(posedge clk) begin
    if (rst_n && irq) irq_cycles++;
    if (rst_n && u_formal.write_accepted) begin
      for (int b = 0; b < NumIrq; b++) begin
        if (pwdata[b] && u_formal.event_bits[b]) same_cycle++;
        else if (pwdata[b] && u_formal.int_status[b]) cleared++;
        else if (!pwdata[b] && u_formal.int_status[b]) held++;
      end
    end
    if (rst_n && u_formal.status_read && pready) reads++;
  end

  function automatic logic [ApbAddrW-1:0] pick_address();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 60) return RegIntStatus;
    if (choice < 75) return RegIntEnable;
    if (choice < 80) return RegFrameCount;
    if (choice < 85) return RegStatus;
    if (choice < 90) return RegCmd;
    if (choice < 95) return RegPrfPeriod;
    return TableMapBase + 16'h0004;
  endfunction

  // one APB4 transfer, back to back with the next one or after idle cycles
  task automatic transfer();
    logic [ApbDataW-1:0] rdata;
    bit err;
    int wait_cycles;
    bit write;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] wdata;
    write = $urandom_range(99) < 65;
    addr  = pick_address();
    wdata = $urandom;
    if ($urandom_range(99) < 20) wdata = '1;
    u_apb.transfer(write, addr, wdata, rdata, err, wait_cycles);
    if ($urandom_range(99) < 40) repeat ($urandom_range(3)) @(posedge clk);
  endtask

  initial begin
    void'($urandom(14));

    // a falling edge at start, so the asynchronous reset takes effect at once
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (cycle < Cycles) begin
      transfer();
      if (cycle % ResetPeriod < 20 && cycle > 20) begin
        @(posedge clk);
        #1 rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
        repeat (20) @(posedge clk);
        #1;
      end
    end
    if (same_cycle < MinSameCycle || cleared < MinCleared || held < MinHeld || reads < MinReads
        || irq_cycles < MinIrq || resets < MinResets) begin
      $fatal(1, "too few cases: %0d, %0d, %0d bits set, cleared, held, %0d reads, %0d irq, %0d resets",
             same_cycle, cleared, held, reads, irq_cycles, resets);
    end
    $display("INT_STATUS writes: %0d bits set by an event in the write cycle, %0d cleared, %0d held",
             same_cycle, cleared, held);
    $display("%0d INT_STATUS reads, %0d cycles with irq_o high, %0d resets", reads, irq_cycles,
             resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
