module rkb_dv_tap_probe_lane
  import rkb_pkg::*;
  import rkb_dv_tap_probe_pkg::*;
(
    input logic                     clk_i,
    input logic                     valid_i,
    input logic                     live_i,
    input logic                     out_of_window_i,
    input logic     [DelayFrac-1:0] frac_i,
    input logic     [  RotIdxW-1:0] phase_i,
    input weight_t                  weight_i,
    input tap_set_t                 taps_i
);

  int id = -1;
  int fd = 0;
  longint unsigned cycle = 0;

  initial begin
    fd = open_dump();
    if (fd != 0 && dump_lanes) id = register("lane", $sformatf("%m"));
  end

  always @(posedge clk_i) begin
    if (id >= 0 && valid_i)
      $fdisplay(
          fd,
          "L %0d %0d %0d %0d %0d %0d %0d %032h",
          id,
          cycle,
          live_i,
          out_of_window_i,
          frac_i,
          phase_i,
          weight_i,
          taps_i
      );
    cycle <= cycle + 1;
  end

endmodule
