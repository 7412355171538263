`include "rkb_assert.svh"

module rkb_apod_table
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,

    output window_t [NumWindows-1:0] windows_o
);

  localparam int unsigned EntryW = $clog2(NumWindows * WindowTaps);
  localparam int unsigned TapW = $clog2(WindowTaps);

  window_t [NumWindows-1:0] windows_q;
  table_rsp_t rsp_q;
  logic pending_q;
  logic write_q;
  logic in_range_q;
  logic [EntryW-1:0] entry_q;
  logic [WeightW-1:0] wdata_q;
  logic [1:0] window;
  logic [TapW-1:0] tap;
  logic [WeightW-1:0] write_weight;

  // The request is registered first, away from the APB pins, and answered one
  // cycle later. A request still held while it is answered is not taken again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= table_req_i.valid && (table_req_i.table_id == TableWindow) && !pending_q
                 && !rsp_q.ready;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= table_req_i.write;
    in_range_q <= (table_req_i.index >> EntryW) == '0;
    entry_q <= table_req_i.index[EntryW-1:0];
    wdata_q <= table_req_i.wdata[WeightW-1:0];
  end

  assign window = entry_q[EntryW-1-:2];
  assign tap = entry_q[TapW-1:0];

  // weights above full scale are stored as full scale so the lane product keeps its width
  assign write_weight = (wdata_q > WeightMax) ? WeightMax : wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
    end else if (pending_q && in_range_q && write_q) begin
      windows_q[window][tap] <= write_weight;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= pending_q;
      rsp_q.error <= pending_q && !in_range_q;
      rsp_q.rdata <= (pending_q && in_range_q && !write_q) ? ApbDataW'(windows_q[window][tap]) : '0;
    end
  end

  assign table_rsp_o = rsp_q;
  assign windows_o   = windows_q;

  `RKB_ASSERT(ready_is_pulse, rsp_q.ready |=> !rsp_q.ready)
  `RKB_ASSERT(error_with_ready, rsp_q.error |-> rsp_q.ready)
  `RKB_ASSERT(data_with_ready, !rsp_q.ready |-> (rsp_q.rdata == '0))

endmodule
