`include "rkb_assert.svh"

module rkb_axi_writer
  import rkb_pkg::*;
#(
    parameter int unsigned TagW = 3,
    parameter int unsigned BeatDepth = 4,
    parameter int unsigned BurstDepth = 2 * AxiMaxOutstanding
) (
    input logic clk_i,
    input logic rst_ni,

    // beats from the drain, the first one of a burst carries its address
    input  logic                beat_valid_i,
    input  logic                beat_first_i,
    input  logic                beat_last_i,
    input  logic [AxiDataW-1:0] beat_data_i,
    input  logic [AxiAddrW-1:0] beat_addr_i,
    input  logic [    TagW-1:0] beat_tag_i,
    output logic                beat_space_o,
    output logic                burst_space_o,

    // write responses
    output logic            resp_valid_o,
    output logic            resp_error_o,
    output logic [TagW-1:0] resp_tag_o,

    // AXI4 write channels
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [  AxiIdW-1:0] awid_o,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic [         7:0] awlen_o,
    output logic [         2:0] awsize_o,
    output logic [         1:0] awburst_o,
    output logic [         3:0] awcache_o,
    output logic [         2:0] awprot_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    output logic [AxiDataW-1:0] wdata_o,
    output logic [AxiStrbW-1:0] wstrb_o,
    output logic                wlast_o,
    input  logic                bvalid_i,
    output logic                bready_o,
    input  logic [  AxiIdW-1:0] bid_i,
    input  logic [         1:0] bresp_i
);

  localparam int unsigned BurstPtrW = $clog2(BurstDepth);
  localparam int unsigned BeatPtrW = $clog2(BeatDepth);
  localparam logic [7:0] BurstLen = 8'd3;
  localparam logic [2:0] BurstSize = 3'($clog2(AxiStrbW));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [TagW-1:0]     tag;
  } burst_t;

  logic burst_push;
  logic beat_push;
  logic aw_pop;
  logic w_pop;

  assign beat_push  = beat_valid_i;
  assign burst_push = beat_valid_i && beat_first_i;

  // bursts from their first beat to their response. An address waits while
  // AxiMaxOutstanding are outstanding but the data does not, so W can lead
  // AW by up to BurstDepth - AxiMaxOutstanding bursts.
  burst_t [BurstDepth-1:0] burst_q;
  logic   [   BurstPtrW:0] burst_write_ptr_q;
  logic   [   BurstPtrW:0] aw_ptr_q;
  logic   [   BurstPtrW:0] resp_ptr_q;
  logic   [   BurstPtrW:0] tracked;
  logic   [   BurstPtrW:0] outstanding;

  assign tracked = burst_write_ptr_q - resp_ptr_q;
  assign outstanding = aw_ptr_q - resp_ptr_q;
  assign burst_space_o = (tracked < (BurstPtrW + 1)'(BurstDepth));

  assign awvalid_o = (aw_ptr_q != burst_write_ptr_q)
                  && (outstanding < (BurstPtrW + 1)'(AxiMaxOutstanding));
  assign aw_pop = awvalid_o && awready_i;
  assign awaddr_o = burst_q[aw_ptr_q[BurstPtrW-1:0]].addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_write_ptr_q <= '0;
      aw_ptr_q          <= '0;
      resp_ptr_q        <= '0;
    end else begin
      if (burst_push) burst_write_ptr_q <= burst_write_ptr_q + 1'b1;
      if (aw_pop) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (bvalid_i) resp_ptr_q <= resp_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_push) begin
      burst_q[burst_write_ptr_q[BurstPtrW-1:0]] <= '{addr: beat_addr_i, tag: beat_tag_i};
    end
  end

  // data queue
  logic [BeatDepth-1:0][AxiDataW-1:0] w_data_q;
  logic [BeatDepth-1:0]               w_last_q;
  logic [   BeatPtrW:0]               w_write_ptr_q;
  logic [   BeatPtrW:0]               w_read_ptr_q;
  logic [   BeatPtrW:0]               w_count;

  assign w_count = w_write_ptr_q - w_read_ptr_q;
  assign wvalid_o = (w_count != '0);
  assign w_pop = wvalid_o && wready_i;
  assign wdata_o = w_data_q[w_read_ptr_q[BeatPtrW-1:0]];
  assign wlast_o = w_last_q[w_read_ptr_q[BeatPtrW-1:0]];
  assign beat_space_o = (w_count < (BeatPtrW + 1)'(BeatDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_write_ptr_q <= '0;
      w_read_ptr_q  <= '0;
    end else begin
      if (beat_push) w_write_ptr_q <= w_write_ptr_q + 1'b1;
      if (w_pop) w_read_ptr_q <= w_read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      w_data_q[w_write_ptr_q[BeatPtrW-1:0]] <= beat_data_i;
      w_last_q[w_write_ptr_q[BeatPtrW-1:0]] <= beat_last_i;
    end
  end

  // bready is the released core reset itself, so responses are taken from
  // the first cycle out of reset
  assign bready_o = rst_ni;
  assign resp_valid_o = bvalid_i;
  assign resp_error_o = (bresp_i != RespOkay);
  assign resp_tag_o = burst_q[resp_ptr_q[BurstPtrW-1:0]].tag;

  // fixed burst attributes
  assign awid_o = '0;
  assign awlen_o = BurstLen;
  assign awsize_o = BurstSize;
  assign awburst_o = BurstIncr;
  assign awcache_o = CacheModifiable;
  assign awprot_o = '0;
  assign wstrb_o = '1;

  `RKB_ASSERT(WriterBeatOverflow, beat_valid_i |-> beat_space_o)
  `RKB_ASSERT(WriterBurstOverflow, (beat_valid_i && beat_first_i) |-> burst_space_o)
  `RKB_ASSERT(WriterBurstQueueBound, (tracked == (BurstPtrW + 1)'(BurstDepth)) |-> !burst_push)
  `RKB_ASSERT(WriterOutstandingLimit, outstanding <= (BurstPtrW + 1)'(AxiMaxOutstanding))
  `RKB_ASSERT(WriterAwBeforeResponse, outstanding <= tracked)
  `RKB_ASSERT(WriterResponseExpected, bvalid_i |-> (outstanding != '0))
  `RKB_ASSERT(WriterResponseId, bvalid_i |-> (bid_i == '0))
  `RKB_ASSERT(WriterAwStable, (awvalid_o && !awready_i) |=> (awvalid_o && $stable(awaddr_o)))
  `RKB_ASSERT(WriterWStable, (wvalid_o && !wready_i) |=> (wvalid_o && $stable(wdata_o) && $stable
                             (wlast_o)))
  `RKB_ASSERT_KNOWN(WriterAwValidKnown, awvalid_o)
  `RKB_ASSERT_KNOWN(WriterWValidKnown, wvalid_o)
  `RKB_ASSERT_INIT(WriterBurstDepth,
                   BurstDepth >= AxiMaxOutstanding && (BurstDepth & (BurstDepth - 1)) == 0)

endmodule
