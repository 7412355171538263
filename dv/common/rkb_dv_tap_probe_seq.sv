module rkb_dv_tap_probe_seq
  import rkb_pkg::*;
  import rkb_dv_tap_probe_pkg::*;
(
    input logic                  clk_i,
    input slot_t                 slot_i,
    input event_t                event_i,
    input logic                  prepare_i,
    input logic                  fire_i,
    input logic signed [TcW-1:0] tc_i,
    input logic                  tc_valid_i
);

  int id = -1;
  int fd = 0;
  longint unsigned cycle = 0;
  logic tc_seen = 1'b0;
  logic signed [TcW-1:0] tc_last = '0;

  initial begin
    fd = open_dump();
    if (fd != 0) id = register("sequencer", $sformatf("%m"));
  end

  // slot launches, prepared events, firings and time corrections
  always @(posedge clk_i) begin
    if (fd != 0) begin
      if (slot_i.valid)
        $fdisplay(
            fd,
            "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            id,
            cycle,
            slot_i.sample,
            slot_i.depth,
            slot_i.event_index,
            slot_i.firing,
            slot_i.lines,
            slot_i.ch128,
            slot_i.dec4,
            slot_i.beam,
            slot_i.drop,
            slot_i.first
        );
      if (prepare_i)
        $fdisplay(fd, "P %0d %0d %0d %0d", id, cycle, event_i.event_index, event_i.firing);
      if (fire_i) $fdisplay(fd, "F %0d %0d", id, cycle);
      if (tc_valid_i && (!tc_seen || tc_i != tc_last))
        $fdisplay(fd, "T %0d %0d %0d", id, cycle, tc_i);
    end
    tc_seen <= tc_valid_i;
    tc_last <= tc_i;
    cycle   <= cycle + 1;
  end

endmodule
