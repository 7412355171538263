// Fails when a signal that clocked logic reads changes anywhere but at a
// rising edge of its clock. A change while the own reset is asserted is left
// alone, because that reset clears the whole domain at once.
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

  always @(value_i) begin
    if (clocked && rst_ni === 1'b1 && $time != last_rise) begin
      $fatal(1, "%s changed at %0t ps, away from the rising clock edge at %0t ps", Name, $time,
             last_rise);
    end
  end

endmodule
