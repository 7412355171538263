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
make lint test elab mutants formal MUTANT_ARGS=--ci FORMAL_TIMEOUT=300
```

`.ci/run` runs these five targets one after the other, each even when an earlier one
failed. `make coverage`, `make synth` and `make pnr` run outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rkb.f`), waivers with their reasons in `rtl/lint_waivers.vlt` |
| `make test` | every self-checking testbench `dv/**/tb_*.sv` and its `tb_<name>.<variant>.args` variants under Verilator 5.052, from random initial state with assertions on, and the reference model's self-check `dv/model/test_model.py`; `make test TESTS="a b"` runs the named tests |
| `make elab` | Yosys `read_slang` of the whole design, failing on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy and run against its test; `MUTANT_ARGS=--ci` keeps the units listed in `dv/mutants/ci_units.txt` |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make coverage` | line and branch coverage of the tests, report in `build/coverage/report.txt` |
| `make cases` | regenerates the reference-model cases in `dv/tests/cases/` |
| `make synth`, `make pnr` | the OpenROAD flow on one unit (outside CI), see `doc/physical.rst` |

A test passes when it exits with status 0 and prints `TEST PASSED`. Tests listed in
`dv/known_failures.txt` still run and are reported as known failures with their
reason. Each run ends with a line `N passed, M failed`, where the known failures are
counted on the line above it and not in `M`.

`.ci/run` installs the Python packages that the reference model imports (NumPy and
SciPy) with pip, checks that Verilator 5.052, slang, Yosys with `read_slang` and
Verible are on the path, and runs the test command.

## Measured results

Every figure below was measured on this revision with the make target named in its
row. The targets are the product requirements' figures.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Latency from the entry of the frame completing `d_j` to the DMA FIFO write, every sample | fixed, at most 96 cycles, equal in every mode | 89 cycles on every sample of every top-level run: focused point, speckle, 8 lines, dec 2, plane compounding (11 firings), ensemble (12 firings), random AXI stalls with AFE frames every 9 to 11 cycles | `test` (`top_focused` and variants) |
| First pulse after the trigger | fixed, zero jitter | 66 cycles after a software trigger and 67 after the external pin, at tc -2, 2, 4 and 7 | `test` (`top_focused`) |
| Error power below signal against the float64 model | at least 66 dB | focused point 66.5 dB, dec-2 point 75.7 dB, ensemble 67.7 dB (worst record 55.6 dB); missed: speckle 61.8 dB, 8 lines 65.1 dB (worst line 58.0 dB), plane compounding 61.8 dB (worst record 54.7 dB) | `test` (`top_focused.<case>`) |
| Worst delay error against exact geometry | within 1/64 sample | 0.544/64 sample over 48.7 million delay words, 0.28 % of them one unit from exact rounding | `test` (`delay_gen`) |
| DMA throughput, 16 lines at dec 4, slots 36 cycles apart, slave stalled on about 58 % of cycles in runs up to 850 cycles | no drop | no drop, no overflow, FIFO peak 36 to 47 of 64 entries | `test` (`out_dma.throughput`) |
| Mutants killed | every mutant killed, at most 2 waived | see Mutants below | `mutants` |
| Proofs | decided | async FIFO proven unbounded (abc pdr), AXI writer and ring allocator undecided | `formal` |
| Setup slack at 425 MHz, ASAP7 slow corner, after synthesis, per unit | no negative slack | met on 7 of the 8 units synthesized (worst of those +118.5 ps, `rkb_tx_seq`), `rkb_iq_demod` -213.3 ps; details in `doc/physical.rst` | `synth` |

Mutants. `dv/mutants/mutants.tsv` holds 30 deliberate test bugs, one-line faults on
lines drawn with `shuf` across the units by `scripts/draw_mutants.py`, 15 in control
logic and 15 in the datapath. Each is applied only to a copy of the tree. In the CI
run of the units other than the apodization generator, 23 of 25 were killed by their
unit tests and two (m13, m14) survive as proven equivalent by eqy
(`dv/mutants/eqy/`) and are waived with their reasons in `dv/mutants/waivers.tsv`.
Of the apodization mutants, which join CI in this revision, two were killed, two
survive (see Known issues) and one line is gone.

Point-peak position and lateral width were computed from the reference model alone
(`dv/model/test_model.py`): the axial peak error at 40 mm is +0.0035 wavelength
(target 1/8) and the two-way lateral -6 dB width 0.383 mm. The same figures have not
been measured on the RTL output.


## Known issues

Each line gives the item and its reason. Tests that fail are listed in
`dv/known_failures.txt` and still run.

- Accuracy target missed on three model cases, listed in `dv/known_failures.txt`:
  `top_focused.speckle` 61.8 dB, `top_focused.mla8` 65.1 dB total and 58.0 dB on its
  worst line, `top_focused.plane` 61.8 dB total and 54.7 dB on its worst record,
  against 66 dB. `top_focused.ensemble` passes on its total (67.7 dB) with a worst
  record of 55.6 dB. About 0.3 % of taps get a delay one unit (1/64 sample) from
  exact rounding. The specification allows that unit, but at a bright target one such
  channel costs several dB. Two attempts were made (two more fraction bits in the
  slices, then three in the front). The transmit reference still reaches the delay
  generator in 1/4096 spu, which is the next candidate.
- The point-peak position and the lateral width are measured on the model only, not on
  the RTL output.
- Cascade roles are not built at the top level: the launch after the later of the two
  chips' frames, the start and commit messages with the frame tag of sample 0, and
  the secondary's trigger source. The summation's partner window accepts -9 to +7
  cycles at the port instead of -8 to +8. Review findings R9 and S2 to S5 have no
  top-level test.
- Top-level tests do not yet inject AXI errors, ring wrap, drops or FIFO overflow
  (the unit test `out_dma` covers them), and no top-level run has 16 lines under AXI
  stalls.
- Coverage (`make coverage`) is not in CI because its instrumented top-level builds
  take too long on this machine. A partial run over 15 unit tests gave 98 % of lines
  and 96 % of branches. There are no cover points in the RTL or testbench yet.
- Formal: the AXI writer and ring allocator proofs are undecided (listed in
  `dv/formal/known_failures.txt`); only the async FIFO is proven.
- Timing at 425 MHz: the demodulator fails setup by 213 ps at the slow corner after
  synthesis, on the fan-out of its shared FIR clear signal. Other units are listed in
  `doc/physical.rst`. The full design has not been synthesized and `make pnr` has not
  been run on any unit.
- The demodulator keeps its FIR partial sums in about 76,000 flops. A RAM would cost
  less area and power.
- `rtl/dma/rkb_out_dma.sv` is about 840 lines, over the 600-line guide for one module.
- The focal-zone sign compare rounds the zone end down and the foot up. A zone end
  within one quotient unit of the foot, but not exactly on it, can take the wrong
  sign. No test hits it.
- The register file's read data path is combinational from `paddr_i` to `prdata_o`.
- The time correction counts the crossing as 3 cycles where the sample is taken 2.5
  cycles before the entry, a fixed bias of half a core cycle. Frame-clock drift adds
  up to one cycle of uncertainty.
- The PRF timer trigger has no timing test.
- Mutants m27 and m29 (apodization) survive their test and are listed in
  `dv/mutants/known_survivors.tsv`. Row m28 left the table because its line is gone,
  and no replacement row has been drawn yet, so the table holds 29 rows.

