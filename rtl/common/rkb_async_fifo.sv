`include "rkb_assert.svh"

module rkb_async_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned AddrW = 2
) (
    // write side
    input  logic             wclk_i,
    input  logic             wrst_ni,
    output logic             wrun_o,
    input  logic             wvalid_i,
    output logic             wready_o,
    input  logic [Width-1:0] wdata_i,

    // read side
    input  logic             rclk_i,
    input  logic             rrst_ni,
    output logic             rvalid_o,
    input  logic             rready_i,
    output logic [Width-1:0] rdata_o,

    // other side in reset, as a level on this side's clock
    output logic wpeer_reset_o,
    output logic rpeer_reset_o
);

  localparam int unsigned Depth = 2 ** AddrW;
  localparam int unsigned PtrW = AddrW + 1;
  localparam logic [PtrW-1:0] FullMask = PtrW'(3) << (PtrW - 2);

  function automatic logic [PtrW-1:0] bin_to_gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrW-1:0] gray_to_bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // The core reset clears both sides at once, and reaches the write side
  // through a reset synchronizer that asserts at once and releases on wclk_i.
  // The write reset only stops writes. Its level reaches the read side
  // through the peer reset synchronizer and two more stages on rclk_i, and
  // while that level is high the read side flushes synchronously. Both reset
  // inputs must be released synchronously to their own clocks.
  logic wpeer_rst_n;
  logic rpeer_rst_n;
  logic wside_rst_n;
  logic [PtrW-1:0] wptr_gray_q;
  logic [PtrW-1:0] wptr_bin;
  logic [PtrW-1:0] wptr_gray_r;
  logic [PtrW-1:0] rptr_gray_q;
  logic [PtrW-1:0] rptr_bin;
  logic [PtrW-1:0] rptr_gray_w;
  logic [Depth-1:0][Width-1:0] entry_data;
  logic wrun_q;
  logic rrun_q;
  logic full;
  logic empty;
  logic write;
  logic read;

  rkb_reset_sync u_wpeer_reset_sync (
      .clk_i (wclk_i),
      .rst_ni(rrst_ni),
      .rst_no(wpeer_rst_n)
  );

  rkb_reset_sync u_rpeer_reset_sync (
      .clk_i (rclk_i),
      .rst_ni(wrst_ni),
      .rst_no(rpeer_rst_n)
  );

  assign wside_rst_n = wrst_ni && wpeer_rst_n;

  rkb_sync u_wpeer_level_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (!wpeer_rst_n),
      .q_o   (wpeer_reset_o)
  );

  rkb_sync u_rpeer_level_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (!rpeer_rst_n),
      .q_o   (rpeer_reset_o)
  );

  // write enable
  always_ff @(posedge wclk_i or negedge wside_rst_n) begin
    if (!wside_rst_n) begin
      wrun_q <= 1'b0;
    end else begin
      wrun_q <= 1'b1;
    end
  end

  assign wrun_o = wrun_q;

  // write pointer
  // The write reset can cut an increment between wclk_i edges, so the pointer
  // is kept in gray code alone. A cut step then changes at most one bit, and
  // either value is a valid pointer for the read side's synchronizer.
  assign full = (wptr_gray_q == (rptr_gray_w ^ FullMask));
  assign wready_o = wrun_q && !full;
  assign write = wvalid_i && wready_o;
  assign wptr_bin = gray_to_bin(wptr_gray_q);

  always_ff @(posedge wclk_i or negedge wpeer_rst_n) begin
    if (!wpeer_rst_n) begin
      wptr_gray_q <= '0;
    end else if (write) begin
      wptr_gray_q <= bin_to_gray(wptr_bin + PtrW'(1));
    end
  end

  rkb_sync #(
      .Width(PtrW)
  ) u_rptr_sync (
      .clk_i (wclk_i),
      .rst_ni(wpeer_rst_n),
      .d_i   (rptr_gray_q),
      .q_o   (rptr_gray_w)
  );

  // storage, one register per entry
  for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
    logic [Width-1:0] data_q;

    always_ff @(posedge wclk_i) begin
      if (write && wptr_bin[AddrW-1:0] == AddrW'(entry)) begin
        data_q <= wdata_i;
      end
    end

    assign entry_data[entry] = data_q;
  end

  // read pointer
  // A flush moves the pointer onto the synchronized write pointer, which
  // empties the FIFO without a pointer that jumps to zero.
  assign empty = (rptr_gray_q == wptr_gray_r);
  assign rvalid_o = rrun_q && !rpeer_reset_o && !empty;
  assign read = rvalid_o && rready_i;
  assign rptr_bin = gray_to_bin(rptr_gray_q);
  assign rdata_o = entry_data[rptr_bin[AddrW-1:0]];

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      rrun_q      <= 1'b0;
      rptr_gray_q <= '0;
    end else begin
      rrun_q <= 1'b1;
      if (rpeer_reset_o) begin
        rptr_gray_q <= wptr_gray_r;
      end else if (read) begin
        rptr_gray_q <= bin_to_gray(rptr_bin + PtrW'(1));
      end
    end
  end

  rkb_sync #(
      .Width(PtrW)
  ) u_wptr_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wptr_gray_q),
      .q_o   (wptr_gray_r)
  );

  // checks
  `RKB_ASSERT_INIT(FifoAddrWMin, AddrW >= 1)
  `RKB_ASSERT(FifoNoWriteWhenFull, write |-> !full, wclk_i, wside_rst_n)
  `RKB_ASSERT(FifoWriteStep, wptr_bin - $past(wptr_bin) <= PtrW'(1), wclk_i, wside_rst_n)
  `RKB_ASSERT(FifoReadStep, $past(rpeer_reset_o) || rptr_bin - $past(rptr_bin) <= PtrW'(1), rclk_i,
              rrst_ni)
  `RKB_ASSERT(FifoFlushNoRead, rpeer_reset_o |-> !rvalid_o, rclk_i, rrst_ni)
  `RKB_ASSERT(FifoWriteGrayStep, $countones(wptr_gray_q ^ $past(wptr_gray_q)) <= 1, wclk_i,
              wside_rst_n)
  `RKB_ASSERT(FifoOccupancy, wptr_bin - gray_to_bin(rptr_gray_w) <= PtrW'(Depth), wclk_i,
              wside_rst_n)

endmodule
