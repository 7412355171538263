`include "rkb_assert.svh"

// the entry RAM as a packed vector, because read_slang cannot index a memory
// through a hierarchical reference but takes one as a port
module rkb_formal_dma_fifo_entries #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 1
) (
    input  logic [Width-1:0]            mem_i      [Depth],
    output logic [Depth-1:0][Width-1:0] entries_o
);

  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    assign entries_o[e] = mem_i[e];
  end

endmodule

module rkb_formal_dma_fifo
  import rkb_pkg::*;
#(
    parameter  int unsigned Depth  = DmaFifoDepth,
    parameter  int unsigned Width  = $bits(out_vec_t),
    localparam int unsigned CountW = $clog2(Depth) + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              write_i,
    input  logic [Width-1:0]  wdata_i,
    input  logic              read_i,
    input  logic              track_i,
    output logic [Width-1:0]  rdata_o,
    output logic [CountW-1:0] count_o
);

  rkb_dma_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(write_i),
      .wdata_i(wdata_i),
      .read_i (read_i),
      .rdata_o(rdata_o),
      .count_o(count_o)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalFifoStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalFifoStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // writes and reads since reset, modulo twice the depth
  logic [CountW-1:0] write_count_q;
  logic [CountW-1:0] read_count_q;
  logic [CountW-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
      read_count_q  <= '0;
    end else begin
      if (write_i) write_count_q <= write_count_q + 1'b1;
      if (read_i) read_count_q <= read_count_q + 1'b1;
    end
  end

  assign held = write_count_q - read_count_q;

  // the users' side of the FIFO, as the RTL's own assertions state it
  FormalFifoWriteSpace :
  assume property (@(posedge clk_i) !rst_ni || !write_i || held < CountW'(Depth) || read_i);
  FormalFifoReadHeld :
  assume property (@(posedge clk_i) !rst_ni || !read_i || held != '0);

  // tracked entry
  logic              tracked_q;
  logic [CountW-1:0] track_index_q;
  logic [ Width-1:0] track_data_q;
  logic              track_start;
  logic              track_read;
  logic              past_track_read_q;
  logic              past_read_q;
  logic [ Width-1:0] past_rdata_q;

  assign track_start = write_i && track_i && !tracked_q;
  assign track_read  = tracked_q && read_i && read_count_q == track_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q         <= 1'b0;
      past_track_read_q <= 1'b0;
    end else begin
      tracked_q         <= track_start || (tracked_q && !track_read);
      past_track_read_q <= track_read;
    end
  end

  // the entry RAM has no reset, so a read in reset still loads rdata_o
  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_index_q <= write_count_q;
      track_data_q  <= wdata_i;
    end
    past_read_q  <= read_i;
    past_rdata_q <= rdata_o;
  end

  // properties
  FormalFifoCount :
  assert property (@(posedge clk_i) !rst_ni || count_o == held);
  FormalFifoDepth :
  assert property (@(posedge clk_i) !rst_ni || count_o <= CountW'(Depth));
  FormalFifoOrder :
  assert property (@(posedge clk_i) !rst_ni || !past_track_read_q || rdata_o == track_data_q);
  FormalFifoDataHeld :
  assert property (@(posedge clk_i) !rst_ni || past_read_q || rdata_o == past_rdata_q);
  FormalFifoReset :
  assert property (@(posedge clk_i) rst_ni || count_o == '0);

  // lemmas
  localparam int unsigned AddrW = CountW - 1;

  logic [Depth-1:0][Width-1:0] entries;

  rkb_formal_dma_fifo_entries #(
      .Depth(Depth),
      .Width(Width)
  ) u_entries (
      .mem_i    (u_fifo.u_entries.gen_flops.mem_q),
      .entries_o(entries)
  );

  FormalFifoHeld :
  assert property (@(posedge clk_i) !rst_ni || held <= CountW'(Depth));
  FormalFifoPointers :
  assert property (@(posedge clk_i)
      !rst_ni || (u_fifo.write_ptr_q == write_count_q && u_fifo.read_ptr_q == read_count_q));
  FormalFifoTrackHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !tracked_q || (CountW'(track_index_q - read_count_q) < held));
  FormalFifoTrackEntry :
  assert property (@(posedge clk_i)
      !rst_ni || !tracked_q || entries[track_index_q[AddrW-1:0]] == track_data_q);

endmodule
