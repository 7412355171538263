module rkb_dv_tap_probe
  import rkb_pkg::*;
  import rkb_dv_tap_probe_pkg::*;
(
    input logic                       clk_i,
    input delay_vec_t                 delay_i,
    input lane_tag_t                  tag_i,
    input weight_vec_t                weight_i,
    input tap_set_t    [NumLanes-1:0] taps_i
);

  localparam int unsigned TapLagCycles = 4;

  int id = -1;
  int fd = 0;
  longint unsigned cycle = 0;
  logic [TapLagCycles-1:0] recent_valid = '0;

  initial begin
    fd = open_dump();
    if (fd != 0) id = register("array", $sformatf("%m"));
  end

  // words at the array input, one line per lane cycle
  always @(posedge clk_i) begin
    if (fd != 0) begin
      if (tag_i.valid) begin
        $fwrite(fd, "W %0d %0d %03h", id, cycle, tag_i);
        for (int lane = 0; lane < NumLanes; lane++)
        $fwrite(fd, " %09h%04h", delay_i[lane], weight_i[lane]);
        $fwrite(fd, "\n");
      end

      // taps trail the words, so every cycle near a valid word is written
      if (dump_data && (tag_i.valid || recent_valid != '0)) begin
        $fwrite(fd, "X %0d %0d", id, cycle);
        for (int lane = 0; lane < NumLanes; lane++) $fwrite(fd, " %032h", taps_i[lane]);
        $fwrite(fd, "\n");
      end
    end
    recent_valid <= {recent_valid[TapLagCycles-2:0], tag_i.valid};
    cycle <= cycle + 1;
  end

endmodule
