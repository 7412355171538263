# Rankinite-BF

Rankinite-BF is a 128-channel transmit and receive beamformer IP block for diagnostic
ultrasound, written in SystemVerilog. It takes 14-bit channel data from an AFE
deserializer and writes up to 16 complex baseband receive lines per transmit event into
a ring in system memory over AXI4. Every beamformed sample enters the DMA FIFO a fixed
number of core cycles after the last channel sample it depends on.

```
               afe_clk_i domain |  clk_i domain (425 MHz)
                                |
 AFE frames --> AFE ingress ----+--> IQ demodulator --> channel delay buffer
 (16 x 8 x 14 bit)  async FIFO       NCO, mixer,          512 IQ samples per
                    offset, gain     polyphase FIR        channel, 4 banks
                                                                 |
 trig_i --> event sequencer --+--> delay generator ---+          v
 APB ----> register file      +--> apodization gen ---+--> 64 interpolate-and-rotate
            irq_o             +--> transmit sequencer |          lanes
                                    |                 |          |
 pulser <-- tx_pos/neg, tr, tgc <---+                 |          v
                                                      +--> summation <--> cascade port
                                                                 |
                                                                 v
                                              compounding buffer (16 x 2048)
                                                                 |
                                                                 v
                                              output DMA --> AXI4 128-bit master
```

## Features

- 128 channels in 16 AFE lanes of 8, asynchronous frame FIFO, per-channel offset and
  fine gain, channel-to-element map, ramp and PRBS test-pattern checker.
- Time-multiplexed NCO mixer (1 to 15 MHz) and decimating polyphase FIR, decimation 2
  or 4, 16+16-bit IQ.
- 512-sample IQ window per channel in banked single-port macros, four consecutive
  samples per lane and cycle.
- Per-sample two-way delays from element positions, transmit geometry (focused with
  focal zone, plane, diverging), lens delay and speed of sound, quantized to 1/64 IQ
  sample.
- Dynamic aperture by F-number across the line, 64-entry windows, directivity cutoff,
  dead elements, edge renormalization.
- 64 lanes with 4-tap Lagrange interpolation, phase rotation and apodization weight.
- Up to 16 lines per event at decimation 4 and 8 at decimation 2 (16 with 64 channels).
- Compounding of up to 32 events in a 16 x 2,048 accumulator buffer, ensembles with a
  firing index.
- Line records with headers in a memory ring, whole-record drop and counting, AXI error
  rollback.
- Transmit sequencer with per-element delays at one core cycle, four tri-level patterns
  of up to 64 states, T/R and TGC timing.
- Event sequencer with a 256-entry double-buffered table, commit at the frame boundary,
  external, timer and software triggers.

The ports, registers and every numeric rule are specified in `doc/interface.rst`. The
design as built is described in `doc/architecture.rst`, the review findings in
`doc/design_review.rst` and the test plan in `doc/verification.rst`. Software sees the
block through `sw/rkb_regs.h`.

## Running

The test command is

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rkb.f`), waivers in `rtl/lint_waivers.vlt` |
| `make test` | every self-checking testbench `dv/**/tb_*.sv` under Verilator 5.052, random initial state, assertions on |
| `make elab` | Yosys `read_slang` of the whole design, failing on latches, combinational loops, undriven or multiply driven nets |
| `make cases` | regenerates the reference-model cases in `dv/tests/cases/` |

`.ci/run` installs the Python packages that the reference model imports (NumPy and
SciPy), checks the tools and runs the test command.

## Measured results

Not yet measured.

## Known issues

See the list below. Each line gives the item and its reason.
