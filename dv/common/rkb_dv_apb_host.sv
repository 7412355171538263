module rkb_dv_apb_host
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  longint unsigned     cycle_i,
  output logic                psel_o,
  output logic                penable_o,
  output logic                pwrite_o,
  output logic [ApbAddrW-1:0] paddr_o,
  output logic [ApbDataW-1:0] pwdata_o,
  output logic [3:0]          pstrb_o,
  output logic [2:0]          pprot_o,
  input  logic [ApbDataW-1:0] prdata_i,
  input  logic                pready_i,
  input  logic                pslverr_i
);

  int unsigned timeout_cycles = 5000;
  logic [3:0] strobe = 4'hF;
  logic [2:0] protection = 3'b000;
  bit busy = 1'b0;
  int unsigned transfers = 0;

  // completion edge and wait states of the last transfer
  longint unsigned last_done_edge = 0;
  int unsigned last_wait_cycles = 0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = 4'hF;
    pprot_o = 3'b000;
  end

  // start_edge 0 starts the setup phase at the next edge
  task automatic apb_transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                              input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                              output logic err, input longint unsigned start_edge = 0);
    int unsigned waited;
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    do @(posedge clk_i); while (start_edge != 0 && cycle_i + 1 < start_edge);
    if (start_edge != 0 && cycle_i + 1 != start_edge)
      dv_error($sformatf("apb: setup phase wanted at edge %0d, host free only at edge %0d",
                         start_edge, cycle_i + 1));

    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? strobe : 4'h0;
    pprot_o <= protection;
    @(posedge clk_i);
    penable_o <= 1'b1;

    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1) break;
      waited++;
      if (waited > timeout_cycles) begin
        dv_error($sformatf("apb: no PREADY within %0d cycles at address 0x%04h", timeout_cycles,
                           addr));
        break;
      end
    end
    rdata = prdata_i;
    err = (pready_i === 1'b1) ? pslverr_i : 1'b1;
    last_done_edge = cycle_i + 1;
    last_wait_cycles = waited;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  // a read whose setup phase starts between clock edges; prdata_i is sampled just
  // before and just after the setup signals change
  task automatic read_between_edges(input logic [ApbAddrW-1:0] addr,
                                    output logic [ApbDataW-1:0] rdata, output logic err,
                                    output bit changed);
    logic [ApbDataW-1:0] held;
    int unsigned waited;
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(negedge clk_i);
    held = prdata_i;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = addr;
    pwdata_o = '0;
    pstrb_o = 4'h0;
    pprot_o = protection;
    #1ps;
    changed = prdata_i !== held;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1 || waited > timeout_cycles) break;
      waited++;
    end
    rdata = prdata_i;
    err = (pready_i === 1'b1) ? pslverr_i : 1'b1;
    last_done_edge = cycle_i + 1;
    last_wait_cycles = waited;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  // drives an address while no transfer is under way, for the read data path checks
  task automatic idle_address(input logic [ApbAddrW-1:0] addr);
    while (busy) @(posedge clk_i);
    paddr_o = addr;
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                           output logic err);
    logic [ApbDataW-1:0] unused_rdata;
    apb_transfer(1'b1, addr, data, unused_rdata, err);
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          output logic err);
    apb_transfer(1'b0, addr, '0, data, err);
  endtask

  // protocol checks
  apb_quiet_in_reset: assert property (@(posedge clk_i)
    !rst_ni && cycle_i > 1 |-> (pready_i === 1'b0 && pslverr_i === 1'b0))
  else $error("apb: PREADY or PSLVERR not low in core reset");

  apb_err_with_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_o && penable_o && pslverr_i) |-> pready_i)
  else $error("apb: PSLVERR without PREADY");

  apb_known_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_o && penable_o) |-> !$isunknown(pready_i))
  else $error("apb: PREADY unknown in an access phase");

  apb_known_rdata: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_o && penable_o && pready_i && !pwrite_o) |-> !$isunknown(prdata_i))
  else $error("apb: PRDATA unknown at a read completion");

endmodule
