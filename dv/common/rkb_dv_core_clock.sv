module rkb_dv_core_clock (
  output logic clk_o,
  output logic rst_no,
  output longint unsigned cycle_o
);

  import rkb_dv_pkg::*;

  int unsigned period_ps = CorePeriodPs;

  // first cycle in which the core is out of reset
  longint unsigned exit_cycle = 0;

  initial begin
    clk_o = 1'b0;
    forever begin
      #((period_ps / 2) * 1ps) clk_o = 1'b1;
      #((period_ps - period_ps / 2) * 1ps) clk_o = 1'b0;
    end
  end

  initial cycle_o = 0;
  always @(posedge clk_o) cycle_o <= cycle_o + 1;

  // start high for one picosecond so the asynchronous reset sees a falling edge
  initial begin
    rst_no = 1'b1;
    #1ps rst_no = 1'b0;
  end

  task automatic assert_reset();
    rst_no = 1'b0;
  endtask

  // release between edges, so the synchronizer sees a clean rising input
  task automatic release_reset();
    @(negedge clk_o);
    rst_no = 1'b1;
    exit_cycle = cycle_o + 2;
  endtask

  task automatic reset_core(int unsigned cycles);
    assert_reset();
    repeat (cycles) @(posedge clk_o);
    release_reset();
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk_o);
  endtask

  // returns just after edge n, where sampled values still belong to cycle n - 1
  task automatic wait_edge(longint unsigned edge_number);
    do @(posedge clk_o); while (cycle_o + 1 < edge_number);
  endtask

endmodule
