Design review
=============

Every finding below is stated as a failing case. The table gives the case, its
severity, the fix or the reason for none, and the test that checks it. Findings R1 to R12
and S1 to S5 concern the architecture, R13 to R17 its retrospective transmit
beamforming, and S6 to S10 the cascade protocol. S11 to S20 are
gaps in the specification or the tests. S21 concerns the mixer index on the rotation
table, the delays that may round either way with the bound of each output sample, and
the register copies that feed the delay and apodization slices. S22 and S23 concern the
port stage of the compounding buffer, which registers the slot word, the rounded vector
and the abort and adds one cycle to the latency and the drain. Both lie in the model and
the tests, and the buffer's own schedule has no fault. S24 to S26 concern the event
sequencer's ARM with COMMIT, its depth count and the frame boundary of an aborted firing.
S27 to S33 are faults found at the ports and in the sources of the released design and
in its synthesis: a STOP during the preparation, a commit at a secondary's aborted frame
boundary, the AFE reset read by core logic without a synchronizer, a commit that finds
the secondary armed or in the middle of its frame, an assertion that a short core reset
fires, the delay generator's setup miss, and a commit that finds the secondary with a
refused start of the old frame still to be stepped past.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - R1
     - Latency is counted from the due sample ``d_j``, while a sample's newest live tap
       can be older (a 10 degree plane wave with 16 lines puts line 0's newest tap about
       5 IQ samples behind line 15's at the same depth).
     - high
     - No change of schedule. Tying each sample to its own newest tap would put two
       outputs of one line into one slot near the focus, which the lane capacity does not
       allow, and compounding needs one depth grid. The specification defines the
       dependency as the samples up to ``d_j``.
     - ``tb_top_focused`` and its variants measure the latency on every sample, and the
       variants that load a model case report the newest-tap distance per sample.
   * - R2
     - The FIR delays the envelope by 15.5 frames at dec 4 and 7.5 at dec 2, outside
       1/8 wavelength.
     - high
     - A group-delay register per coefficient bank is added to the tap read index and not
       to the rotation phase.
     - ``tb_iq_demod`` (bank and output timing), ``tb_delay_gen`` (read index),
       ``tb_top_focused`` variants ``model`` (dec 4) and ``dec2`` (point targets against
       the model). The axial peak against the true position is measured on the model
       only (``test_model.py``).
   * - R3
     - The time correction was added instead of subtracted and rounded to whole cycles.
     - high
     - ``tc`` is subtracted and kept exact in 1/320 sample until the final rounding.
     - ``tb_delay_gen`` (tc from -2 to 8), ``tb_event_seq`` (tc at 10 phases of the
       first pulse), ``tb_top_focused`` (tc -2, 2, 4 and 7), and ``tb_top_focused``
       variant ``phases`` (a point target fired at each of the 10 phases, axial peaks
       and error power against the model).
   * - R4
     - The aperture rule ``abs(x_e - x_p) < z / (2 fnum)`` blanks a 45 degree phased line
       beyond 20.4 mm and the outer lines of a convex probe.
     - high
     - The lateral offset is measured across the line and the aperture grows from the
       line's surface point.
     - ``tb_apod_gen`` (phased and convex lines against the float rule).
   * - R5
     - A commit during the last event of a frame left event 0 of the next frame prepared
       from the old bank.
     - high
     - The frame boundary is the end of the last firing's receive window, and event 0 is
       prepared after it.
     - ``tb_event_seq`` (commit in the first, middle and last cycle of the last event,
       and during the geometry load and the preparation of event 0).
   * - R6
     - A commit while stopped never reached a frame boundary, so arm ran an unwritten
       table.
     - high
     - A stopped sequencer is at a boundary and swaps 2 cycles after the write's access
       cycle. Arming with an empty frame is refused and flagged.
     - ``tb_event_seq``, ``tb_top_regs`` (commit then arm from reset, arm with no
       commit).
   * - R7
     - An AFE reset in event 5 of an 11-angle group leaves depths with 11 and 10 angles
       and no flag.
     - high
     - A group-valid flag. A last event that finds it clear drops its records whole,
       counts them and flags status.
     - ``tb_compound_buf`` (abort in the first, a middle and the last event).
   * - R8
     - An AXI error on line 9's data left lines 0 to 9 neither delivered nor counted and
       made sequence numbers jump.
     - high
     - Drop the erroring event and every later one, roll allocation and sequence back,
       count all, stop until rearm.
     - ``tb_out_dma`` (error on the first data burst, a mid-event burst and the last
       header).
   * - R9
     - In a cascade the secondary's frame can enter up to 2 cycles after the primary's,
       so the latency from the later frame varies.
     - medium
     - Frame markers on the cascade port, and the launch follows the later frame (see S5).
     - ``tb_top_cascade`` (latency from the later frame on every sample of both chips,
       AFE clocks up to one core cycle apart) and variants ``early``,
       ``skew_model_limit``, ``skew_afe_p4`` and ``skew_afe_m4``.
   * - R10
     - A focused line 0.525 mm off the focus sees ``d_tx`` jump by 1.05 mm between two
       output samples at the focal depth.
     - high
     - A focal zone per line, between the ranges at which the line crosses the lines
       through the focus and the two aperture ends, with ``d_tx`` linear in range across
       it.
     - ``tb_delay_gen`` (line at 0.525 mm, delay step at most one sample per output).
   * - R11
     - A 64 x 768-bit FIFO read once per cycle drains at most 0.5 beat per cycle, about
       0.25 in stall runs, against 0.22 needed at 9-cycle frames.
     - medium
     - A ping-pong transpose buffer of 8 entries lets the AXI side send a beat every
       cycle.
     - ``tb_out_dma`` variant ``throughput`` (16 lines, 36-cycle slots, clustered stalls
       up to 850 cycles), ``tb_top_throughput`` (16 lines at dec 4 through rkb_top,
       half-time stalls in runs up to 850 cycles, AFE frames every 9, 10 and 11 cycles
       and drifting).
   * - R12
     - An AFE reset in an ensemble firing before its first slot rolled back the previous
       event's valid records.
     - medium
     - Allocations carry event and firing tags. An abort rolls back only its own, and an
       aborted firing allocates nothing.
     - ``tb_out_dma`` (abort before the first slot while the previous event drains).
   * - R13
     - A frame holds an RTB group of 8 lines with LINE_WEIGHT entries 0 and 7 at 0.3,
       then an 11-angle plane group and a 4-line ensemble. A weight table applied to every
       event scaled lines 0 to 7 of every plane angle and ensemble firing, and firmware
       cannot reload the table between back-to-back events.
     - high
     - CTRL bit 29 (rtb) per event. Only events with the bit set use LINE_WEIGHT, every
       other event uses its gain unchanged (Rankinite-BF interface specification,
       Retrospective transmit beamforming).
     - ``top_focused.rtb_mixed`` (an RTB group with non-unity weights, a plane group
       and an ensemble interleaved in the RTB group, every record against the model),
       ``tb_apod_gen`` (weighted and unweighted firings in turn).
   * - R14
     - Release 1.0 firmware writes the angle tag sign-extended into word 15, which turns
       the negative-angle events of a plane group into LINE_BASE 255 and LINE_STEP 31,
       80 single-angle records per frame and the last event's 16 lines dropped with
       GROUP_INVALID.
     - medium
     - LINE_BASE and LINE_STEP are taken as zero unless the event's rtb bit is set.
     - ``top_focused.rtb_mixed`` (plane angle tags written sign-extended, records equal
       to those of release 1.0), ``tb_event_seq`` (fields zeroed in ``event_o`` and in
       the slot words).
   * - R15
     - A secondary refuses the start of RTB event ``k``. It aborts nothing of its own, so
       its slot bits stay set, slots of lines 16 older still carry bits, and later events
       add onto stale sums that are written as valid. A skipped entry does the same on one
       chip.
     - medium
     - A slot bit is cleared when its line is output with role last, and a start refused
       by a secondary clears every bit as an abort does. A skipped entry is not an abort,
       and the cleared bits make any line that it leaves unwritten drop.
     - ``top_cascade.rtb_refused`` (refused start in mid-group, records and drop counts of
       both chips), ``top_focused.rtb_skip``, the ``slot_valid`` proof and
       ``tb_slot_valid``.
   * - R16
     - LINE_STEP 12 with 8 lines in a first or accumulate event: a record rule of lines 0
       to ``S - 1`` made 12 allocations for 8 formed lines, and 4 unformed records took
       sequence numbers and ring space.
     - low
     - ``R = min(S, M)`` for an event whose group has later events, ``R = M`` otherwise.
     - ``top_focused.rtb_steps`` (LINE_STEP 0 with rtb set, equal to the line count and
       above it), ``tb_compound_buf`` and ``tb_out_dma``.
   * - R17
     - Rotating the sum before the add and the output after it adds a stage to every
       mode and moves the released 90-cycle latency and the compounding drain offset that
       trigger acceptance uses.
     - low
     - The early read word is rotated into line order before the add, the add and the
       output stay in line order, and only the write-back word is rotated into slot order,
       one cycle later, which no read sees.
     - Latency measured on every sample of every RTB case and of every released case
       (90 cycles), ``tb_compound_buf`` (write-back cycle and port conflict assertion).
   * - S1
     - A pause of the AFE clock without an AFE reset went undetected: later echoes sat
       about 10.5 IQ samples early, and a clock that stopped for good left the receive
       window open forever.
     - high
     - While a receive window is open, 12 cycles without a frame entry is a frame-rate
       error that aborts the firing. An event triggered while the AFE side is in reset
       aborts the same way.
     - ``tb_event_seq`` (12-cycle gap), ``tb_top_reset`` (clock pause and trigger during
       AFE reset).
   * - S2
     - A cascade error in an accumulating event left the group valid, so the last event
       wrote a partial sum of angles as good records.
     - high
     - A cascade error aborts the firing, and any abort in a group clears group-valid,
       including in its first and last events.
     - ``tb_compound_buf`` (abort in any event of a group) and ``tb_top_cascade``
       variant ``missing_sum`` (a partner sum missing at depth 700 of the fifth of eleven
       accumulating events).
   * - S3
     - Two cascaded chips that judge trigger readiness separately can run different
       events and add sums of different angles without an error.
     - high
     - The primary alone accepts triggers and commits and starts the secondary through
       the cascade port. Partner sums carry line, depth, event, firing and frame tag, and
       a mismatch is a cascade error.
     - ``tb_event_seq`` variant ``cascade`` (refused and resynchronized starts),
       ``tb_summation`` (tag mismatches), ``tb_top_cascade`` variant ``trigger_finish``.
   * - S4
     - Cascaded chips whose frames cross one cycle apart can pick different frames as
       sample 0, so every slot misses the skew limit.
     - high
     - The secondary takes as sample 0 its frame that pairs with the primary's sample-0
       frame (entries within 4 cycles), which the primary marks on the cascade port
       (see S6 for why the start message cannot carry it).
     - ``tb_event_seq`` variant ``cascade`` (70 paired firings over 10 frame phases and
       skews of 0, 1, -1, 2, -2, 4 and -4 cycles), ``tb_top_cascade`` (triggers at ten or more frame phases).
   * - S5
     - The cascade launch rule waited for a marker that had not arrived yet and did not
       keep the latency fixed.
     - high
     - Every role launches 3 cycles after the later of the two chips' frames, and the
       buffer writes of that sample wait for the launch.
     - ``tb_top_cascade`` variants ``skew_model_limit`` (4 cycles each way, accepted,
       latency ``FrameToFifoLatency`` from the later frame) and ``skew_model_beyond``
       (5, 8 and 9 cycles each way, cascade error). Single-role latency is measured by
       ``tb_top_focused``.
   * - S6
     - The start message was to carry the frame tag of the primary's sample 0, which is
       known only after the first pulse, so the secondary's first pulse fell at least 64
       cycles after the primary's, with up to 10 cycles of jitter, and its elements fired
       out of the 256-element focus.
     - high
     - The primary sends the start message, with event and firing only, 65 cycles before
       its first pulse whatever its trigger source, and the secondary pulses 65 cycles
       after the message, in the same cycle. Sample 0 is agreed through the frame markers
       (S4).
     - ``tb_top_cascade`` (first pulses of both chips equal on every firing, triggers at
       ten or more phases of the frame clock).
   * - S7
     - Frame tags were each chip's own frame count, so after a reset of one chip every
       partner sum failed the tag check until both chips were reset on the same frame.
     - high
     - The frame tag is the frame index since sample 0 of the firing, so no count has to
       agree across resets.
     - ``tb_top_cascade`` variant ``partner_reset``.
   * - S8
     - A commit at the primary's frame boundary reached the secondary two cycles after the
       boundary, when it had already begun to prepare event 0 from its old bank, giving a
       frame in which the two chips ran different tables without an error.
     - high
     - The primary sends the commit message in the cycle after its swap. The secondary
       swaps only on the message, and in both cascade roles event 0 is prepared 4 cycles
       after the boundary. A commit written to a secondary is ignored and counted.
     - ``tb_top_cascade`` variant ``commit_boundary`` (commit in the cycles around the
       boundary of a frame's last event, tables that differ).
   * - S9
     - An abort on one chip only (a frame-rate error, or a start message that found the
       secondary still preparing) left the two chips one firing apart, and the primary
       then added sums of another angle with matching tags.
     - high
     - Every abort sends an abort message that aborts the partner's firing. A start
       message that finds the secondary not ready or prepared for another firing is a
       cascade error, and the secondary resynchronizes to the firing after the named one.
       Partner sums are checked for event and firing as well as line, depth and tag.
       An abort message that meets a start or another abort message on the marker port
       waits in its own register for the next free cycle.
     - ``tb_top_cascade`` variants ``trigger_finish`` and ``partner_reset``, and the
       ``tb_event_seq`` variant ``cascade`` (a start meeting the primary's own abort, a
       refused start meeting the secondary's own abort).
   * - S10
     - Each chip picked its own sample 0, so frames straddling the first pulse paired
       frames one period apart and aborted about 12 % of firings, and a drift of one
       AFE clock against the other within the skew window went unnoticed.
     - high
     - Sample 0 is agreed across the chips (S4). Both AFE clocks must come from one
       reference. The residual drift inside the skew check is stated as a limit of the
       specification (see S11 for the limit itself).
     - ``tb_top_cascade`` (AFE clocks up to one core cycle apart, triggers at ten or more
       frame phases) and variants ``skew_model_limit`` and ``skew_model_beyond``.
   * - S11
     - The frame-skew check allowed 8 cycles, more than half of the shortest frame
       period of 9 cycles, so a partner frame 5 cycles late was also 4 cycles early for
       the next frame and sample 0 could pair with either. The limit was exercised only
       through the partner model on the primary.
     - high
     - ``CascadeSkewLimit`` is 4 cycles. A partner marker more than 4 cycles late is a
       cascade error and one more than 4 cycles early is ignored. The limit is checked
       on two real chips as well as with the partner model.
     - ``tb_top_cascade`` variants ``skew_afe_p4`` and ``skew_afe_m4`` (two chips at
       4 cycles), ``skew_afe_p5``, ``skew_afe_m5`` and ``skew_afe_recover`` (two chips
       beyond and back), ``skew_model_limit`` and ``skew_model_beyond``.
   * - S12
     - The partner model returned the primary's own sums in the same cycle, so the
       partner-sum window of plus and minus 8 cycles was never reached at the top level.
     - medium
     - The model delays the sums, or replays the sums of an identical reference firing
       ahead of the primary's own.
     - ``tb_top_cascade`` variants ``sum_model_limit`` (4 and 8 cycles each way,
       accepted) and ``sum_model_beyond`` (9 cycles each way, cascade error).
   * - S13
     - The cascade variants checked the records, latency and counters of the primary
       only, so a secondary that missed an abort message or wrote a partial record went
       unseen.
     - medium
     - Both chips are checked alike in every variant: first pulses, latency from the
       later frame, ring records, counters, INT_STATUS and STATUS.
     - Every ``tb_top_cascade`` variant.
   * - S14
     - The cascade testbench compiled to one coroutine of about 10 MB, which gcc took
       most of an hour to build, so the cascade variants could not run in CI.
     - medium
     - One C++ model of the chip wrapper shared by both chips, register accesses and
       firings queued to one job process, and one process per run plan.
     - No test checks the build time. The build of ``tb_top_cascade`` is timed by
       ``make test`` (Rankinite-BF top-level verification, Cascade testbench).
   * - S15
     - ``d_0`` of a cascaded event was placed for the smallest single-chip ``tc`` of -2,
       while a secondary whose frames enter 4 cycles before the primary's measures
       ``tc`` down to -6, so its newest live tap could lie after ``d_j``.
     - high
     - Firmware places ``d_0`` of a cascaded event for ``tc`` = -6 and puts the same
       ``d_0`` on both chips. The secondary's ``tc`` lies between -6 and 12.
     - ``tb_top_cascade`` variants ``skew_afe_m4`` (``cascade_point_early``, secondary
       ``tc`` from -6 to 3) and ``skew_afe_p4`` (``cascade_point_late``, 2 to 11), with
       the newest-tap distance and OOW_COUNT on both chips.
   * - S16
     - TX_REF was unsigned, so a steered plane wave over the 256-element probe, whose
       reference distance is negative (-6.64 mm at 10 degrees), could not be fired
       from one reference on both chips.
     - high
     - TX_REF is a signed 32-bit distance.
     - ``tb_top_cascade`` variant ``steer`` (plane waves at -10 to 10 degrees on two
       chips, first pulses and records against the model).
   * - S17
     - The float64 reference mixed and rotated with the design's 1024-entry
       trigonometric table, so the accuracy figure left out the table's own phase and
       amplitude error.
     - high
     - The float64 reference uses exact trigonometry, and the bit-exact prediction keeps
       the tables for diagnosis. The lane rotation and the mixer share one table of
       4096 steps with a 12-bit index. With it every case inside the geometry range reaches
       the 66 dB target on its total (Rankinite-BF architecture, Accuracy budget).
     - ``tb_top_focused`` and its model variants (``model``, ``speckle``, ``plane``,
       ``edge``, ``convex``, ``ensemble``, ``lines`` and others).
   * - S18
     - The AXI memory model answered every burst as soon as it was complete, apart from
       the stalls on B, so a slave with slow write responses that holds the DMA at its
       limit of 8 bursts outstanding was never modelled.
     - high
     - The memory model takes a write-response latency. Responses 20 to 200 cycles after
       the last beat, on top of the half-time stalls, overflow the DMA FIFO at 8 bursts
       outstanding, so the writer allows 32 outstanding bursts and holds 64.
     - ``tb_top_throughput.latency``, which reached 32 bursts outstanding and a DMA FIFO
       peak of 42 of 64 entries (``make test TESTS=top_throughput.latency`` at d151c7a).
   * - S19
     - Random stalls on half of the cycles seldom give the worst case of the
       requirement, a slave stalled for a whole 2 us burst and then free for as long.
     - medium
     - The memory model takes a periodic stall pattern.
     - ``tb_top_throughput.stall850`` (850 cycles stalled, 850 free).
   * - S20
     - RING_BASE_LO, RING_BASE_HI and RING_SIZE took writes after STOP while the DMA
       was still draining, which moves the ring under records in flight.
     - high
     - The ring registers take writes only while the sequencer is stopped and the DMA
       has drained (STATUS.DMA busy clear). A refused write answers PSLVERR and changes
       nothing.
     - ``tb_top_errors.ring_lock``.
   * - S21
     - A live tap on the edge of the window whose ``64 tau`` lies within 2^-7 of a
       half-integer may take the other ``D``, which moves its tap set across the edge,
       and the model's bound of the sample leaves this out. In ``focused_speckle`` with
       ``d_0`` placed at 81 instead of 83, channels 0 and 127 of line 0 at depth 832
       (``d_j`` = 913) have ``64 tau`` = 58167.496, ``D`` = 58167 and ``i + 3`` = 913. A
       ``D`` of 58168 gives ``i + 3`` = 914, so the hardware may zero the tap and count it
       in OOW_COUNT. Channel 0 alone then moves the sample by about 47 LSB in I and 27 in Q,
       while the bound is 3 and 5 LSB, because the model recomputes the other rounding
       with the same weight. The reverse case is missed too. With ``d_0`` at 67, channel 32
       of line 0 at depth 720 (``64 tau`` = 50103.502) is out of the window with ``D`` and
       in it with ``D - 1``, which moves Q by about 1,190 LSB against a bound of 77. The
       model does not mark that tap, because its applied weight is zero. In both cases a
       design that meets the specification fails the bit-exact check, and OOW_COUNT can
       differ from the model's count.
     - medium
     - The model marks every tap whose weight before the window test is non-zero, and it
       computes the other rounding's lane output with that tap set's own window test
       (zero where it is out of the window). A check of OOW_COUNT accepts the model's
       count plus or minus the number of marked taps whose window test changes, which
       the model writes with the case. Firmware placement (``D + 1`` at the smallest
       ``tc``) keeps the newest edge clear, so only cases that place ``d_0`` themselves
       reach this.
     - ``tb_top_focused`` variants ``window_edge`` (``d_0`` at 81, channels 0 and 127 of
       depth 832 on the edge, 420 live taps out of the window) and ``window_cut``
       (``d_0`` at 67, channels 32 and 95 of depth 720 just outside, 35,188 out), each
       with the bound per sample and OOW_COUNT within the model's count plus or minus 2.
       The design takes the model's rounding on all four edge taps. ``test_model.py``
       rounds the marked taps of ``focused_point`` with ``d_0`` 11 below the rule the
       other way and checks the bound and the count.
   * - S22
     - The compounding buffer's port stage moves the specified ``FrameToFifoLatency``
       to 90 and ``CompoundOutOffset`` to 86, but the reference model keeps 89 and 85,
       and the committed model cases carry latency 89 in word 7 of ``meta.hex``.
       ``tb_top_focused.model`` reads 89 from ``focused_point`` and compares it with
       ``FrameToFifoLatency`` = 3 + 86 + 1 = 90, so it reports that the case expects
       latency 89 and fails, as does every variant of ``tb_top_focused`` and
       ``tb_top_cascade`` that loads a model case. ``tb_event_seq`` keeps a drain of 85
       cycles. It triggers in cycle ``last + 85`` after a last launch in cycle ``last``
       and requires the firing in ``last + 86``, but with the drain at ``last + 86`` that
       trigger comes one cycle before the drain and must be ignored and counted. Its
       cascade case aborts the primary in what it takes as the last drain cycle,
       ``last + 85``, so it does not test an abort in the last drain cycle.
     - high
     - The reference model takes 90 and 86, the single-chip and cascade cases are
       generated from it (the trigger schedule follows the drain), ``tb_event_seq`` takes
       a drain of 86 cycles, and Rankinite-BF top-level verification, the reference model
       description (meta word 7) and the README give latency 90 and a drain of 86.
     - The variants of ``tb_top_focused`` and ``tb_top_cascade`` that load a model case
       (word 7 of each case, 90, against the testbench's latency), ``tb_event_seq``
       (triggers one cycle before and in the drain cycle, abort in the last drain cycle,
       with a drain of 86).
   * - S23
     - The top-level checks of latency and drain take ``FrameToFifoLatency`` and
       ``CompoundOutOffset`` from ``rkb_pkg``, so they follow the design and not the
       specification. A design whose ``rkb_pkg`` gives ``CompoundOutOffset`` = 86 while
       the specification still gives 85 writes the DMA FIFO 90 cycles after the frame
       entry, and ``rkb_dv_latency_mon`` expects 90. ``tb_top_throughput``,
       ``tb_top_modes``, ``tb_top_errors``, ``tb_top_reset`` and ``tb_top_regs`` load no
       model case and pass it. The EVENT_DONE window of ``tb_top_modes.controls``, the
       in-flight window of ``tb_top_errors`` and the drain cycle of
       ``tb_top_cascade.trigger_finish`` move with ``rkb_pkg`` in the same way. Only the
       word 7 check of the model cases compares the latency with a figure from outside
       the design, and no top-level test does so for the drain.
     - medium
     - ``rkb_dv_pkg`` gives the specification's ``FrameToFifoLatency`` and
       ``CompoundOutOffset`` itself, as it does the trigger-to-pulse counts, and the
       latency monitor and the top-level tests take them from there. The PRF timer's 64
       cycles, which ``rkb_dv_pkg`` also takes from ``rkb_pkg`` (``TrigToFirstPulse``),
       are typed in the same way.
     - ``rkb_dv_pkg`` types ``FrameToFifoCycles`` (90), ``FiringDrainCycles`` (86),
       the launch offset, the crossing and the PRF timer lead. ``rkb_dv_latency_mon``
       (every top-level test), the EVENT_DONE window of ``tb_top_modes.controls``, the
       in-flight window of ``tb_top_errors`` and the drain cycle of
       ``tb_top_cascade.trigger_finish`` take them from there.
   * - S24
     - Straight after reset the active frame is empty. FRAME_LEN is 2 and CMD is written
       with ARM and COMMIT together. The commit swaps 2 cycles after the write and
       FRAME_LEN_ACTIVE reads 2, but the ARM was decided on the empty frame, so the
       sequencer stays stopped with ARM_REFUSED set. Over a non-empty active frame the
       same write starts on the committed table, so the outcome depended on the old frame.
     - medium
     - An ARM written with COMMIT is decided on FRAME_LEN, the length that the commit
       makes active (Rankinite-BF interface specification, Arm and stop).
     - ``tb_top_modes`` and its variants ``.commit_boundary`` and ``.commit_late`` (ARM
       with COMMIT from an empty active frame must start with ARM_REFUSED clear).
   * - S25
     - An event with an EV_TIMING depth count of 0 or above 2048 opened a receive window
       of 1 or 2048 samples, because the receive timeline held the count, while the delay
       and apodization generators and the DMA took the count as written.
     - medium
     - The event sequencer holds the count once, in ``event_o``, so every unit reads the
       same count (Rankinite-BF interface specification, Event entry).
     - ``tb_event_seq`` (depth counts 0, 1, 2048, 2049 and 4095 at ``event_o``, the slots
       and the receive window), ``top_focused.depth_clamp``.
   * - S26
     - A COMMIT is written in the last firing of a frame, which a frame-rate error then
       aborts. The specification said that an abort ends the receive window at once but
       gave no cycle, so a COMMIT written one cycle after the error could be read as
       too late for that frame boundary, while the design swaps at it.
     - low
     - The specification gives the cycle: an abort stops the firing's slots at once and
       ends its window in the next cycle, as a normal window end is registered, and that
       cycle is the frame boundary of a last firing (Rankinite-BF interface
       specification, Resets and errors).
     - ``top_modes.commit_abort`` (COMMIT_DONE on ``irq_o`` one or two cycles after the
       frame-rate error, the next frame on the new table).
   * - S27
     - CMD.STOP 450 cycles after CMD.ARM, while event 0 is prepared, and ARM once the
       sequencer reads stopped. The sequencer abandoned the preparation, and the second
       ARM restarted the delay preparation while operations of the first were still in
       the shared divider, root and ALU pipelines. Their retire pulses underflowed its
       count, the preparation never finished and every later trigger was missed.
     - high
     - A STOP during a preparation lets it finish, and the sequencer is stopped once it
       is done and the firing in flight, if any, has drained (Rankinite-BF interface
       specification, Arm and stop). Every preparing unit asserts that a prepare or load
       start never finds an operation of its own in flight.
     - ``top_modes.stop_prepare`` (STOP at 50 to 1,300 cycles after ARM, then ARM and
       ten software triggers), ``tb_event_seq`` (``stop_in_preparation``).
   * - S28
     - A secondary's AFE reset ends the last firing of a frame while a commit is pending
       on the primary. The secondary reaches its boundary first and fetched event 0 four
       cycles later, while the primary, which learns of the abort from the abort message,
       sent the commit message a round trip later. The swap landed in the middle of the
       secondary's fetch, and the first firing of the new frame was lost on both chips.
     - high
     - A secondary whose last firing is aborted counts its 4 settle cycles from the
       later of its boundary and the primary's abort message for that firing, with a
       bound of 8 cycles, and a running secondary swaps only at its boundary or while it
       waits to prepare event 0 (Rankinite-BF interface specification, Cascade, Commit).
     - ``top_cascade.commit_afe_abort``, ``.commit_marker_abort``,
       ``.commit_message_late``, ``.commit_message_early``, ``.commit_sum_abort``,
       ``tb_event_seq.cascade`` (``run_cascade_abort_commit``).
   * - S29
     - The AFE reset is asserted during a receive window at an arbitrary time against
       ``clk_i``. The peer reset of the ingress FIFO, cleared asynchronously, fed the
       receive timeline's abort, the AFE error counter and the ingress's gap and pattern
       state as data, and the FIFO's read side, cleared by the same reset, dropped its
       valid flag between core edges into the entry flag. Flops capturing it in one edge
       could disagree or go metastable, for example marking a firing aborted without
       rolling back its records.
     - high
     - The peer reset reaches core logic only through a two-stage synchronizer on
       ``clk_i``. The FIFO's read side is reset by the core reset alone and flushed
       synchronously by the synchronized level, and the write pointer keeps its gray
       value through an AFE reset alone, so a cut-off write changes at most one bit.
     - ``top_reset.afe_off_edge`` (AFE reset asserted between core edges, with the
       testbench edge check bound into every run), ``async_fifo``, the ``async_fifo``
       proof.
   * - S30
     - Both chips are stopped on frame A of 4 events with frame B of 2 events in their
       shadow banks. The secondary is armed and ready on event 0 of frame A, and the
       primary gets ARM and COMMIT in one write. The secondary held the commit message
       until a boundary of frame A, which its resynchronization against the primary's
       starts of frame B never reached. The primary ran frame B and the secondary frame
       A, 8 of 12 firings aborted on both chips with cascade errors, and the chips never
       came back to one frame. The same hold hit a secondary that kept running in frame A
       after the primary alone was stopped there and started with ARM and COMMIT. Its
       refusals of the starts of events 0 and 1 of B stepped it to events 1 and 2 of A,
       never to the boundary of A.
     - high
     - A secondary that has fired nothing since its ARM, its boundary or the last start
       that it refused takes the message in the cycle after it is on ``casc_mark_i`` when
       its event is prepared, or at the end of the fetch or preparation in flight, and
       then prepares event 0 again from the new bank. A secondary that has fired part of
       its frame takes it by the same rule from the cycle in which it refuses a start of
       the committed frame, and steps past the named firing in the new frame. Otherwise it holds the message
       to its boundary (Rankinite-BF interface specification, Cascade, Commit). A step
       still owed for a start refused before the message is made in the old frame first
       (S33).
     - ``tb_event_seq.cascade`` (``unfired_ready``, ``unfired_preparing``,
       ``unfired_fetching``, ``unfired_loading``, ``unfired_refused``, ``fired_held``,
       ``midframe_ready``, ``midframe_preparing``, ``midframe_message_late``),
       ``top_cascade.commit_armed``, ``top_cascade.commit_restart``.
   * - S31
     - The core reset ``rst_ni``, which has no minimum width, is asserted for 3 to 8 core
       cycles with no rising ``afe_clk_i`` edge inside. ``FifoNeverFull`` of
       ``rkb_afe_ingress`` was disabled by the AFE and core reset inputs, while the write
       side of the ingress FIFO leaves a core reset through its own synchronizer on
       ``afe_clk_i``. At the first ``afe_clk_i`` edge after the reset ``wready_o`` was low
       and its value at the edge before the reset high, and the assertion fired. A core
       reset shorter than one core cycle is seen at two ``clk_i`` edges only, and
       ``FrameValidDelay``, which compared ``frame_valid_o`` with the entry three cycles
       before, looked back across the reset to an entry that the reset had cleared.
     - low
     - An assertion, no data fault. ``rkb_async_fifo`` gives the write side's run state on
       ``wrun_o``, and ``FifoNeverFull`` is disabled by it. ``FrameValidDelay`` is checked
       forward from the entry, which a core reset inside the delay cancels, and
       ``FrameValidFromEntry`` checks the converse. The FIFO and ingress logic is
       unchanged.
     - ``top_reset.short_core``, ``.short_both``, ``top_cascade.short_reset``,
       ``async_fifo`` (a read-side reset between two write clock edges one entry short of
       full, and ``wready_o`` held with no write), ``ingress_crossing`` (core resets of 3
       to 8 cycles between two frame edges, alone and with the AFE reset, and core resets
       shorter than a core cycle), the ``async_fifo`` proof (``FormalFifoNoRunInReset``,
       ``FormalFifoReadyHeld``).
   * - S32
     - ``make synth DESIGN_NAME=rkb_delay_gen`` missed setup at WC by 259.1 ps on 2,251
       endpoints of the generator's own logic. The worst path ran 56 cells deep from a
       multiplier output of the dot product through its three-operand sum to
       ``result_o``. Others ended in the multiplier's final add, the sum of the front's
       squares, the divider's numerator and magnitude, the offsets to the focus and the
       parameter shadow set.
     - high
     - A release criterion. The long adds are split over stages, each registering the
       carry of the part below, or given a cycle of their own. The multiply-add reduces
       both products and its addend in one compressor tree and adds 22, 33 and 33 bits in
       three stages, the multiplier reduces its partial products in carry-save form and
       splits its final add, and the divider forms the numerator's magnitude and rounding
       bias in one split add. The preparation writes the offsets to the focus a cycle after
       the origins and registers the end cross product magnitudes and the final values once
       more. The parameters, the front, the reference sweep and the zone split their long
       sums over two stages. Every result is unchanged. The front writes its banks one
       stage later and the reference sweep ends one cycle later.
     - ``make synth`` of ``rkb_delay_gen`` and ``rkb_top`` (setup at WC), and the
       unchanged results of ``make test`` ``delay_gen`` and ``top_focused``.
   * - S33
     - A commit message finds a secondary with a resynchronization pending from a start
       of the old frame, which it then made in the new frame. Armed again during frame A
       (three events) with a commit of frame B (five events) pending on the primary, the
       secondary refused the start of A's last event in its geometry load, stepped past
       event 2 of B after the swap, refused the start of event 0 of B, which was lost on
       both chips, and never passed the boundary of A (FRAME_COUNT 0 against the
       primary's 1).
       Where the refused start named event 1 of A and the primary was then stopped and
       started with ARM and COMMIT, the secondary stepped past event 1 of B and refused
       the start of event 0 of B in the same way.
     - high
     - A resynchronization pending when the message arrives is made first in the old
       bank (old-frame step), and the secondary does not swap before the step ends. When
       the named firing is the last of the old frame, the step ends at that frame's
       boundary, which advances FRAME_COUNT and sets FRAME_DONE, and the secondary swaps
       there. Otherwise it ends at the next firing of the old frame, where the secondary
       swaps without preparing that firing. A step past an earlier refused start that is
       running when the message arrives ends first. Either way it then prepares event 0 of the
       committed frame, which the primary's next start names (Rankinite-BF interface
       specification, Cascade, Commit). ``rkb_event_fsm`` asserts that no swap is made
       while the step is owed or in progress.
     - ``top_cascade.commit_resync_last``, ``.commit_resync_last2``,
       ``.commit_resync_last3``, ``.commit_resync_mid``, ``tb_event_seq.cascade``
       (``old_step_loading_last``, ``old_step_loading``, ``old_step_preparing_last``,
       ``old_step_preparing``, ``old_step_skipped_last``, ``old_step_skipped_between``,
       ``old_step_repeated``, ``old_step_refused_new``, ``old_step_stopped``,
       ``old_step_in_progress``, ``old_step_done``, ``old_step_behind_step``).
