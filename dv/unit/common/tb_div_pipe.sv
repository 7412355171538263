module tb_div_pipe;

  localparam int NumDuts = 4;
  localparam int DutNumW[NumDuts] = '{32, 8, 8, 6};
  localparam int DutDenW[NumDuts] = '{16, 4, 8, 3};
  localparam int DutQuoW[NumDuts] = '{16, 6, 12, 1};
  localparam int TagW = 24;
  localparam int RandomCount = 40000;
  localparam int MaxCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  logic [NumDuts-1:0] done;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MaxCycles)) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  for (genvar i = 0; i < NumDuts; i++) begin : gen_dut
    localparam int NumW = DutNumW[i];
    localparam int DenW = DutDenW[i];
    localparam int QuoW = DutQuoW[i];
    localparam bit Exhaustive = NumW + DenW <= 16;
    localparam int Count = Exhaustive ? (1 << (NumW + DenW)) : RandomCount;
    localparam longint unsigned QuoMax = (64'd1 << QuoW) - 1;

    logic valid_in;
    logic [NumW-1:0] num;
    logic [DenW-1:0] den;
    logic [TagW-1:0] tag_in;
    logic valid_out;
    logic [QuoW-1:0] quo;
    logic overflow;
    logic [TagW-1:0] tag_out;

    rkb_div_pipe #(
        .NumW(NumW),
        .DenW(DenW),
        .QuoW(QuoW),
        .TagW(TagW)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .valid_i   (valid_in),
        .num_i     (num),
        .den_i     (den),
        .tag_i     (tag_in),
        .valid_o   (valid_out),
        .quo_o     (quo),
        .overflow_o(overflow),
        .tag_o     (tag_out)
    );

    longint unsigned sent_num[$];
    longint unsigned sent_den[$];
    longint unsigned sent_cycle[$];
    int sent = 0;
    int checked = 0;

    function automatic longint unsigned random_bits(int width);
      longint unsigned value;
      value = {$urandom, $urandom};
      value = value >> (64 - width);
      if ($urandom_range(3) == 0) value = value >> $urandom_range(width - 1);
      if ($urandom_range(15) == 0) value = (64'd1 << width) - 1;
      return value;
    endfunction

    initial begin
      if (u_dut.Latency != QuoW + 1) $fatal(1, "config %0d: Latency %0d", i, u_dut.Latency);
    end

    // stimulus
    always @(posedge clk) begin
      if (!rst_n) begin
        valid_in <= 1'b0;
        num <= NumW'($urandom);
        den <= DenW'($urandom);
        tag_in <= TagW'($urandom);
      end else if (sent < Count && $urandom_range(3) != 0) begin
        longint unsigned next_num;
        longint unsigned next_den;
        if (Exhaustive) begin
          next_num = longint'(sent) & ((64'd1 << NumW) - 1);
          next_den = longint'(sent) >> NumW;
        end else begin
          next_num = random_bits(NumW);
          next_den = random_bits(DenW);
          if (sent < 4) next_den = 0;
        end
        valid_in <= 1'b1;
        num <= NumW'(next_num);
        den <= DenW'(next_den);
        tag_in <= TagW'(sent);
        sent_num.push_back(next_num);
        sent_den.push_back(next_den);
        sent_cycle.push_back(cycle);
        sent++;
      end else begin
        valid_in <= 1'b0;
        num <= NumW'({$urandom, $urandom});
        den <= DenW'($urandom);
        tag_in <= TagW'($urandom);
      end
    end

    // check
    always @(posedge clk) begin
      if (!rst_n) begin
        if (valid_out !== 1'b0 && cycle > 0) $fatal(1, "config %0d: valid_o during reset", i);
      end else if (valid_out) begin
        longint unsigned n;
        longint unsigned d;
        longint unsigned issued;
        longint unsigned expected;
        bit expected_overflow;
        if (sent_num.size() == 0) $fatal(1, "config %0d: result without request", i);
        n = sent_num.pop_front();
        d = sent_den.pop_front();
        issued = sent_cycle.pop_front();
        if (d == 0 || n / d > QuoMax) begin
          expected = QuoMax;
          expected_overflow = 1'b1;
        end else begin
          expected = n / d;
          expected_overflow = 1'b0;
        end
        if (cycle - issued != longint'(QuoW) + 2) begin
          $fatal(1, "config %0d: latency %0d, expected %0d", i, cycle - issued - 1, QuoW + 1);
        end
        if (tag_out != TagW'(checked)) begin
          $fatal(1, "config %0d: tag %0d, expected %0d", i, tag_out, checked);
        end
        if (longint'(quo) != expected || overflow != expected_overflow) begin
          $fatal(1, "config %0d: %0d / %0d gave %0d overflow %0b, expected %0d overflow %0b", i, n,
                 d, quo, overflow, expected, expected_overflow);
        end
        checked++;
      end
    end

    assign done[i] = (checked == Count);
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    repeat (2) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
