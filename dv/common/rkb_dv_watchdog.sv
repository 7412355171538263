module rkb_dv_watchdog #(
  parameter longint unsigned DefaultLimit = 1000000
) (
  input logic clk_i,
  input longint unsigned cycle_i
);

  longint unsigned limit = DefaultLimit;

  initial begin
    if ($value$plusargs("max_cycles=%d", limit))
      $display("watchdog limit %0d cycles", limit);
  end

  // $fatal leaves through exit() before main writes the coverage data, so an exit callback
  // writes it and a failed run still counts
`ifdef RKB_COVERAGE
  initial
    $c("Verilated::addExitCb([](void*) { Verilated::threadContextp()->coveragep()->write(); }, nullptr);");
`endif

  always @(posedge clk_i) begin
    if (cycle_i >= limit) $fatal(1, "watchdog: run still going after %0d cycles", cycle_i);
  end

endmodule
