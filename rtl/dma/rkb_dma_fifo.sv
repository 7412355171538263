`include "rkb_assert.svh"

module rkb_dma_fifo #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 768,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             read_i,
    output logic [Width-1:0] rdata_o,
    output logic [  AddrW:0] count_o
);

  logic [AddrW:0] write_ptr_q;
  logic [AddrW:0] read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (write_i) write_ptr_q <= write_ptr_q + 1'b1;
      if (read_i) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  assign count_o = write_ptr_q - read_ptr_q;

  rkb_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_ptr_q[AddrW-1:0]),
      .rdata_o(rdata_o),
      .we_i   (write_i),
      .waddr_i(write_ptr_q[AddrW-1:0]),
      .wdata_i(wdata_i)
  );

  `RKB_ASSERT_INIT(DmaFifoDepthPow2, Depth == 2 ** AddrW)
  `RKB_ASSERT(DmaFifoNoOverflow, write_i |-> (count_o < (AddrW + 1)'(Depth)) || read_i)
  `RKB_ASSERT(DmaFifoNoUnderflow, read_i |-> count_o != '0)

endmodule
