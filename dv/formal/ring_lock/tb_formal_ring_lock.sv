`include "rkb_formal_ring_lock.sv"

module tb_formal_ring_lock
  import rkb_pkg::*;
;

  localparam int Cycles = 60000;
  localparam int ResetPeriod = 15000;
  localparam int MinAccepted = 500;
  localparam int MinRefused = 200;
  localparam int MinLateClear = 10;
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

  rkb_formal_ring_lock u_formal (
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

  // sequencer and DMA flags, held for random spans and changed in any cycle
  always @(posedge clk) begin
    #1;
    if ($urandom_range(99) < 4) tables_locked = !tables_locked;
    if ($urandom_range(99) < (dma_busy ? 6 : 3)) dma_busy = !dma_busy;
    if ($urandom_range(999) < 5) shadow_locked = !shadow_locked;
    status = status_t'({$urandom, $urandom, $urandom});
    status.running = tables_locked;
    active_length = EventCountW'($urandom);
    count = '0;
    if ($urandom_range(99) < 10) count = count_t'({$urandom, $urandom});
    irq_src = '0;
    if ($urandom_range(99) < 10) irq_src = irq_src_t'($urandom);
    if ($urandom_range(99) < 2) pattern_errors[$urandom_range(NumAfeLanes-1)] = 16'($urandom);
  end

  // tables answer once, one to four cycles after the request, on the falling edge
  // so that the request has settled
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

  // outcome of every ring register write, by the flags of its access cycle
  int   accepted = 0;
  int   refused_running = 0;
  int   refused_busy = 0;
  int   refused_both = 0;
  int   late_clear = 0;
  int   restarts = 0;
  int   resets = 0;
  logic past_busy = 1'b0;
  logic ring_address;

  assign ring_address = paddr == RegRingBaseLo || paddr == RegRingBaseHi || paddr == RegRingSize;

  always @(posedge clk) begin
    if (rst_n && ring_restart) restarts++;
    if (psel && penable && pready && pwrite && ring_address) begin
      if (!pslverr) accepted++;
      else if (tables_locked && dma_busy) refused_both++;
      else if (tables_locked) refused_running++;
      else refused_busy++;
      if (!pslverr && past_busy) late_clear++;
    end
    past_busy <= dma_busy;
  end

  function automatic logic [ApbAddrW-1:0] pick_address();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 20) return RegRingBaseLo;
    if (choice < 35) return RegRingBaseHi;
    if (choice < 55) return RegRingSize;
    if (choice < 65) return RegRingRead;
    if (choice < 70) return RegCmd;
    if (choice < 75) return RegStatus;
    if (choice < 78) return RegRingWrite;
    if (choice < 81) return RegPrfPeriod;
    if (choice < 84) return RegTrLead;
    if (choice < 87) return RegDropCount;
    if (choice < 90) return RegIntStatus;
    if (choice < 92) return 16'h001C;
    if (choice < 96) return TableMapBase + 16'h0004;
    return TableEventBase;
  endfunction

  // one APB4 transfer, back to back with the next one or after idle cycles
  task automatic transfer();
    logic [ApbDataW-1:0] rdata;
    bit err;
    int wait_cycles;
    bit write;
    logic [ApbAddrW-1:0] addr;
    write = $urandom_range(99) < 75;
    addr  = pick_address();
    u_apb.transfer(write, addr, $urandom, rdata, err, wait_cycles);
    if ($urandom_range(99) < 40) repeat ($urandom_range(3)) @(posedge clk);
  endtask

  initial begin
    void'($urandom(12));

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
    if (accepted < MinAccepted || refused_running < MinRefused || refused_busy < MinRefused
        || refused_both < MinRefused || late_clear < MinLateClear || resets < MinResets) begin
      $fatal(1,
             "too few cases: %0d accepted (%0d as busy cleared), %0d, %0d, %0d refused, %0d resets",
             accepted, late_clear, refused_running, refused_busy, refused_both, resets);
    end
    if (restarts != accepted) $fatal(1, "%0d ring restarts for %0d writes", restarts, accepted);
    $display("%0d ring writes accepted, %0d refused while running, %0d while busy, %0d both",
             accepted, refused_running, refused_busy, refused_both);
    $display("%0d accepted in the cycle after busy cleared, %0d ring restarts, %0d resets",
             late_clear, restarts, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
