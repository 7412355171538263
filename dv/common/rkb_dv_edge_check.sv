module rkb_dv_edge_check #(
    parameter string Name = "",
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] value_i
);

  time last_rise = 0;
  bit  clocked = 1'b0;

  always @(posedge clk_i) begin
    last_rise = $time;
    clocked   = 1'b1;
  end

  // A change under the domain's own reset is allowed, because that reset
  // clears every flop of the domain at once.
  always @(value_i) begin
    if (clocked && rst_ni === 1'b1 && $time != last_rise) begin
      $fatal(1, "%s changed at %0t, away from the rising clock edge at %0t", Name, $time,
             last_rise);
    end
  end

endmodule
