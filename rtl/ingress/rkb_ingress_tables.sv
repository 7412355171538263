`include "rkb_assert.svh"

module rkb_ingress_tables
  import rkb_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  table_req_t                                 table_req_i,
    output table_rsp_t                                 table_rsp_o,
    output adc_t       [NumChannels-1:0]               offset_o,
    output gain_t      [NumChannels-1:0]               gain_o,
    output logic       [NumChannels-1:0][ElementW-1:0] element_map_o
);

  localparam logic [GainW-1:0] GainUnity = GainW'(1) << GainFrac;
  localparam int unsigned GainLsb = 16;

  logic                                  own_table;
  logic                                  accept;
  logic                                  in_range;
  logic  [   ChannelW-1:0]               channel;
  logic                                  channel_write;
  logic                                  map_write;
  logic  [   ApbDataW-1:0]               read_word;
  logic                                  rsp_ready_q;
  logic                                  rsp_error_q;
  logic  [   ApbDataW-1:0]               rsp_rdata_q;
  adc_t  [NumChannels-1:0]               offset_q;
  gain_t [NumChannels-1:0]               gain_q;
  logic  [NumChannels-1:0][ElementW-1:0] map_q;

  // request decode
  // A request is answered once, in the cycle after it is seen. The request
  // may still be high in the answer cycle, so it is not taken again there.
  assign own_table = (table_req_i.table_id == TableChannel) || (table_req_i.table_id == TableMap);
  assign accept = table_req_i.valid && own_table && !rsp_ready_q;
  assign in_range = (table_req_i.index < 12'(NumChannels));
  assign channel = table_req_i.index[ChannelW-1:0];
  assign channel_write = accept && in_range && table_req_i.write
                       && (table_req_i.table_id == TableChannel);
  assign map_write = accept && in_range && table_req_i.write && (table_req_i.table_id == TableMap);

  always_comb begin
    if (table_req_i.table_id == TableChannel) begin
      read_word = '0;
      read_word[AdcW-1:0] = offset_q[channel];
      read_word[GainLsb+:GainW] = gain_q[channel];
    end else begin
      read_word = ApbDataW'(map_q[channel]);
    end
  end

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= accept;
      rsp_error_q <= accept && !in_range;
      rsp_rdata_q <= (accept && in_range && !table_req_i.write) ? read_word : '0;
    end
  end

  assign table_rsp_o.ready = rsp_ready_q;
  assign table_rsp_o.error = rsp_error_q;
  assign table_rsp_o.rdata = rsp_rdata_q;

  // table storage
  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[c] <= '0;
        gain_q[c]   <= GainUnity;
        map_q[c]    <= ElementW'(c);
      end else begin
        if (channel_write && channel == ChannelW'(c)) begin
          offset_q[c] <= table_req_i.wdata[AdcW-1:0];
          gain_q[c]   <= table_req_i.wdata[GainLsb+:GainW];
        end
        if (map_write && channel == ChannelW'(c)) begin
          map_q[c] <= table_req_i.wdata[ElementW-1:0];
        end
      end
    end
  end

  assign offset_o = offset_q;
  assign gain_o = gain_q;
  assign element_map_o = map_q;

  // checks
  `RKB_ASSERT(TableRspOnce, rsp_ready_q |=> !rsp_ready_q)
  `RKB_ASSERT(TableRspQuiet, !rsp_ready_q |-> (!rsp_error_q && rsp_rdata_q == '0))
  `RKB_ASSERT_KNOWN(TableReqKnown, table_req_i.valid)

endmodule
