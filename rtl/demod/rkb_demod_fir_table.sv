`include "rkb_assert.svh"

module rkb_demod_fir_table
  import rkb_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  table_req_t                                    table_req_i,
    output table_rsp_t                                    table_rsp_o,
    output logic       [Fir2Taps+Fir4Taps-1:0][CoefW-1:0] coef_o
);

  localparam int unsigned FirWords = Fir2Taps + Fir4Taps;
  localparam int unsigned WordW = $clog2(FirWords);

  logic                           accept;
  logic                           in_range;
  logic [   WordW-1:0]            word;
  logic                           rsp_ready_q;
  logic                           rsp_error_q;
  logic [ApbDataW-1:0]            rsp_rdata_q;
  logic [FirWords-1:0][CoefW-1:0] coef_q;

  // request decode
  // A request is answered once, in the cycle after it is seen. The request
  // may still be high in the answer cycle, so it is not taken again there.
  assign accept = table_req_i.valid && (table_req_i.table_id == TableFir) && !rsp_ready_q;
  assign in_range = (table_req_i.index < 12'(FirWords));
  assign word = table_req_i.index[WordW-1:0];

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= accept;
      rsp_error_q <= accept && !in_range;
      rsp_rdata_q <= (accept && in_range && !table_req_i.write) ? ApbDataW'(coef_q[word]) : '0;
    end
  end

  assign table_rsp_o.ready = rsp_ready_q;
  assign table_rsp_o.error = rsp_error_q;
  assign table_rsp_o.rdata = rsp_rdata_q;

  // coefficients, reset to the default low-pass banks
  for (genvar t = 0; t < FirWords; t++) begin : gen_word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coef_q[t] <= rkb_fir_defaults::FirDefault[t];
      end else if (accept && in_range && table_req_i.write && word == WordW'(t)) begin
        coef_q[t] <= table_req_i.wdata[CoefW-1:0];
      end
    end
  end

  assign coef_o = coef_q;

  // checks
  `RKB_ASSERT(FirRspOnce, rsp_ready_q |=> !rsp_ready_q)
  `RKB_ASSERT(FirRspQuiet, !rsp_ready_q |-> (!rsp_error_q && rsp_rdata_q == '0))

endmodule
