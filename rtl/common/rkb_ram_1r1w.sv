`include "rkb_assert.svh"

module rkb_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;

`ifdef SYNTHESIS
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacro = (Depth * Width > FlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else if (Depth == MacroDepth && Width % MacroWidth == 0) begin : gen_macro
    localparam int unsigned Slices = Width / MacroWidth;

    logic read_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    // register file slices
    // A read of the address written in the same cycle is taken to return the
    // old word, as in the model, which the macro abstract does not specify.
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i[s*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(macro_rdata[s*MacroWidth+:MacroWidth])
      );
    end

    // The macro output is only defined in the cycle after a read, so the last
    // read word is kept in flops to give the same behaviour as the model.
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (read_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;

  end else begin : gen_unsupported
    $fatal(1, "rkb_ram_1r1w: no macro mapping for %0d x %0d bits", Depth, Width);
  end

  `RKB_ASSERT_INIT(Ram1r1wDepthMin, Depth >= 2)
  `RKB_ASSERT(Ram1r1wReadKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `RKB_ASSERT(Ram1r1wWriteKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)

endmodule
