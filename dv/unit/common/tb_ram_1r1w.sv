module tb_ram_1r1w;

  localparam int NumDuts = 3;
  localparam int DutDepth[NumDuts] = '{64, 64, 16};
  localparam int DutWidth[NumDuts] = '{64, 768, 8};
  localparam int Cycles = 30000;
  localparam int MaxCycles = Cycles + 1000;

  logic clk = 1'b0;
  int cycle = 0;
  logic [NumDuts-1:0] done;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  for (genvar i = 0; i < NumDuts; i++) begin : gen_dut
    localparam int Depth = DutDepth[i];
    localparam int Width = DutWidth[i];
    localparam int AddrW = $clog2(Depth);

    logic re;
    logic [AddrW-1:0] raddr;
    logic [Width-1:0] rdata;
    logic we;
    logic [AddrW-1:0] waddr;
    logic [Width-1:0] wdata;

    rkb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    logic [Width-1:0] model[Depth];
    bit written[Depth];
    bit expected_known = 1'b0;
    logic [Width-1:0] expected;
    int reads_checked = 0;
    int holds_checked = 0;
    int collisions_checked = 0;
    bit last_was_read = 1'b0;
    bit last_was_collision = 1'b0;

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word = '0;
      for (int b = 0; b < Width; b += 32) word = (word << 32) | Width'($urandom);
      return word;
    endfunction

    initial begin
      re = 1'b0;
      we = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      logic [AddrW-1:0] next_waddr;

      // read data, held until the next read
      if (expected_known) begin
        if (rdata !== expected) begin
          $fatal(1, "%0dx%0d: read data mismatch at cycle %0d", Depth, Width, cycle);
        end
        if (last_was_collision) collisions_checked++;
        if (last_was_read) reads_checked++;
        else holds_checked++;
      end

      // model the accesses taken at this edge, the read sees the old word
      last_was_read = re;
      last_was_collision = re && we && raddr == waddr;
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end

      // next accesses
      if (cycle < Cycles) begin
        next_waddr = AddrW'($urandom);
        re <= ($urandom_range(2) != 0);
        we <= ($urandom_range(2) != 0);
        waddr <= next_waddr;
        raddr <= ($urandom_range(3) == 0) ? next_waddr : AddrW'($urandom);
        wdata <= random_word();
      end else begin
        re <= 1'b0;
        we <= 1'b0;
      end
    end

    always @(posedge clk) begin
      if (cycle == Cycles + 2) begin
        $display("%0dx%0d: %0d reads, %0d held words, %0d read-during-write checked", Depth, Width,
                 reads_checked, holds_checked, collisions_checked);
        if (reads_checked < Cycles / 4 || holds_checked < Cycles / 10 ||
            collisions_checked < Cycles / 20) begin
          $fatal(1, "%0dx%0d: too few checks", Depth, Width);
        end
      end
    end

    assign done[i] = (cycle > Cycles + 2);
  end

  initial begin
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
