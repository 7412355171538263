`include "rkb_assert.svh"

module rkb_buffer_lane
  import rkb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         write_i,
    input  logic                         write_phase_i,
    input  logic        [ RingAddrW-1:0] write_sample_i,
    input  iq_t                          write_data_i,
    input  logic                         read_i,
    input  logic                         read_phase_i,
    input  logic signed [SampleIdxW-1:0] read_base_i,
    output tap_set_t                     taps_o
);

  localparam int unsigned Banks = LagrangeTaps;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = RingAddrW - BankW;
  localparam int unsigned BankDepth = RingSamples / Banks * NumPhases;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned IqBits = $bits(iq_t);

  logic     [BankW-1:0]                write_bank;
  logic     [ RowW-1:0]                write_row;
  logic     [Banks-1:0][RingAddrW-1:0] read_index;
  logic     [BankW-1:0]                read_bank;
  logic     [Banks-1:0]                negative;
  logic     [Banks-1:0]                bank_req;
  logic     [Banks-1:0][BankAddrW-1:0] bank_addr;
  iq_t      [Banks-1:0]                bank_rdata;
  logic                                read_q;
  logic     [BankW-1:0]                rotate_q;
  logic     [Banks-1:0]                negative_q;
  tap_set_t                            taps_q;

  // bank b holds the samples with index mod 4 = b, row = index / 4 mod 128
  assign write_bank = write_sample_i[BankW-1:0];
  assign write_row  = write_sample_i[RingAddrW-1:BankW];
  assign read_bank  = read_base_i[BankW-1:0];

  for (genvar m = 0; m < Banks; m++) begin : gen_negative
    logic signed [SampleIdxW:0] index;
    assign index = (SampleIdxW + 1)'(read_base_i) + (SampleIdxW + 1)'(m);
    assign negative[m] = index[SampleIdxW];
  end

  // banks, each holding exactly one of the taps base to base + 3
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic [BankW-1:0] tap;

    assign tap = BankW'(b) - read_bank;
    assign read_index[b] = read_base_i[RingAddrW-1:0] + RingAddrW'(tap);

    always_comb begin
      if (write_i) begin
        bank_req[b]  = (write_bank == BankW'(b));
        bank_addr[b] = {write_phase_i, write_row};
      end else begin
        bank_req[b]  = read_i;
        bank_addr[b] = {read_phase_i, read_index[b][RingAddrW-1:BankW]};
      end
    end

    rkb_ram_sp #(
        .Depth(BankDepth),
        .Width(IqBits)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (write_i),
        .addr_i (bank_addr[b]),
        .wdata_i(write_data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  // tap order and negative indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rotate_q   <= read_bank;
      negative_q <= negative;
    end
  end

  for (genvar m = 0; m < Banks; m++) begin : gen_tap
    logic [BankW-1:0] source;

    assign source = rotate_q + BankW'(m);

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        taps_q[m] <= negative_q[m] ? '0 : bank_rdata[source];
      end
    end
  end

  assign taps_o = taps_q;

  // checks
  `RKB_ASSERT(LaneNoReadOnWrite, !(write_i && read_i))
  `RKB_ASSERT(LaneReadKnown, read_i |-> !$isunknown({read_phase_i, read_base_i}))

endmodule
