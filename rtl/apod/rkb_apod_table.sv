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
  logic hit;
  logic in_range;
  logic [EntryW-1:0] entry;
  logic [1:0] window;
  logic [TapW-1:0] tap;
  logic [WeightW-1:0] write_weight;

  // decode
  assign hit = table_req_i.valid && (table_req_i.table_id == TableWindow) && !rsp_q.ready;
  assign in_range = (table_req_i.index >> EntryW) == '0;
  assign entry = table_req_i.index[EntryW-1:0];
  assign window = entry[EntryW-1-:2];
  assign tap = entry[TapW-1:0];

  // weights above full scale are stored as full scale so the lane product keeps its width
  assign write_weight = (table_req_i.wdata[WeightW-1:0] > WeightMax) ? WeightMax
                                                                     : table_req_i.wdata[WeightW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
    end else if (hit && in_range && table_req_i.write) begin
      windows_q[window][tap] <= write_weight;
    end
  end

  // response one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= hit;
      rsp_q.error <= hit && !in_range;
      rsp_q.rdata <= (hit && in_range && !table_req_i.write)
                   ? ApbDataW'(windows_q[window][tap]) : '0;
    end
  end

  assign table_rsp_o = rsp_q;
  assign windows_o   = windows_q;

  `RKB_ASSERT(ready_is_pulse, rsp_q.ready |=> !rsp_q.ready)
  `RKB_ASSERT(error_with_ready, rsp_q.error |-> rsp_q.ready)
  `RKB_ASSERT(data_with_ready, !rsp_q.ready |-> (rsp_q.rdata == '0))

endmodule
