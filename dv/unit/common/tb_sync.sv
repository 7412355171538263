module tb_sync;

  localparam int Width = 4;
  localparam int NumDuts = 2;
  localparam int DutStages[NumDuts] = '{2, 3};
  localparam logic [Width-1:0] DutReset[NumDuts] = '{4'b1010, 4'b0110};
  localparam int Rounds = 50;
  localparam int MaxCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [Width-1:0] d = '0;
  int cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  for (genvar i = 0; i < NumDuts; i++) begin : gen_dut
    localparam int Stages = DutStages[i];

    logic [Width-1:0] q;
    logic reset_out_n;
    int released_edges = 0;
    bit reset_seen = 1'b0;
    logic [Width-1:0] history[$];

    rkb_sync #(
        .Width     (Width),
        .Stages    (Stages),
        .ResetValue(DutReset[i])
    ) u_sync (
        .clk_i (clk),
        .rst_ni(rst_n),
        .d_i   (d),
        .q_o   (q)
    );

    rkb_reset_sync #(
        .Stages(Stages)
    ) u_reset_sync (
        .clk_i (clk),
        .rst_ni(rst_n),
        .rst_no(reset_out_n)
    );

    // clocked behaviour, observed just before each edge
    always @(posedge clk) begin
      if (!reset_seen) begin
        reset_seen = !rst_n;
      end else if (!rst_n) begin
        released_edges = 0;
        if (q !== DutReset[i]) $fatal(1, "stages %0d: q_o %b during reset", Stages, q);
        if (reset_out_n !== 1'b0) $fatal(1, "stages %0d: rst_no high during reset", Stages);
      end else begin
        if (released_edges < Stages && reset_out_n !== 1'b0) begin
          $fatal(1, "stages %0d: rst_no released after %0d edges", Stages, released_edges);
        end
        if (released_edges >= Stages && reset_out_n !== 1'b1) begin
          $fatal(1, "stages %0d: rst_no still low after %0d edges", Stages, released_edges);
        end
        if (released_edges >= Stages && q !== history[$-(Stages-1)]) begin
          $fatal(1, "stages %0d: q_o %b, expected %b", Stages, q, history[$-(Stages-1)]);
        end
        if (released_edges == 0 && q !== DutReset[i]) begin
          $fatal(1, "stages %0d: q_o left the reset value before the first edge", Stages);
        end
        released_edges++;
        history.push_back(d);
      end
    end

    // asynchronous assertion, checked between edges
    always @(negedge rst_n) begin
      released_edges = 0;
      history.delete();
      #1;
      if (q !== DutReset[i]) $fatal(1, "stages %0d: q_o not reset asynchronously", Stages);
      if (reset_out_n !== 1'b0) begin
        $fatal(1, "stages %0d: rst_no not asserted asynchronously", Stages);
      end
    end
  end

  always @(posedge clk) begin
    d <= Width'($urandom);
  end

  task automatic wait_ticks(int ticks);
    repeat (ticks) #1;
  endtask

  initial begin
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    for (int round = 0; round < Rounds; round++) begin
      repeat ($urandom_range(12, 2)) @(posedge clk);
      wait_ticks($urandom_range(4, 1));
      rst_n = 1'b0;
      if (round % 3 == 0) begin
        wait_ticks($urandom_range(3, 1));
      end else begin
        repeat ($urandom_range(3)) @(posedge clk);
        wait_ticks($urandom_range(4, 1));
      end
      rst_n = 1'b1;
    end

    repeat (10) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
