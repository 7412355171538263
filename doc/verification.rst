Rankinite-BF top-level verification
===================================

The top-level tests drive one instance of ``rkb_top`` (``u_dut``) from module-based
bus-functional models under Verilator 5.052. Every expected value is derived from the
Interface specification or from the Python reference model, never from the design.
Each test is one file ``dv/top/tb_<name>.sv`` with its own top module. The testbench
models and packages are in ``dv/common`` and are listed in ``dv/dv.f``, which every test
build reads. The instance wiring and the start and end of a run are shared through
``dv/common/rkb_dv_top_harness.svh``, which each top-level test includes.

Testbench
---------

Timing follows the accuracy setup of the specification. The core clock has a period of
2352 ps. The AFE clock has a period of exactly 10 core periods, and its rising edges lie
1176 ps after core rising edges. Cycle ``n`` starts at core edge ``n``, and every
monitor samples at the rising edge, so a value sampled at edge ``n + 1`` is the value
of cycle ``n``.

=========================  ================================================================
Module                     Role
=========================  ================================================================
``rkb_dv_core_clock``      Core clock, cycle count and core reset. The reset is released
                           between edges, and ``exit_cycle`` holds the first cycle out of
                           reset (the second rising edge after the release).
``rkb_dv_afe_bfm``         AFE clock with programmable period, phase, random wander or a
                           sweep between two periods, one-shot pauses and a halt,
                           ``afe_rst_ni`` control, and frame data from a
                           ``$readmemh``-format file or a ramp, PRBS, specified LFSR or
                           constant generator, with bits flipped in chosen frames.
                           ``afe_valid_i`` can be held low for a number of frame clock
                           edges or on all but one edge in ``n``, with the complement of
                           the last frame on the data bus while it is low. It records the
                           core edge that follows each sampling edge with ``afe_valid_i``
                           high, so the harness can check the entry rule.
``rkb_dv_apb_host``        APB4 transfers with a PREADY timeout. A transfer can be placed
                           so that its setup phase starts at a given edge.
``rkb_dv_apb_driver``      APB transfers driven on falling edges, for the unit tests of
                           the register file and event sequencer and for
                           ``tb_formal_ring_lock``. The setup, access and idle phases can
                           also be driven one at a time.
``rkb_dv_firmware``        Register-level tasks: ``seq_event``, ``seq_commit``,
                           ``trig_arm``, ``probe_load``, ``status_read``, ring setup and
                           replay of a case's setup file. The tasks take encoded words.
``rkb_dv_axi_mem``         Sparse byte memory with stall runs on AWREADY, WREADY and
                           BVALID, a SLVERR or DECERR response on chosen bursts, and the
                           burst rules as checks.
``rkb_dv_casc_bfm``        Cascade partner: quiet, echo of this chip's own sums and markers
                           after a skew, or random sums and markers.
``rkb_dv_pulser_mon``      First rising cycle of every ``tx_pos_o`` and ``tx_neg_o`` bit,
                           the state sequence per channel, ``trig_o``, ``tr_o`` and
                           ``tgc_start_o`` edges.
``rkb_dv_latency_mon``     Frame entries since sample 0 of each firing and the cycle count
                           from the entry of frame ``dec x d_j + dec - 1`` to each DMA
                           FIFO write.
``rkb_dv_ring_checker``    Record parser for the ring in the AXI memory, with the header
                           rules, sequence continuity and the comparison against the model.
``rkb_dv_watchdog``        Ends a run that exceeds its cycle limit (``+max_cycles``).
=========================  ================================================================

``rkb_dv_geometry_pkg`` holds the firing-time, transmit-distance, apodization and
two-way delay rules in real arithmetic, computed from the encoded register words. It is
used for the firing times and to place ``d_0`` of the directed events, and it encodes a
simple focused event from physical parameters. Cases from the reference model carry
their own encoding.

Observation points
~~~~~~~~~~~~~~~~~~

=====================================  ==============================================
Signal                                 Use
=====================================  ==============================================
``u_dut.u_afe_ingress.frame_entry_o``  Frame entry cycle, sample 0 and latency
``u_dut.u_out_dma.fifo_write``         DMA FIFO write of a slot
``u_dut.u_out_dma.fifo_depth``         Output sample index ``j`` of that write
``u_dut.u_out_dma.fifo_count``         DMA FIFO entries in use, read for the peak by
                                       ``tb_top_throughput`` and ``tb_top_errors``
=====================================  ==============================================

Checks shared by every top-level test
-------------------------------------

Frame entry. A frame sampled between core edges ``c - 1`` and ``c`` at least 0.3 ns
from both must enter in cycle ``c + 2``, and no frame may enter without a sampled frame
behind it. The check is disabled around resets and clock pauses, where frames may be
discarded.

Latency. For every DMA FIFO write of output sample ``j`` the monitor counts the cycles
from the entry of frame ``dec x (d_0 + j) + dec - 1`` since sample 0, where sample 0 is
the first entry later than the first pulse. The count must be 90 on every sample, and
every firing must write its samples once each in order.

The latency, the slot launch 3 cycles after the frame entry, the drain 86 cycles after
the last launch, the crossing count of 3 cycles, the trigger-to-pulse counts and the 20
cycles per spu of the firing times are constants of ``rkb_dv_pkg``
(``FrameToFifoCycles``, ``SlotLaunchCycles``, ``FiringDrainCycles``, ``CrossingCycles``,
``SpuCycles`` and the ``TriggerToPulse`` constants) with the figures of the Interface
specification (Latency, Receive timeline, Triggers, Geometry conversion). No expectation
of a top-level testbench is taken from a timing constant of ``rkb_pkg``, so a change of
the design's latency fails until the specification and these constants give the new
figure. ``CyclesPerFrame`` and the frame period bounds of ``rkb_pkg`` set the AFE
stimulus only.

Records. Every record must carry the magic word, the event, line and firing index, the
flags, the next sequence number, the frame number, the angle tag, the sample count,
``d_0`` and the record length ``1 + ceil(count / 8)``. Header words from 0x18 and the
padding must be zero, and every header and sample word must have been written. Records
are parsed from the software read offset up to RING_WRITE.

Accuracy. Where a model case provides ``expected.hex``, the error power of the output
samples is reported in dB below the signal power, per record and in total. The target
is 66 dB. The figures listed in the case's ``figures.hex`` are then measured on the
output envelope and on the envelope of ``expected.hex`` by the same rule (see the
reference model's Point figures). Each axial peak must lie within 1/8 wavelength of the
model's, and each lateral -6 dB width within 3 % of the model's. A figure that cannot be
measured on either envelope fails. The testbench also prints the model's largest
accumulator value against the 24-bit range, the largest output sample and SAT_COUNT.

Bit-exact output. Where a model case is replayed, every output sample is compared with
the model's bit-exact prediction in ``quantized.hex``. A sample whose I or Q differs from
the prediction by more than the bound of that sample in ``tolerance.hex`` fails. The bound
covers the delays whose ``64 tau`` lies within 2^-7 of a half-integer, which the
specification lets round to either neighbour (Two-way delay in the Interface
specification), including a live tap whose other rounding moves its tap set across the
edge of the receive window, and is computed by the model (see the reference model's
Delays that may round either way). The testbench prints
the number of differing samples, how many lie within their bound, the largest difference
and the largest excess, and it names the first eight samples beyond their bound. The
number of samples compared must equal the number predicted, and a ``tolerance.hex``
that cannot be read or does not match ``quantized.hex`` in length fails the run.

Out-of-window count. A model case gives the model's count of live taps out of the window
and the number of marked taps whose window test changes with the other rounding
(``meta.hex`` words 14 and 15). OOW_COUNT at the end of the run must lie within the count
plus or minus that number. Every other run expects OOW_COUNT at zero.

Protocols. The APB host checks that PSLVERR comes only with PREADY and that PREADY and
PSLVERR are low in core reset. The AXI memory checks ``awlen`` 3, ``awsize`` 4, INCR,
``awcache`` 0b0011, ``awprot`` 0, ``awid`` 0, 64-byte aligned addresses, no 4 KB
crossing, ``wstrb`` all ones, ``wlast`` on the fourth beat, at most 32 bursts
outstanding, stable valid and payload until ready, and BREADY high out of reset. The
pulser monitor checks that no channel drives both levels and that the pulser outputs
are low in core reset.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 44 24 16

   * - Test
     - Checks
     - Specification
     - Review finding
   * - ``tb_top_regs``
     - ID and VERSION. Reset value of every register and table, with the FIR banks
       computed from the specified default filters. PSLVERR and no change for writes
       to RO registers and the active event table, for unmapped offsets and for RWL
       registers and tables while running. Field masks and reserved bits of every RW
       and RWL register, ignored ``pstrb_i`` and ``pprot_i``, WO read as zero. Counter
       writes. W1C and ``irq_o``. Write and read back of every table. Capacity check
       boundaries through ``seq_event`` with REJECT_COUNT. Commit while stopped (swap
       2 cycles after the write's access cycle, seen on ``irq_o``), active and shadow
       banks after the swap. FRAME_LEN values above 256 and window weights above 32767 read back as the
       stored limits, and FRAME_LEN_ACTIVE takes 256 at the next commit. Arm with no
       commit refused with ARM_REFUSED. Commit while running locks
       the shadow bank and FRAME_LEN until the frame boundary of a small event, whose
       record is checked. ARM and COMMIT in one write swap 2 cycles after the write's
       access cycle and start the sequencer. Register and table reset values after a
       second core reset.
       An access held across a core reset completes normally once the core is out of
       reset, and an access whose setup phase is the first cycle out of reset
       completes normally. Register writes complete in their first access cycle and
       every register read takes exactly one wait state. ``prdata_o`` changes only on
       clock edges and does not follow an address change between edges. Table
       accesses complete within 8 cycles, except event table accesses that wait for
       the clear in the 4,200 cycles after a core reset.
     - Register map, Register access errors, Tables, Event entry, Arm and stop,
       Commit, Resets and errors
     - R6
   * - ``tb_top_focused``
     - A 128-element linear probe at 0.3 mm pitch and one focused event: focus
       (0, 40) mm, one line, dec 4, 2 to 80 mm, F-number 1.5, Hann window. Every
       channel's firing time and pattern, ``trig_o``, ``tr_o`` and ``tgc_start_o``
       against the firing rule. The first pulse 66 cycles after the software trigger
       and 67 after the external trigger, at sample-0 distances of 1, 5, 7 and 10
       cycles. Record headers and sequence numbers, latency on every sample, no drop,
       overflow, out-of-window or AFE error. The single role ignores the cascade
       inputs: the records of a firing with random partner traffic must equal those of
       the same firing with a quiet partner, and CASCADE_ERROR_COUNT stays zero. With
       ``+case=<dir>`` the setup, frames and trigger come from a model case and the
       samples are compared with ``expected.hex``.
     - Firing, Triggers, Receive timeline, Line record, Ring, Cascade (single role)
     - R1 (latency measured on every sample), S5 (single-role latency)
   * - ``tb_top_focused.model``
     - One firing of the model case ``focused_point``: setup, frames and first pulse
       from the case, firing times against ``firing.hex`` and the testbench rule, header
       fields against ``records.hex``, samples against ``expected.hex`` with a 66 dB
       target, and the newest-tap distance per sample from ``newest_tap.hex``.
     - Datapath arithmetic, Two-way delay, Apodization
     - R1 (newest-tap report)
   * - ``tb_top_focused.speckle``, ``.mla8``, ``.plane``, ``.ensemble``, ``.dec2``
     - The other model cases, replayed the same way. Every firing of a case is
       triggered at its own first pulse from ``pulses.hex`` against one data origin,
       and every firing's pulser outputs are checked against its event's entry of
       ``firing.hex`` and the pattern table. Events that write no records (first and
       accumulate) are not required to write the DMA FIFO. Axial peaks are measured in
       ``.model``, ``.dec2``, ``.mla8``, ``.plane`` and ``.ensemble``, and the lateral
       width in ``.mla8``.
     - Compounding, Line record (flags), Event sequencing
     - R1
   * - ``tb_top_focused.lines``, ``.ensemble_lines``
     - The events of ``focused_point`` (16 lines, dec 4) and ``dec2_point`` (8 lines,
       dec 2), and an ensemble of 4 firings with 16 lines, across one point, so that
       the lateral width of those cases is measured on the output.
     - Datapath arithmetic, Two-way delay, Apodization
     -
   * - ``tb_top_focused.edge``, ``.dead``, ``.cutoff``, ``.zone``
     - Lines at the array edge with edge renormalization up to GAIN_MAX, dead elements
       at the aperture centre, a line steered 30 degrees whose directivity cutoff removes
       elements, and lines off the focus axis through the focal zone. Accuracy, axial
       peaks and lateral widths against the model.
     - Apodization (edge renormalization, dead elements, directivity), Transmit
       distance (focal zone)
     -
   * - ``tb_top_focused.near_3m5``, ``.near_5m``
     - A point at 9 mm among 40 weaker scatterers at a third of the ADC range with 3 LSB
       of noise, on 16 lines at dec 4 and F-number 2 focused on the point, at 3.5 and
       5 MHz. The samples against the bit-exact bound and against the float64 reference
       with the 66 dB target, the axial peak, and the lateral width across the speckle.
       Both are known failures of the 66 dB target.
     - Datapath arithmetic, Limits
     -
   * - ``tb_top_focused.convex``, ``.phased``
     - Sector lines at -45, 0 and 45 degrees on a convex probe (lines from the centre of
       curvature, SURFACE_RANGE at the radius, partial transmit apertures) and on a
       phased array, with DIRECTION_STEP between lines.
     - Lines and points, Apodization, Firing
     -
   * - ``tb_top_focused.diverging``, ``.compound32``
     - A compounding group of 3 diverging waves, and a group of 32 plane waves whose
       largest partial sum the model reports against the 24-bit accumulator.
     - Transmit distance (diverging), Compounding
     -
   * - ``tb_top_focused.remap``
     - One focused point with a permuted MAP table, LENS_DELAY of 800 (50 ns), window 1
       (Hamming) beside the Hann window 0, pattern 2 beside pattern 0, SOUND_SCALE for
       1480 m/s, NCO_INC and FIR banks for 3.5 MHz and GROUP_DELAY4 40 units above its
       reset value. Firing times and the played
       pattern of every channel, samples against the bit-exact bound and the float64
       reference, and the axial peak.
     - Tables (MAP, WINDOW, PATTERN), Register map (GROUP_DELAY4), Geometry conversion,
       Two-way delay, Demodulation, Firing
     -
   * - ``tb_top_focused.compound_sat``
     - The 32 plane waves of ``compound32`` at a channel gain of 3.0 and event shift 0,
       so that the accumulator saturates around the points. The model's float64
       reference is clamped to the 24-bit range as the bit-exact path saturates, and
       ``meta.hex`` word 16 gives the output samples of all firings in which the model
       saturates the line sum or the accumulator. Each lies in its own slot, so SAT_COUNT
       must reach at least that number.
     - Compounding (saturation), Datapath arithmetic, Register map (SAT_COUNT)
     -
   * - ``tb_top_focused.ch64_lines``
     - A 64-channel event of 16 lines at dec 2 on the left half of the probe, across one
       point. Only channels 0 to 63 may fire, and the samples, the axial peak and the
       lateral width are checked against the model.
     - Event entry (128 channels), Apodization (channels not used), Firing
     -
   * - ``tb_top_focused.tone1``, ``.tone15``
     - One focused point with NCO_INC and the FIR banks for 1 MHz at dec 4 and for 15 MHz
       at dec 2, the ends of the mixer's range, against the model.
     - Demodulation, Interpolation, rotation and weighting
     -
   * - ``tb_top_focused.fir_default``
     - A focused point at dec 4 and at dec 2 with no FIR word, NCO_INC or group delay
       written, so that the demodulator runs on its reset banks, against the model,
       which takes the specified default filters for every unwritten FIR word.
     - Tables (FIR reset banks), Demodulation, Register map (NCO_INC, GROUP_DELAY2,
       GROUP_DELAY4)
     -
   * - ``tb_top_focused.valid_gap``
     - The ten ``phase_sweep`` firings with ``afe_valid_i`` low for 30 frame clock edges
       before each firing, placed so that the first frame after the gap is the firing's
       sample 0. Sample 0 then enters 1 to 10 cycles after the first pulse and about
       300 cycles after the previous entry, which the specification allows. Samples
       against the model, sample 0 and latency as planned, AFE_ERROR_COUNT zero.
     - AFE deserializer, Receive timeline (frame-rate error)
     -
   * - ``tb_top_focused.valid_alternate``
     - The ``focused_lines`` firings with the frame clock at twice the frame rate and
       ``afe_valid_i`` high on every other edge, so that frames still enter every 10
       cycles and every other edge carries the complement of the last frame. Samples
       against the model, entry rule, latency 90, AFE_ERROR_COUNT zero.
     - AFE deserializer, Clocks and resets (frame period)
     -
   * - ``tb_top_focused.depth_clamp``
     - A focused line at dec 2 whose TIMING word holds a depth count of 0, taken as 1,
       and one from 2 mm whose count of 4095 is taken as 2048. The record headers
       (sample count 1 and 2048, length 2 and 257 units), the samples against the
       model, latency on every sample and RING_WRITE after both records.
     - Event entry (TIMING), Receive timeline, Line record
     -
   * - ``tb_top_focused.group_abort``
     - A plane-wave first event, a focused ``none`` event of 2 lines, the group's last
       event, and a second group of the same first and last events. The ``none`` event
       is aborted by ``afe_valid_i`` low for one frame in the middle of its window, once
       its first slot has reached the DMA FIFO, as ``aborts.hex`` of the case asks. No
       record of the aborted event or of the last event, DROP_COUNT equal to the lines
       of both from the model (6), AFE_ERROR_COUNT 1 and AFE_ERROR set. GROUP_INVALID is
       read before every trigger from the second on, after the previous firing has
       drained: clear before the last event, set after it, and clear again after the
       second group, whose records are checked against the model.
     - Compounding (group-valid flag), Drops and rollback, Resets and errors
       (frame-rate error)
     -
   * - ``tb_top_focused.group_abort_last``
     - A plane-wave group of a first, an accumulate and a last event, whose last event is
       aborted by ``afe_valid_i`` low for one frame in the middle of its window, once its
       first slot has reached the DMA FIFO, then a group of the same first and last
       events. No record of the aborted last event, DROP_COUNT equal to its lines from
       the model (4), AFE_ERROR_COUNT 1 and AFE_ERROR set. GROUP_INVALID must read clear
       before the aborted last event, set after it and clear again after the second
       group, whose records are checked against the model. The number of last events
       that set GROUP_INVALID must equal the model's count (1).
     - Compounding (group-valid flag), Drops and rollback, Resets and errors
       (frame-rate error)
     -
   * - ``tb_top_focused.phases``
     - One point fired 10 times with the first pulse at every phase of the frame clock
       (tc from -2 to 7), each firing against the model.
     - Receive timeline, Two-way delay
     - R3
   * - ``tb_top_focused.window_edge``, ``.window_cut``
     - The ``focused_speckle`` firing with ``d_0`` placed 2 (``window_edge``, 81) and 16
       (``window_cut``, 67) samples below the firmware rule, so that live taps are out of
       the window and taps whose ``D`` may round either way lie on its newest edge. The
       samples against the bit-exact bound and the float64 reference, and OOW_COUNT
       against the model's count within the number of marked taps whose window test
       changes.
     - Two-way delay, Apodization (window test), Register map (OOW_COUNT)
     - S21
   * - ``tb_top_focused.beyond_x``, ``.beyond_xz``
     - Focus words beyond the conversion range, which hold at 593.7 mm: TX_X +600 mm with
       TX_Z 400 mm (``focus_beyond_x``), and TX_X -600 mm with TX_Z +700 mm
       (``focus_beyond_xz``). Eight lines 0.25 mm apart at x = 14 and -14 mm, on the side
       the steered wave reaches, run from inside the focal zone past its end. Every
       channel's firing time against ``firing.hex`` and against the testbench's own rule
       with the words held. The samples, whose delays follow the held focus, against the
       bit-exact bound and the float64 reference, and the axial peaks and lateral widths
       against the model.
     - Geometry conversion, Firing, Transmit distance (focal zone)
     -
   * - ``tb_top_focused.beyond_z``, ``.beyond_ref``, ``.beyond_element``,
       ``.beyond_origin``
     - Single words beyond the conversion range, each held at 593.7 mm by the model: a
       diverging wave from TX_Z -700 mm (``diverging_beyond_z``), a single-role focused
       line with the cascade reference set and TX_REF +700 mm, whose middle elements'
       firing times are held at 65535 cycles (``focus_beyond_ref``), element 127 and
       PROBE_END1 at x = +700 mm, which fires first in a plane wave steered by -0.5
       degree and sets the firing times of every other element (``element_beyond``),
       and lines that start at ORIGIN_X +700 mm and run back along -x across the probe
       (``origin_beyond``). Firing times against ``firing.hex`` and the testbench's own
       rule, which reads TX_REF where the cascade reference is set, and the samples
       against the bit-exact bound, the float64 reference and the figures.
     - Geometry conversion, Firing, Transmit distance, Lines and points
     -
   * - ``tb_top_focused.beyond_focus``, ``.beyond_plane``
     - Line quantities beyond their bounds. In ``focus_beyond_offset`` the focus holds
       at (-593.7, 593.7) mm and four lines along -x start at ORIGIN_X +700 mm (held at
       593.7 mm) and 8 mm further out each, so that ``F - o_l`` of lines 1 to 3 lies 8,
       16 and 24 mm beyond its bound and the sign, the focal zone and the points of its
       end values follow the held offset. In ``plane_beyond_start`` the plane transmit
       value at ``r_0`` lies 41.5 and 262 spu above its bound on two lines that run back
       along the diagonal. Firing times against ``firing.hex``, the samples against the
       bit-exact bound and the float64 reference, OOW_COUNT against the model's count
       within the number of marked taps whose window test changes, and the axial peaks
       of ``focus_beyond_offset`` against the model.
     - Two-way delay (range of the delay geometry), Transmit distance (focal zone),
       Register map (OOW_COUNT)
     -
   * - ``tb_top_focused.rtb_linear``, ``.rtb_dec4_16``, ``.rtb_dec2``,
       ``.rtb_base_wrap``
     - RTB groups of focused events on the linear probe, each event firing the elements
       centred on its lines and focused on its middle line: 16 events of 8 lines stepped
       by one line of 0.5 mm with points at half, one and twice the focal depth
       (``rtb_linear``), 6 events of 16 lines at dec 4 stepped by 2 lines with a
       raised-cosine LINE_WEIGHT profile whose entry 8 is written as 40000
       (``rtb_dec4_16``), 6 events of 8 lines at dec 2 stepped by 2 lines (``rtb_dec2``),
       and 8 events of 8 lines from LINE_BASE 250, whose image lines pass 255 and whose
       slots wrap (``rtb_base_wrap``). Every record with its image line, per-line
       compounded flag, sequence number and samples against the model, records of the
       first and accumulate events included, latency 90 on every sample, and the axial
       peaks and lateral widths of the case.
     - Compounding, Retrospective transmit beamforming, Line record, Tables
       (LINE_WEIGHT)
     - R17 (latency on every RTB sample)
   * - ``tb_top_focused.rtb_steps``
     - Three RTB groups of 8-line events at LINE_STEP 0 (every line takes the compound
       role, so only the last event writes records), 8 (equal to the line count) and 12
       (above it, where R is the line count and every line has role none). Records and
       samples against the model.
     - Retrospective transmit beamforming (roles and record lines)
     - R16
   * - ``tb_top_focused.rtb_abort_rate``, ``.rtb_abort_afe``
     - An RTB group of 8 events of 8 lines at LINE_STEP 2 whose event 3 is aborted in the
       middle of its window, after its first slot has reached the DMA FIFO, by
       ``afe_valid_i`` low for one frame (``rtb_abort_rate``) or by ``afe_rst_ni`` low for
       3 frames (``rtb_abort_afe``). The aborted firing writes no record, the next three
       events drop the image lines whose first contribution the abort lost, and the last
       event writes the lines whose contributions all came after it. DROP_COUNT (8),
       GROUP_INVALID before every trigger and in total (4 firings), AFE_ERROR_COUNT 1 and
       every record against the model.
     - Compounding (slot valid bits), Retrospective transmit beamforming, Drops and
       rollback, Resets and errors
     -
   * - ``tb_top_focused.rtb_skip``
     - A 6-event RTB group whose entry 3 has no word 0 written, so that preparation skips
       it without a pulse. REJECT_COUNT 1, the last event drops the two image lines whose
       first contribution the skipped entry would have made (DROP_COUNT 2, GROUP_INVALID
       once), and every other record against the model.
     - Event entry (skipped entries), Compounding (slot valid bits)
     - R15
   * - ``tb_top_focused.rtb_speckle``, ``.rtb_phased``, ``.rtb_convex``
     - A shorter ``rtb_linear`` group of 10 events on speckle with channel offsets,
       sensitivities and noise (``rtb_speckle``), 6 events of 8 lines 1 degree apart
       stepped by 2 lines on the phased array, focused at 30 mm with the whole aperture
       (``rtb_phased``), and the same fan on a convex probe of 40 mm radius with 0.5
       degree between lines and 40 elements facing each event's middle line
       (``rtb_convex``). Records, samples, latency and figures as above.
     - Retrospective transmit beamforming, Lines and points, Apodization
     -
   * - ``tb_top_focused.rtb_mixed``
     - An RTB group of 6 events of 8 lines at LINE_STEP 2 with LINE_WEIGHT 0.3 at the edge
       lines, a 4-line ensemble of 3 firings between its events 2 and 3, then the 11 plane
       waves of ``plane_compound`` whose angle tags are written sign-extended over word 15,
       so that their LINE_BASE and LINE_STEP fields read 255 and 31 with CTRL.rtb clear.
       The ensemble and plane records must carry the line numbers, flags and samples of
       release 1.0, unscaled by the table.
     - Retrospective transmit beamforming (weights), Event entry (word 15), Compounding
     - R13, R14
   * - ``tb_top_focused.rtb_mixed_alternate``
     - ``rtb_mixed`` with the frame clock at twice the frame rate and ``afe_valid_i``
       high on every other edge, as ``.valid_alternate`` runs ``focused_lines``.
     - AFE deserializer, Retrospective transmit beamforming
     -
   * - ``tb_top_focused.rtb_dec2_gap``, ``.rtb_dec4_16_stall``
     - ``rtb_dec2`` with ``afe_valid_i`` low for 30 frame clock edges before each firing,
       as ``.valid_gap`` runs ``phase_sweep``, and ``rtb_dec4_16`` with AW, W and B stalled
       on half of their cycles in runs of up to 850 cycles, as ``.random`` does. Records,
       samples and latency as in the plain runs.
     - AFE deserializer, Output DMA and records
     -
   * - ``tb_top_focused.random``
     - As ``tb_top_focused`` with a fixed seed: random sample-0 distances, random
       partner traffic, stalls on half of the AW, W and B cycles in runs of up to
       850 cycles (2 us), and an AFE clock whose period wanders between 9.2 and 10.8
       core periods. The sample-0 distance is not planned under wander, and the
       entry rule is applied only to frames sampled 0.3 ns or more from a core edge.
     - Output DMA and records, AXI4 write master
     - R11 (at the top level)
   * - ``tb_top_reset``
     - A two-line focused event fired between disturbances. An AFE reset in the middle
       of a receive window, a trigger while the AFE side is held in reset, and a 1 us
       pause of the AFE clock in a receive window must each abort the firing: no record,
       RING_WRITE and SEQUENCE unchanged, DROP_COUNT up by the lines, AFE_ERROR_COUNT up
       by one, AFE_ERROR set with DROP clear, the sequencer still running, APB answering
       during the AFE reset. Each aborted firing is the frame's last, so FRAME_COUNT must
       advance by one and FRAME_DONE must be set, and the header frame numbers of later
       records follow the testbench's own frame count. An AFE reset while the last
       bursts of a closed window are held off on W leaves the records whole and counts no
       AFE error. An AFE reset in the access
       phase of a table read lets the read complete with its data. After an AFE reset
       the first frame to enter is the one sampled on the fourth frame clock edge after
       the release, and an external trigger sampled in the first core cycle after the
       release fires 67 cycles later with complete records. A core reset in a receive
       window, between two beats of a burst with other bursts outstanding, and in the
       access phase of a table read returns the counters, ring offsets, STATUS and the
       active frame length to zero. AWVALID, WVALID and BREADY are low in core reset,
       and no W beat of an abandoned burst follows the reset. After each core reset a write whose setup phase is
       the first cycle out of reset completes in that access cycle, and a trigger
       sampled in that cycle is ignored without counting. No frame enters while either
       domain is in reset, and frame entries resume within 4 frames of each reset. A
       normal firing after every disturbance must write its records with continuous
       sequence numbers.
     - Resets and errors, Receive timeline (frame-rate error), Drops and rollback
     - S1
   * - ``tb_top_reset.short_core``, ``.short_both``
     - A two-line focused event fired from software triggers, with the core reset
       asserted a quarter cycle after a core edge for 3, 5 and 8 core cycles between two
       rising frame clock edges: between the trigger and the first pulse, in the middle of
       the receive window, and while the DMA holds W valid under AXI stalls. The run fails
       if a frame clock edge falls inside a reset. After each reset a write whose setup
       phase is the first cycle out of reset completes in that access cycle, a trigger
       sampled in that cycle is ignored without counting, SEQUENCE, RING_WRITE, the
       counters, FRAME_LEN_ACTIVE and STATUS read zero, and a frame enters within 4
       frames. After the reload the next firing must write its records with the expected
       RING_WRITE, SEQUENCE, DROP_COUNT, AFE_ERROR_COUNT and FRAME_COUNT. ``.short_both``
       asserts and releases ``afe_rst_ni`` at the same instants as the core reset and
       also requires that no frame enters before the one of the fourth frame clock edge
       after the release.
     - Resets and errors
     - S31
   * - ``tb_top_throughput``
     - A frame of two focused events of 16 lines at dec 4 and 2,048 output samples, the
       deepest the event entry allows, run for 2 frames. The events sit at the lane
       capacity, and control words one line, one decimation or one channel count past
       it answer PSLVERR, advance REJECT_COUNT and leave the entry unchanged. Each
       trigger is placed 20 cycles after the previous firing has drained, or after the
       preparation bound when a new frame starts. The AXI memory stalls AWREADY,
       WREADY and BVALID together on half of its cycles in runs of up to 850 cycles.
       Latency 90 on every sample, every record complete with its header, no drop,
       overflow, missed trigger or out-of-window tap. The largest count of records
       allocated and not yet acknowledged and the largest backlog of samples between the
       DMA FIFO write and the write response are reported. The peak of the DMA FIFO
       level at ``fifo_count`` must stay below the 64 entries of the FIFO in a run
       without overflow and reach them in a run with one, and ``fifo_count`` must be
       wide enough to show 64.
     - Output DMA and records, Receive timeline, Ring, Event entry (capacity check)
     - R11
   * - ``tb_top_throughput.<variant>``
     - The same stream with AFE frames every 9 or 11 cycles (``dec4_afe9``,
       ``dec4_afe11``), 8 lines at dec 2 (``dec2`` and its ``afe9`` and ``afe11``
       variants), a 64-channel event of 16 lines at dec 2 (``ch64`` and its variants),
       an AFE period that sweeps between 9 and 11 core periods in steps of 60 ps per
       frame (``drift``), stalls drawn apart for AW, W and B, each on half of its
       cycles (``apart``), 850 stalled and 850 free cycles in turn on AW, W and B
       together (``stall850``), and write responses 20 to 200 cycles after the last
       beat of their burst on top of the half-time stalls (``latency``).
     - Clocks and resets (frame period), Receive timeline (latency)
     - R1, R11
   * - ``tb_top_errors``
     - A frame of two three-line events of 280 samples in a 16 KB ring. A second
       trigger in a receive window is ignored and counted. The ring is filled without
       software freeing it: the firing whose records stop fitting writes its first
       records and drops the rest whole, the next firing is dropped whole, DROP_COUNT
       and DROP follow, and writing resumes once RING_READ frees the space. Random
       status reads in that phase check FRAME_COUNT, DROP_COUNT and OVERFLOW_COUNT
       against the testbench's own stamps, with a counter read within 8 cycles of a
       change allowed either value, and the event in flight exactly. Four firings read
       STATUS on every cycle from ``T - 64`` to ``T + 8`` and from 4 cycles before the
       drain to 7 after it, one cycle in four per firing: the event in flight, with its
       entry and firing, must read set from ``T - 63`` to the cycle before the drain. A
       SLVERR and a DECERR response in the middle of a frame each drop their firing and
       the next one, stop the DMA with AXI_ERROR,
       issue no burst after the response, keep RING_WRITE and SEQUENCE, and
       RING_REARM resumes at RING_WRITE. AW and W held off for a whole firing overflow
       the DMA FIFO: OVERFLOW_COUNT up by one, the firing dropped and rolled back, the
       next firing whole. One frame period of 7 cycles counts an AFE error while idle
       and aborts a firing in a window. A frame clock that stops for good in a window
       aborts the firing, and a trigger with the clock stopped aborts its firing once.
       DROP must stay clear for the drops of the AXI errors, the overflow and the
       aborts. An aborted last firing of the frame advances FRAME_COUNT, and later
       headers carry the new frame number. The overflowing firing must have filled the
       DMA FIFO to its 64 entries at ``fifo_count``.
       ``+only=<status|busy|ring|axi|overflow|afe|stop|pattern|ring_lock|valid_gap>``
       runs one case, and the variant ``stop`` runs the stopped clock alone. The
       ``pattern``,
       ``ring_lock`` and ``valid_gap`` cases run only as their variants.
     - Drops and rollback, AXI error, Ring, Triggers, Receive timeline (frame-rate
       error), Resets and errors
     -
   * - ``tb_top_errors.valid_gap``
     - ``afe_valid_i`` low for 50 frame clock edges with no receive window open, between
       the firings of a frame and between frames, and from the frame after the last
       frame of a window: records whole and no AFE error. Low on the window's last
       frame, for one frame in the middle of a window, and for 30 edges from before the
       first pulse: each aborts its firing with AFE_ERROR_COUNT up by one, AFE_ERROR set,
       DROP clear, DROP_COUNT up by the lines and RING_WRITE and SEQUENCE unchanged, and
       the next firing is whole. With only AFE_ERROR enabled, ``irq_o`` must rise 12
       cycles after the later of the last entry and the first pulse, or one cycle later,
       and stay low in the allowed cases. The entry rule stays on throughout.
     - AFE deserializer, Receive timeline (frame-rate error), Resets and errors, Drops
       and rollback
     -
   * - ``tb_top_errors.pattern``
     - Ramp data with bit 0 of one channel flipped in every frame on the odd AFE lanes,
       checked in ramp mode. The odd lanes' PATTERN_ERR counts every frame up to 65,535 and
       reads exactly 65,535 once more frames have passed, again at six reads over the next
       3,000 wrong frames and after a write of the same mode, while the even lanes read
       zero throughout. A change to PRBS clears every lane, which then counts the ramp
       frames again from zero, and a change to off clears every lane for good. A core
       reset with the odd lanes saturated and wrong frames still arriving gives zero in a
       read whose setup phase is the first cycle out of reset, TEST_PATTERN off and zero
       on every lane, and ramp mode then counts again from zero.
     - Ingress (test patterns), Register map (PATTERN_ERR, TEST_PATTERN), Resets and
       errors
     -
   * - ``tb_top_modes``
     - Two event tables that differ in frame length, line count, decimation and angle
       tag. ARM and COMMIT in one write swap 2 cycles after the write's access cycle and
       the first frame runs on the committed table. Straight after reset, with the active frame
       empty, ARM and COMMIT in one write must start the sequencer with ARM_REFUSED
       clear. A commit 1,500 cycles before the frame boundary, in the frame's last
       event, leaves that frame on the old table and runs the next frame from its first
       event on the new one, with COMMIT_DONE on ``irq_o`` in the boundary cycle or the
       next. A commit while stopped swaps 2 cycles after the write's access cycle. Software
       and external triggers at each of the 10 frame clock phases give the first pulse
       and ``trig_o`` 66 and 67 cycles later, ``tr_o`` TR_LEAD before and
       ``tgc_start_o`` TGC_DELAY after. The PRF timer gives 12 first pulses, the
       first PRF_PERIOD (7,003 cycles) + 66 after the ARM write and the others
       PRF_PERIOD apart, so the trigger meets every frame clock phase. The
       test-pattern checker in ramp and PRBS mode counts
       zero on clean data, and for flipped samples the per-lane frame count of the
       checker rule. PATTERN_ERR is read only, kept by a write of the same mode and
       cleared by a change of mode.
     - Commit, Arm and stop, Triggers, Ingress (test patterns), Concurrent requests
     -
   * - ``tb_top_modes.commit_boundary``, ``.commit_late``
     - The COMMIT acts in the boundary cycle (taken at this boundary) or one cycle
       after it (taken at the next one, with the shadow bank and FRAME_LEN locked
       meanwhile).
     - Commit, Concurrent requests
     -
   * - ``tb_top_modes.commit_abort``
     - Run alone. A COMMIT is written in the receive window of the frame's last firing,
       which ``afe_valid_i`` low for one frame then aborts once its first slot has
       reached the DMA FIFO. After the write STATUS must show the commit pending and the
       event in flight, and a FRAME_LEN write must answer PSLVERR. COMMIT_DONE must reach
       ``irq_o`` in the cycle after the frame-rate error (which comes 12 cycles after
       the last frame entry), the frame boundary, or one cycle later, and not before. FRAME_LEN_ACTIVE must then read the
       new frame length, STATUS no commit pending, INT_STATUS COMMIT_DONE, FRAME_DONE and
       AFE_ERROR with DROP clear, FRAME_COUNT must include the aborted frame, DROP_COUNT
       its lines and AFE_ERROR_COUNT one, and FRAME_LEN must take a write again. The next
       frame must run the new table from its first event, with its records, their header
       frame numbers and latency 90 on every sample.
     - Commit, Resets and errors, Receive timeline (frame-rate error)
     -
   * - ``tb_top_modes.random``
     - Short events (5.0 to 5.4 mm) of every single-role combination of mode (focused,
       plane, diverging, focused with the ensemble flag), decimation, line count (1, 8,
       16 with 128 channels, 16 with 64 channels) and compound role, 112 firings in
       56 frames in an order drawn with ``$urandom`` from a fixed seed. A frame is one
       event without compounding, or a group of first, accumulate and last events with
       rotating modes. Each frame is committed while stopped. Records of none and last
       events with their flags, sequence numbers, latency 90 on every sample, and
       FRAME_COUNT, SEQUENCE, DROP_COUNT and MISSED_TRIG_COUNT at the end.
     - Event entry, Compounding, Line record, Receive timeline
     -
   * - ``tb_top_modes.controls``
     - Run alone from both banks empty. A frame whose only entry was never written is
       skipped in every frame, with FRAME_COUNT and REJECT_COUNT advancing together and no
       pulse, and both stop with the sequencer. A frame of entries 0 and 2 with entry 1
       never written fires entries 0 and 2 with their own event indices, one REJECT_COUNT
       per frame. With CTRL.trigger source none, neither CMD.SOFT_TRIGGER, the pin nor the
       PRF timer fires, the external source ignores CMD.SOFT_TRIGGER and the software
       source ignores the pin, and MISSED_TRIG_COUNT stays zero. EVENT_DONE on ``irq_o``
       within 2 cycles of the drain (86 cycles after the last launch) and FRAME_DONE
       within 2 cycles of the frame boundary, each with only its own bit enabled, and W1C
       of one leaving the other. ARM and STOP in one write stopped and while running, ARM
       while running and STOP while stopped, and STOP with SOFT_TRIGGER in one write (no
       pulse, no count). In the secondary role, with a quiet partner, CMD.COMMIT is
       ignored with one REJECT_COUNT and leaves the shadow bank and FRAME_LEN open, and a
       software trigger is counted in MISSED_TRIG_COUNT with MISSED_TRIGGER and no pulse.
       STATE_LENGTH 0 plays each pattern state for one cycle. REJECT_COUNT written to
       0xFFFFFFFF wraps to zero on the next reject. A W1C of FRAME_DONE and a FRAME_COUNT
       write are placed to complete at the frame boundary and one cycle later, as
       ``+commit_offset`` places the commit. FRAME_DONE stays set and FRAME_COUNT reads
       the written value plus one, while the frame number of later headers still counts
       the boundaries since reset. An event of three firings shows its firing index in
       STATUS[23:16] in each receive window and in each record header. Word 3 of an
       ELEMENT entry takes a write without PSLVERR and reads zero.
     - Event entry (skipped entries), Arm and stop, Triggers, Interrupt bits,
       Concurrent requests, Cascade (Start, Commit), Register map, Tables
     -
   * - ``tb_top_modes.stop_prepare``
     - Run alone, with a frame of one focused event of 16 lines and 128 channels at dec 4,
       focused at 30 mm, sent from elements 48 to 79 and received from 2 to 3 mm. CMD.STOP
       completes 50, 100, 300, 400, 450, 550, 700, 850, 1,000 and 1,300 cycles after the
       ARM write, the first within the geometry load (one beat per channel) and the others
       through the preparation of event 0 and past it. STATUS must read stopped within
       3,000 cycles of the STOP, and ARM is written to complete 5 cycles after that read.
       Ten software triggers 3,000 cycles apart, the first 3,000 cycles after the second
       ARM, must each fire with ``trig_o``, ``tr_o`` and ``tgc_start_o`` at their fixed
       latencies and write every line's record with latency 90 on every sample, while
       MISSED_TRIG_COUNT and MISSED_TRIGGER stay unchanged. The delays run in one sequence
       without a reset, and ``+stop_delay=<n>`` runs one delay alone.
     - Arm and stop, Triggers
     -
   * - ``tb_top_errors.ring_lock``
     - RING_BASE_LO, RING_BASE_HI and RING_SIZE written while the sequencer runs, and
       after STOP while the last firing's write responses are held on B: PSLVERR, the
       value and every counter unchanged, and the held firing's records complete in the
       old ring. With the last write response taken in cycle ``c``, a RING_SIZE write
       whose access cycle is ``c + 2`` answers PSLVERR and one in ``c + 3`` is accepted
       and empties the ring (RING_WRITE and RING_READ read zero). A RING_BASE_HI write in
       the first cycle after an AFE reset, and a RING_BASE_LO write in the first cycle
       after a core reset that abandoned a firing with its responses held, are
       accepted.
     - Register map (ring registers), Register access errors
     -

Retrospective transmit beamforming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTB cases run in ``tb_top_focused`` as every other model case does. An RTB first or
accumulate event writes records for its lines 0 to ``R - 1``, a line of role last can be
dropped on its own, and the header line and the compounded flag belong to each record, so
the testbench does not take a firing's records from its compound field.

Before the first trigger the testbench works out the record lines of every firing from
the event table, with the line roles, the record prefix ``R`` and the slot valid bits of
the Interface specification (Compounding, Retrospective transmit beamforming). The bits
start clear. A first event clears them all, and a line of role last whose bit is clear is
dropped. The bits of every slot used with role last are then cleared. An aborted firing
clears every bit, and a firing that drains without an abort sets the bits of the slots it
used with role first. A firing sets GROUP_INVALID when it drops a line for a clear bit,
or when it is aborted with a line of role last still allocated. An event with CTRL.rtb
clear uses all 16 slots with its compound role, which gives the group-valid rules of
release 1.0.

This plan must agree with the case. Each record of ``records.hex`` is compared with the
plan (event, header line, firing, flags, angle tag, count and ``d_0``). Where the case has
``firings.hex``, so are each firing's records, the lines dropped for a clear bit and by the
abort, and GROUP_INVALID, and the totals of DROP_COUNT, GROUP_INVALID firings and skipped
entries. ``aborts.hex`` gives the same totals. A difference fails the run before any
output of the RTL is compared, because it shows a disagreement between the model and the
rules that the testbench reads from the specification.

The run then checks the RTL against the plan and the case:

* A firing that allocates records must write every output sample to the DMA FIFO once and
  in order. A firing that allocates none is checked for latency only.
* INT_STATUS is read before every trigger from the second on, once the previous firing has
  drained. GROUP_INVALID must be set exactly when that firing set it, and it is cleared
  after the read.
* At the end DROP_COUNT must equal the model's count, and REJECT_COUNT the control words
  that failed the capacity check in ``setup.hex`` plus the entries skipped in the frame.
  A control word that fails the check must answer PSLVERR when the setup is replayed.
* An entry whose word 0 was never written gets no trigger, and its row of ``firing.hex``
  is passed over.
* A firing is aborted by the cause that ``firings.hex`` gives, as in ``.group_abort``.
  For an AFE reset ``afe_rst_ni`` is held low for 3 frames from the middle of the window
  and the entry rule is switched off until 6 frames after the release. The frame clock
  runs on through the reset, so later firings keep the case's frame grid.

A case with no RTB event, no skipped entry, no rejected control word and no abort only
prints a note where the plan and ``records.hex`` differ, so every released case checks
exactly what it checked before. The plan agreed with the records of every released case.

RTB in the cascade, error, mode and throughput tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These variants plan the record lines of each firing from the event table with the same
line roles, record prefix and slot valid bits as ``tb_top_focused``
(``first_slot_lines`` and ``drain_lines`` of ``rkb_dv_pkg``), applied to the outcome that
the run gives the firing on each chip: written, aborted after its first slot, aborted
before it, or a start refused by the secondary, which clears every bit and writes and
counts nothing. A written firing expects a record for every record line that keeps its
slot bit, with the image line and the line's own compounded flag. An aborted one adds its
record lines to DROP_COUNT, less those already dropped for a clear bit, and sets
GROUP_INVALID when it has a record line of role last, before its first slot or after it. In the cascade
variants DROP_COUNT, CASCADE_ERROR_COUNT and GROUP_INVALID are read on both chips after
every firing, and GROUP_INVALID is then cleared. Latency is measured on every DMA FIFO
write, and a firing that allocates a record must write every output sample once.

.. list-table::
   :header-rows: 1
   :widths: 16 44 24 16

   * - Test
     - Checks
     - Specification
     - Review finding
   * - ``tb_top_cascade.rtb_late``
     - The cascade model case ``cascade_rtb_late``: six focused RTB events of 8 lines at
       LINE_STEP 2 from LINE_BASE 0 across both chips, fired by all 256 elements, focused
       at 14 mm on each event's middle line, 10 to 18 mm, a raised-cosine LINE_WEIGHT
       profile with edge 0.5, and the secondary's frames 4 cycles late (the skew limit).
       Firing times, headers, samples against the bit-exact prediction and the float64
       reference of each chip, latency on every sample.
     - Retrospective transmit beamforming, Cascade (Sample 0 and launch, Sums), Line record
     - R9, R13 (weights of an RTB event)
   * - ``tb_top_cascade.rtb_refused``
     - Two frames of the six-event group of ``cascade_rtb_late`` with ramp data (2 to
       12 mm). Before event 2 of the first frame the secondary is stopped and armed again,
       so it holds event 0 prepared and refuses the start of event 2. The secondary must
       not fire, both chips count one cascade error, the primary's firing is aborted by
       the abort message before its first slot, drops its 2 record lines and sets
       GROUP_INVALID for them, and both chips drop image lines 6
       to 11 in events 3 to 5 (GROUP_INVALID after each) and write image lines 12 to 17.
       The second frame is whole on both chips.
     - Cascade (Start), Compounding (slot valid bits), Drops and rollback
     - R15
   * - ``tb_top_cascade.rtb_missing_sum``
     - The same two frames with every partner sum of one depth in the middle of event 3
       of the first frame removed on the link. Both chips abort event 3 after its first
       slot (one cascade error each, its 2 record lines dropped, GROUP_INVALID), drop
       image lines 8 and 9 in event 4 and 10 to 13 in event 5, and write image lines 14 to
       17. The second frame is whole.
     - Cascade (Sums, Errors and aborts), Compounding (slot valid bits)
     -
   * - ``tb_top_errors.rtb_ring``, ``.rtb_overflow``
     - The two error events as an RTB group at LINE_STEP 1: a first event (one record
       line) and a last event of two firings, whose second firing finds the slots of
       lines 0 and 1 invalid and drops them, writing line 2 alone. ``rtb_ring`` fires
       without freeing the ring until a firing is cut by the ring, and two more, so that
       one firing drops lines for a clear bit and for ring space together, each line
       counted once, with DROP and GROUP_INVALID. ``rtb_overflow`` overflows the DMA
       FIFO in that second firing and counts its three record lines once. Records,
       DROP_COUNT, OVERFLOW_COUNT, SEQUENCE, RING_WRITE and the random status reads as in
       the released runs.
     - Ring (allocation, drops and rollback), Compounding (slot valid bits)
     -
   * - ``tb_top_modes.rtb_commit_boundary``
     - Two tables of one three-event RTB group each, 4 lines at dec 2 with LINE_STEP 1
       from LINE_BASE 0, and 4 lines at dec 4 with LINE_STEP 2 from LINE_BASE 32. The
       commit completes in the frame boundary cycle of the first table's last event, and
       the next frame runs the second table whole: every record's event, image line,
       flags, angle tag, count and ``d_0``, and no drop.
     - Commit, Retrospective transmit beamforming
     - R5
   * - ``tb_top_throughput.rtb_afe9``
     - One frame of an RTB group of four 16-line, 128-channel events at dec 4 (first,
       two accumulate, last) with LINE_STEP 1, 2,048 samples each, AFE frames every 9
       cycles, AW, W and B stalled on half of their cycles in runs of up to 850 cycles.
       No drop or overflow, the DMA FIFO never full, 19 records.
     - Output DMA and records, Retrospective transmit beamforming
     -

Bit-exact results
~~~~~~~~~~~~~~~~~

The samples of every model case that differ from the bit-exact prediction, and the
largest difference, are given per case in Results.

A differing sample is traced to its delay words with the tap probe.
``dv/common/rkb_dv_tap_binds.sv`` binds a probe into the lane array, each beamformer lane
and the event sequencer, and every build reads it through ``dv/dv.f``. Under
``+tap_dump=<file>`` the probes write the lane words of every lane cycle, the slots of
each firing and ``tc`` to that file. ``+tap_dump_data=1`` adds the buffer taps and
``+tap_dump_lanes=1`` the input ports of every lane. The testbench binary is run from the
repository root with the variant's plusargs and the dumps added, for example::

   build/test/top_focused/Vtb_top_focused +verilator+rand+reset+2 +verilator+seed+1 \
       +case=dv/tests/cases/focal_zone \
       +tap_dump=build/test/top_focused.zone/taps.txt \
       +ring_dump=build/test/top_focused.zone/ring.txt
   python3 dv/model/trace_taps.py dv/tests/cases/focal_zone \
       build/test/top_focused.zone/taps.txt --ring build/test/top_focused.zone/ring.txt

``dv/model/trace_taps.py`` matches the dumped words with the model's words of the same
taps and prints, per firing, the taps whose ``D``, rotation index, weight or window test
differ, with ``64 tau`` of each differing ``D``. With ``--ring`` or ``--rebuild``, and
always for a cascade case, it rebuilds the output from the dumped words and lists every
sample that differs from ``quantized.hex`` with the taps behind it. ``--ring`` takes the
RTL samples from the ring dump of the same run and reports whether the rebuilt output
reproduces each of them (single-chip cases only). ``--all-taps`` lists every differing
tap. Given a cascade case folder, it traces both chips from one dump and rebuilds the
primary's sum of both.

Traces of ``focal_zone``, ``plane_compound``, ``cascade_point`` and ``cascade_steer`` at
45f80f8 showed that every differing sample comes from delay words whose ``64 tau`` lies
within 0.0005 of a half-integer and which the RTL rounds to the other neighbour. No other
word differed. A trace of ``.beyond_focus`` at 9522a5b showed 22 differing ``D``
words, each with ``64 tau`` within 0.0002 of a half-integer, and reproduced all 11
differing samples from the RTL's words.

Variants
~~~~~~~~

A file ``tb_<name>.<variant>.args`` next to a test holds the plusargs of a variant that
reuses the test's build. The plusargs understood by ``tb_top_focused`` are listed below.

========================  ===========================================================
Plusarg                   Effect
========================  ===========================================================
``+seed=<n>``             Random plan from seed ``n``
``+axi_stall=<p>``        Stall share in percent on AWREADY, WREADY and BVALID
``+axi_run=<n>``          Longest stall run in core cycles
``+afe_wander=<ps>``      Largest change of the AFE period from one frame to the next
``+case=<dir>``           Model case directory, relative to the repository root
``+valid_gap=<n>``        ``afe_valid_i`` low on ``n`` frame clock edges (at least 7) before
                          each firing of a case, up to the firing's sample 0
``+afe_valid_every=<n>``  Frame clock at ``n`` times the frame rate, ``afe_valid_i``
                          high on one edge in ``n``
``+max_cycles=<n>``       Watchdog limit
``+ring_dump=<file>``     Every checked sample as record, depth, I and Q, for comparison
                          with the case's ``quantized.hex``
``+tap_dump=<file>``      Lane words, slots and ``tc`` from the tap probes (every
                          testbench), with ``+tap_dump_data=1`` and ``+tap_dump_lanes=1``
========================  ===========================================================

``tb_top_throughput`` reads ``+lines``, ``+dec``, ``+channels``, ``+frames``,
``+afe_period`` (core cycles), ``+afe_sweep`` (ps per frame), ``+axi_stall``,
``+axi_run``, ``+seed`` and ``+axi_shared`` (0 draws the AW, W and B stalls apart). The
AXI memory reads ``+axi_stall_on`` and ``+axi_stall_off`` (cycles of a periodic stall
that replaces the drawn one), ``+axi_latency_min`` and ``+axi_latency_max`` (range of
cycles from the completion of a burst to its response), and ``+axi_seed`` and
``+axi_latency_seed`` for the stall and latency draws. ``tb_top_modes`` reads
``+commit_offset`` (cycles from the frame boundary to the edge that completes the CMD
write, so 0 is a COMMIT that acts in the boundary cycle),
``+random=<n>`` (only the first ``n`` random frames, 0 for all), ``+controls`` (the
sequencer controls alone) and ``+commit_abort`` (a commit in an aborted last firing
alone), and
``tb_top_errors`` reads ``+only``.

Cascade testbench
-----------------

``tb_top_cascade`` drives two instances of ``rkb_top`` that share ``clk_i`` and
``trig_i``. ``u_primary`` serves elements 0 to 127 of a 256-element probe and
``u_secondary`` elements 128 to 255. Each chip is wrapped with its own AFE model, APB
host and pulser monitor in ``rkb_dv_cascade_chip``, and the cascade outputs of one chip
are wired to the inputs of the other. The AXI memory and the ring checker of each chip
are instantiated in the top module (``u_primary_mem``, ``u_primary_ring`` and the
secondary's pair), because they take the memory number as a parameter. The wrapper has
no parameter and is marked ``no_inline_module``, so Verilator builds one C++ model of
the wrapper and its ``rkb_top`` that both chips share. A parameter on the wrapper would
give each chip its own copy and double the generated code. This wrapper and the
partner model use the cascade message fields, so they are included by the cascade
testbench and are not in ``dv/dv.f``. Verilator inlines a task at every call site, so the
testbench keeps call sites few. Register accesses, chip loads, commits, firings and the
end checks of a run plan are queued to one job process, and each run plan (a case, the
phase sweep or one variant) is its own process. The C++ of the testbench is then spread
over many functions, of which the job process is the largest, at about 2 MB.
The secondary's AFE clock lags the primary's by ``+lag_ps`` (1800 ps unless a variant or
case says otherwise), so its frames enter one cycle after or before the primary's. The AFE
frame period is 10 core cycles unless ``+frame_cycles`` sets another. Firmware writes
the secondary's setup first, commits on the primary only, checks that the secondary's
bank swapped on the commit message, and arms the secondary before the primary. In the
variants that use the partner model ``rkb_dv_cascade_partner``, the model takes the place
of the secondary on the primary's inputs. It sends frame markers at a fixed skew from the
primary's own entries, counts the receive window from the first own entry after the
first pulse, and returns the primary's own sums, so a primary that accepts the skew
writes exactly the samples of an unskewed firing. The sums are returned in the same
cycle, or a fixed number of cycles later or earlier. An early sum cannot be taken from
the chip that has not driven it yet, so the model records the sums of the unskewed
reference firing, as cycles from its first pulse, and replays them in the next firing,
which has the same sample-0 distance and the same data. The secondary still hears the
primary, takes its start messages and writes its own records beside it.

The wrapper also holds the functional cover module ``rkb_dv_cover`` as ``u_cover``, so
the event cross, the cascade error and the partner-sum corners are sampled on both
chips.

The build of ``tb_top_cascade`` with ``u_cover``, coverage on and the alias-walk limits
of the compile (see Running) took 52 processor seconds (user and system) to verilate and
247 to compile in the ``make test`` of ``.ci/run`` at 271698b (Results), from
``verilate.seconds`` and ``compile.seconds``. No test checks the build time.

Observation points are those of the single-chip tests in each instance. The latency of
every DMA FIFO write is counted from the later of the two chips' entries of frame
``dec x d_j + dec - 1``. The primary's frames are counted from its first entry after
``T``, and the secondary's from its entry within 4 cycles of that one. With the model,
the primary's partner entry is its own entry plus the skew, and the secondary still
pairs with the primary's own entries.

Every firing must give ``trig_o`` on both chips in cycle ``T`` and each channel's first
pulse at ``T + t_e``, with TX_REF as the firing reference of both chips. The two chips
are checked alike in every variant. Both rings are parsed with the record rules of the
single role (records once and in order, continuous sequence numbers), the primary's
records with the cascade-sum flag. Every DMA FIFO write of either chip must come 90
cycles after the later entry. At the end, on each chip, DROP_COUNT, CASCADE_ERROR_COUNT,
AFE_ERROR_COUNT and MISSED_TRIG_COUNT must hold the counts that the run planned,
OVERFLOW_COUNT and OOW_COUNT must be zero, SEQUENCE must equal the next sequence number
of the ring checker, INT_STATUS must show CASCADE_ERROR, AFE_ERROR and MISSED_TRIGGER
exactly where a count was planned and OVERFLOW, AXI_ERROR and GROUP_INVALID clear, and
STATUS must show the chip running with the DMA not stopped and no event in flight. In the
model cases each chip's records are compared with that chip's own expected records (the
primary's with the sum of both chips, the secondary's with its own 128 elements), and
each chip must reach the accuracy target on its case total. Each chip's samples are
compared with that chip's ``quantized.hex`` and ``tolerance.hex`` by the bit-exact rule
of the single-chip tests, the primary's bound covering the delays of both chips. First
pulses are compared with the case's ``firing.hex``. Where the exact firing time, computed
by the testbench from the case's own register words, lies within 0.01 of a half-integer,
either neighbouring cycle is accepted, as the specification allows. The model's distance
of each sample's newest live tap below ``d_j`` is reported per chip and must not be
negative, and OOW_COUNT at zero shows that no live tap is older than ``d_j - 511``.

.. list-table::
   :header-rows: 1
   :widths: 16 44 24 16

   * - Test
     - Checks
     - Specification
     - Review finding
   * - ``tb_top_cascade``
     - Ten firings of a two-line focused cascaded event (TX_REF over both chips, 2 to
       12 mm, ramp data), one at each sample-0 distance from 1 to 10 cycles, secondary
       frames one cycle late. First pulses of both chips in cycle ``T``, latency 90 from
       the later frame on every sample of both chips, records once and in order with
       continuous sequence numbers on both chips, no cascade error.
     - Cascade (Start, Sample 0 and launch, Sums), Receive timeline, Line record
     - R9, S4, S5, S6, S10, S13, S14
   * - ``tb_top_cascade.early``
     - As ``tb_top_cascade`` with the secondary's AFE clock 1800 ps ahead, so its frames
       enter one cycle before the primary's and the primary's frame is the later one.
     - Cascade (Sample 0 and launch)
     - S4, S10
   * - ``tb_top_cascade.point``, ``.plane``
     - The cascade model cases ``cascade_point`` (four firings) and ``cascade_plane``
       (three angles, first, accumulate, last), replayed on both chips from one data
       origin. Firing times against each chip's ``firing.hex``, headers against
       ``records.hex``, samples against ``expected.hex``. The error power of each chip
       must be at least 66 dB below its signal.
     - Datapath arithmetic (Summation), Compounding, Cascade (Sums)
     - R9, S5
   * - ``tb_top_cascade.skew_afe_p4``, ``.skew_afe_m4``
     - Two chips with the secondary's frames 4 cycles after (``cascade_point_late``) or
       before (``cascade_point_early``) the primary's, through the phase of its AFE
       clock, the largest skew the specification accepts. Four focused firings at
       primary ``tc`` of -2, 1, 4 and 7, so the secondary's ``tc`` runs from 2 to 11 or
       from -6 to 3. ``d_0`` is placed for ``tc`` = -6. No cascade error, and the checks
       of the model cases on both chips, including the newest-tap distances and
       OOW_COUNT.
     - Cascade (Sample 0 and launch), Receive timeline
     - S4, S10, S11, S15
   * - ``tb_top_cascade.skew_afe_p5``, ``.skew_afe_m5``
     - Two chips with AFE frames every 11 cycles and the secondary's frames 5 cycles
       after or before the primary's. With 10-cycle frames a skew of +5 and one of -5
       would be the same pairing, and with 11 cycles they are +5 against -6 and -5
       against +6. Three ramp firings, each a cascade error on both chips: no record,
       DROP_COUNT up by the lines and CASCADE_ERROR_COUNT up by one on each chip.
     - Cascade (Sample 0 and launch, Errors and aborts), Drops and rollback
     - S10, S11
   * - ``tb_top_cascade.skew_afe_recover``
     - As ``.skew_afe_p5``, then the secondary's AFE clock drifts between firings by an
       eighth of a core period per frame to skews of 4, -5, -4 and 1 cycles. The firings
       at 5 and -5 are cascade errors on both chips, and every firing within the limit
       writes whole records on both chips with latency 90 from the later frame.
     - Cascade (Sample 0 and launch, Errors and aborts)
     - S10, S11
   * - ``tb_top_cascade.steer``
     - The model case ``cascade_steer``: plane-wave compounding at -10, -5, 0, 5 and
       10 degrees on the 256-element probe centred at x = 0 and z = 0, where every
       steered angle has a negative TX_REF (-6.64 mm at 10 degrees). First pulses of
       both chips against each chip's ``firing.hex`` and both chips' records against the
       model at 66 dB on the case total.
     - Firing, Transmit distance, Cascade, Compounding
     - R9, S16
   * - ``tb_top_cascade.beyond_ref``
     - The model case ``cascade_beyond_ref``: one focused line on the 256-element probe
       with the focus at (0, 356) mm and TX_REF +700 mm, which holds at 593.7 mm. The
       firing times of the 41 middle elements of each chip would pass 65535 cycles and are
       held there, while the outer elements fire from 65028 cycles on, so no element of
       either chip fires at ``T``. ``trig_o`` of both chips in cycle ``T``, first pulses
       against each chip's ``firing.hex`` (the run waits for the latest), and both chips'
       records against the model, whose ``d_tx`` is measured from the held reference.
     - Geometry conversion, Firing, Transmit distance, Cascade
     -
   * - ``tb_top_cascade.skew_model_limit``
     - Partner model with frames 4 cycles late and 4 cycles early, the largest skew that
       ``CascadeSkewLimit`` accepts, each at sample-0 distances of 3 and 9 cycles,
       beside a real secondary. No cascade error, latency 90 from the later frame, and
       the samples of both chips equal to those of an unskewed firing at the same
       distance.
     - Cascade (Sample 0 and launch)
     - R9, S5, S10, S11
   * - ``tb_top_cascade.skew_model_beyond``
     - Partner model with frames 5, 8 and 9 cycles late and early, at the same two
       distances. Each firing is a cascade error on the primary, whose abort message
       aborts the secondary's firing: no record, RING_WRITE and SEQUENCE unchanged,
       DROP_COUNT and CASCADE_ERROR_COUNT up on both chips. With 10-cycle frames a
       marker 8 or 9 cycles late comes 2 or 1 cycles before the primary's next entry,
       within the early side of the next frame's window. The firing after the last
       error writes whole records.
     - Cascade (Sample 0 and launch, Errors and aborts), Drops and rollback
     - S5, S10, S11
   * - ``tb_top_cascade.sum_model_limit``
     - Partner model with unskewed frames and its sums 8 and 4 cycles before and 4 and
       8 cycles after the primary's own, at the same two distances. No cascade error and
       the samples of both chips equal to those of the unskewed firing.
     - Cascade (Sums)
     - S12
   * - ``tb_top_cascade.sum_model_beyond``
     - As ``.sum_model_limit`` with the sums 9 cycles early and 9 cycles late. Each
       firing is a cascade error on both chips, as in ``.skew_model_beyond``.
     - Cascade (Sums, Errors and aborts)
     - S12
   * - ``tb_top_cascade.missing_sum``
     - Two chips and a group of eleven dec-2 events (first, nine accumulate, last). The
       secondary's sum of line 0 at depth 700 of event 4 is removed on the link. The
       primary counts a cascade error and its abort message aborts the secondary's
       firing, which counts one too. Both chips drop the last event's record with
       GROUP_INVALID and DROP_COUNT. The same group without the loss then writes its
       records.
     - Cascade (Sums, Errors and aborts), Compounding
     - S2, S9
   * - ``tb_top_cascade.trigger_finish``
     - An event of eight firings whose software triggers complete 3 cycles before to
       3 cycles after the cycle in which the previous firing drains on both chips
       (86 cycles after the launch of its last slot). A trigger that reaches the
       primary's sequencer before that cycle must be ignored and counted, one in or
       after it must be taken, and in every case both chips pulse in the same cycle or
       neither does. Each ignored trigger is followed by one that is taken, so the frame
       holds eight firings with continuous records.
     - Triggers, Cascade (Start)
     - S3, S9
   * - ``tb_top_cascade.commit_boundary``
     - Shadow tables that differ from the active one (one line with angle tag 0xA0, two
       lines with 0xB0) written to both chips, and a COMMIT on the primary acting from 2
       cycles before to 2 cycles after a frame boundary. A COMMIT that acts up to the
       boundary cycle must swap at that boundary and one that acts 2 cycles after it at
       the next. COMMIT_DONE on both chips, and
       both chips' records from the same table without a cascade error.
     - Commit, Cascade (Commit)
     - S8
   * - ``tb_top_cascade.commit_afe_abort``
     - A frame of two events (event 0 with 4 lines at dec 4 that fires elements 32 to 95
       of each chip, event 1 with 2 lines at dec 4) and a new frame in both shadow banks
       whose event 0 has 6 lines at dec 2, another first sample and every element firing.
       The new frame is written to the secondary first, and the primary commits 100
       cycles after the first pulse of event 1. Half-way through event 1's
       receive window the secondary's ``afe_rst_ni`` is asserted for 70 cycles, so the
       secondary aborts and its abort message aborts the primary's firing. The abort
       message and the commit message that reaches the secondary are reported. Both chips
       drop event 1's records, the secondary counts one AFE error and the primary one
       cascade error, and neither sets COMMIT_DONE before the abort. After the boundary
       FRAME_COUNT is one higher on both chips, the active bank has flipped, COMMIT_DONE
       is set and the active table holds the new frame. The next trigger must fire the new
       event 0 on both chips with whole records, pulses and latency and no cascade error.
       Each chip must drive one raw sum for every line and output sample ``j`` of the new
       event 0, each with the frame tag of frame ``dec x (d_0 + j) + dec - 1``. Event 1
       and event 0 of the next frame follow, and the samples of that event 0 must equal
       those of the first.
     - Commit, Cascade (Commit, Errors and aborts), Resets and errors
     -
   * - ``tb_top_cascade.commit_marker_abort``
     - As ``.commit_afe_abort``, with the secondary's abort caused by the loss of one of
       the primary's window markers on the link instead of the AFE reset. Each chip counts
       one cascade error and no AFE error.
     - Commit, Cascade (Sample 0 and launch, Commit, Errors and aborts)
     -
   * - ``tb_top_cascade.commit_sum_abort``
     - As ``.commit_afe_abort``, with the secondary's sum of line 0 at the middle depth of
       event 1 lost on the link instead of the AFE reset. The primary aborts the firing
       first, so its commit message reaches the secondary together with the primary's
       abort message, before the secondary's boundary. Each chip counts one cascade error
       and no AFE error.
     - Commit, Cascade (Sums, Commit, Errors and aborts)
     -
   * - ``tb_top_cascade.commit_message_late``, ``.commit_message_early``
     - As ``.commit_afe_abort``, with the primary's commit message removed on the link and
       replaced by one that is on the secondary's ``casc_mark_i`` 3 cycles (``late``) or
       1 cycle (``early``) after the secondary's abort message.
     - Commit, Cascade (Commit)
     -
   * - ``tb_top_cascade.commit_armed``
     - The model case ``cascade_commit_armed`` on a 256-element probe of 0.2 mm pitch.
       Both chips are stopped with frame A (four events) committed and frame B (two
       events) in their shadow banks, the secondary is armed on frame A, and ARM and
       COMMIT are written to the primary in one write 2,000 cycles later. The primary's
       FRAME_LEN_ACTIVE must read 2 in the first cycle after its swap, 2 cycles after the
       access cycle, and the secondary's in the first cycle after its cycle M, 4 cycles
       after the access cycle. Before the first trigger both chips must show the bank
       swapped, the sequencer running and COMMIT_DONE. Twelve software firings of frame B
       with first pulses 6,000 cycles apart follow, with the pulses, latency, records and
       samples of both chips checked as in the other model cases, no cascade error or
       drop, and FRAME_COUNT up by 6 and equal on both chips.
     - Commit, Cascade (Commit)
     - S30
   * - ``tb_top_cascade.commit_armed_offsets``
     - As ``.commit_armed`` with ARM and COMMIT written 50, 300, 700, 1,450, 1,700 and
       5,000 cycles after the secondary's ARM, four firings (two frames of B) at each,
       and both chips stopped and both frames loaded again between the runs. Where the
       write comes less than 1,400 cycles after the ARM the secondary may still be
       preparing event 0, and its FRAME_LEN_ACTIVE is read in the first cycle after
       M + 1,000.
     - Commit, Cascade (Commit)
     - S30
   * - ``tb_top_cascade.commit_restart``
     - The model case ``cascade_commit_armed``. Both chips run frame A in step for one
       frame and two firings more, the primary alone is stopped, frame B is written to
       both shadow banks, and ARM and COMMIT are written to the primary 2,000 cycles
       before the first of twelve software firings. The secondary must still read
       FRAME_LEN_ACTIVE 4 100 cycles after the write and 2 at ``T - 63``, the cycle after
       it refuses the first start. That firing is lost on both chips with one cascade
       error each and the primary's six records dropped, and firings 1 to 11 must run on
       both chips with the pulses, latency, records and samples checked as in the other
       model cases, six frame boundaries on each chip and no further cascade error.
     - Commit, Cascade (Commit, Start)
     - S30
   * - ``tb_top_cascade.commit_resync_last``
     - Frame A of three events (4 lines at dec 4 with 10 samples, 3 lines with 8, 2 lines
       with 9) committed on both chips while they are stopped, both chips armed and
       events 0 and 1 fired in step. The secondary alone is stopped, frame B of five
       events is written to both shadow banks and COMMIT to the running primary, and the
       secondary is armed again just before the primary judges a software trigger for
       event 2, so it refuses that start in its geometry load. The primary aborts event 2
       on the abort message, passes its boundary and sends the commit message. The
       secondary must pass its boundary of A as well, with FRAME_COUNT 1 and FRAME_DONE
       on both chips, and FRAME_LEN_ACTIVE must read 5 on both. Two frames of B follow on
       software triggers 3,000 cycles after both chips are ready. The secondary must take
       the primary's start of event 0 of B, with no cascade error on either chip beyond
       the one of event 2 and FRAME_COUNT equal on both chips at the end.
     - Commit, Cascade (Start, Commit)
     - S33
   * - ``tb_top_cascade.commit_resync_last2``, ``.commit_resync_last3``
     - As ``.commit_resync_last`` with frame B of two events (``last2``), where event 2
       lies beyond B, and of three events (``last3``), where event 2 is the last of B.
     - Commit, Cascade (Start, Commit)
     - S33
   * - ``tb_top_cascade.commit_resync_mid``
     - Frames A and B as in ``.commit_resync_last``, event 0 of A fired in step, the
       secondary alone stopped and armed again so that it refuses the start of event 1
       of A in its geometry load. Once the primary reads stopped, ARM and COMMIT are
       written to it in one write, and its commit message finds the secondary loading
       its geometry or preparing event 0 with the step past event 1 still owed. The
       secondary must take the primary's first start, of event 0 of B, and the pair must
       run two frames of B with no further cascade error and FRAME_COUNT equal on both
       chips.
     - Commit, Cascade (Start, Commit)
     - S33
   * - ``tb_top_cascade.partner_reset``
     - The secondary reset half-way through a receive window, then a start message in its
       first cycle out of reset, reload and a commit on the stopped primary, a firing of
       the primary with the secondary stopped, and a start that names a firing the armed
       secondary has not prepared. The primary counts four cascade errors and drops four
       records, the secondary counts one and fires none of them, and both chips then
       write the next two firings whole.
     - Cascade (Resets, Start), Resets and errors
     - S7, S9
   * - ``tb_top_cascade.short_reset``
     - The secondary's ``rst_ni`` asserted for 3, 8 and 5 core cycles between two rising
       edges of its AFE clock: before a firing's first pulse, in its receive window, and
       while its DMA waits for write responses held back 300 cycles with bursts
       outstanding. A write to INT_ENABLE whose setup phase is the first cycle out of
       reset must complete in that access cycle. The primary's firing must abort with a
       cascade error and drop its lines after the first two resets and write its records
       after the third. The secondary must read stopped with the reset values of ID,
       STATUS, CTRL, FRAME_LEN, FRAME_LEN_ACTIVE, the counters, the ring registers,
       INT_STATUS and the element table, and after its reload, a commit and the ARM of
       both chips, the pair must run a whole frame of three firings with whole records.
     - Cascade (Resets), Resets and errors
     - S31
   * - ``tb_top_cascade.cross_dec4``, ``.cross_dec2``
     - One frame of short cascaded events (2.0 to 2.4 mm) on two chips, 64 at dec 4 (1,
       8 and 16 lines with 128 channels, 16 lines with 64) and 48 at dec 2 (1 and 8
       lines, 16 lines with 64 channels). For each pair of decimation and line class, one
       event of each mode alone and four groups of first, accumulate and last events
       whose modes turn. The focus lies 200 mm deep and the virtual source 400 mm behind
       the probe, so that every element fires within the receive window, and TX_REF is
       the largest distance to the focus or the smallest depth or distance to the virtual
       source over the firing elements of both chips. Pulses, records and latency of
       every firing on both chips are checked as in the other variants. Together they hit
       the primary and secondary rows of the event cross. ``d_0`` is placed with
       ``d_tx`` measured from TX_REF on both chips, so OOW_COUNT must end at zero on each
       chip.
     - Cascade (Start, Sums), Firing, Transmit distance, Compounding, Line record
     -

The frame skew is reached both ways. Two real chips are set apart through the phase of
the secondary's AFE clock (the ``skew_afe`` variants), which checks the pairing of
sample 0 and the abort on both chips. The partner model places the markers at an exact
skew whatever the frame phase, and it is the only way to skew the sums, because two
real chips launch together and drive their sums in the same cycle. The other variants
use two chips, with a sum removed on the link for ``missing_sum`` and
``commit_sum_abort``, a window marker of
the primary removed on its way to the secondary for ``commit_marker_abort``, and the
commit message moved on that way for ``commit_message_late`` and ``commit_message_early``.

=====================  ===========================================================
Plusarg                Effect (``tb_top_cascade``)
=====================  ===========================================================
``+lag_ps=<n>``        Lag of the secondary's AFE clock in ps, negative for ahead
``+frame_cycles=<n>``  AFE frame period of both chips in core cycles (10)
``+case=<dir>``        Cascade model case, with ``primary`` and ``secondary`` folders
``+variant=<name>``    One of the runs above
``+max_cycles=<n>``    Watchdog limit
=====================  ===========================================================

Unit tests
----------

The testbenches of each unit are in ``dv/unit/<unit>`` and are built and run like the
top-level tests, with their variants in ``.args`` files beside them. A Python script
``test_<name>.py`` under ``dv`` runs as the test ``<name>``, for example ``model`` for
the reference model's self-checks.

===========  ===================================================================
Folder       Tests
===========  ===================================================================
apod         ``apod_gen``, ``apod_gen.saturate``
buffer       ``chan_buffer``
common       ``async_fifo``, ``div_pipe``, ``ram_1r1w``, ``ram_sp``, ``sqrt_pipe``,
             ``sync``
compound     ``compound_buf``
control      ``event_seq``, ``event_seq.cascade``, ``regfile``, ``regs_header``
             (Python)
delay        ``delay_gen``, ``delay_gen.saturate``, ``delay_gen.steep_zone``,
             ``delay_gen.steep_random``
demod        ``iq_demod``, ``iq_demod.mixer``
dma          ``out_dma``, ``out_dma.dec2``, ``out_dma.throughput``
ingress      ``ingress_crossing``, ``ingress_datapath``
lane         ``bf_lane``, ``lane_array``
summation    ``summation``
transmit     ``tx_seq``
===========  ===================================================================

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``async_fifo``
     - Two FIFOs (1,792 bits by 4 entries, 16 bits by 8) between unrelated clocks, with
       random write and read rates and resets of either side or both, some narrower than a
       period of the other clock. Every word arrives once and in order, either reset
       flushes the FIFO, and the run fails without enough traffic and full cycles. A
       running write side must keep ``wready_o`` after an edge with no write. On the FIFO
       whose read clock is the faster one, a read-side reset between two write clock
       edges, with the FIFO one entry short of full and the write side idle, must hold
       ``wready_o`` low at the first two write clock edges after it and raise it at the
       third.
   * - ``div_pipe``, ``sqrt_pipe``
     - Quotient and overflow against integer division, and the floor root, for several
       widths, exhaustive where the operands have at most 16 bits and 40,000 random
       operands otherwise. Latency, tag order and no valid output in reset.
   * - ``ram_sp``, ``ram_1r1w``
     - The simulation model at several shapes, among them those that map to macros: read
       data held until the next read, and in ``ram_1r1w`` the old word on a read of the
       address written in the same cycle.
   * - ``sync``
     - Synchronizers of 2 and 3 stages: the delay, the reset value and its asynchronous
       assertion, and the release of the reset synchronizer after its stages.
   * - ``chan_buffer``
     - Slot writes and four-sample reads of every lane against a reference ring per
       channel, at both decimations, with launches delayed by up to ``CascadeSkewLimit``
       cycles as in a cascade. The run fails unless taps before sample 0 and indices past
       511 were read.
   * - ``compound_buf``
     - Accumulation and saturation against reference accumulators, pass-through events,
       the full depth range, aborts in the first, a middle and the last event of a group,
       a last event without its first, and random groups, with GROUP_INVALID.
   * - ``event_seq``
     - Event table clear after reset, ARM with an empty frame refused, the capacity
       check at its boundaries, both banks, commit while stopped and in the first, middle
       and last cycle of the last event, writes to the active table, ``tc`` at every frame
       phase of the first pulse, a missed trigger, frame gaps of 11 and 12 cycles, an AFE
       reset and a frame-rate error in a window, external trigger edges and a commit after
       ARM. A frame of depth counts 0, 1, 2048, 2049 and 4095 must reach ``event_o`` at
       preparation and at the firing as 1, 1, 2048, 2048 and 2048, and each firing must
       launch the slots of the count taken.
   * - ``event_seq.cascade``
     - Two sequencers as primary and secondary: start and launch at every frame phase and
       skews within the pairing window, refused starts and resynchronization, aborts in
       both directions, a sum error of another firing, a start and an abort that meet on
       the marker port, a commit at the boundary, the start lead for the pin and the PRF
       timer, markers up to ``CascadeSkewLimit`` cycles early or late and one beyond, and
       a secondary in reset. A commit on the primary during the last firing of a frame,
       which the secondary's AFE reset, a sum error on the primary or frame-rate errors on
       both chips abort, with the cycles of both boundaries, the abort and commit
       messages, both swaps and both fetches of event 0, and the next firing on the new
       table. Without the primary's abort message the secondary fetches event 0
       ``AbortReplyLimit`` cycles later, and a STOP in that wait stops it without a fetch.
       A commit message that finds the secondary preparing event 0 waits for the
       preparation, and with a STOP written meanwhile it is taken in the first stopped
       cycle.
   * - ``event_seq.cascade`` (commit at the start of a frame)
     - Both chips stopped on an old frame with a new one in both shadow banks, then ARM
       and COMMIT in one write to the primary while the armed secondary is
       ready on old event 0 (``unfired_ready``: swap in the cycle after the message is on
       ``casc_mark_i`` and the fetch of event 0 in the next), preparing it
       (``unfired_preparing``: swap in the cycle in which the preparation ends, then a
       second preparation), fetching it (``unfired_fetching``: the fetch in flight ends,
       the swap follows, and only the new event 0 is prepared) or loading the geometry
       (``unfired_loading``: swap in the cycle after the message). In
       ``unfired_refused`` a start that arrives while the secondary prepares the new
       event 0 is refused, and the pair goes on with event 1 of the new frame. In
       ``fired_held`` the primary stops after event 0 and commits, and the secondary,
       which has fired event 0, holds the message with COMMIT_DONE clear until it refuses
       the primary's start of the new event 0, swaps in the cycle of the refusal and fires
       event 1 with the primary. Each case checks FRAME_LEN_ACTIVE and COMMIT_DONE
       on the secondary and the cascade error counts of both chips, and then runs the new
       frame on both chips with one frame boundary in the same cycle.
   * - ``event_seq.cascade`` (commit in the middle of a frame)
     - Both chips fire events 0 and 1 of a frame of four events, the primary alone is
       stopped and started with ARM and COMMIT on a frame of two events. In
       ``midframe_ready`` the secondary, ready on old event 2 with the message held,
       refuses the start of new event 0, swaps in the refusal cycle, steps to new event
       1 and fires it with the primary. In ``midframe_preparing`` the refusal comes while
       old event 2 is prepared, and the swap comes in the cycle in which that preparation
       ends. In ``midframe_message_late`` the secondary refuses a start of old event 2
       while it prepares it, the primary is then stopped and commits, and the message
       finds that resynchronization pending. When the preparation ends the secondary
       steps past old event 2 in the old bank, swaps in the cycle in which it finds old
       event 3, prepares event 0 of the new frame and fires the new frame in step with
       the primary.
   * - ``event_seq.cascade`` (commit with an old-frame step)
     - The secondary refuses a start of the old frame before the primary's commit
       message reaches it, and the step past the named firing must be made in the old
       bank with no swap before it ends. In ``old_step_loading_last`` the refused start
       names the last event of the old frame while the secondary loads its geometry. The
       step starts at the end of the load and ends at the old frame's boundary, where
       FRAME_COUNT advances, FRAME_DONE is set and the secondary swaps, and event 0 of
       the new frame is fetched 4 cycles later. In ``old_step_loading`` the refused start
       names a middle event, and the secondary swaps in the cycle in which it finds the
       next firing of the old frame, never prepares that firing and prepares event 0 of
       the new frame within 1,000 cycles. ``old_step_preparing_last`` and
       ``old_step_preparing`` refuse the start while event 0 is prepared, so the step
       starts at the end of that preparation. In ``old_step_skipped_last`` only entries of
       zero lines follow the named event, which is therefore the last, and in
       ``old_step_skipped_between`` two such entries precede the next firing.
       ``old_step_repeated`` names the first firing of an event fired twice. In
       ``old_step_refused_new`` a start of the committed frame refused while the step is
       owed is stepped past in the new frame after the swap. In ``old_step_stopped`` a
       STOP while the step is owed cancels it, and the secondary swaps in the cycle in
       which it stops. In ``old_step_in_progress`` the message comes in the cycle of a
       refusal, so that a step past it is running in cycle M, and the swap follows its
       end in the same way. In ``old_step_done`` the step ended before the message and
       nothing has fired since, so the secondary swaps in cycle M. In
       ``old_step_behind_step`` the old frame holds one event, a second start is refused
       while the secondary steps past the first, and the message comes in that step. The
       running step passes a boundary, the old-frame step of the second start passes
       another, and the secondary swaps in the second. Each case checks the swap cycle,
       that nothing of the old frame is prepared before it, FRAME_COUNT and the cascade
       error counts of both chips, and then fires two frames of the new frame on both
       chips in step. The bench prints the longest step measured, 40 cycles with two
       skipped entries, within the bound of Cascade, Commit.
   * - ``regfile``
     - Reset values, read and write of every register with random data, the FRAME_LEN
       limit, the configuration and status fields, one wait state on reads, unmapped
       offsets, RWL registers and tables while running, the ring register lock, the shadow
       lock, the read-only active table, table windows and wait states, CMD pulses,
       counters and interrupts. A transfer held across reset and a write in the first cycle
       out of reset.
   * - ``regs_header``
     - ``sw/rkb_regs.h`` against the register map, the field lists, the interrupt bits,
       the tables and the event words of the Rankinite-BF interface specification, and
       against the register decode of ``rkb_regfile`` and the offsets of ``rkb_pkg``. Every
       register and field of the header must be in the specification and the RTL, and
       every register and field of either must be in the header, with the reset and
       identification values and the table bases. The C compiler's checks of
       ``dv/unit/control/regs_h_check.c``. A self-test applies 11 differences to copies of
       the header, the specification, ``rkb_regfile`` and ``rkb_pkg`` (a register or field
       added to one side or removed from it) and fails unless the check finds each.
   * - ``iq_demod``
     - IQ output against a model of the mixer, FIR and decimation with the default and
       random banks at both decimations and several centre frequencies, the tightest frame
       spacing, a restart in an event, frames closer than the frame period (the next
       event exact) and a core reset while the slots run.
   * - ``iq_demod.mixer``
     - The mixer alone, below.
   * - ``out_dma``
     - Records and headers, the ring wrap and a full ring, aborts before, during and after
       a firing's slots, AXI errors on the first data burst, a mid-event burst and the last
       header with RING_REARM, FIFO overflow, compounding groups, the outstanding burst
       limit, a core reset in the middle of a burst and a ring restart. Sequence numbers,
       counts, interrupts and the AXI rules at the end.
   * - ``out_dma.throughput``
     - 16 lines at dec 4 with 36-cycle slots and clustered stalls up to 850 cycles, no
       drop or overflow, with the DMA FIFO peak reported.
   * - ``out_dma.dec2``
     - 8 lines at dec 2 with every AXI channel stalled on about half of its cycles in runs
       up to 2 us, no drop or overflow.
   * - ``ingress_crossing``
     - The entry cycle of every frame against the crossing rule at every frame period
       and at swept and drifting phases, the frame-rate rule, the slot timing on
       ``frame_o``, and a reset of each side in traffic (the first frame the one of the
       fourth AFE edge). Core resets shorter than one core cycle in each of the six core
       cycles after a frame edge, and core resets of 3 to 8 core cycles from a quarter
       cycle after a frame edge, alone and with the AFE reset asserted and released at the
       same instants, each with no frame edge inside. Every frame sent more than 8 core
       cycles before such a reset and every frame from the fourth frame edge after its
       release must arrive, the later ones in the cycle of the crossing rule. The largest
       FIFO occupancy is reported.
   * - ``ingress_datapath``
     - Offset, gain and channel map against reference tables, written between frames,
       frames at the shortest period and drifting, frames closer than the frame period,
       an AFE reset while the slots run, table accesses, and the ramp and PRBS checker with
       injected errors, mode changes and saturation of its counts.
   * - ``bf_lane``
     - The lane against an integer model with its saturation flags, and against a float64
       chain that reports its largest and rms error, with random, swept and clamping
       inputs.
   * - ``lane_array``
     - Every lane against the integer model in slot-like bursts, the tag copies, the
       out-of-window count and the saturation count.
   * - ``summation``
     - Line sums, partner sums and the rounded vector against reference arithmetic for
       every decimation, channel count and line count, rounding and saturation, partner
       sums accepted at the densest spacing, cascade errors and the roles that ignore
       partner sums.
   * - ``delay_gen``
     - The delay generator with its element table and geometry load. Table writes and
       read-back, word 3 of an entry reading zero, an error beyond the table and a read in
       the middle of the load, and every geometry beat's channel, element, held position
       and normal. 2,000 random layouts (linear, convex or fine-pitch linear arrays with
       jittered positions, channel maps mostly permuted, SOUND_SCALE for 1400 to 1650 m/s,
       random LENS_DELAY, NCO_INC and group delays), each with two random events of any
       mode, line count, decimation and channel count, one in ten with the cascade
       reference, ``d_0`` placed as firmware places it or drawn, and ``tc`` from -2 to 8.
       Directed events: a line 0.525 mm beside a focus at 40 mm through the focal zone,
       where the step of ``D`` from sample to sample must follow the reference, a zone end
       some 10^5 spu away, zone ends on and just past the foot of the focus, cascaded
       plane waves at -10 and +10 degrees on either half of a 256-element probe with
       ``tc`` from -6 to 12, and a diverging wave from a reference below zero. Each lane
       word of every slot: ``D`` within one unit of ``64 tau`` from the specification's
       rule, rounded away from ``floor(64 tau + 1/2)`` only within 2^-7 of a half-integer
       and on at most 0.1 % of the words, the tap index, fraction, rotation index and
       window flag from that ``D``, the tag and its eight copies, and no word outside a
       beam slot. Preparation must end within 1,000 cycles of ``prepare_i``.
   * - ``delay_gen.saturate``
     - Words at the conversion limits with SOUND_SCALE ``2^25 - 1`` or its reset value:
       line origins stepped past 16384 spu from a virtual source at the opposite corner,
       focused lines far before a focus on the last element (``d_tx`` held low),
       directions lengthened by a DIRECTION_STEP of (-1, -1), ``d_tx + 2 x lens`` past
       32768 spu with ``D`` at its upper bound and the tap index past 32767, plane waves
       whose tap index passes -32768 and from a cascade reference at the lower limit, a
       sign change behind the line origin, focal zones whose value at ``r_0`` passes
       either bound, and zone ends far ahead of and behind the origin. The lane words are
       checked as in ``delay_gen`` against the held quantities of the specification.
   * - ``delay_gen.steep_zone``
     - 30 events with the two middle elements firing and a line across their beam halfway
       to a focus at 500, 1000 or 8000 spu, where the zone would rise at 240, 480 and
       3855 (the last at the slope limit), with random LENS_DELAY and ``tc``. The lane
       words are checked as in ``delay_gen``.
   * - ``delay_gen.steep_random``
     - 300 events, each on its own finely pitched linear array tilted by up to 25
       degrees, with two to four firing elements 0.15 to 15 spu apart and a focus up to
       60 degrees off their normal, placed for a zone slope of 60 to 512 or, in a quarter
       of the events, 512 to 2,000 (held at the limit). One to four lines cross the beam
       with the ratio of the zone end's range to the firing spacing from 20 to 40,000,
       and SOUND_SCALE, LENS_DELAY, NCO_INC, group delays and ``tc`` are random. Every
       word is checked as in ``delay_gen``, failing words are counted rather than
       stopping the run, and the zone words are split by ratio and slope.
   * - ``apod_gen``
     - Window table writes and read-back, a weight above 32767 read as 32767, an error
       beyond the table and no answer to another table. Sessions on linear, convex,
       phased and scattered probes with random pitch, three dead elements, permuted
       channel maps, SOUND_SCALE within about 4 % of its reset value and GAIN_MAX from
       12,000 to 65535, each with 2 to 12 events, each prepared while the previous one runs:
       random line counts, decimations, channel counts, windows, F-numbers, cutoffs, line
       steps and rotations, a dead element at the centre of line 0, lines at the array
       edge, and events with an odd line count as cascaded plane waves with TX_REF -6801.
       Also a preparation restarted before it ends, one prepared event fired twice, and
       lines from a virtual apex 488 mm behind the probe. Every weight of every lane
       cycle against the window index, range, dead, directivity and unused-channel rules,
       either neighbouring index within 2^-12 of an integer and either decision within
       2^-12 of the cutoff, and every line's gain against the renormalization rule at
       each slot's gain update, unchanged between updates. Preparation within 1,000
       cycles, and the run fails unless live weights, renormalized gains, the gain limit,
       dead elements in the aperture, directivity cuts, apex lines and cascade events were
       reached.
   * - ``apod_gen.saturate``
     - Five events at SOUND_SCALE ``2^25 - 1`` with the probe ends at both x limits:
       lines from an origin at the upper x limit back across the probe, from the lower z
       limit with START_RANGE and SURFACE_RANGE at their limit, two with a DIRECTION_STEP
       of (-1, -1) whose directions reach the limit of 2, and 16 lines from the lower
       corner at F-number 1/16 whose probe-end offsets pass 32768 spu. Weights and gains
       against the held values. The run fails unless weights of held directions and gains
       changed by a held offset were checked.
   * - ``tx_seq``
     - The transmit sequencer on a linear probe of 0.3 mm pitch with the channel order
       reversed and a pattern of three states of 3 cycles each. Focused at (0, 40) mm,
       off axis with elements 40 to 100 and a dead element, a plane wave steered 10
       degrees on 64 channels and a diverging wave. Cascaded plane waves at -10 and +10
       degrees on either half of a 256-element probe from the whole probe's negative
       reference, a reference inside the chip's own span, and a diverging wave with a
       reference below zero. Words beyond the conversion range: TX_X +600 mm, 0x7FFFFFFF
       and 0x80000000, the last word inside and the first beyond each limit, a virtual
       source at (-600, -600) mm, TX_REF +600 mm (part of the aperture at zero) and
       -600 mm (all of it), and a plane wave from TX_REF -700 mm with every firing time at
       65535. For each event the aperture ends, focus and reference handed to the delay
       generator (``g`` held in 26 bits), the first pulse ``TrigToFirstPulse`` cycles
       after ``fire_i``, every channel's first drive at its firing time (either
       neighbouring cycle within 0.01 of a half-integer), ``tr_o`` TR_LEAD before and
       ``tgc_start_o`` TGC_DELAY after the first pulse. On three events one channel's
       pattern and the fall of ``tr_o`` TR_LAG after the latest element's last state.
   * - ``model``
     - The reference model's self-checks (Self-checks in Rankinite-BF reference model).

The testbenches ``tb_formal_<name>`` in ``dv/formal/<name>`` (``formal_async_fifo``,
``formal_axi_writer``, ``formal_ring_alloc``, ``formal_ring_lock``, ``formal_int_status``,
``formal_dma_ring`` and ``formal_dma_fifo``) also run in ``make test``. They drive the proof wrappers with random legal stimulus and check every property as a concurrent
assertion (Formal proofs in Rankinite-BF formal proofs and coverage).

The variant ``iq_demod.mixer`` (``+mixer_tone``) checks the mixer alone. It drives a
full-scale tone (amplitude 32767, channel ``c`` shifted by ``c / 128`` of a turn) at the
NCO frequency, for 1, 5 and 15 MHz in turn, 400 frames each at dec 2. Every mixer output
of the 128 channels is compared with ``x cos`` and ``-x sin`` of the NCO phase in float64,
and an output that differs by more than ``|x| pi / 4096 + 2`` LSB fails (Demodulation in
the Interface specification). The run also fails unless 153,600 outputs were checked and
every expected IQ frame came out. The worst error at each tone is given in Results.

Running
-------

``make test`` builds every testbench once and runs the testbench and each of its
variants from that binary. The build carries line and user coverage
(``--coverage-line --coverage-user``, toggle coverage off), so the same runs serve
``make coverage``. Each build is verilated into ``build/test/<name>``, and its C++
compile joins the job server of ``make test``, so builds and runs together take at most
``JOBS`` processors. The output is split (``--output-split 4000``). The evaluation code
is compiled at ``-O1`` with gcc's alias walks cut short
(``--param=sccvn-max-alias-queries-per-access=20`` and
``--param=dse-max-alias-queries-per-store=8`` in ``OPT_FAST``), because those walks take
about a third of an unlimited ``-O1`` compile of the large evaluation files. The
slow-path files, which hold constructors and initial blocks, are compiled at ``-O0``.
ccache is not used. The Verilator runtime objects (``verilated.o`` and the
timing, thread, coverage and covergroup objects) depend only on the compile flags, so
they are compiled once for each set of flags under ``build/runtime`` and copied into
every build, the mutant copies included.

=================  ===============  ==========================================================
Variable           Default          Effect
=================  ===============  ==========================================================
``TESTS``          every test       Tests to build and run, for example ``"regfile top_regs"``
``JOBS``           number of cores  Compiles and runs in progress at a time in ``make test``
``BUILD_JOBS``     2                Compiles of a build started outside ``make test``, as the
                                    mutant runner does
``BUILD_GROUPS``   8                ``--output-groups`` of each build
``TEST_TIMEOUT``   3600             Wall-clock limit of one run in seconds
``TEST_COVERAGE``  1                0 builds without coverage (the mutant runner's builds)
=================  ===============  ==========================================================

The runs are started in the order of their expected processor seconds in
``scripts/test_times.txt``, the longest first, and ties in the order of ``TESTS``. Make
walks its goals in that order and starts a build with the first run that needs it, so the
builds of the longest runs start first as well. A run that the table does not list is
taken as long as the longest listed run of its testbench, or as the longest run in the
table when its testbench has none, and ``make test`` prints a note for it. A missing
table, a line that is not a test name and whole seconds, or a name listed twice stops
``make test`` with an error before any build.

The table holds the processor seconds of the runs of ``make test`` in ``.ci/run`` at
271698b on a clean clone with 8 cores and nothing else running (Results), and every row
is from that run. Every test of ``make test`` has a row. The table is written from the
folders of a finished ``make test`` with
``scripts/run_tests.sh times > scripts/test_times.txt``, and its first comment line names
the run. ``scripts/dry_schedule.py build/test --cores 8`` replays
the builds and runs of a finished ``make test`` on the given number of cores in the order
of the table. Each build and run holds one core for its measured processor seconds
(``--wall`` takes the wall-clock seconds), and the goals are walked as make walks them. The replay leaves out the C++ compile jobs that a build
takes beside its own, and the mutant and elaboration steps that ``.ci/run`` runs beside
the test step.

A test's folder ``build/test/<name>`` holds the files below. The test report prints the
wall-clock and processor seconds of every build and run next to its result, and the
processor seconds of all builds and of all runs below them.

====================  ==============================================================
File                  Content
====================  ==============================================================
``build.log``         Verilator and C++ compiler output of a testbench
``build.status``      ``PASS`` or the reason the build failed
``build.seconds``     Wall-clock seconds of the build
``verilate.seconds``  Wall-clock, user and system seconds of verilation
``runtime.seconds``   The same for the runtime objects, compiled by the first build only
``compile.seconds``   The same for the C++ compile and link
``run.log``           Output of the run
``run.seconds``       Wall-clock, user and system seconds of the run
``status``            ``PASS`` or the reason the run failed
``coverage.dat``      Coverage data of the run, written at its end or at ``$fatal``
====================  ==============================================================

Coverage
~~~~~~~~

``make coverage`` merges the ``coverage.dat`` files of the passed runs with
``verilator_coverage`` and writes ``build/coverage/report.txt``. It does not build. A test
that has no status yet, or whose status is older than its binary, is run first. ``$fatal``
leaves the simulation through ``exit()`` before the generated main writes the data, so
``rkb_dv_watchdog``, which every top-level testbench instances, registers an exit callback
that writes it. The callback is compiled only into coverage builds (``RKB_COVERAGE``,
defined while ``TEST_COVERAGE`` is 1). The data of a failed run is merged only if the test
is listed in ``dv/known_failures.txt``, and the report names it as a known failure. Other
failed runs are listed as not merged, and their failure is counted by ``make test``. A
passed run without a data file is a failure.

Line and branch points under ``rtl/`` are summed over tests and instances and reported
per unit, where a unit is a folder ``rtl/<unit>`` or ``rkb_top``. Verilator counts a block
of statements as one line point. Every unit must reach 90 % of its line points and 90 %
of its branch points. A unit without any point, an exclusion whose point is hit and a
unit below its listed figures are failures.

Verilator 5.052 never counts a branch or case item of a function whose body is a bare
``return``. The return becomes a jump out of the function ahead of the counter, so the
point reads zero however often it is taken (the else count of the same ``if`` shows the
difference). Such points are excluded where a test shows them taken by other means: the
``cov_lane_*`` cover properties of ``bf_lane`` for the clamps of ``rkb_bf_lane``, the
conditional of the ``StepWaitRef`` item, counted once per preparation, for the case items
of ``next_step`` in ``rkb_delay_steps``, and a cover point for each of the other clamps
and bare returns that a test takes. ``dv/common/rkb_dv_clamp_binds.sv`` binds
``rkb_dv_clamp_cover`` into the demodulator lane, the ingress, the compounding buffer,
the apodization depth unit and preparation, the renormalization, the summation's frame
tag, the pattern checker's PRBS return, the delay multiplier and the delay front, params,
zone and slice, and each cover point counts the operand of one clamp past its range. The
low slope clamp of the delay preparation cannot be reached, so its branch is excluded and
its cover point is listed in ``unreachable_bins.txt``.

Functional cover points are the bins of every covergroup whose name starts with ``cov_``,
named ``<covergroup>.<coverpoint>.<bin>``, and every cover property whose label starts
with ``cov_``, named by its label. Counts are summed over instances, so both chips of a
cascade run add to the same bin. The report prints every bin with its count. A bin that
is never hit fails unless a list below names it, and a bin listed as unreachable that is
hit fails too. Because ``dv/common/rkb_dv_cover.sv`` exists, a missing
``unreachable_bins.txt`` and data without any ``cov_`` bin are failures.

The lists are placed in ``dv/coverage``. Lines starting with ``#`` are comments, and a
line that cannot be parsed is a failure. Bin patterns are shell wildcards matched
against the whole bin name.

==========================  ================================  ===================================
File                        Line                              Effect
==========================  ================================  ===================================
``exclusions.txt``          ``file:line kind reason``, or     The points of that kind on the line
                            ``file:"text" kind reason`` for   leave the figures. The kind is
                            the one line that holds the       ``line``, ``branch`` or
                            text                              ``branch:if`` for the then-branch
                                                              alone. Only for code that cannot
                                                              run in simulation or points that
                                                              Verilator cannot count.
``known_shortfalls.txt``    ``unit lines branches reason``    A unit below 90 % is reported as a
                                                              known shortfall while it keeps the
                                                              listed percentages.
``unreachable_bins.txt``    ``pattern reason``                The bins cannot be hit under the
                                                              specification.
``unhit_bins.txt``          ``pattern reason``                Reachable bins that no test hits
                                                              yet, reported without failing.
==========================  ================================  ===================================

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` runs ``make lint``, ``make test``, ``make coverage``, ``make elab``,
``make mutants MUTANT_ARGS=--ci`` and ``make formal`` with ``FORMAL_TIMEOUT=300``, each
even when an earlier one failed, and prints the duration of every step. On a machine of
4 cores or more, elaboration and the mutants (with ``JOBS`` at half the cores) start
after lint and run beside the test and coverage steps, and their logs are printed when
they end. With fewer cores the steps run one after the other. The proofs always run last
and alone, so that their time-out is not spent waiting for a core. The closing line
``N passed, M failed`` adds the counts of the test, mutant and proof steps, and lint,
coverage and elaboration count as one check each. A test, mutant or proof step that
prints no closing line counts as one failed check, and a failed package install or tool
check stops the run with ``0 passed, 1 failed``. The coverage step reuses the data of
the test step.

Functional coverage
-------------------

``rkb_dv_cover`` is instanced as ``u_cover`` in the top-level harness, so every test
that includes the harness carries it, and once in each chip of the cascade testbench. It sees only the ports of ``rkb_top`` and the
frame entry observation point, and keeps its own copy of what firmware wrote: words 0,
1, 5 and 7 of both event table banks, FRAME_LEN, CTRL, the element x positions, the
dead mask and the probe ends. A commit while stopped swaps its banks at once. A commit
while running swaps them at the frame boundary, which it places 3 cycles after the
entry of the last frame of the frame's last firing, counting entries from the first
pulse. A secondary swaps on a commit message.

Every covergroup, cover point and cross is named ``cov_...``. Verilator 5.052 records
the bins under ``--coverage-user``, but ``get_coverage()`` returns 0, so the bins are
read from the coverage data file. A covergroup embedded in a module reads the module
variables of the module's first instance, so every covergroup takes its values as
arguments of ``sample()``. The bins of both chips of a cascade run carry one name, and the
cascade role in the event cross tells them apart. A bin's name there is
``<covergroup>.<point>.<bin>``, for example
``cov_event_cg.cov_event_cross.plane_x_dec4_x_lines8_x_last_x_single``.

==================  =====================================  ====================================
Covergroup          Sampled                                Bins
==================  =====================================  ====================================
``cov_event_cg``    On ``trig_o``, with the entry that     Cross of mode (focused, plane,
                    the sequencer fires next by the copy   diverging, ensemble), decimation
                    of the active bank                     (2, 4), line count (1, 8, 16 with
                                                           128 channels, 16 with 64
                                                           channels), compound role and
                                                           cascade role (single, primary,
                                                           secondary)
``cov_trigger_cg``  On ``trig_o`` of a single or primary   External, timer, software
                    chip, with CTRL.trigger source
``cov_error_cg``    When the outcome is seen (below)       Eleven error outcomes
``cov_corner_cg``   When the corner is seen (below)        Eight corner cases
==================  =====================================  ====================================

An event whose line count is not 1, 8 or 16, or whose mode field is 3 without the
ensemble flag, is not sampled in the cross. The ensemble flag counts as the ensemble
mode whatever the transmit mode field holds.

=======================  ==================================================================
Bin                      Seen when
=======================  ==================================================================
``afe_reset``            ``afe_rst_ni`` falls while a receive window is open
``frame_rate``           Two frame entries less than 9 cycles apart
``clock_stopped``        12 cycles without a frame entry in an open window, AFE side out of
                         reset
``cascade``              CASCADE_ERROR_COUNT read higher than firmware last saw it, or
                         INT_STATUS read with CASCADE_ERROR
``axi_slverr``           A SLVERR write response
``axi_decerr``           A DECERR write response
``ring_full``            INT_STATUS read with DROP
``fifo_overflow``        OVERFLOW_COUNT read higher than firmware last saw it, or
                         INT_STATUS read with OVERFLOW
``capacity_reject``      PSLVERR on word 0 of a shadow entry that fails the capacity check
``busy_trigger``         MISSED_TRIG_COUNT read higher than firmware last saw it, or
                         INT_STATUS read with MISSED_TRIGGER
``locked_write``         Any other PSLVERR on a mapped RWL register or table, the shadow
                         table or FRAME_LEN
``commit_last_event``    CMD.COMMIT while running, with the window of the frame's last
                         firing open
``edge_beam``            A fired line whose origin lies within 5 % of the probe span from
                         a probe end, or beyond it
``dead_centre``          A fired line whose nearest element in x is dead
``drift``                Frame entries 9 or 11 cycles apart in an open window
``afe_reset_mid_frame``  ``afe_rst_ni`` falls while running, after the first pulse of a
                         frame and before its boundary
``skew_early_limit``     A primary's partner sum 8 cycles (the partner-sum window) before its own sum of the same
                         line, depth, event, firing and frame tag
``skew_late_limit``      The same, 8 cycles after
``commit_near_abort``    A commit message and an abort message on a running secondary's
                         ``casc_mark_i`` at most 8 cycles apart
=======================  ==================================================================

The window of a firing is counted from its TIMING word, ``dec x (d_0 + count)`` frame
entries after the first pulse, with the count held to 1 to 2048 as the specification
holds it, and an AFE reset or a stopped clock closes it. Aborts by other causes are not
followed, so a commit in a firing aborted by a cascade error can be
placed at the wrong boundary.

Bins that the specification forbids are listed in ``dv/coverage/unreachable_bins.txt``
and reachable bins that no test hits yet in ``dv/coverage/unhit_bins.txt``, which lists
no bin. Each line of
both files holds a glob pattern on the bin name, a space and the reason. In
``unhit_bins.txt`` the reason starts with ``no test yet:`` and names the test that would
hit the bin.

Mutants
-------

A mutant is a one-line fault applied to a copy of the RTL. It is killed when the test
named in its row fails. ``dv/mutants/mutants.tsv`` holds one tab-separated row per
mutant.

============  ================================================================
Column        Content
============  ================================================================
``id``        ``m`` and two digits, never reused
``unit``      Unit whose lines the draw took the line from
``class``     ``control`` or ``datapath``
``file``      Source file of the line
``line``      Line number at the draw
``operator``  Fault taken from the fixed operator list of the draw script
``old``       Text of the line without its indentation
``new``       Text that replaces it
``test``      Test that must fail
============  ================================================================

The table holds 37 rows. m00 to m31, 15 in control logic and 16 in datapath, are lines
drawn by ``scripts/draw_mutants.py`` with ``shuf`` across the units, each with a fault
taken from its operator list. m32 to m37 were drawn the same way from the lines that
retrospective transmit beamforming added (``--since``), three in control and three in
datapath units. A row leaves the table only when it does not build or its line is gone,
and a new draw only adds rows. Ids are never reused, so ``m23``, whose line is gone, is
absent.

``make mutants`` copies ``rtl``, ``dv``, ``scripts`` and the Makefile into
``build/mutants/<id>`` for every row, replaces the line whose text equals ``old`` (the
copy nearest the drawn number when the line has moved), and builds and runs the test
there without coverage. ``JOBS`` rows run side by side. A row is killed when its test
fails on a built binary, the cycle watchdog included. A build failure, a line that is
not found, a wall-clock time-out (``MUTANT_TIMEOUT``, 900 s) and a survivor that no list
below names fail the run. Row ids given in ``MUTANT_ARGS`` run those rows only, and
``--ci`` keeps the units listed in ``dv/mutants/ci_units.txt``. A unit joins that list
in the commit in which its own tests first pass.

===========================  ===============================================================
File                         Row
===========================  ===============================================================
``waivers.tsv``              Id, tab and reason of a waived survivor. A reason that names the
                             row's proof ``dv/mutants/eqy/<id>.eqy`` marks a proven
                             equivalence, which does not count against the limit of two
                             waivers without a proof.
``known_survivors.tsv``      Id, tab and reason of a survivor that is reported as a known
                             issue without failing the run.
===========================  ===============================================================

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A proof in ``dv/mutants/eqy`` builds its gate side by applying the row's replacement with
``sed`` to a copy under ``build/eqy`` and stops unless exactly one line differs from the
source. Proofs are run from the repository root, for example
``eqy -f -j 4 -d build/eqy/m27 dv/mutants/eqy/m27.eqy``, and neither ``make mutants`` nor
CI runs them. A proof backs a waiver only when every partition is proven, so a failed,
unknown or stopped proof leaves the row a survivor. ``m13`` was run on the RTL of
487509e, ``m28`` on that of e945903 and the other three on that of 54fcf19. Between
54fcf19 and e08071d, ``git diff --stat`` of ``rtl`` lists only the event sequencer, so
those three results stand for e08071d.

=======  ============================================  ============================================
Row      Proof                                         Result
=======  ============================================  ============================================
``m01``  Kill loop of ``rkb_out_dma``, with the units  Proven, 503 partitions, 141 s with two
         around it as black boxes, ``sat`` at depth 5  jobs
``m13``  Default of ``swap`` in ``rkb_event_fsm``,     Proven, 735 partitions, 53 s with two jobs
         ``sat`` at depth 5
``m14``  Reset value of ``land_last_q`` in             Proven, 59 partitions, 5 s with one job
         ``rkb_dma_fill``, three registers unmatched,
         ``sat`` at depth 5
``m27``  Reset loop of ``rkb_apod_prep``, 30           Proven, 30 partitions, 209 s with two jobs
         partitions merged by signal name, ``sat`` at
         depth 1, then 5
``m28``  ``busy`` of ``rkb_apod_prep``, its control    Not complete, 132 of 139 partitions proven
         loop unmatched and started from reset,        (39 by ``sat``, 93 by PDR, about 1 min
         partitions without it merged by signal        each) in 76 min with two jobs. PDR on
         name, ``sat`` at depth 1, then ``abc pdr``    ``end0_dx_q``, ``end0_dz_q``, ``end1_dx_q``,
                                                       ``end1_dz_q``, ``line_x_q``, ``line_z_q``
                                                       and ``prep_done_q`` is undecided. PDR on
                                                       ``end0_dx_q`` was stopped after 16 min
                                                       and on ``prep_done_q`` after 6 min
=======  ============================================  ============================================

The proofs of ``m01``, ``m13``, ``m14`` and ``m27`` ran beside gate-level replays or a
layout on the same machine, and that of ``m28`` beside synthesis and other simulations, at a load of
about 17 on 8 cores. ``eqy -c`` with the same work directory continues a stopped proof
and keeps the partitions already proven.

Results
-------

The figures below were measured by ``.ci/run`` on a clean clone at 271698b, on 8 cores
with nothing else running, except the rows of the mutants, the proofs and the time of
``.ci/run`` and the RTB rows, which are from ``.ci/run`` on a clean clone at 4e755bb. The
run at 271698b gave 161 passed and 0 failed, with the four tests of
``dv/known_failures.txt`` (``top_throughput.ch64``, ``.ch64_afe9``, ``.ch64_afe11`` and
``top_focused.beyond_focus``) failing as listed there. The run at 4e755bb gave 189 passed
and 2 failed, the same four known failures, ``make elab`` (two fields of the DMA's
captured firing never loaded) and ``formal_dma_ring`` (the harness left the DMA's record
lines undriven). Both pass at f080b09, run alone. Rows of units that retrospective
transmit beamforming changed are not measured again unless they say so.

=====================================  ===========================================================
Figure                                 Result
=====================================  ===========================================================
Frame entry to DMA FIFO write          90 cycles, least and most, in the latency line of 85 of the
                                       87 top-level runs, 184,127 samples in all: the model cases,
                                       16 lines at dec 4 and 8 lines at dec 2 under AXI stalls with
                                       AFE frames every 9, 10 and 11 cycles and drifting, and both
                                       chips of every cascade run, counted from the later of the
                                       two chips' frames. ``tb_top_cascade.skew_afe_p5`` and
                                       ``.skew_afe_m5`` write no sample, because every firing is a
                                       cascade error on both chips
First pulse after the PRF timer        7,069 cycles after the ARM write completed, PRF_PERIOD
                                       (7,003) + 66, and 12 first pulses PRF_PERIOD apart, in
                                       ``tb_top_modes``, ``.commit_boundary`` and ``.commit_late``.
                                       The runs print no count after a software trigger,
                                       ``trig_i`` or a cascade start message
Bit-exact output                       No sample beyond its bound in the 38 model cases of
                                       ``tb_top_focused`` and the 6 of ``tb_top_cascade``, 133,714
                                       samples compared, worst excess 0 LSB. 0 to 120 samples per
                                       case and chip differ within their bound, by at most
                                       1,117 LSB (table below)
Mixer (``tb_iq_demod.mixer``)          Worst 24.121, 23.555 and 23.560 LSB at 1, 5 and 15 MHz,
                                       0.890, 0.868 and 0.868 of the bound ``|x| pi / 4096 + 2`` LSB,
                                       over 153,600 outputs and 600 IQ frames
Point peaks                            Axial position worst 0.0004 wavelength (``.dec2`` and
                                       ``.ensemble``) over 116 peaks in 32 cases, lateral -6 dB
                                       width worst 0.02 % (``.zone``) over 32 widths in 18 cases.
                                       The 4 peaks of ``.beyond_focus`` are among them
Delay words (``tb_delay_gen``)         Worst 0.501802/64 sample over 49,165,248 words of 2,000
                                       layouts and 4,009 events. 9,287 words (0.0189 %) round apart
                                       from ``floor(64 tau + 1/2)``, each within 0.001802 unit of a
                                       half-integer. Longest preparation 784 cycles from the
                                       reference and 836 from ``prepare_i``
Held delay words (``.saturate``)       Worst 0.500053 over 143,360 words, 5,120 words with ``D`` at
                                       a limit and 5,123 with the tap index held. 3 words round
                                       apart, each within 0.000053 unit
Steep focal zones (``.steep_zone``)    Foci at 500, 1,000 and 8,000 spu: 13 of 16,256 zone words
                                       and 39 of 153,600 words in all round apart, each within
                                       0.000788 unit, worst 0.500788
Random focal zones                     300 events: 39 of 116,544 zone words and 543 of 2,592,768
(``.steep_random``)                    words in all round apart, each within 0.001008 unit, worst
                                       0.501008. No word beyond the rule in any ratio or slope bin
Throughput (``tb_top_throughput``      No drop or overflow in the ten runs that passed, and
and its variants)                      overflows in the known failures ``.ch64``, ``.ch64_afe9``
                                       and ``.ch64_afe11`` (table below). The DMA FIFO peaked at
                                       30 entries in ``tb_out_dma.dec2`` and 39 in
                                       ``.throughput``, with no drop or overflow
Mutants (``make mutants``)             32 of 37 killed at b1d8f87, no known survivor. m01, m13,
                                       m14 and m27 survived and are waived as equivalent in
                                       ``dv/mutants/waivers.tsv``, and m28 is waived without a
                                       finished proof. Their proofs are listed in Equivalence
                                       proofs, which ``make mutants`` does not run
Proofs (``make formal``)               8 of 8 passed with ``FORMAL_TIMEOUT=300``, in 33 s side by
                                       side at b1d8f87 (Results in Rankinite-BF formal proofs and
                                       coverage)
Time of ``.ci/run``, 8 cores           2,142 s at b1d8f87: lint 25 s, test 2,072 s with elab
                                       (175 s) and mutants (1,497 s) beside it, coverage 9 s,
                                       formal 33 s
Processor time of the test step        10,011 s at 4e755bb: test builds 3,803 s and test runs
                                       6,208 s as the test report prints them. The processor
                                       time of the other steps was not measured
=====================================  ===========================================================

Error power below signal against the float64 model, on each case total, and the samples
compared with the bit-exact prediction. Every differing sample lies within its bound. The
target is 66 dB.

================================================  ============================  =======  =========  =========  ==========
Case                                              Test                          Samples  Differing  Largest    dB
                                                                                                    (LSB)
================================================  ============================  =======  =========  =========  ==========
Focused point                                     ``tb_top_focused.model``        1,077  0          0          71.2
Speckle                                           ``.speckle``                    1,077  10         241        66.7
8 lines                                           ``.mla8``                       8,616  5          76         72.8
Dec-2 point                                       ``.dec2``                       1,601  3          120        73.2
Plane compounding                                 ``.plane``                      3,104  54         420        67.0
Ensemble                                          ``.ensemble``                  16,560  15         69         74.5
16 lines                                          ``.lines``                      3,544  1          457        72.8
Ensemble of 16 lines                              ``.ensemble_lines``             7,104  10         529        72.1
Edge clip                                         ``.edge``                       2,000  0          0          67.7
Dead centre                                       ``.dead``                       1,328  0          0          75.7
Directivity cutoff                                ``.cutoff``                     1,328  0          0          75.4
Convex sector                                     ``.convex``                     2,070  6          20         68.7
Phased sector                                     ``.phased``                     2,898  17         501        72.1
Diverging compounding                             ``.diverging``                  1,776  11         318        73.8
Focal zone                                        ``.zone``                       2,208  5          595        67.0
32-angle compounding                              ``.compound32``                 1,328  70         372        75.3
Ten pulse phases                                  ``.phases``                     1,110  0          0          76.0
Remapped channels, lens delay and sound speed     ``.remap``                        552  1          14         76.9
Saturating compounding                            ``.compound_sat``               1,328  80         1,117      77.4
16 lines of 64 channels                           ``.ch64_lines``                 3,536  0          0          76.2
1 MHz                                             ``.tone1``                        552  0          0          78.0
15 MHz                                            ``.tone15``                       552  0          0          74.9
Reset FIR banks at dec 4 and dec 2                ``.fir_default``                1,104  1          16         74.4
Ten pulse phases after ``afe_valid_i`` gaps       ``.valid_gap``                  1,110  0          0          76.0
16 lines, ``afe_valid_i`` on every other edge     ``.valid_alternate``            3,544  1          457        72.8
Window edge                                       ``.window_edge``                1,077  10         241        66.7
Window cut                                        ``.window_cut``                 1,077  7          241        66.4
Focus beyond the x range                          ``.beyond_x``                   2,208  5          95         71.6
Focus beyond the x and z ranges                   ``.beyond_xz``                  3,424  1          3          73.3
Diverging source beyond the z range               ``.beyond_z``                   2,208  8          308        66.1
TX_REF beyond its range                           ``.beyond_ref``                   552  0          0          77.2
Element beyond the x range                        ``.beyond_element``             2,208  5          205        66.3
Line origin beyond the x range                    ``.beyond_origin``                884  6          852        67.8
Line offset from the focus beyond its bound       ``.beyond_focus``               2,652  11         544        64.9
Plane transmit value at ``r_0`` beyond its bound  ``.beyond_plane``                 400  1          542        69.8
Depth counts of 0 and 4095                        ``.depth_clamp``                2,049  1          108        71.4
Aborted ``none`` event inside a group             ``.group_abort``                  332  1          10         73.1
Aborted last event of a group                     ``.group_abort_last``             332  0          0          73.7
Near-field point in speckle, 3.5 MHz              ``.near_3m5``                     896  1          6          57.8
Near-field point in speckle, 5 MHz                ``.near_5m``                      896  1          4          54.6
RTB, 16 events stepped by one line                ``.rtb_linear``                 6,992  13         116        68.1
RTB on speckle                                    ``.rtb_speckle``                1,411  15         359        68.9
RTB, 16 lines and line weights                    ``.rtb_dec4_16``                2,886  6          15         68.2
RTB at dec 2                                      ``.rtb_dec2``                   2,988  8          160        66.5
RTB on a phased array                             ``.rtb_phased``                 4,230  21         320        74.5
RTB on a convex probe                             ``.rtb_convex``                 3,978  11         1,002      66.1
RTB across image line 255                         ``.rtb_base_wrap``                840  1          8          67.6
RTB at LINE_STEP 0, 8 and 12                      ``.rtb_steps``                  2,688  2          34         70.3
RTB group, ensemble and plane group               ``.rtb_mixed``                  3,008  38         401        72.1
RTB group aborted by a frame-rate error           ``.rtb_abort_rate``               784  0          0          69.0
RTB group aborted by an AFE reset                 ``.rtb_abort_afe``                784  3          26         68.4
RTB group with a skipped entry                    ``.rtb_skip``                     784  1          160        66.5
RTB at dec 2 after ``afe_valid_i`` gaps           ``.rtb_dec2_gap``               2,988  8          160        66.5
RTB mixed frame, ``afe_valid_i`` alternate        ``.rtb_mixed_alternate``        3,008  38         401        72.1
RTB, 16 lines under AXI stalls                    ``.rtb_dec4_16_stall``          2,886  6          15         68.2
Cascade point, primary and secondary              ``tb_top_cascade.point``        3,204  4, 2       11, 11     70.9, 69.1
Secondary frames 4 cycles late                    ``.skew_afe_p4``                3,204  4, 2       11, 11     71.2, 69.2
Secondary frames 4 cycles early                   ``.skew_afe_m4``                3,204  5, 3       8, 8       71.1, 69.2
Cascade plane compounding                         ``.plane``                      5,744  92, 45     610, 591   67.5, 67.4
Cascade steered plane compounding                 ``.steer``                      5,744  120, 57    468, 460   70.3, 69.9
Cascade TX_REF beyond its range                   ``.beyond_ref``                   552  6, 5       93, 93     76.2, 74.5
================================================  ============================  =======  =========  =========  ==========

The rows of the RTB cases come from ``make test`` at d1f04ac, with the RTL of
retrospective transmit beamforming, and not from the run above. Each of these runs ended
with latency 90 on every sample, with the record lines of every firing as the slot valid
bits give them, and with DROP_COUNT, REJECT_COUNT and GROUP_INVALID as the case gives
them. The 12 RTB cases measure 30 axial peaks, worst 0.0001 wavelength, and 10 lateral
widths, worst 0.01 %. The same run passed the plain ``tb_top_focused`` and 39 of its 40
released variants, and ``.beyond_focus`` failed as listed in ``dv/known_failures.txt``.

The samples of a cascade case are those of each chip, and its figures are given for the
primary and the secondary. ``.beyond_focus`` is a known failure at 64.9 dB on the case
total and 55.2 dB on record 1, because the bit-exact prediction of its case already lies
65.1 dB below the float64 reference (55.5 dB on record 1). Its OOW_COUNT of 13,921 and
that of ``.beyond_plane`` (80) equal the model's counts. ``.window_edge`` and
``.window_cut`` end at the model's counts of 420 and 35,188, with 2 marked taps whose
window test changes. The model's budget per case is in Rankinite-BF architecture
(Accuracy budget).

The rows of ``.near_3m5`` and ``.near_5m`` come from ``make test`` at f6cf39c. Both are
known failures at 57.8 and 54.6 dB (worst records 49.6 and 43.2 dB), the figures of the
bit-exact prediction of their cases, because the fixed rounding of the lanes meets an
accumulator peak 48 dB below full scale. Their axial peaks lie within 0.0001 wavelength
of the model's and their lateral widths within 0.01 %.

Throughput runs of ``tb_top_throughput``, each of 2 frames of two events of 2,048 samples,
with AW, W and B stalled on half of their cycles in runs of up to 850 cycles. The backlog
is the largest count of samples between the DMA FIFO write and the write response, in
slots of the event's lines, and the records are those checked by the ring checker against
those planned. Every run that passed ended with OVERFLOW_COUNT at zero and latency 90 on
all 8,192 samples.

=======================  ==============================  ========  =======  ===========  ==========================
Test                     Stream                          FIFO      Backlog  Bursts       Records
                                                         peak      (slots)  outstanding
=======================  ==============================  ========  =======  ===========  ==========================
``tb_top_throughput``    16 lines, dec 4, frames every   42 of 64  55       2            64 of 64
                         10 cycles
``.dec4_afe9``           Frames every 9 cycles           52 of 64  65       2            64 of 64
``.dec4_afe11``          Frames every 11 cycles          36 of 64  49       2            64 of 64
``.drift``               Frames every 9 to 11 cycles     27 of 64  37       2            64 of 64
``.apart``               AW, W and B stalls drawn apart  28 of 64  61       32           64 of 64
``.stall850``            850 stalled and 850 free        14 of 64  29       2            64 of 64
                         cycles in turn
``.latency``             Responses 20 to 200 cycles      42 of 64  68       32           64 of 64
                         after the last beat
``.dec2``                8 lines, dec 2                  45 of 64  104      2            32 of 32
``.dec2_afe9``           8 lines, dec 2, every 9 cycles  38 of 64  88       2            32 of 32
``.dec2_afe11``          8 lines, dec 2, every 11        38 of 64  90       2            32 of 32
                         cycles
``.ch64``                64 channels, 16 lines, dec 2    64 of 64  301      2            0 of 64, OVERFLOW_COUNT 4
``.ch64_afe9``           The same, every 9 cycles        64 of 64  301      2            0 of 64, OVERFLOW_COUNT 4
``.ch64_afe11``          The same, every 11 cycles       64 of 64  226      2            16 of 64, OVERFLOW_COUNT 3
=======================  ==============================  ========  =======  ===========  ==========================

Line and branch coverage per unit, merged over unit and top-level runs by
``make coverage`` in ``.ci/run`` at b1d8f87 with the 94 exclusions of
``dv/coverage/exclusions.txt``, all of which were applied. ``rkb_top`` has no point. 12
line points and 4 branch points were not hit, and ``build/coverage/report.txt`` lists
them. Eight of the line points are the bodies of the constant functions that size the
compressor trees of ``rkb_delay_mult`` and ``rkb_delay_dot2``, which run only during
elaboration. In ``rkb_event_fsm`` no test stops the sequencer in ``SeqSelect`` or
restarts a secondary on a committed frame of length zero. Of the functional cover bins
442 of 491 were hit, and the other 49 are listed as unreachable with their reasons in
``dv/coverage/unreachable_bins.txt``.

==========  ========  ==========
Unit        Lines     Branches
==========  ========  ==========
apod        100 %     99.4 %
buffer      100 %     100 %
common      100 %     100 %
compound    100 %     100 %
control     97.4 %    99.3 %
delay       97.9 %    100 %
demod       100 %     100 %
dma         100 %     100 %
ingress     100 %     100 %
lane        100 %     100 %
summation   100 %     100 %
transmit    100 %     98.9 %
==========  ========  ==========

Known gaps
----------

The cycles in which FRAME_COUNT and DROP_COUNT advance are not stated, so the random
status reads of ``tb_top_errors`` allow either value within 8 cycles of the frame boundary
and of a firing's first DMA FIFO write. The event-in-flight bit is checked in every read,
but only software triggers are used for it, and these leave no read earlier than
``T - 64``. The cycle in which the bit clears after an abort is not stated and is not
checked.

The throughput tests report the backlog between the DMA FIFO write and the write
response, which includes the samples gathered for a burst and the bursts in flight, but
no limit is checked on it. An overflow fails the run. The number of frames
dropped after a core reset is not stated, so entries are only required to resume within
4 frames of it. After an AFE reset the first frame is the one of the fourth frame clock
edge, which ``tb_top_reset`` checks.

The accuracy target is checked on the total of each case. Records and firings below 66 dB
are printed but do not fail a case on their own. The lateral width of ``plane_compound`` and ``ensemble`` is not measured,
because their lines are too coarse or too few across a point, and ``compound32`` and
``ensemble_lines`` measure it instead. The ten pulse phases of ``tb_top_focused.phases``
move the first pulse against a fixed AFE clock phase, not the AFE clock against the core
clock.

The swap of a commit while stopped is accepted on ``irq_o`` in the cycle of the swap or the
next one.
