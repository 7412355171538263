# Rankinite-BF

Release 1.0

Rankinite-BF is a 128-channel transmit and receive beamformer IP block for diagnostic
ultrasound, written in SystemVerilog. It takes 14-bit channel data from an AFE
deserializer, fires the pulser, and writes up to 16 complex baseband receive lines per
transmit event into a ring in system memory over AXI4. Every beamformed sample enters the
DMA FIFO a fixed number of core cycles after the last channel sample it depends on. Two
chips can be cascaded for a 256-element probe, and firmware picks the mode of every event
at run time.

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

The ports, registers and every numeric rule are specified in the Rankinite-BF interface
specification. The design is described in Rankinite-BF architecture, the tests in
Rankinite-BF top-level verification and the synthesis and layout flow in Rankinite-BF
physical design, all in `doc`. Software sees the block through `sw/rkb_regs.h`.

## Features

Each feature is listed with the top-level tests that check it at the ports and registers.

- 128 channels in 16 AFE lanes of 8 through an asynchronous frame FIFO, the entry cycle of
  each frame checked in the single-chip tests. Per-channel offset and fine gain
  (`top_focused.speckle`), channel-to-element map (`top_focused.remap`), ramp and PRBS
  pattern checker (`top_modes`, `top_errors.pattern`). Frames with `afe_valid_i` low are
  not taken, so gaps and a frame clock at twice the frame rate leave the output equal to
  the model (`top_focused.valid_gap`, `.valid_alternate`). Twelve cycles without a frame
  in a receive window abort the firing (`top_errors.valid_gap`).
- NCO mixer from 1 to 15 MHz with a 4096-step phase, and a decimating polyphase FIR at
  decimation 2 or 4 with 16+16-bit IQ output. Checked against the model at 1 MHz
  (`top_focused.tone1`), 3.5 MHz (`.remap`), 5 MHz (`.model`, `.dec2`) and 15 MHz
  (`.tone15`), and with the reset FIR banks, NCO_INC and group delays (`.fir_default`).
- A 512-sample IQ window per channel. Live taps on its newest edge and beyond it are
  counted in OOW_COUNT (`top_focused.window_edge`, `.window_cut`).
- Two-way delays per sample, quantized to 1/64 IQ sample: focused (`top_focused.model`)
  with focal zones (`.zone`), plane (`.plane`), diverging (`.diverging`), sector lines on
  convex and phased probes (`.convex`, `.phased`), lens delay, speed of sound and FIR
  group delay (`.remap`), and the first pulse at ten frame-clock phases (`.phases`).
- Dynamic aperture by F-number (`top_focused.model`, `.lines`), directivity cutoff
  (`.cutoff`), dead elements (`.dead`), edge renormalization up to GAIN_MAX (`.edge`) and
  window select (`.remap`).
- 64 lanes with 4-tap Lagrange interpolation, phase rotation and apodization weight,
  compared sample by sample with the model's bit-exact prediction in every model case of
  `top_focused` and `top_cascade`, among them a near-field point in sparse speckle at a
  third of the ADC range (`top_focused.near_3m5`, `.near_5m`, known failures of the
  accuracy target).
- 16 lines per event at dec 4 and 8 at dec 2 (`top_focused.lines`, `top_throughput`,
  `top_throughput.dec2`), and 16 lines of 64 channels at dec 2 (`top_focused.ch64_lines`,
  `top_modes.random`). The capacity check of the control word is tested in `top_regs` and
  `top_throughput`.
- Compounding of 3 to 32 events in a 16 x 2,048 accumulator buffer (`top_focused.diverging`,
  `.plane`, `.compound32`), saturating sums counted in SAT_COUNT
  (`top_focused.compound_sat`), ensembles with a firing index (`top_focused.ensemble`,
  `.ensemble_lines`), and every mode with every compound role (`top_modes.random`). An
  abort of any event between a group's first and last event, or of the last event,
  drops the group's records and sets GROUP_INVALID (`top_focused.group_abort`,
  `.group_abort_last`).
- Retrospective transmit beamforming (CTRL.rtb): a group of focused events steps its line
  set by LINE_STEP across the 16 slots of the compounding buffer, each image line adds
  the contributions of every event that covers it and is written once by its last one,
  with per-line roles, slot valid bits, image-line headers and LINE_WEIGHT. Checked
  against the model on linear, phased and convex probes at dec 2 and 4
  (`top_focused.rtb_linear`, `.rtb_speckle`, `.rtb_dec4_16`, `.rtb_dec2`, `.rtb_phased`,
  `.rtb_convex`), with LINE_BASE wrapping (`.rtb_base_wrap`), LINE_STEP 0, equal to and
  above the line count (`.rtb_steps`), a frame mixing RTB, plane and ensemble events
  (`.rtb_mixed`), aborts in mid-group (`.rtb_abort_afe`, `.rtb_abort_rate`,
  `top_cascade.rtb_missing_sum`), a skipped entry (`top_focused.rtb_skip`), both chips of
  a cascade (`top_cascade.rtb_late`, `.rtb_refused`), drops at a full ring and DMA FIFO
  (`top_errors.rtb_ring`, `.rtb_overflow`), a commit at an RTB frame boundary
  (`top_modes.rtb_commit_boundary`) and throughput under stalls
  (`top_throughput.rtb_afe9`). The slot valid bits are proved in `slot_valid`.
- Line records with headers in a memory ring (every top-level test). Records are dropped
  whole at a full ring or DMA FIFO, and an AXI error rolls back and stops the DMA until
  RING_REARM (`top_errors`). The ring registers are locked while the DMA is busy
  (`top_errors.ring_lock`).
- Transmit sequencer with per-element firing times at one core cycle and tri-level patterns
  (`top_focused` and its model cases), pattern select (`top_focused.remap`),
  STATE_LENGTH 0 (`top_modes.controls`), T/R and TGC timing (`top_focused`, `top_modes`).
  TX_X, TX_Z and TX_REF beyond the conversion range are held at its limits and firing
  times at 65535 cycles (`top_focused.beyond_x`, `.beyond_xz`, `.beyond_z`, `.beyond_ref`,
  `top_cascade.beyond_ref`), and so are element positions, probe ends and line origins
  (`top_focused.beyond_element`, `.beyond_origin`), the plane start value
  (`top_focused.beyond_plane`) and the offset to the focus (`top_focused.beyond_focus`, a
  known failure).
- Event sequencer with a 256-entry double-buffered table (`top_regs`), commits while
  stopped, with ARM (also from an empty active frame) and at the frame boundary
  (`top_modes`, `.commit_boundary`, `.commit_late`), at the boundary of an aborted last
  firing (`top_modes.commit_abort`), depth counts held to 1 to 2048
  (`top_focused.depth_clamp`), skipped empty entries, FRAME_DONE and EVENT_DONE, and the
  ARM and STOP rules (`top_modes.controls`), and a STOP during the geometry load or the
  preparation of event 0, which lets it finish (`top_modes.stop_prepare`). External,
  timer and software triggers at a fixed latency (`top_modes`, `top_focused`), trigger source none (`top_modes.controls`), and triggers
  while busy ignored and counted (`top_errors`).
- Registers, tables, counters, W1C and `irq_o` (`top_regs`), counter wrap, and a W1C and a
  counter write that meet a frame boundary (`top_modes.controls`). AFE reset, frame-rate
  error, stopped frame clock and core reset (`top_reset`, `top_errors`, `top_errors.stop`),
  and an AFE reset asserted between core clock edges, which core logic reads only through a
  synchronizer (`top_reset.afe_off_edge`, with an edge check bound into every run).
- Cascade of two chips for a 256-element probe, in the single, primary or secondary role
  chosen at run time (`top_focused` for the single role, `top_cascade` and its variants).
  Start, commit and abort messages (`top_cascade.commit_boundary`, `.partner_reset`,
  `.trigger_finish`), a commit at a boundary that the secondary reaches by its own abort
  (`top_cascade.commit_afe_abort`, `.commit_marker_abort`, `.commit_sum_abort`,
  `.commit_message_late`, `.commit_message_early`), a commit message that finds the
  secondary armed, in the middle of its frame or still to step past a start of the old
  frame that it refused (`top_cascade.commit_armed`, `.commit_restart`,
  `.commit_resync_last`, `.commit_resync_mid`), commits and local triggers refused by
  a secondary (`top_modes.controls`), every mode with every compound role on both chips
  (`top_cascade.cross_dec2`, `.cross_dec4`). Frame markers pair the two chips' sample 0
  within 4 cycles and launch at the later frame (`top_cascade.early`, `.skew_afe_p4`,
  `.skew_afe_m4`, `.skew_model_limit`), and a larger skew is a cascade error on both chips
  (`top_cascade.skew_afe_p5`, `.skew_afe_m5`, `.skew_afe_recover`, `.skew_model_beyond`).
  Partner sums are taken within plus and minus 8 cycles (`top_cascade.sum_model_limit`,
  `.sum_model_beyond`, `.missing_sum`), and both chips share a signed transmit reference
  (`top_cascade.steer`).

## Running

The test command is

```
make lint test coverage elab mutants formal MUTANT_ARGS=--ci FORMAL_TIMEOUT=300
```

`.ci/run` installs the Python packages that the reference model imports (NumPy and SciPy)
with pip, checks that Verilator 5.052, slang, Yosys with `read_slang` and Verible are on
the path, and runs these six targets, each even when an earlier one failed. With 4 cores
or more, `make elab` and `make mutants` run beside `make test` and `make coverage`, and
`make formal` always runs last and alone, so that its time-out is not spent waiting for a
core.

| Target | Runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/rkb.f`, with the waivers and their reasons in `rtl/lint_waivers.vlt` |
| `make test` | every testbench `dv/**/tb_*.sv` and its `tb_<name>.<variant>.args` variants under Verilator 5.052 from random initial state with assertions on, and the Python checks of the reference model, of `sw/rkb_regs.h` and of the port lists read by `make gls`. `make test TESTS="a b"` runs the named tests |
| `make coverage` | line and branch coverage per unit and the functional cover bins, from the runs of `make test`, into `build/coverage/report.txt`. Fails on a unit below 90 % or a bin never hit that `dv/coverage` does not list with its reason |
| `make elab` | Yosys `read_slang` of the whole design, failing on latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | every row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test. `MUTANT_ARGS=--ci` keeps the units of `dv/mutants/ci_units.txt` |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make cases` | regenerates the reference-model cases in `dv/tests/cases/` |
| `make synth`, `make pnr`, `make gls` | synthesis and timing of one design, its layout, and a top-level test replayed on its netlist in Icarus from X, outside CI (Rankinite-BF physical design) |

A test passes when it exits with status 0 and prints `TEST PASSED`. Tests listed in
`dv/known_failures.txt` still run and are reported as known failures with their reason.
Each run ends with a line `N passed, M failed`, and the known failures are counted on the
line above it and not in `M`.

`make pnr` takes the register file, event sequencer, summation and compounding buffer
whole. The lane array, demodulator, channel buffer, delay and apodization generators and
transmit sequencer are laid out as the block that they repeat (`rkb_bf_lane`,
`rkb_demod_lane`, `rkb_buffer_lane`, `rkb_delay_slice`, `rkb_apod_slice`,
`rkb_tx_element`). The AFE ingress,
the DMA and the own logic of the composed units are synthesized and timed but not laid
out. See Rankinite-BF physical design (Composed designs and layout).

## Measured results

The targets are the product requirements' figures. The coverage, mutant, proof and CI
figures were measured by `.ci/run` on a clean clone at b1d8f87 (205 passed, 0 failed, 6
listed known failures). The rows of test figures name the run that gave them: those of
4e755bb were not extracted again from the run at b1d8f87, in which every test that they
come from passed or failed as listed. The synthesis of every unit and the composed top is
one pass at 89c601b, and the RTL has not changed since. Layout rows name their revision. Per-case figures are in
Rankinite-BF top-level verification (Results), and the synthesis, layout and gate-level
figures per unit in Rankinite-BF physical design (Results).

| Figure | Target | Measured | Revision | Make target |
|---|---|---|---|---|
| Latency from the entry of the frame completing a sample to its DMA FIFO write, every sample | fixed, at most 96 cycles, equal in every mode | 90 cycles | 4e755bb | `test` |
| First pulse after a trigger at `trig_i`, ten frame phases | fixed, zero jitter | 67 cycles, checked on every firing of `top_modes` | 4e755bb | `test` |
| Error power below signal against the float64 model, lowest case total | at least 66 dB | 66.1 dB (`top_focused.beyond_z`, `.rtb_convex`) at 4e755bb, and on the known failures 64.9 dB (`top_focused.beyond_focus`) and 57.8 and 54.6 dB (`top_focused.near_3m5`, `.near_5m`, at f6cf39c) | 4e755bb, f6cf39c | `test` |
| Samples beyond their bound from the model's bit-exact prediction, every run of a model case | none | 0 of 177,965 | 4e755bb | `test` |
| Mixer error against the float64 product, full-scale tones at 1, 5 and 15 MHz, worst, as a fraction of the specification's bound | at most 1 | 0.890 | 271698b | `test` |
| Axial position of point peaks against the model, worst | within 1/8 wavelength | 0.0004 wavelength | 4e755bb | `test` |
| Lateral -6 dB width against the model, worst | within 3 % | 0.02 % | 4e755bb | `test` |
| Delay error against exact geometry, worst | within 1/64 sample | 0.5018/64 sample | 271698b | `test` |
| Records dropped at 128 channels by 16 lines at dec 4, AXI stalled on half the cycles | none | 0 | 4e755bb | `test` |
| Mutants killed | every mutant killed, at most 2 waived without a proof | 32 of 37 killed, 4 proven equivalent with eqy, `m28` waived without a proof (a known issue) | b1d8f87 (proofs on the RTL of 54fcf19, `m13` of 487509e) | `mutants` |
| Line coverage, lowest unit | at least 90 % | 97.4 % (control) | b1d8f87 | `coverage` |
| Branch coverage, lowest unit | at least 90 % | 98.9 % (transmit) | b1d8f87 | `coverage` |
| Functional cover bins hit | every bin not listed as unreachable | 442 of 491 (49 listed) | b1d8f87 | `coverage` |
| Proofs decided | every proof | 8 of 8 | b1d8f87 | `formal` |
| Time of `.ci/run` on a clean clone, 8 cores | half an hour | 2,142 s | b1d8f87 | `.ci/run` |
| Setup slack after synthesis at 425 MHz, WC, worst of the twelve units and the composed top | no negative slack | 51.3 ps (`rkb_out_dma`), 216.4 ps the own logic of `rkb_delay_gen`, 100.3 ps the own logic of `rkb_top` | 89c601b | `synth` |
| Routed worst setup, hold, recovery or removal slack, beamformer lane | no negative slack | 9.6 ps | 5995c6c | `pnr` |
| Routed worst setup, hold, recovery or removal slack, apodization slice | no negative slack | 12.4 ps | a41d83b | `pnr` |
| Routed worst setup, hold, recovery or removal slack, delay slice | no negative slack | 13.5 ps | 2a03372 | `pnr` |
| Routed worst setup, hold, recovery or removal slack, demodulator lane | no negative slack | 13.2 ps | 0f7ef80 | `pnr` |
| Routed worst setup, hold, recovery or removal slack, transmit element | no negative slack | 23.5 ps | c7d7414 | `pnr` |
| Routed worst setup, hold, recovery or removal slack, channel buffer lane | no negative slack | 11.6 ps | c7d7414 | `pnr` |
| Routed worst setup, hold, recovery or removal slack, register file | no negative slack | 14.0 ps | 707b76f | `pnr` |
| Routed worst setup, hold, recovery or removal slack, event sequencer | no negative slack | 36.2 ps | c779d5d (RTL of 89c601b) | `pnr` |
| Routed worst setup, hold, recovery or removal slack, summation | no negative slack | 4.6 ps | b24a672 | `pnr` |
| Router DRC violations, each finished layout | none | 0 | all nine layouts | `pnr` |
| Replays from X of the synthesized netlists of the twelve units (their blocks for the composed units), every compared output equal to the RTL | every unit on one top-level test | 26 of 26 replays, 12 units, with the second tests of the summation, event sequencer, DMA and ingress; routed layouts 8 of 8 (six blocks, and the event sequencer on `top_cascade.point` and `top_cascade.commit_resync_last`) | event sequencer 89c601b and routed c779d5d, ingress 1262811, transmit sequencer, register file and compounding buffer 7d84ca3, other units 54fcf19, routed at their layout revisions | `gls` |

## Known issues

Each item gives the issue and its reason.

- `top_throughput.ch64`, `.ch64_afe9` and `.ch64_afe11` fail (`dv/known_failures.txt`).
  64 channels by 16 lines at dec 2 is twice the required byte rate, and under half-time
  stalls it overflows the 64-entry DMA FIFO, which would need about four times the depth.
  The overflow drops the records whole and counts them.
- The layouts of the register file and summation are of earlier revisions, for lack of
  machine time. The register file was timed with port delays from the ideal clock edge,
  and the summation's cascade error words changed after its layout. The other seven
  layouts have the sources of the release.
- Of the units that retrospective transmit beamforming changed, the compounding buffer and
  register file have no layout of their present sources, and the DMA is not replayed at
  gate level at them. The synthesized netlists of the register file and compounding
  buffer are replayed at 7d84ca3, whose sources of both equal the present ones.
- The own logic of the delay generator, whose preparation, front, parameters, reference
  sweep and zone were pipelined for the 425 MHz clock, is checked at gate level only by
  its synthesis timing. It is not laid out, and it is not replayed, because the composed
  generator holds the slice of lane 0 only and the preparation's and front's outputs have
  no flag that would tell the replay when they are loaded. Its delays are checked only in
  RTL simulation against the reference model.
- The equivalence proofs of the mutants `m01` (DMA) and `m27` (apodization preparation)
  were run on the RTL before retrospective transmit beamforming changed those files. The
  faulty lines themselves did not change, and the proofs were not run again.
- The mutant `m28` (the first `||` of the `busy` statement of the apodization preparation
  turned into `&&`) survives `apod_gen` and is waived without a proof, the first of the
  two waivers that the requirements allow. It changes `busy` only while a lone piece is in
  the first two stages, and `busy` is read only after back-to-back issues of 8 or 16
  pieces. Its eqy proof (`dv/mutants/eqy/m28.eqy`) left 7 of 139 partitions undecided
  (`end0_dx_q`, `end0_dz_q`, `end1_dx_q`, `end1_dz_q`, `line_x_q`, `line_z_q`,
  `prep_done_q`), and a control run with a real difference found no counterexample in 15
  minutes, so the set-up is not yet shown to catch one.
- `top_focused.near_3m5` and `.near_5m` fail the 66 dB accuracy target at 57.8 and
  54.6 dB (`dv/known_failures.txt`). A point at 9 mm among 40 weaker scatterers, at a
  third of the ADC range with 3 LSB of noise, is beamformed on 16 lines at F-number 2 with
  about 15 channels live at the point, so the accumulator peaks 48 dB below full scale and
  the fixed rounding noise of the lanes dominates. The bit-exact prediction gives the same
  figures (the datapath rounding alone 58.1 and 54.7 dB), and every sample of the design
  is within its bound of it. Meeting the target here needs wider rounding in the lanes and
  summation, which was not attempted.
- VERSION still reads 0x00010000, although the register map has gained LINE_WEIGHT, CTRL
  bit 29 and the word 15 fields.
- The bit-exact bounds of the released model cases allow for delays that may round either
  way but not for a window index within 2^-12 of an integer, which the specification lets
  differ by one (5,142 such taps in their case files). The RTB cases allow for both. No
  case allows for a directivity decision within 2^-12 of the cutoff.
- The compounding buffer has no finished layout after two attempts. Its best figure is
  -34.6 ps of setup slack after global routing, on 4 paths from `sum_i`, without the port
  registers of its present RTL. A third attempt needs about 21 GB and 50 minutes per
  detailed routing pass and was not run.
- The AFE ingress (137,351 cells), the DMA (113,566 cells) and the own logic of the composed
  units are not laid out, because they do not fit this machine. See Rankinite-BF physical
  design (Composed designs and layout).
- Gate-level replays are cut for the larger units: the transmit sequencer, channel buffer,
  DMA, ingress and demodulator lanes replay their first 20,000 to 120,000 core clock edges.
  The composed generators, the whole demodulator and lane array, `top_focused.valid_gap`
  and `top_errors.valid_gap` are not replayed, and the routed netlists of the register
  file and summation are not kept. See Rankinite-BF physical design
  (Not run).
- The routed summation's replay differs on `cascade_error_event_o` and
  `cascade_error_firing_o`, which had no reset at its revision and stay X in the single
  role. Their reset has not been laid out.
- `.ci/run` took 2,142 s on 8 cores at b1d8f87, beyond the half hour that the
  requirements aim at, with the mutant step (1,497 s) beside the test step (2,072 s). CI
  on 2 cores is not measured.
- The ring allocator proof assumes that RING_SIZE changes only after a ring restart. Two
  rules under that proof (a stopped sequencer sends no slot to the DMA, and every write
  response carries a tag with a burst count above zero) and the timing of the DMA busy
  flag are checked only in simulation. See Rankinite-BF formal proofs and coverage
  (Not proved).
- The DMA FIFO proof assumes its users' write and read rules, which are checked in
  simulation only, and liveness has no proof. See Rankinite-BF formal proofs and coverage
  (Not proved).
- The AXI writer, ring allocator and DMA ring proofs read internal registers by
  hierarchical name, so a rename breaks their build, which fails.
- `rkb_top` has no line or branch point, because it holds only instances and continuous
  assignments.
- Verilator 5.052 never counts the branch of a bare `return` or a `case` item that only
  returns. Such branches are excluded in `dv/coverage/exclusions.txt`, each with a cover
  point that counts it, and the `StepLin` item of `rkb_delay_products` is never counted.
  See Rankinite-BF formal proofs and coverage (Not covered).
- The delay slices' clamp branches are also counted in idle cycles, on ring entries never
  written, so their counts do not show geometry taking them. The low clamp of the focal
  zone slope, and the lower delay clamp with `tc` in its range, cannot be reached.
- `top_focused.beyond_focus` fails the 66 dB accuracy target at 64.9 dB
  (`dv/known_failures.txt`). With `F - o_l` held at its bound, the specification takes the
  focal zone's end values off the line, so `d_tx` steps at the zone ends and the echoes of
  the held lines do not add up coherently. The bit-exact prediction itself reaches 65.1 dB,
  and every sample of the design is within its bound of that prediction.
- The window-edge cases place a tap that may round either way on each side of the newest
  window edge, but the design takes the model's rounding on all four, so the other rounding
  is exercised only in the model's self-check.
- The accuracy target is held on each case total. Single records fall below 66 dB (edge
  clip 44.5 dB, convex sector 26.1 dB on its outer lines), and delays rounded the other way
  at a tie cost focal zone 6.2 dB and speckle 2.1 dB against the float64 reference.
- The time correction counts the crossing as 3 cycles where the sample is taken 2.5 cycles
  before the entry on average, a bias given in Rankinite-BF architecture (Focusing-delay
  generator). Frame-clock drift adds up to one cycle of uncertainty.
- After frames closer than 9 cycles (a frame-rate error) the demodulator's dropped channels
  keep wrong partial sums until the next sample 0. The firing in flight is aborted.
- A commit message that a running secondary holds until its next frame boundary does not
  show in STATUS.commit pending, which is the shadow lock, so firmware cannot see it.
- No test restarts a secondary on a committed frame of length zero, which stops it, so
  that branch of the event sequencer is not covered. `rkb_delay_dot2` repeats the operand
  slicing functions of `rkb_delay_mult`, because its compressor tree takes the partial
  products of both multiplies.
- The specification does not say whether the swap of a secondary that restarts on the
  committed frame advances FRAME_COUNT (it does not), nor which frame is taken first after
  a core and an AFE reset released together. `top_reset.short_both` measures the frame
  of the fourth or the fifth AFE clock edge after the release and checks only that none
  enters before the fourth.
- On a flush the read pointer of the ingress FIFO can move by several gray steps in one
  `clk_i` edge, which the write side's synchronizer can capture half changed. The write
  side ignores that value while it is in reset, and two AFE clock edges later the
  synchronizer holds the settled pointer, so only an AFE reset shorter than about two AFE
  clock periods could let a write see a wrong full flag. This was found by reasoning.
  Simulation and the FIFO proof model ideal synchronizers, so nothing checks it.
- In a frame of one entry fired once, an abort message for the previous firing that
  reaches a secondary just after the next fire counts for the new firing, in the
  sequencer's settle rule as in the cascade link's abort check.
- The specification does not say in which cycle STATUS.running rises after an ARM, and
  `top_cascade.commit_boundary` does not check a COMMIT acting in the cycle after the
  boundary.
- The reference model does not check the specification's precondition that the focal
  zone's straight line at `r_0`, plus twice the lens delay, stays within 32,768 spu, and
  predicts values where the specification has no rule.
- The cycles in which FRAME_COUNT and DROP_COUNT advance, and in which the event-in-flight
  bit clears after an abort, are not stated, so the tests allow a window for them. See
  Rankinite-BF top-level verification (Known gaps).
