module tb_ram_sp;

  localparam int NumDuts = 6;
  localparam int DutDepth[NumDuts] = '{256, 512, 4096, 2048, 128, 64};
  localparam int DutWidth[NumDuts] = '{32, 32, 32, 768, 52, 16};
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

    logic req;
    logic we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;

    rkb_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    logic [Width-1:0] model[Depth];
    bit written[Depth];
    bit expected_known = 1'b0;
    logic [Width-1:0] expected;
    int reads_checked = 0;
    int holds_checked = 0;
    bit last_was_read = 1'b0;

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word = '0;
      for (int b = 0; b < Width; b += 32) word = (word << 32) | Width'($urandom);
      return word;
    endfunction

    function automatic logic [AddrW-1:0] random_address();
      if ($urandom_range(1) == 0) return AddrW'($urandom_range(7));
      return AddrW'($urandom);
    endfunction

    initial begin
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      int kind;

      // read data, held until the next read
      if (expected_known) begin
        if (rdata !== expected) begin
          $fatal(1, "%0dx%0d: read data mismatch at cycle %0d", Depth, Width, cycle);
        end
        if (last_was_read) reads_checked++;
        else holds_checked++;
      end

      // model the access taken at this edge
      last_was_read = req && !we;
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (req) begin
        expected = model[addr];
        expected_known = written[addr];
      end

      // next access
      if (cycle < Cycles) begin
        kind = $urandom_range(4);
        case (kind)
          0: req <= 1'b0;
          1, 2: begin
            req <= 1'b1;
            we  <= 1'b1;
          end
          default: begin
            req <= 1'b1;
            we  <= 1'b0;
          end
        endcase
        addr  <= random_address();
        wdata <= random_word();
      end else begin
        req <= 1'b0;
      end
    end

    always @(posedge clk) begin
      if (cycle == Cycles + 2) begin
        $display("%0dx%0d: %0d reads and %0d held words checked", Depth, Width, reads_checked,
                 holds_checked);
        if (reads_checked < Cycles / 10 || holds_checked < Cycles / 10) begin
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
