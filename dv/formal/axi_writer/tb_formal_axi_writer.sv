`include "rkb_formal_axi_writer.sv"

module tb_formal_axi_writer
  import rkb_pkg::*;
;

  localparam int TagW = 2;
  localparam int BeatsPerBurst = 4;
  localparam int Cycles = 60000;
  localparam int MinResponses = 3000;
  // responses slow down for a quarter of the time, so that the outstanding limit is reached
  localparam int SlowPeriod = 2000;
  localparam int SlowCycles = 500;
  localparam int HalfPeriod = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic beat_valid = 1'b0;
  logic [AxiDataW-1:0] beat_data = '0;
  logic [AxiAddrW-1:0] beat_addr = '0;
  logic [TagW-1:0] beat_tag = '0;
  logic awready = 1'b0;
  logic wready = 1'b0;
  logic bvalid = 1'b0;
  logic [1:0] bresp = '0;
  logic track = 1'b0;
  logic track_beat = 1'b0;
  logic beat_space;
  logic burst_space;
  logic awvalid;
  logic wvalid;
  logic resp_valid;
  longint unsigned cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rkb_dv_watchdog #(
      .DefaultLimit(Cycles + 1000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  rkb_formal_axi_writer #(
      .TagW(TagW)
  ) u_formal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .beat_valid_i (beat_valid),
      .beat_data_i  (beat_data),
      .beat_addr_i  (beat_addr),
      .beat_tag_i   (beat_tag),
      .awready_i    (awready),
      .wready_i     (wready),
      .bvalid_i     (bvalid),
      .bresp_i      (bresp),
      .track_i      (track),
      .track_beat_i (track_beat),
      .beat_space_o (beat_space),
      .burst_space_o(burst_space),
      .awvalid_o    (awvalid),
      .wvalid_o     (wvalid),
      .resp_valid_o (resp_valid)
  );

  // drain side, a burst starts only with room for it
  int beat_index = 0;
  int aw_done = 0;
  int wlast_done = 0;
  int responses = 0;
  int w_beats = 0;
  int bursts = 0;
  int address_waits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= 0;
      aw_done <= 0;
      wlast_done <= 0;
      responses <= 0;
      w_beats <= 0;
      bursts <= 0;
    end else begin
      if (beat_valid) beat_index <= (beat_index + 1) % BeatsPerBurst;
      if (beat_valid && beat_index == 0) bursts <= bursts + 1;
      if (bursts > aw_done && !awvalid) address_waits <= address_waits + 1;
      if (awvalid && awready) aw_done <= aw_done + 1;
      if (wvalid && wready) w_beats <= w_beats + 1;
      if (wvalid && wready && (w_beats % BeatsPerBurst) == BeatsPerBurst - 1) begin
        wlast_done <= wlast_done + 1;
      end
      if (bvalid) responses <= responses + 1;
    end
  end

  // random stimulus set just after each edge
  always @(posedge clk) begin
    #1;
    beat_valid = rst_n && beat_space && (beat_index != 0 || burst_space) &&
        ($urandom_range(99) < 70);
    beat_data = {$urandom, $urandom, $urandom, $urandom};
    beat_addr = {8'($urandom), $urandom};
    beat_tag = TagW'($urandom);
    track = ($urandom_range(99) < 20);
    track_beat = ($urandom_range(99) < 20);
    awready = ($urandom_range(99) < 40);
    wready = ($urandom_range(99) < 60);
    bvalid = rst_n && (aw_done > responses) && (wlast_done > responses) &&
        ($urandom_range(99) < (cycle % SlowPeriod < SlowCycles ? 3 : 30));
    bresp = 2'($urandom);
  end

  // a falling reset edge at start and one reset in the middle
  initial begin
    void'($urandom(77));
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    if (responses < MinResponses) $fatal(1, "only %0d responses", responses);
    if (address_waits == 0) $fatal(1, "no address waited for the outstanding limit");
    $display("%0d responses in the second half", responses);
    $display("%0d cycles with an address held back", address_waits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
