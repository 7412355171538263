Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case. The table
keeps the failing case, its severity, the fix or the reason for none, and the test or run
that covers it. A second review of the plan added cases S1 to S5.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Latency is counted from the due sample ``d_j``, while a sample's newest live tap
       can be older (a 10 degree plane wave with 16 lines puts line 0's newest tap about
       5 IQ samples behind line 15's at the same depth).
     - high
     - No change of schedule. Tying each sample to its own newest tap would put two
       outputs of one line into one slot near the focus, which the lane capacity does not
       allow, and compounding needs one depth grid. The specification defines the
       dependency as the samples up to ``d_j``.
     - ``tb_top_focused`` measures the latency on every sample and reports the
       newest-tap distance per sample.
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
       first pulse), ``tb_top_focused`` (tc -2, 2, 4 and 7). A point target at each of
       the 10 phases is not run yet.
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
     - A stopped sequencer is at a boundary and swaps 2 cycles after the write. Arming
       with an empty frame is refused and flagged.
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
     - Not built yet. The cascade roles are listed in the known issues.
   * - R10
     - A focused line 0.525 mm off the focus sees ``d_tx`` jump by 1.05 mm between two
       output samples at the focal depth.
     - high
     - A focal zone per line, where the ray from the focus through the point misses the
       transmit aperture, with ``d_tx`` linear in range across it.
     - ``tb_delay_gen`` (line at 0.525 mm, delay step at most one sample per output).
   * - R11
     - A 64 x 768-bit FIFO read once per cycle drains at most 0.5 beat per cycle, about
       0.25 in stall runs, against 0.22 needed at 9-cycle frames.
     - medium
     - A ping-pong transpose buffer of 8 entries lets the AXI side send a beat every
       cycle.
     - ``tb_out_dma`` variant ``throughput`` (16 lines, 36-cycle slots, clustered stalls
       up to 850 cycles). No top-level run has 16 lines under stalls yet.
   * - R12
     - An AFE reset in an ensemble firing before its first slot rolled back the previous
       event's valid records.
     - medium
     - Allocations carry event and firing tags. An abort rolls back only its own, and an
       aborted firing allocates nothing.
     - ``tb_out_dma`` (abort before the first slot while the previous event drains).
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
     - ``tb_compound_buf`` (abort in any event of a group). The cascade case itself is
       not built yet.
   * - S3
     - Two cascaded chips that judge trigger readiness separately can run different
       events and add sums of different angles without an error.
     - high
     - The primary alone accepts triggers and commits and starts the secondary through
       the cascade port. Partner sums carry line, depth, event, firing and frame tag, and
       a mismatch is a cascade error.
     - Not built yet.
   * - S4
     - Cascaded chips whose frames cross one cycle apart can pick different frames as
       sample 0, so every slot misses the skew limit.
     - high
     - The primary names the frame tag of sample 0 in its start message, and both chips
       use it.
     - Not built yet.
   * - S5
     - The cascade launch rule waited for a marker that had not arrived yet and did not
       keep the latency fixed.
     - high
     - Every role launches 3 cycles after the later of the two chips' frames, and the
       buffer writes of that sample wait for the launch.
     - Not built yet. Single-role latency is measured by ``tb_top_focused``.
