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

Each feature is listed with the top-level tests that check it at the ports and registers.

- 128 channels in 16 AFE lanes of 8 through an asynchronous frame FIFO, with the entry
  cycle of each frame checked in the single-chip tests. Per-channel offset and fine gain
  (`top_focused.speckle`), channel-to-element map (`top_focused.remap`), ramp and PRBS
  test-pattern checker (`top_modes`, `top_errors.pattern`). Frames with `afe_valid_i`
  low are not taken: gaps before sample 0 and between frames, and every other edge of a
  frame clock at twice the frame rate, leave the output equal to the model
  (`top_focused.valid_gap`, `.valid_alternate`), and 12 cycles without a frame in a
  receive window abort the firing (`top_errors.valid_gap`).
- NCO mixer (1 to 15 MHz) with a 4096-step phase and decimating polyphase FIR,
  decimation 2 or 4, 16+16-bit IQ, against the model at 1 MHz (`top_focused.tone1`),
  3.5 MHz (`.remap`), 5 MHz (`.model`, `.dec2`) and 15 MHz (`.tone15`), and on the
  reset FIR banks, NCO_INC and group delays (`.fir_default`).
- 512-sample IQ window per channel, with live taps on its newest edge and beyond it
  counted in OOW_COUNT (`top_focused.window_edge`, `.window_cut`).
- Per-sample two-way delays quantized to 1/64 IQ sample: focused (`top_focused.model`)
  with focal zone (`.zone`), plane (`.plane`), diverging (`.diverging`), sector lines on
  convex and phased probes (`.convex`, `.phased`), lens delay, speed of sound and FIR
  group delay (`.remap`), the first pulse at ten frame-clock phases (`.phases`).
- Dynamic aperture by F-number (`top_focused.model`, `.lines`), directivity cutoff
  (`.cutoff`), dead elements (`.dead`), edge renormalization up to GAIN_MAX (`.edge`),
  window select (`.remap`).
- 64 lanes with 4-tap Lagrange interpolation, phase rotation and apodization weight,
  compared sample by sample with the model's bit-exact prediction in every model case of
  `top_focused` and `top_cascade`.
- 16 lines per event at dec 4 and 8 at dec 2 (`top_focused.lines`, `top_throughput`,
  `top_throughput.dec2`), and 16 with 64 channels at dec 2 (`top_focused.ch64_lines`,
  `top_modes.random`). Under half-time AXI stalls the 64-channel event overflows the DMA
  FIFO (`top_throughput.ch64`, a known failure). Capacity check of the control word
  (`top_regs`, `top_throughput`).
- Compounding in a 16 x 2,048 accumulator buffer, groups of 3 to 32 events
  (`top_focused.diverging`, `.plane`, `.compound32`), saturating sums counted in
  SAT_COUNT (`top_focused.compound_sat`), ensembles with a firing index
  (`top_focused.ensemble`, `.ensemble_lines`), every mode with every compound role
  (`top_modes.random`).
- Line records with headers in a memory ring (every top-level test), whole-record drop
  at a full ring, DMA FIFO overflow, and AXI error rollback with RING_REARM
  (`top_errors`), ring registers locked while the DMA is busy (`top_errors.ring_lock`).
- Transmit sequencer with per-element firing times at one core cycle and tri-level
  patterns (`top_focused` and its model cases), pattern select (`top_focused.remap`),
  STATE_LENGTH 0 (`top_modes.controls`), T/R and TGC timing (`top_focused`,
  `top_modes`). TX_X, TX_Z and TX_REF beyond the conversion range held at its limits
  for the firing times and the delays, and firing times held at 65535 cycles
  (`top_focused.beyond_x`, `.beyond_xz`, `.beyond_z`, `.beyond_ref`,
  `top_cascade.beyond_ref`). Element positions, probe ends and line origins beyond the
  range held in the same way (`top_focused.beyond_element`, `.beyond_origin`).
- Event sequencer with a 256-entry double-buffered table (`top_regs`), commit while
  stopped, with ARM and at the frame boundary (`top_modes`, `.commit_boundary`,
  `.commit_late`), skipped empty entries, FRAME_DONE and EVENT_DONE, and the ARM and
  STOP rules (`top_modes.controls`). External, timer and software triggers at their
  fixed latency (`top_modes`, `top_focused`), trigger source none
  (`top_modes.controls`), triggers while busy ignored and counted (`top_errors`).
- Registers, tables, counters, W1C and `irq_o` (`top_regs`), counter wrap, and a W1C and
  a counter write that meet a frame boundary (`top_modes.controls`). AFE reset,
  frame-rate error, stopped frame clock and core reset (`top_reset`, `top_errors`).
- Cascade of two chips for a 256-element probe, roles single, primary and secondary
  chosen at run time (`top_focused` for the single role, `top_cascade` and its
  variants): start, commit and abort messages (`top_cascade.commit_boundary`,
  `.partner_reset`, `.trigger_finish`), commits and local triggers refused by a
  secondary (`top_modes.controls`), frame markers that pair the two chips' sample 0
  within 4 cycles and launch at the later frame (`top_cascade.skew_afe_p4`,
  `.skew_afe_m4`, `.skew_model_limit`, `.skew_model_beyond`), partner sums checked
  within plus and minus 8 cycles (`top_cascade.sum_model_limit`, `.sum_model_beyond`,
  `.missing_sum`), a signed transmit reference shared by both chips
  (`top_cascade.steer`).

The documents are in `doc`. The ports, registers and every numeric rule are specified
in the Rankinite-BF interface specification. The design as built is described in
Rankinite-BF architecture, the review findings in Design review, the test plan in
Rankinite-BF top-level verification and the layout flow in Rankinite-BF physical design.
Software sees the block through `sw/rkb_regs.h`.

## Running

The test command is

```
make lint test coverage elab mutants formal MUTANT_ARGS=--ci FORMAL_TIMEOUT=300
```

`.ci/run` runs these six targets, each even when an earlier one failed, and prints the
time of each step. On a machine of 4 cores or more, `make elab` and `make mutants` (on
half the cores) run beside `make test` and `make coverage`, and their logs are printed
when they end. On fewer cores the six targets run one after the other. `make formal`
runs last and alone, so that its time-out is not spent waiting for a core.
`make coverage` reads the coverage data of the runs of `make test`, whose builds carry
line and user coverage. `make synth`, `make pnr` and `make gls` run outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rkb.f`), waivers with their reasons in `rtl/lint_waivers.vlt` |
| `make test` | every self-checking testbench `dv/**/tb_*.sv` and its `tb_<name>.<variant>.args` variants under Verilator 5.052, from random initial state with assertions on, the proof wrappers of `dv/formal` under random stimulus, and the Python checks `dv/model/test_model.py` (reference model) and `dv/unit/control/test_regs_header.py` (`sw/rkb_regs.h`); `make test TESTS="a b"` runs the named tests |
| `make elab` | Yosys `read_slang` of the whole design, failing on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy and run against its test; `MUTANT_ARGS=--ci` keeps the units listed in `dv/mutants/ci_units.txt` |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make coverage` | line and branch coverage per unit and the functional cover bins of the tests, report in `build/coverage/report.txt`; fails on a unit below 90 % or a bin never hit unless `dv/coverage` lists it with its reason |
| `make cases` | regenerates the reference-model cases in `dv/tests/cases/` |
| `make synth`, `make pnr`, `make gls` | the OpenROAD flow on one unit, and a top-level test with the unit's ports recorded, replayed on its routed netlist in Icarus from X (outside CI). A unit that repeats a block is taken to layout as that block (`rkb_bf_lane`, `rkb_demod_lane`, `rkb_delay_slice`). See Rankinite-BF physical design |

A test passes when it exits with status 0 and prints `TEST PASSED`. Tests listed in
`dv/known_failures.txt` still run and are reported as known failures with their
reason. Each run ends with a line `N passed, M failed`, where the known failures are
counted on the line above it and not in `M`.

`.ci/run` installs the Python packages that the reference model imports (NumPy and
SciPy) with pip, checks that Verilator 5.052, slang, Yosys with `read_slang` and
Verible are on the path, and runs the test command.

## Measured results

The latency, delay-error, mutant, coverage and CI-time figures below were measured by
`.ci/run` at 1b6ce5a (151 passed, 0 failed, 3 listed known failures), the synthesis and
layout figures at the revisions given in their rows and in Rankinite-BF physical
design, and the other figures by `.ci/run` at ccbd860. Since ccbd860 the compounding
buffer registers its inputs (latency 89 to 90) and the delay generator's zone
arithmetic is finer. The tests behind those rows check their targets and pass at
1b6ce5a, but their figures were not read again there. Later commits change documents
only. The targets are the product requirements' figures.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Latency from the entry of the frame completing `d_j` to the DMA FIFO write, every sample | fixed, at most 96 cycles, equal in every mode | 90 cycles on every sample of every top-level run: the model cases, 16 lines at dec 4 and 8 lines at dec 2 under AXI stalls with AFE frames every 9, 10, 11 cycles and drifting, and both chips of every cascade run (90 from the later of the two chips' frames in single, primary and secondary roles) | `test` (`top_focused`, `top_throughput`, `top_cascade` and variants) |
| First pulse after the trigger | fixed, zero jitter | 66 cycles after a software trigger and 67 after the pin at all ten frame phases, timer pulses PRF_PERIOD apart; in a cascade both chips pulse in the same cycle, 65 cycles after the start message | `test` (`top_modes`, `top_cascade`) |
| Error power below signal against the float64 model, case total | at least 66 dB | focused point 71.2, speckle 66.7, 8 lines 72.8, dec-2 point 73.2, plane compounding 67.0, ensemble 74.5, 16 lines 72.8, ensemble of 16 lines 72.1, edge clip 67.7, dead centre 75.7, directivity cutoff 75.4, convex sector 68.7, phased sector 72.1, diverging compounding 73.8, focal zone 67.0, 32-angle compounding 75.3, ten pulse phases 76.0, remapped channels with lens delay and sound speed 76.9, saturating compounding 77.4, 16 lines of 64 channels 76.2, 1 MHz 78.0, 15 MHz 74.9, window edge 66.7, window cut 66.4 dB; cascade, primary and secondary: point 70.9 and 69.1, point with the secondary's frames 4 cycles late 71.2 and 69.2 and 4 cycles early 71.1 and 69.2, plane compounding 67.5 and 67.4, steered plane compounding 70.3 and 69.9 dB. The model's budget per case is in Rankinite-BF architecture (Accuracy budget, from `make cases`) | `test` (`top_focused.<case>`, `top_cascade.point`, `.skew_afe_p4`, `.skew_afe_m4`, `.plane`, `.steer`) |
| Output against the model's bit-exact prediction | equal, except where a delay that the specification lets round either way moves a sample, by at most that sample's bound | no sample beyond its bound in any model case of `top_focused` or `top_cascade`; differing samples within their bound: 0 to 120 per case and chip, at most 1,117 LSB, each traced to delay words at a tie (`dv/model/trace_taps.py`) | `test` (`top_focused.<case>`, `top_cascade.<case>`) |
| Mixer output against the float64 product, full-scale tones at 1, 5 and 15 MHz | within the specification's bound of abs(x) pi / 4096 + 2 LSB | worst 24.1, 23.6 and 23.6 LSB (0.89, 0.87 and 0.87 of the bound) over 153,600 outputs | `test` (`iq_demod.mixer`) |
| Axial position of each point peak against the model | within 1/8 wavelength | worst 0.0004 wavelength over 82 peaks | `test` (`top_focused.<case>`) |
| Lateral -6 dB width against the model | within 3 % | worst 0.02 % over 22 widths | `test` (`top_focused.<case>`) |
| Delay error against exact geometry | within 1/64 sample | worst 0.5018/64 sample; 0.0189 % of 49.2 million words round apart from `floor(64 tau + 1/2)`, each within 0.0018 unit of a half-integer (the specification allows 2^-7); beyond the geometry range every word equals the specification's held value (`delay_gen.saturate`, worst 0.500053 over 143,360 words); in steep focal zones of slopes 240, 480 and 512, 13 of 16,256 zone words round apart, each within 0.00079 unit (`delay_gen.steep_zone`); in focal zones of slopes 60 to 2,000 at random foci and element spacings, 39 of 116,544 zone words round apart, each within 0.0010 unit, worst 0.5010 (`delay_gen.steep_random`) | `test` (`delay_gen`, `delay_gen.saturate`, `delay_gen.steep_zone`, `delay_gen.steep_random`) |
| Throughput, 128 channels by 16 lines at dec 4, AW, W and B stalled together on half the cycles in runs up to 850 cycles | no drop | no drop or overflow at AFE frames every 9, 10 and 11 cycles and drifting, at most 65 slots between the DMA FIFO write and the write response; 8 lines at dec 2 the same (DMA FIFO peak 30 of 64 entries in the unit test); 850 stalled and 850 free cycles in turn on AW, W and B together, no drop, at most 29 slots (`top_throughput.stall850`); write responses 20 to 200 cycles after the last beat on top of the half-time stalls, no drop, 32 bursts outstanding and a DMA FIFO peak of 42 of 64 entries (`top_throughput.latency`); AW, W and B stalled on separate random sequences, no drop (`top_throughput.apart`) | `test` (`top_throughput` and variants, `out_dma.dec2`) |
| Mutants killed | every mutant killed, at most 2 waived | 26 of 30 killed, 4 proven equivalent with eqy and waived with their proofs (see Mutants below) | `mutants` |
| Line and branch coverage per unit, merged over unit and top-level runs | at least 90 % each | apod 100/99.4, buffer 100/100, common 100/100, compound 100/100, control 97.3/99.2, delay 100/100, demod 100/100, dma 100/100, ingress 100/100, lane 100/100, summation 100/100, transmit 100/98.9 %, with the 94 exclusions of `dv/coverage/exclusions.txt`; `rkb_top` has no point (Known issues); functional cover points 425 of 474 bins hit, the other 49 listed as unreachable with their reasons in `dv/coverage/unreachable_bins.txt` | `coverage` |
| Time of `.ci/run` on a clean clone, 8 cores | within 45 minutes | 1,302 s at 1b6ce5a on an 8-core machine with nothing else running (lint 18, test 1,251 with elab 150 and mutants 621 beside it, coverage 6, formal 26 s), 151 passed and 0 failed. Not measured on 2 cores (Known issues) | `.ci/run` |
| Proofs | decided | all five proven unbounded at 023d987: async FIFO (abc pdr, 50 s), AXI writer, ring allocator and DMA ring state (k-induction at depth 4, 35, 7 and 11 s, the last two also passing at depths 2 and 3), ring registers of the register file (abc pdr, 21 s), run side by side at a load average of 13 to 15; `dv/formal/known_failures.txt` lists none | `formal` |
| Setup slack at 425 MHz, ASAP7 slow corner, after synthesis, per unit and composed top | no negative slack | failed at b331c53: the delay generator's own logic by 86.1 ps on 9 endpoints of its preparation divider input (slice 302.8 ps); every other unit's netlist equals that of 81eb102. Met on all twelve units and the composed top at 81eb102 (Rankinite-BF physical design, Results): regfile 583.6, AFE ingress 439.1, demodulator 230.5 (its lane; own logic 691.1), channel buffer 1,347.3, event sequencer 341.3, transmit sequencer 143.5, delay generator 99.7 (own logic; slice 302.8), apodization generator 137.3 (slice; own logic 267.3), lane array 666.1 (lane; own logic 1,146.9), summation 589.4, compounding buffer 1,139.8, DMA 110.7 ps; `rkb_top` own logic timed with the unit models 147.1 ps at both revisions, 7,633,453 cells and 295 macros in all at b331c53 | `synth` |
| Routed timing at WC and BC, router DRC, per unit | no negative setup, hold, recovery or removal slack, no DRC violation | register file at 707b76f: setup 529.7, hold 14.0, recovery 1,023.4, removal 22.2 ps, 0 DRC violations (80 min, 4.8 GB); its routed netlist replays `top_regs` from X with every output equal to the RTL from reset release (`gls`). Event sequencer at 5b96c6b (second attempt): setup 41.0, hold 5.0, recovery 430.1, removal 222.1 ps, 0 DRC violations (80 min, 14.5 GB). Summation at b24a672 (RTL of d0878ec, second attempt, port delays counted from the clock tree): setup 227.5, hold 4.6, recovery 1,290.3, removal 13.7 ps, 0 DRC violations (171 min, 17.3 GB). Beamformer lane stopped in an earlier run; other units not run | `pnr`, `gls` |

Mutants. `dv/mutants/mutants.tsv` holds 30 deliberate test bugs, one-line faults on
lines drawn with `shuf` across the units by `scripts/draw_mutants.py`, 15 in control
logic and 15 in the datapath. Each is applied only to a copy of the tree. Rows m23 and
m28 left the table because their lines are gone, and rows m30 and m31 were drawn in
their place, each committed before its first run. Four rows (m01, m13, m14, m27)
survive as proven equivalent by eqy (`dv/mutants/eqy/`) and are waived with their
proofs and reasons in `dv/mutants/waivers.tsv`. A waiver with its eqy proof does not
count against the limit of two. The proofs of m01 and m27 were last run to completion
on the RTL of 838b853 (4,282 s and 3,677 s), and those of m13 and m14 at earlier
revisions; none of the four mutated files has changed since. Every other row is killed
by its test.

## Known issues

Each line gives the item and its reason. Tests that fail are listed in
`dv/known_failures.txt` and still run.

- CI on 2 cores is not measured. The run at 1b6ce5a took about 10,700 processor seconds
  (test builds 3,064 and runs 4,950, mutants at most 2,484, elab 150, the rest under
  70), so 2 cores that stay busy would need about 90 minutes of the 120-minute limit,
  with no margin for idle cores at the end of a step. No build option measured (C++
  -O2 or -O3, runtime -O3, -O0 unit builds, ccache, mutant builds from unmutated
  objects) cut processor time with identical results.
- Throughput beyond the requirement's case: 64 channels by 16 lines at dec 2, twice the
  required byte rate, overflows the 64-entry DMA FIFO under half-time stalls in runs up
  to 850 cycles (`top_throughput.ch64` and its 9- and 11-cycle variants). A cycle model
  of the DMA puts the needed depth at about four times the present one. All three AXI
  channels stall together there, so the bus, not the writer, is the limit.
- Formal: the ring allocator proof assumes that RING_SIZE changes only after a ring
  restart. The register file's part of this is proved (`ring_lock`): the ring base and
  size change only after a write accepted with the sequencer stopped and STATUS.DMA busy
  clear, and a write at another time answers PSLVERR and changes nothing. The DMA's part
  is proved by `dma_ring`: STATUS.DMA busy is clear only while the DMA holds nothing, a
  restart finds the DMA empty, and the allocator restarts at offset zero with the new
  size one cycle later. That proof cuts the AXI writer and the data path, and it assumes
  two rules that no solver has shown: a stopped sequencer sends no slot to the DMA
  (checked in simulation by the DMA's assertion `DmaRestartIdle`, in
  `top_errors.ring_lock` among others), and every write response carries a tag whose
  burst count is not zero (checked against the real writer by `tb_formal_dma_ring`; it
  follows from the AXI writer proof, but a direct proof with the writer kept was
  undecided after 900 s). The timing of the busy flag (clear from three cycles after the
  last response) is checked only in simulation. The AXI writer, ring allocator and DMA
  ring proofs read internal registers by hierarchical name, so a rename breaks their
  build (a failure, not a pass).
- Coverage (`make coverage`): `rkb_top` has no line or branch point, because it holds
  only unit instances and continuous assignments. Verilator 5.052 never counts the
  branch of an `if (c) return x;` statement or a `case` item that only returns. Such
  branches of the lane, demodulator, ingress, compounding, summation and apodization
  depth clamps and the case items of the delay step function `next_step` are excluded
  in `dv/coverage/exclusions.txt`, each taken clamp with the cover point that counts its
  operand past range (bound from `dv/common/rkb_dv_clamp_binds.sv`) and the mixer clamp
  of the demodulator lane with the table bound that makes it unreachable. The clamps of
  the apodization preparation are taken by `apod_gen.saturate`, which sets geometry
  words at the conversion limits and a DIRECTION_STEP that is not a rotation. The
  last-piece returns of `rkb_delay_mult`, the dec-4 return of `frame_tag` in
  `rkb_summation` and the PRBS return of `rkb_pattern_check` are excluded with cover
  points in the same way, and so are the clamps of the delay generator's front,
  parameters, slices, preparation and products. `delay_gen` takes some of these and
  `delay_gen.saturate` the rest, with geometry words at the conversion limits, line
  origins stepped beyond them, a DIRECTION_STEP that is not a rotation, a narrow aperture
  under a far focus and lines nearly parallel to both aperture edges. The low clamp of
  the focal-zone slope cannot be reached and is excluded with that reason. The delay and
  tap-index clamps of the slices and the clamps of the word converter are also counted in
  idle cycles, in which the slices read ring entries that were never written, so their
  branch counts do not show geometry taking them. `delay_gen.saturate` takes the upper
  delay clamp and both index clamps by geometry, and the lower delay clamp cannot be
  reached with `tc` in its range. The `StepLin` case item of `rkb_delay_products` is never
  counted.
- Delay generator beyond its range: Rankinite-BF interface specification (Two-way delay)
  gives no held value where, in focused mode, F - o_l leaves its range (the sign and
  zone then follow the held offset) or where the plane value at r_0 leaves the d_tx
  bounds (the hardware holds it twice). The model makes no rule for them either, and
  neither case is in the suite.
- Timing at 425 MHz: the delay generator's own logic fails setup at synthesis by 86.1 ps
  on 9 endpoints at b331c53, in the input registers of its preparation divider, whose
  numerator grew from 84 to 90 bits with the zone-end cross products in 2^-32 spu. At
  81eb102, before that change, every unit and the composed top met. The numerator is
  formed and negated in one cycle before the divider; splitting that cycle is the fix
  still to make (Rankinite-BF physical design, Results).
- Layouts. Synthesis met setup at WC on the twelve units and the composed top at
  81eb102, but only the register file (707b76f), the event sequencer (5b96c6b) and the
  summation (b24a672, RTL of d0878ec) have finished layouts, each with 0 DRC violations
  and no negative setup, hold, recovery or removal slack. The first two were timed with
  port delays counted from the ideal clock edge. The event sequencer's and summation's
  RTL changed after their layouts (the drain constant, the reset of the cascade error
  words). The compounding buffer has no finished layout after two attempts, its best
  figure -34.6 ps of setup slack after global routing on four paths from `sum_i`; the
  port registers added since (latency 90) have not been laid out. The beamformer lane,
  demodulator lane, delay slice, apodization slice and transmit element have no finished
  layout. The AFE ingress (138,462 cells) and the DMA (111,692 cells) are above 40,000
  cells and not repeated blocks, and the own logic of the composed units is not laid
  out on this machine (Rankinite-BF physical design).
- Gate-level replays of the synthesized netlists at 81eb102 (`gls`, behavioural flops,
  from X): the register file, event sequencer, summation, compounding buffer, delay and
  apodization slices and beamformer lanes replay their whole test, and the transmit
  sequencer, channel buffer, DMA and AFE ingress the first 20,000 to 75,000 edges, each
  with every control output known and equal to the RTL from reset release and every data
  output equal where its flag is high. The demodulator lane fails: its accumulator rows
  have no reset, so `iq_o` is X on edges 74 to 233 of `top_focused`, before the first
  receive window, and the lane has no port that marks the samples that are used. The
  second tests of the summation, event sequencer, DMA and ingress, the composed
  generators (their slice netlist is that of lane 0) and any test that drops
  `afe_valid_i` have not been replayed (Rankinite-BF physical design, Gate-level
  simulation).
- The window-edge cases (`top_focused.window_edge` and `.window_cut`, review row S21)
  place a tap whose delay may round either way on each side of the newest window edge,
  but the design takes the model's rounding on all four of them, so the other rounding
  at the edge is exercised only in the model's self-check (`test_model.py`).
- The accuracy target is held on each case's total. Single records fall below 66 dB
  (edge clip 44.5 dB, convex sector 26.1 dB on its outer lines, where the float64
  reference itself is weak). The float64 reference uses the model's rounding of every
  delay, so a delay that the hardware rounds the other way at a tie, as the
  specification allows, is charged a whole unit of delay. This costs focal zone 6.2 dB
  (67.0 dB against a prediction of 73.2) and speckle 2.1 dB (66.7 against 68.8) on five
  and ten samples.
- The time correction counts the crossing as 3 cycles where the sample is taken 2.5
  cycles before the entry. The architecture document bounds this half-cycle bias (1.6
  units of D at dec 2, 6.4 degrees at 15 MHz). Frame-clock drift adds up to one cycle of
  uncertainty.
- After frames closer than 9 cycles (a frame-rate error) the demodulator's dropped
  channels keep wrong partial sums until the next sample 0 clears them. The firing in
  flight is aborted.
