`include "rkb_assert.svh"

module rkb_formal_axi_writer
  import rkb_pkg::*;
#(
    parameter int unsigned TagW = 2,
    parameter int unsigned DataW = AxiDataW,
    parameter int unsigned AddrW = AxiAddrW,
    parameter int unsigned BurstDepth = 2 * AxiMaxOutstanding
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             beat_valid_i,
    input  logic [DataW-1:0] beat_data_i,
    input  logic [AddrW-1:0] beat_addr_i,
    input  logic [ TagW-1:0] beat_tag_i,
    input  logic             awready_i,
    input  logic             wready_i,
    input  logic             bvalid_i,
    input  logic [      1:0] bresp_i,
    input  logic             track_i,
    input  logic             track_beat_i,
    output logic             beat_space_o,
    output logic             burst_space_o,
    output logic             awvalid_o,
    output logic             wvalid_o,
    output logic             resp_valid_o
);

  localparam int unsigned BeatsPerBurst = 4;
  localparam int unsigned BeatIndexW = $clog2(BeatsPerBurst);
  localparam int unsigned CountW = $clog2(BurstDepth) + 1;
  localparam int unsigned BeatCountW = CountW + BeatIndexW;

  logic [BeatIndexW-1:0] beat_index_q;
  logic                  beat_first;
  logic                  beat_last;
  logic                  resp_error;
  logic [      TagW-1:0] resp_tag;
  logic [    AxiIdW-1:0] awid;
  logic [  AxiAddrW-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [  AxiDataW-1:0] wdata;
  logic [  AxiStrbW-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  assign beat_first = (beat_index_q == '0);
  assign beat_last  = (beat_index_q == BeatIndexW'(BeatsPerBurst - 1));

  rkb_axi_writer #(
      .TagW      (TagW),
      .BeatDepth (BeatsPerBurst),
      .BurstDepth(BurstDepth)
  ) u_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid_i),
      .beat_first_i (beat_first),
      .beat_last_i  (beat_last),
      .beat_data_i  (AxiDataW'(beat_data_i)),
      .beat_addr_i  (AxiAddrW'(beat_addr_i)),
      .beat_tag_i   (beat_tag_i),
      .beat_space_o (beat_space_o),
      .burst_space_o(burst_space_o),
      .resp_valid_o (resp_valid_o),
      .resp_error_o (resp_error),
      .resp_tag_o   (resp_tag),
      .awvalid_o    (awvalid_o),
      .awready_i    (awready_i),
      .awid_o       (awid),
      .awaddr_o     (awaddr),
      .awlen_o      (awlen),
      .awsize_o     (awsize),
      .awburst_o    (awburst),
      .awcache_o    (awcache),
      .awprot_o     (awprot),
      .wvalid_o     (wvalid_o),
      .wready_i     (wready_i),
      .wdata_o      (wdata),
      .wstrb_o      (wstrb),
      .wlast_o      (wlast),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready),
      .bid_i        ('0),
      .bresp_i      (bresp_i)
  );

  // handshakes and counts since reset, modulo twice the burst queue depth
  logic                  aw_accept;
  logic                  w_accept;
  logic                  burst_push;
  logic [    CountW-1:0] burst_count_q;
  logic [    CountW-1:0] aw_count_q;
  logic [    CountW-1:0] w_burst_count_q;
  logic [    CountW-1:0] resp_count_q;
  logic [BeatIndexW-1:0] w_index_q;
  logic [BeatCountW-1:0] beat_count;
  logic [BeatCountW-1:0] w_count;
  logic [    CountW-1:0] bursts_held;
  logic [    CountW-1:0] outstanding;
  logic [    CountW-1:0] w_pending;
  logic [BeatCountW-1:0] beats_held;

  assign aw_accept  = awvalid_o && awready_i;
  assign w_accept   = wvalid_o && wready_i;
  assign burst_push = beat_valid_i && beat_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q    <= '0;
      w_index_q       <= '0;
      burst_count_q   <= '0;
      aw_count_q      <= '0;
      w_burst_count_q <= '0;
      resp_count_q    <= '0;
    end else begin
      if (beat_valid_i) beat_index_q <= beat_index_q + 1'b1;
      if (burst_push) burst_count_q <= burst_count_q + 1'b1;
      if (aw_accept) aw_count_q <= aw_count_q + 1'b1;
      if (w_accept) w_index_q <= w_index_q + 1'b1;
      if (w_accept && w_index_q == BeatIndexW'(BeatsPerBurst - 1)) begin
        w_burst_count_q <= w_burst_count_q + 1'b1;
      end
      if (bvalid_i) resp_count_q <= resp_count_q + 1'b1;
    end
  end

  // a burst counts as pushed from its first beat
  assign beat_count = {burst_count_q - CountW'(beat_index_q != '0), beat_index_q};
  assign w_count = {w_burst_count_q, w_index_q};
  assign bursts_held = burst_count_q - resp_count_q;
  assign outstanding = aw_count_q - resp_count_q;
  assign w_pending = w_burst_count_q - resp_count_q;
  assign beats_held = beat_count - w_count;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalWriterStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalWriterStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // drain and slave behave as specified
  FormalWriterBeatSpace :
  assume property (@(posedge clk_i) !rst_ni || !beat_valid_i || beat_space_o);
  FormalWriterBurstSpace :
  assume property (@(posedge clk_i) !rst_ni || !burst_push || burst_space_o);
  FormalWriterResponseAfterBurst :
  assume property (@(posedge clk_i) !rst_ni || !bvalid_i || (outstanding != '0 && w_pending != '0));

  // one burst chosen by the solver is followed through AW, W and B
  logic              tracking_q;
  logic [CountW-1:0] track_burst_q;
  logic [ AddrW-1:0] track_addr_q;
  logic [  TagW-1:0] track_tag_q;
  logic [ DataW-1:0] track_data_q;
  logic [CountW-1:0] track_age;
  logic              track_aw_head;
  logic              track_w_head;
  logic              track_b_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q    <= 1'b0;
      track_burst_q <= '0;
      track_addr_q  <= '0;
      track_tag_q   <= '0;
      track_data_q  <= '0;
    end else if (burst_push && track_i && !tracking_q) begin
      tracking_q    <= 1'b1;
      track_burst_q <= burst_count_q;
      track_addr_q  <= beat_addr_i;
      track_tag_q   <= beat_tag_i;
      track_data_q  <= beat_data_i;
    end else if (bvalid_i && tracking_q && resp_count_q == track_burst_q) begin
      tracking_q <= 1'b0;
    end
  end

  // one beat chosen by the solver is followed to its W handshake
  logic                  beat_tracking_q;
  logic [BeatCountW-1:0] track_beat_q;
  logic [     DataW-1:0] track_beat_data_q;
  logic                  track_beat_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_tracking_q   <= 1'b0;
      track_beat_q      <= '0;
      track_beat_data_q <= '0;
    end else if (beat_valid_i && track_beat_i && !beat_tracking_q) begin
      beat_tracking_q   <= 1'b1;
      track_beat_q      <= beat_count;
      track_beat_data_q <= beat_data_i;
    end else if (w_accept && beat_tracking_q && w_count == track_beat_q) begin
      beat_tracking_q <= 1'b0;
    end
  end

  assign track_beat_head = beat_tracking_q && w_count == track_beat_q;

  // the payload is compared on the bits the wrapper drives, the rest is zero
  assign track_age = track_burst_q - resp_count_q;
  assign track_aw_head = tracking_q && aw_count_q == track_burst_q;
  assign track_w_head = tracking_q && w_count == {track_burst_q, BeatIndexW'(0)};
  assign track_b_head = tracking_q && resp_count_q == track_burst_q;

  // properties
  FormalWriterOutstanding :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= CountW'(AxiMaxOutstanding));
  FormalWriterAwValid :
  assert property (@(posedge clk_i)
      !rst_ni || awvalid_o == (burst_count_q != aw_count_q
      && outstanding < CountW'(AxiMaxOutstanding)));
  FormalWriterWValid :
  assert property (@(posedge clk_i) !rst_ni || wvalid_o == (beat_count != w_count));
  FormalWriterWLast :
  assert property (@(posedge clk_i)
      !rst_ni || !wvalid_o || wlast == (w_index_q == BeatIndexW'(BeatsPerBurst - 1)));
  FormalWriterAwAddress :
  assert property (@(posedge clk_i)
      !rst_ni || !(awvalid_o && track_aw_head) || awaddr[AddrW-1:0] == track_addr_q);
  FormalWriterWData :
  assert property (@(posedge clk_i)
      !rst_ni || !(wvalid_o && track_w_head) || wdata[DataW-1:0] == track_data_q);
  FormalWriterWBeatData :
  assert property (@(posedge clk_i)
      !rst_ni || !(wvalid_o && track_beat_head) || wdata[DataW-1:0] == track_beat_data_q);
  FormalWriterResponseTag :
  assert property (@(posedge clk_i)
      !rst_ni || !(bvalid_i && track_b_head) || resp_tag == track_tag_q);
  FormalWriterBreadyOutOfReset :
  assert property (@(posedge clk_i) !rst_ni || bready);

  // counter order and the space flags, which close the induction on the counters
  FormalWriterAwOrder :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= bursts_held);
  FormalWriterWOrder :
  assert property (@(posedge clk_i)
      !rst_ni || (w_pending <= bursts_held - CountW'(beat_index_q != '0)
      && (beat_index_q == '0 || bursts_held != '0)));
  FormalWriterBurstSpaceFlag :
  assert property (@(posedge clk_i)
      !rst_ni || (bursts_held <= CountW'(BurstDepth)
      && burst_space_o == (bursts_held < CountW'(BurstDepth))));
  FormalWriterBeatSpaceFlag :
  assert property (@(posedge clk_i)
      !rst_ni || (beats_held <= BeatCountW'(BeatsPerBurst)
      && beat_space_o == (beats_held < BeatCountW'(BeatsPerBurst))));
  FormalWriterTrackAge :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || track_age < bursts_held);

  // lemmas on the writer's registers, by hierarchical reference
  localparam int unsigned BeatPtrW = $clog2(BeatsPerBurst);
  localparam int unsigned BurstPtrW = $clog2(BurstDepth);
  localparam logic [BeatsPerBurst-1:0] LastSlots = 1 << (BeatsPerBurst - 1);

  logic [    BurstPtrW-1:0] track_slot;
  logic [   BeatCountW-1:0] track_beat_age;
  logic [BeatsPerBurst-1:0] beat_held;

  assign track_slot = track_burst_q[BurstPtrW-1:0];
  assign track_beat_age = {track_burst_q, BeatIndexW'(0)} - w_count;

  // the beat queue holds exactly one burst, so a beat's slot is its index in the burst
  for (genvar slot = 0; slot < BeatsPerBurst; slot++) begin : g_beat_held
    logic [BeatIndexW-1:0] slot_age;
    assign slot_age = BeatIndexW'(slot) - w_index_q;
    assign beat_held[slot] = BeatCountW'(slot_age) < beats_held;
  end

  FormalWriterPointers :
  assert property (@(posedge clk_i)
      !rst_ni || (u_writer.burst_write_ptr_q == burst_count_q && u_writer.aw_ptr_q == aw_count_q
      && u_writer.resp_ptr_q == resp_count_q
      && u_writer.w_write_ptr_q == beat_count[BeatPtrW:0]
      && u_writer.w_read_ptr_q == w_count[BeatPtrW:0]));
  FormalWriterLastFlags :
  assert property (@(posedge clk_i) !rst_ni || (beat_held & (u_writer.w_last_q ^ LastSlots)) == '0);
  FormalWriterTrackEntry :
  assert property (@(posedge clk_i)
      !rst_ni || !tracking_q || (u_writer.burst_q[track_slot].addr[AddrW-1:0] == track_addr_q
      && u_writer.burst_q[track_slot].tag == track_tag_q));
  FormalWriterTrackBeat :
  assert property (@(posedge clk_i)
      !rst_ni || !tracking_q || track_beat_age >= beats_held
      || u_writer.w_data_q[0][DataW-1:0] == track_data_q);
  FormalWriterTrackBeatAge :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_tracking_q || BeatCountW'(track_beat_q - w_count) < beats_held);
  FormalWriterTrackBeatSlot :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_tracking_q
      || u_writer.w_data_q[track_beat_q[BeatPtrW-1:0]][DataW-1:0] == track_beat_data_q);

endmodule
