module tb_sqrt_pipe;

  localparam int NumDuts = 3;
  localparam int DutWidth[NumDuts] = '{52, 12, 4};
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

  function automatic longint unsigned reference_sqrt(longint unsigned value);
    longint unsigned root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  for (genvar i = 0; i < NumDuts; i++) begin : gen_dut
    localparam int InW = DutWidth[i];
    localparam int RootW = InW / 2;
    localparam bit Exhaustive = InW <= 16;
    localparam longint unsigned Mask = (64'd1 << InW) - 1;
    localparam int Count = Exhaustive ? (1 << InW) : RandomCount;

    logic valid_in;
    logic [InW-1:0] radicand;
    logic [TagW-1:0] tag_in;
    logic valid_out;
    logic [RootW-1:0] root;
    logic [TagW-1:0] tag_out;

    rkb_sqrt_pipe #(
        .InW (InW),
        .TagW(TagW)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .valid_i   (valid_in),
        .radicand_i(radicand),
        .tag_i     (tag_in),
        .valid_o   (valid_out),
        .root_o    (root),
        .tag_o     (tag_out)
    );

    longint unsigned corner[$];
    longint unsigned sent_value[$];
    longint unsigned sent_cycle[$];
    int sent = 0;
    int checked = 0;

    function automatic longint unsigned next_value(int index);
      longint unsigned value;
      longint unsigned base;
      int kind;
      if (Exhaustive) return longint'(index);
      if (index < corner.size()) return corner[index];
      value = {$urandom, $urandom};
      kind  = $urandom_range(3);
      case (kind)
        0: value = value >> $urandom_range(InW - 1);
        1: begin
          base  = (value & ((64'd1 << RootW) - 1)) >> $urandom_range(RootW - 1);
          value = base * base - longint'($urandom_range(1)) + longint'($urandom_range(1));
        end
        default: ;
      endcase
      return value & Mask;
    endfunction

    initial begin
      longint unsigned top_root;
      top_root = (64'd1 << RootW) - 1;
      corner = '{
          0,
          1,
          2,
          3,
          4,
          5,
          8,
          15,
          16,
          Mask,
          Mask - 1,
          Mask >> 1,
          (Mask >> 1) + 1,
          top_root * top_root,
          top_root * top_root - 1,
          top_root * top_root + 1,
          (Mask >> 2) + 1,
          Mask >> 2
      };
      if (u_dut.Latency != InW / 4) $fatal(1, "InW %0d: Latency %0d", InW, u_dut.Latency);
    end

    // stimulus
    always @(posedge clk) begin
      if (!rst_n) begin
        valid_in <= 1'b0;
        radicand <= InW'($urandom);
        tag_in   <= TagW'($urandom);
      end else if (sent < Count && $urandom_range(3) != 0) begin
        longint unsigned value;
        value = next_value(sent);
        valid_in <= 1'b1;
        radicand <= InW'(value);
        tag_in   <= TagW'(sent);
        sent_value.push_back(value);
        sent_cycle.push_back(cycle);
        sent++;
      end else begin
        valid_in <= 1'b0;
        radicand <= InW'({$urandom, $urandom});
        tag_in   <= TagW'($urandom);
      end
    end

    // check
    always @(posedge clk) begin
      if (!rst_n) begin
        if (valid_out !== 1'b0 && cycle > 0) $fatal(1, "InW %0d: valid_o during reset", InW);
      end else if (valid_out) begin
        longint unsigned value;
        longint unsigned expected;
        longint unsigned issued;
        if (sent_value.size() == 0) $fatal(1, "InW %0d: result without request", InW);
        value = sent_value.pop_front();
        issued = sent_cycle.pop_front();
        expected = reference_sqrt(value);
        if (cycle - issued != longint'(InW) / 4 + 1) begin
          $fatal(1, "InW %0d: latency %0d, expected %0d", InW, cycle - issued - 1, InW / 4);
        end
        if (tag_out != TagW'(checked)) begin
          $fatal(1, "InW %0d: tag %0d, expected %0d", InW, tag_out, checked);
        end
        if (longint'(root) != expected) begin
          $fatal(1, "InW %0d: sqrt(%0d) gave %0d, expected %0d", InW, value, root, expected);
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
