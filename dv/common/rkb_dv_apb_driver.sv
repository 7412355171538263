module rkb_dv_apb_driver
  import rkb_pkg::*;
(
    input  logic                clk_i,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
  end

  // bus phases, applied at once
  task automatic setup_phase(input bit write, input logic [ApbAddrW-1:0] addr,
                             input logic [ApbDataW-1:0] wdata);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = wdata;
  endtask

  task automatic access_phase();
    penable_o = 1'b1;
  endtask

  task automatic idle_phase();
    psel_o = 1'b0;
    penable_o = 1'b0;
  endtask

  // One transfer driven on falling edges. PREADY is sampled just after each
  // falling edge of the access phase, and the bus is released just after the
  // rising edge that completes the transfer, so a following call starts its
  // setup phase in the next cycle.
  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                          output bit err, output int wait_cycles);
    @(negedge clk_i);
    setup_phase(write, addr, wdata);
    @(negedge clk_i);
    access_phase();
    wait_cycles = 0;
    #1;
    while (!pready_i) begin
      @(negedge clk_i);
      #1;
      wait_cycles++;
    end
    rdata = prdata_i;
    err   = pslverr_i;
    @(posedge clk_i);
    #1;
    idle_phase();
  endtask

endmodule
