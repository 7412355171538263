`include "rkb_assert.svh"

module rkb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FlopBits = 4096;

  typedef enum logic [1:0] {
    MacroNone,
    Macro256x32,
    Macro2048x39,
    Macro128x64
  } macro_e;

  // macro per supported shape
  function automatic macro_e select_macro(int unsigned depth, int unsigned width);
    if (depth * width <= FlopBits) return MacroNone;
    if (depth == 256 && width == 32) return Macro256x32;
    if (depth == 512 && width == 32) return Macro256x32;
    if (depth == 4096 && width == 32) return Macro2048x39;
    if (depth == 2048 && width == 768) return Macro2048x39;
    if (depth == 128 && width == 52) return Macro128x64;
    return MacroNone;
  endfunction

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Macro256x32: return 256;
      Macro2048x39: return 2048;
      Macro128x64: return 128;
      default: return Depth;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Macro256x32: return 32;
      Macro2048x39: return 39;
      Macro128x64: return 64;
      default: return Width;
    endcase
  endfunction

`ifdef SYNTHESIS
  localparam macro_e Macro = select_macro(Depth, Width);
`else
  localparam macro_e Macro = MacroNone;
`endif

  if (Macro == MacroNone) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

`ifdef SYNTHESIS
    if (Depth * Width > FlopBits) begin : gen_unsupported
      $fatal(1, "rkb_ram_sp: no macro mapping for %0d x %0d bits", Depth, Width);
    end
`endif

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : gen_macro
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = Depth / MacroDepth;
    localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned WideW = Slices * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [BankW-1:0] bank;
    logic [WideW-1:0] wdata_wide;
    logic [Banks-1:0][WideW-1:0] bank_rdata;
    logic [BankW-1:0] read_bank_q;
    logic read_q;
    logic [Width-1:0] hold_q;
    // the last slice can carry padding bits that are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [WideW-1:0] read_word;
    // verilator lint_on UNUSEDSIGNAL

    assign macro_addr = addr_i[MacroAddrW-1:0];
    assign wdata_wide = WideW'(wdata_i);

    if (Banks > 1) begin : gen_bank_select
      assign bank = addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_single_bank
      assign bank = '0;
    end

    // macro array
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic bank_enable;

      assign bank_enable = req_i && (bank == BankW'(b));

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        if (Macro == Macro256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Macro2048x39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // The macro output is only defined in the cycle after a read, so the last
    // read word is kept in flops to give the same behaviour as the model.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_bank_q <= bank;
      end
      if (read_q) begin
        hold_q <= rdata_o;
      end
    end

    assign read_word = bank_rdata[read_bank_q];
    assign rdata_o   = read_q ? read_word[Width-1:0] : hold_q;
  end

  `RKB_ASSERT_INIT(RamSpDepthMin, Depth >= 2)
  `RKB_ASSERT(RamSpCtrlKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
