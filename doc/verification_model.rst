Rankinite-BF reference model
============================

The reference model is a transaction-level description of the receive and transmit
rules of the Interface specification, written in Python with NumPy and SciPy. It takes
the APB writes of a case and the raw AFE frames, and it produces every line record that
the block must write. Two versions of each record are produced from the same geometry,
programmed tables and index rules. The float64 reference is a delay-and-sum beamformer
that carries the datapath arithmetic without rounding or saturation and uses exact
trigonometry for the mixer and the rotation, and the accuracy figures are measured
against it. The bit-exact prediction follows every integer rule of the specification,
including its trigonometric table. The testbench compares every output sample with it,
within a bound for the delays that the specification lets round either way. A
pulse-echo simulator of its own makes the channel data, and a generator writes the cases
that the top-level testbench replays.

The model is written from the specification alone. It reads no RTL, and it decodes
every physical quantity from the register words that it writes, so the words in a case
are exactly what was modelled.

Files
-----

=================================  =========================================================
File                               Contents
=================================  =========================================================
``dv/model/rkb_model.py``          Tables, register encoding, decoding of the programmed
                                   state, geometry and index rules, demodulator,
                                   interpolation, rotation, weighting, summation,
                                   compounding and line records
``dv/model/pulse_echo.py``         Pulse-echo simulator, phantoms, 14-bit quantization
``dv/model/gen_cases.py``          Case definitions, firmware placement, trigger schedule
                                   and the case files
``dv/model/gen_cascade_cases.py``  Cascade case definitions and their case files
``dv/model/trace_taps.py``         Comparison of a testbench tap dump with the model's
                                   words of the same taps (see Bit-exact results in the
                                   top-level verification document)
``dv/model/test_model.py``         Self-checks, prints ``TEST PASSED``
``dv/tests/cases/<case>/``         Generated case files
=================================  =========================================================

The single-chip cases are regenerated with ``python3 dv/model/gen_cases.py [case ...]``,
``make cases`` regenerates them and the cascade cases, and the model is checked with
``python3 dv/model/test_model.py``, which ``make test TESTS=model`` runs as well.

Programmed state
----------------

The model keeps the list of APB writes and decodes the register image that they leave
behind. Registers and table words that are never written take their reset values. A FIR
word that is never written holds the specified default filter of its bank (Tables in the
Interface specification), which ``default_fir`` computes from the rule of the
specification. ``test_model.py`` checks both banks against ``scripts/gen_fir_defaults.py``,
the generator of the RTL constant, which implements the rule separately.
Geometry words are converted with ``g(v) = rnd(v x SOUND_SCALE, 18)``, held in the
signed 26-bit range at the nearer limit, and used as ``g / 4096`` spu in float64. The
hold applies to element positions, probe ends and every geometry word of an event, so
a held word sets the firing times, delays, weights and gains alike. Q1.15 direction, normal and steering words are read as
reals without normalization, so a line along z with cosine 32767 is
``32767 / 32768`` long.
The depth count of the TIMING word is taken as 1 where it is 0 and as 2048 where it is
above 2048, as every unit takes it, for the receive window, the delays and weights, and
the record's sample count and length.

Geometry and index rules
------------------------

For every line, depth and channel the model computes, in float64 from the converted
positions:

* the line origin ``o_0 + l x delta_o`` with the converted step, the direction by the
  rotation recurrence and the points ``o_l + r_j u_l``;
* the transmit distance of the mode, with the focal zone between ``r_A`` and ``r_B``
  interpolated linearly in range between ``R + s |e - F|`` at its two end points ``e``
  (an empty or single-point zone uses the outside rule);
* ``tau`` with the exact ``tc`` and ``D = floor(64 tau + 1/2)``;
* the taps ``i = floor((D + G) / 64) - 1`` and the fraction ``(D + G) mod 64``;
* the rotation index ``rnd((NCO_INC x D x dec) mod 2^38, 26) mod 4096``;
* the window index, the dead, directivity, range and unused-channel rules and the
  out-of-window test against ``[d_j - 511, d_j]``;
* the renormalization gain of the line and depth from the PROBE_END offsets.

Each quantity under Range of the delay geometry in the specification is held at its
bounds, as real numbers:

==========================================  =============================================
Quantity                                    Held between
==========================================  =============================================
each coordinate of ``o_l``                  -16384 and ``16384 - 2^-12`` spu, each line
                                            stepped from the held origin before it
each component of ``u_l``                   -2 and ``2 - 2^-30``, after every rotation
each coordinate of ``p`` in ``|p - F|``     -16384 and ``16384 - 2^-17`` spu, the sign
and ``|p - V|``                             ``s`` taken from ``p`` itself, and not
                                            applied to the zone's end points
each coordinate of ``w = F - o_l``          -16384 and ``16384 - 2^-12`` spu, for the
(focused)                                   sign, the zone ends and the end points
                                            ``e = F + r_A u_l - w`` and
                                            ``F + r_B u_l - w``
zone end ranges ``r_A`` and ``r_B``         ``-(2^30 - 2^-24)`` and ``2^30 - 2^-24`` spu,
(focused)                                   for the zone and its end points
zone end distances ``|e - F|`` (focused)    at most ``2^30 - 2^-24`` spu
slope of ``d_tx`` in the focal zone         at most ``512 - 2^-28``, rising from the zone
                                            end nearer ``r_0`` (the lower end on a tie)
``p_0 . n - M + 2 x lens`` (plane)          -32768 and ``32768 - 2^-18`` spu, before
                                            the steps along the line are added
``d_tx + 2 x lens``                         -32768 and ``32768 - 2^-18`` spu
each coordinate of ``p - P``                plus and minus ``8192 - 2^-17`` spu
``D``                                       ``-2^21`` and ``2^21 - 1``
``i``                                       -32768 and 32767, after the window test
``q_0`` and ``q_1`` of the PROBE_END        -32768 and ``32768 - 2^-24`` spu
==========================================  =============================================

The directivity test takes ``p - P`` without the hold, because the specification bounds
it for the delay only.

Firing times are ``round(20 x ...)`` per mode with the maximum or minimum over the
firing elements. The trigonometric table of 4096 entries, which the mixer and the
rotation share, and the Lagrange table are computed from the specification's formulas
with rounding half away from zero. The mixer indexes it with ``rnd(phi_n, 20) mod 4096``.
TX_REF is read as a signed word. Firing times are held between 0 and 65535 cycles.

The rotation phase is kept as the 38-bit word ``(NCO_INC x D x dec) mod 2^38`` before it
is cut to the table index. As an angle, ``2 pi x word / 2^38`` equals ``2 pi f0 tau``,
with ``f0 = NCO_INC x 42.5 MHz / 2^32`` the NCO frequency and ``tau = D x dec /
(64 x 42.5 MHz)`` the quantized delay in seconds.

Datapath
--------

=====================  ==========================================  ==============================
Stage                  Bit-exact prediction                        Float64 reference
=====================  ==========================================  ==============================
Ingress                ``sat_16(rnd((s - offset) x gain, 14))``    ``(s - offset) x gain /
                                                                   2^14``
Mixer                  ``sat_16(rnd(x C4[k], 15))``,               ``x cos(2 pi phi_n / 2^32)``,
                       ``sat_16(rnd(-x S4[k], 15))``               ``-x sin(2 pi phi_n / 2^32)``
FIR and decimation     ``sat_16(rnd(sum h m, 15))``                ``sum h m / 2^15``
Interpolation          ``sat_16(rnd(sum L s, 14))``                ``sum L s / 2^14``
Rotation               ``sat_16(rnd(y_I C4 - y_Q S4, 15))`` etc.   ``y exp(j 2 pi f0 tau)``
Weight                 ``rnd(z w, 13)``                            ``z w / 2^13``
Summation and gain     ``sat_24(rnd(S g, 14 + shift))``            ``S g / 2^(14 + shift)``
Compounding            ``sat_24(acc + out)``                       ``acc + out``
=====================  ==========================================  ==============================

The float64 mixer takes the full 32-bit NCO phase ``phi_n`` and the float64 rotation the
38-bit phase word above, both with unit amplitude. Both versions share the programmed
tables (FIR, window, CHANNEL offsets and gains), the Lagrange coefficients and every
index and gain rule. These define the beamformer that firmware asks for, and float64
versions of them would measure the choice of filter, window and interpolator rather
than the datapath. The trigonometric tables are fixed in the design and stand for an
exact NCO and rotation, so their phase and amplitude errors are counted in the accuracy
figure. The difference between the two versions is therefore the datapath rounding and
saturation together with the error of the trigonometric table in the mixer and in the
rotation.

``run`` and ``run_cascade`` take ``tables``, which names the float64 stages (``mixer``,
``rotation``) that use the integer table scaled by ``2^-15`` in place of exact
trigonometry, and ``delay``, which interpolates and rotates at ``64 tau`` in place of
``D``. With both tables named the float64 path shares every table with the bit-exact
prediction, so its difference from the prediction is the datapath rounding alone, and
its difference from the reference is the error of the tables alone.

Only ``none`` and ``last`` events produce records, and a ``last`` record holds the sum
of its group. A ``none`` event between the first and last events of a group leaves the
accumulator as it is.

A case may name firings that its testbench aborts after their first slot. ``run`` then
applies the group-valid rule of Compounding in the Interface specification. An abort
clears the flag, a first event that is not aborted sets it, and a last event that finds
it clear writes no records. The lines of such a last event and of an aborted ``none`` or
``last`` firing are the expected DROP_COUNT. An aborted firing must have no live tap out
of the window, because the model cannot tell how many of its slots ran before the abort
and OOW_COUNT would then be open.

Retrospective transmit beamforming
----------------------------------

``line_plan`` gives every line of an event its role, slot, image line and compounded
flag, and the number ``R`` of record lines, by the rules of Compounding and of
Retrospective transmit beamforming in the Interface specification. An event with CTRL.rtb
clear gives every line its compound role, uses all 16 slots with it and takes LINE_BASE
and LINE_STEP as zero, whatever bits [31:16] of word 15 hold. ``SlotBuffer`` holds the 16
slots and their valid bits and applies one firing at a time:

#. At the first slot a first event clears every bit. Each record line of role last whose
   bit is clear is dropped, and then the bit of every slot used with role last is cleared.
#. An aborted firing clears every bit, and its record lines that were not dropped at the
   first slot are rolled back. GROUP_INVALID is set once if a line was dropped at the
   first slot or a record line of role last is rolled back.
#. Otherwise each line takes its role, the word is written back in slot order if the
   group has later events, and the lines of role none and last without a drop become
   records in line order. An RTB first event writes zero into the slots that it does not
   use, and an RTB accumulate event leaves them as read.
#. At the drain the bits of the slots used with role first are set.

=============  ==========================================  ==============================
Role           Bit-exact prediction                        Float64 reference
=============  ==========================================  ==============================
none           record ``out``                              record ``out``
first          slot ``out``                                slot ``out``
accumulate     slot ``sat_24(acc + out)``                  slot ``acc + out``
last           record ``sat_24(acc + out)``                record ``acc + out``
=============  ==========================================  ==============================

The output ``out`` of line ``l`` of an RTB event uses the gain ``rnd(g x w_l, 15)`` in the
bit-exact prediction and ``g x w_l / 32768`` in the float64 reference, with ``w_l`` from the
LINE_WEIGHT table (values above 32768 taken as 32768). The float64 image line is therefore
the weighted sum of its contributions, each formed from its own event's pulse-echo data
with that event's own focused transmit. The tolerance and the count of marked taps add up
over the contributions as the samples do.

``run_slots`` runs a list of firings through one ``SlotBuffer``, and ``run`` hands a list
with any RTB event to it. The header line of an RTB record is the image line
``(LINE_BASE + l) mod 256`` and its compounded flag says that the line has an earlier
contribution. ``summary`` receives for every firing its outcome, the records written, the
lines dropped for a clear slot bit, the lines rolled back by an abort and whether it set
GROUP_INVALID, and ``slot_drops`` adds them up to DROP_COUNT and the firings that set
GROUP_INVALID. On events with CTRL.rtb clear the slot rules give the records and outcomes of
the single group-valid flag, which the self-checks confirm on ``group_abort`` and
``group_abort_last``.

Where the specification leaves room, the model takes these choices:

* An aborted firing sets no valid bit at its drain.
* The slots that an aborted firing writes, and the slots above the line count of an event
  with CTRL.rtb clear, hold values that the model does not predict. A later line that
  reads such a slot with its bit set stops the generator, so no case depends on them.
* An entry skipped at preparation has no firing and changes no slot or bit, and a
  ``none`` event between the events of an RTB group neither reads nor writes the buffer.

``single_transmit`` in the generator forms the float64 image of the same firings with
CTRL.rtb and the compound field cleared, each image line taken from the event whose middle
line is nearest to it. This is the image of the same transmits without RTB, and its lateral
widths are printed beside those of the RTB image.

Delays that may round either way
--------------------------------

The specification lets the hardware's ``D`` take the other of the two neighbouring
integers where ``64 tau`` lies within 2^-7 of a half-integer (Two-way delay in the
Interface specification). The bit-exact prediction rounds every ``D`` exactly, and the
model bounds, for every output sample, how far the other rounding can move it. It marks
every tap with a non-zero weight before the window test whose ``64 tau`` lies within
``DELAY_EITHER_WAY`` = 2^-7 unit of a half-integer, including taps that are out of the
window with the model's ``D``. The lane output ``v`` of each marked tap is recomputed
with ``D`` one unit toward the other neighbour, from the taps, fraction and rotation index
of that ``D`` and with the weight that the window test of that tap set leaves (zero where
it is out of the window). For every line and depth the changes
``|v' - v|`` of the marked taps are summed, for I and Q apart, over both chips for the
primary of a cascade (``delay_spread``). The output moves by at most
``floor(sum x g / 2^(14 + shift)) + 1`` LSB, or not at all where the sum is zero
(``output_tolerance``), and the bounds of the events of a compounding group add up.
Because the raw sum is exact, the bound holds for any subset of the marked taps taking
the other rounding.

A marked tap whose window test differs between the two roundings may also move
OOW_COUNT by one. The generator writes the model's count of live taps out of the window
over every firing of a case (``meta.hex`` word 14) and the number of marked taps whose
window test changes (word 15), and the top-level testbench accepts OOW_COUNT within the
count plus or minus that number.

The one-unit limit that the specification keeps for every ``D`` would, applied to every
tap, give bounds far too wide to find a fault. The window of 2^-7 unit covers the worst
distance from a half-integer of a ``D`` rounded apart that the delay generator's unit
tests measured in ``.ci/run`` at 271698b (0.0018 unit, ``delay_gen``), with a margin.

The specification also lets a window index differ by one where ``32 x (1 + q / a)`` lies
within 2^-12 of an integer (Apodization). ``geometry`` marks those taps whose neighbouring
index gives another applied weight (``index_either``, ``INDEX_EITHER_WAY`` = 2^-12), and
``index_spread`` adds ``|v' - v|`` with the neighbour's weight to the same sum, taking the
larger change of the two tap sets where ``D`` may also round either way. Such indices are
common, because a line through an element centre gives exactly 32 and a grid of lines and
depths that shares the element pitch gives other exact ratios. ``run_slots`` adds this
allowance, so every RTB case carries it, and ``run_cascade`` adds it when called with
``index_either``. ``run`` leaves it out so that the released cases regenerate unchanged.
Their files therefore hold the narrower delay bound alone, which a design that takes the
other index at one of the 5,142 such taps of the released cases (both chips of the cascade
cases counted) can exceed. The directivity decision, which may also differ
within 2^-12 of the cutoff, has no allowance.

The bound of each sample is written to ``tolerance.hex``. The top-level testbenches
fail a sample that differs from ``quantized.hex`` by more than its bound (see Checks
shared by every top-level test in the top-level verification document).

Pulse-echo simulator
--------------------

Time is counted in core cycles of the nominal 425 MHz clock, in which one spu takes
exactly 20 cycles. The testbench period of 2352 ps therefore does not scale the
physics. Each firing element emits at ``T + t_e`` with the specification's integer
firing time, because the pulser changes only on core edges. The emitted pulse is a
Gaussian-windowed cosine at ``f0`` (5 MHz) with a fractional bandwidth of 0.6 at -6 dB,
centred on the firing time and truncated at 4.5 standard deviations. The pattern table
is programmed for the pulser checks but its waveform is not simulated.

Propagation is two-way to point scatterers at the speed of sound of the case, from
every firing element to every receiving element, with point elements, no spreading loss,
no attenuation and no element directivity. Element positions are the exact physical
ones, not the 1/1024 mm register values. Frame ``f`` is sampled ``10 f - P - 0.5``
cycles after the first pulse, as in the timing setup. Scatterers can move at a constant
velocity, and each firing sees the positions at its own first pulse.

The channel data is scaled so that the largest sample is 0.9 of the 14-bit range after
the AFE offsets, then rounded. A case can add per-channel offsets, element sensitivity
(with the inverse programmed as the CHANNEL fine gain) and Gaussian noise from a fixed
seed. Phantoms of more than 200 scatterers are computed in 16 fixed parts in worker
processes and summed in order, so the result does not depend on the machine.

Firmware choices
----------------

===========================  ==============================================================
Item                         Choice
===========================  ==============================================================
Probe                        128 elements at 0.3 mm pitch on z = 0, normals (0, 32767),
                             no dead elements, lens delay 0, identity map, 1540 m/s,
                             except in the convex, phased and dead-element cases
PROBE_END0/1                 Centres of elements 0 and 127
Window 0                     Hann, ``round(32767 sin^2(pi (k + 0.5) / 64))``
Pattern 0                    positive, negative, positive, negative, end, STATE_LENGTH 42
FIR                          Kaiser (beta 5) low-pass at 3.5 MHz, 16 and 32 taps, symmetric,
                             DC gain exactly 32768, so the group delays 208 and 200 hold.
                             ``fir_default`` writes no FIR word and runs on the reset banks
NCO_INC                      ``round(2^32 x 5 MHz / 42.5 MHz)`` (the reset value), not
                             written in ``fir_default``, nor are the group delays
``d_0``                      Smallest value that holds every live tap with ``D + 1`` in
                             place of ``D``, at the smallest ``tc`` of the event's firings
Event shift                  Smallest shift that keeps every output and partial compounding
                             sum below 0.75 of the 24-bit range (0 in every case)
Ring                         Base 0x01_0001_0000, at least 4 KB more than the records,
                             RING_READ 0
Trigger                      Software. Each next pulse is at least 50 cycles after both the
                             1,000-cycle preparation and the drain of the previous firing
===========================  ==============================================================

Live taps are those with a non-zero weight before the window test. Placing ``d_0`` with
``D + 1`` keeps every live tap inside the window for any ``D`` within the specification's
one-unit tolerance, so a correct design never counts an out-of-window tap on these
cases. The newest live tap is then 0 or 1 sample below ``d_j`` at the worst depth. The
window-edge cases ``window_edge`` and ``window_cut`` place ``d_0`` below this rule on
purpose (2 and 16 samples), so that live taps are out of the window and some of them
may round across its edge.

Cases
-----

The cases use the linear probe above, a software trigger and 128-channel events at
F-number 1.5 with window 0, unless the table says otherwise. Focused events have the focus
at (0, 40) mm, steer 0 and the full 128-element transmit aperture unless stated.

=======================  ===============================================  ==================================  ======  =======  =========
Case                     Events                                           Phantom                             Frames  Records  Bit-exact
=======================  ===============================================  ==================================  ======  =======  =========
``focused_point``        1 focused line, dec 4, 2 to 80 mm                points at (0, 15), (0, 40),         4696    1        71.2 dB
                                                                          (0, 65), (2, 30), (-3, 52) mm
``focused_speckle``      as ``focused_point``                             1500 Gaussian scatterers in         4696    1        68.8 dB
                                                                          x -4 to 4, z 5 to 75 mm, AFE
                                                                          offsets, sensitivity 0.9 to 1.1,
                                                                          noise 1 LSB
``focused_mla8``         8 parallel lines 0.15 mm apart around            points at (0, 40), (0.3, 25),       4700    8        72.8 dB
                         the axis, dec 4, 2 to 80 mm                      (-0.4, 60) mm
``plane_compound``       11 plane waves at -10 to 10 degrees in           16 points on a diagonal,            11255   16       67.9 dB
                         steps of 2, 16 lines 1.2 mm apart, dec 4,        x = -9 + 1.2 l, z = 4 + 0.75 l mm
                         2 to 16 mm, first, accumulate, last
``ensemble``             1 focused event fired 12 times, 4 lines          points at (0, 32) and (0.5, 40) mm  32541   48       74.5 dB
                         0.3 mm apart, dec 4, 20 to 45 mm, ensemble       moving at 100 mm/s in z
``dec2_point``           1 focused line, dec 2, 2 to 60 mm                points at (0, 20), (0, 40),         3581    1        74.1 dB
                                                                          (1.5, 50) mm
``focused_lines``        16 lines 0.1 mm apart at dec 4 and 8 lines       point at (0, 40) mm                 5337    24       75.0 dB
                         0.2 mm apart at dec 2, both 36 to 44 mm
``ensemble_lines``       1 focused event fired 4 times, 16 lines 0.1 mm   point at (0, 32) mm moving at       8837    64       74.9 dB
                         apart, dec 4, 28 to 36 mm, ensemble              100 mm/s in z
``edge_clip``            16 lines 0.25 mm apart centred on element 0,     points at element 0's x, 6 and      920     16       67.7 dB
                         3 to 12 mm, transmit elements 0 to 31 focused    10 mm deep
                         on element 0's line at 8 mm
``dead_centre``          8 lines 0.15 mm apart, 34 to 46 mm, elements     point at (0, 40) mm                 2804    8        75.7 dB
                         56 to 71 dead
``steered_cutoff``       8 parallel lines steered 30 degrees, origins     point on the middle line at         2508    8        75.4 dB
                         0.2 mm apart in x, focus at 30 mm on the         30 mm range
                         line, 24 to 36 mm, directivity cosine 0.8
``convex_sector``        convex probe of 40 mm radius at 0.5 mm pitch,    points at 30 mm depth on the        7061    15       68.7 dB
                         3 events at -45, 0 and 45 degrees, 5 lines       -45, 0 and 45 degree lines
                         0.4 degrees apart from the centre of curvature,
                         25 to 35 mm below the surface, 48 transmit
                         elements each, focus at 30 mm
``phased_sector``        linear probe at half-wavelength pitch            points at 40 mm on the -45, 0       8506    21       72.8 dB
                         (0.154 mm), 3 events at -45, 0 and 45 degrees,   and 45 degree lines
                         7 lines 0.5 degrees apart from (0, 0), 35 to
                         45 mm, focus at 40 mm
``diverging_compound``   3 diverging waves from (-6, -10), (0, -10)       points at (0, 20) and (0.6, 22.5)   4277    16       75.0 dB
                         and (6, -10) mm, 16 lines 0.1 mm apart, 16 to    mm
                         24 mm, first, accumulate, last
``focal_zone``           8 lines 0.25 mm apart around x = 2 mm, 22 to     points at (2, 30) (inside the       2504    8        73.2 dB
                         42 mm, focus (0, 30) mm, transmit elements 32    zone) and (2, 40) mm (outside)
                         to 95
``compound32``           32 plane waves at -15.5 to 15.5 degrees in       points at (0, 10), (-1.5, 7.5) and  27149   16       75.9 dB
                         steps of 1, 16 lines 0.1 mm apart, 7 to 13 mm,   (1, 12.5) mm
                         first, 30 accumulate, last
``phase_sweep``          1 focused line fired 10 times, first pulses      point at (0, 40) mm                 26563   10       76.0 dB
                         at every phase of the frame clock (tc -2 to 7),
                         36 to 44 mm
``window_edge``          as ``focused_speckle``, ``d_0`` at 81, 2 below   as ``focused_speckle``              4696    1        68.8 dB
                         the firmware rule
``window_cut``           as ``focused_speckle``, ``d_0`` at 67, 16        as ``focused_speckle``              4696    1        68.7 dB
                         below the firmware rule
``fir_default``          1 focused line at dec 4, 20 to 60 mm, and 1 at   points at (0, 40) and (1, 30) mm    6575    2        74.5 dB
                         dec 2, 30 to 50 mm, on the reset FIR banks,
                         NCO_INC and group delays
``focus_beyond_x``       8 lines 0.25 mm apart around x = 14 mm, 5 to     points at (14, 10) and (14.2, 18)   2176    8        71.8 dB
                         25 mm, TX_X +600 mm (held at 593.7 mm), TX_Z     mm
                         400 mm, CHANNEL fine gain 3.0
``focus_beyond_xz``      8 lines 0.25 mm apart around x = -14 mm, 5 to    points at (-14, 10) and (-14.2,     2692    8        73.3 dB
                         36 mm, TX_X -600 mm and TX_Z +700 mm (both       22) mm
                         held), CHANNEL fine gain 3.0
``diverging_beyond_z``   8 lines 0.25 mm apart around the axis, 5 to      points at (0, 12) and (0.4, 20) mm  1492    8        68.1 dB
                         25 mm, diverging from TX_Z -700 mm (held at
                         -593.7 mm)
``focus_beyond_ref``     1 focused line, focus at (0, 356) mm, 10 to      points at (0, 20), (0, 35) and      9468    1        77.2 dB
                         50 mm, cascade reference in the single role,     (0, 48) mm
                         TX_REF +700 mm (held at 593.7 mm), CHANNEL
                         fine gain 2.0
``element_beyond``       8 lines 0.25 mm apart around the axis, 5 to      points at (0, 12) and (0.4, 20) mm  1635    8        67.3 dB
                         25 mm, plane wave steered -0.5 degree,
                         element 127 and PROBE_END1 at x = +700 mm
                         (held at 593.7 mm)
``origin_beyond``        4 plane-wave lines along -x, 0.25 mm apart in    points at (0, 20.25), (3, 20.5)     2472    4        68.3 dB
                         z from 20 mm, ORIGIN_X +700 mm (held at          and (-4, 20) mm
                         593.7 mm), ranges from x = +8 to -8 mm
``focus_beyond_offset``  4 focused lines along -x, 0.25 mm apart in z     points at (-10, 20), (-4, 20.25),   4452    4        65.1 dB
                         from 20 mm and 8 mm apart in x from ORIGIN_X     (-24, 20.5) and (-16, 20.75) mm
                         +700 mm (held at 593.7 mm), focus TX_X -700 mm
                         and TX_Z +700 mm (both held), 48 mm of range
                         from x = +4 mm on line 0
``plane_beyond_start``   2 plane-wave lines 8 mm apart in x and z from    points at (1048, 1048), (1045,      89576   2        69.9 dB
                         ORIGIN_X and ORIGIN_Z +700 mm (held at           1045) and (1042, 1042) mm
                         593.7 mm), back along the diagonal, 0 to
                         14.5 mm, STEER (32767, 32767), element 0 at
                         (-700, -700) mm, LENS_DELAY 1 us, F-number
                         0.25
``depth_clamp``          1 focused line at dec 2 from 40 mm with depth    points as ``focused_point``         6893    2        71.8 dB
                         count 0 (taken as 1), and 1 from 2 mm with
                         depth count 4095 (taken as 2048, to 76.2 mm)
``group_abort``          plane waves at -6 and 6 degrees, 4 lines 0.3     points at (0, 10), (-0.4, 8.5) and  5080    4        73.1 dB
                         mm apart, 7 to 13 mm, as first and last, with    (0.5, 11.5) mm
                         2 focused lines at 5 to 25 mm (none) between
                         them, aborted, then the same first and last
                         again, CHANNEL fine gain 3.0
``group_abort_last``     plane waves at -6, 0 and 6 degrees as first,     as ``group_abort``                  4143    4        73.7 dB
                         accumulate and last, the last aborted, then
                         those at -6 and 6 degrees as first and last,
                         lines, depths and gain as ``group_abort``
``near_speckle_3m5``     16 lines 0.2 mm apart around the axis, dec 4,    point at (0, 9) mm, and 40          1052    16       57.8 dB
                         7 to 11 mm, focus (0, 9) mm, F-number 2,         Gaussian scatterers at 0.3 of its
                         3.5 MHz, largest channel sample 2,700 LSB        amplitude (rms) in x -3 to 3 and
                         (a third of the ADC range), noise 3 LSB          z 7.5 to 10.5 mm
``near_speckle_5m``      as ``near_speckle_3m5`` at 5 MHz                 as ``near_speckle_3m5``             1052    16       54.6 dB
=======================  ===============================================  ==================================  ======  =======  =========

The last column is the error power of the bit-exact prediction against the float64
reference, in dB below the signal power over all records, as ``make cases`` printed it at
194d330 (``window_edge`` and ``window_cut`` at 8954062, ``fir_default`` as
``python3 dv/model/gen_cases.py fir_default`` printed it at f53a81c,
``focus_beyond_x`` and ``focus_beyond_xz`` by ``python3 dv/model/gen_cases.py`` at 294780b,
the four cases that follow them by the same command at 85c5c1b, and ``focus_beyond_offset``
and ``plane_beyond_start`` by the same command at 9522a5b, ``group_abort_last`` by
``make cases`` at d005047, ``near_speckle_3m5`` and ``near_speckle_5m`` by
``python3 dv/model/gen_cases.py`` at 7bc55d2).
The reset dec-2 bank cuts off at 10.6 MHz and attenuates the mixer's image at 10 MHz by only
4.2 dB (the dec-4 bank by 64.6 dB). The float64 reference carries the image as well, so
the figure of ``fir_default`` says nothing about the filter. A case below 69 dB is still
written, and the generator prints a note, because a correct design would then come close
to the 66 dB target. ``plane_compound`` is limited to 2 to 16 mm to keep its frame file
near 5 MB. The angle tag of a plane-wave event is the steering angle in 1/16 degree, and
that of a sector event its direction.

The generator also prints the error budget of each case: the mixer table, the rotation
table, the delay quantization and the datapath rounding, each alone against the reference,
and the total. How each source is measured and the figures of every case but
``window_edge`` and ``window_cut`` are given under Accuracy budget in the architecture
document. The table of 4096 entries cuts the NCO phase and the rotation phase to 12 bits,
with an error of up to ``pi / 4096`` rad (-67 dB in power) in every mixer product and
every lane. The rotation error differs from channel to channel and is not summed
coherently, so it falls with the number of channels that see a target in phase, to about
-83 dB on ``focused_point``. The rounding error is fixed in size while the signal depends
on the phantom. Sparse phantoms, edge and steered lines with few active channels and
speckle therefore score lower.

Every case but ``near_speckle_3m5`` and ``near_speckle_5m`` fills 0.9 of the ADC range at
its largest sample, so ``edge_clip``, where few elements see the targets, has a smaller
output than the others. The edge lines reach GAIN_MAX. In ``steered_cutoff`` the
directivity removes 23 of the 77 live elements at mid depth of the middle line. The
``compound32`` group keeps its largest partial sum at 3,918,223, which is 0.47 of the
24-bit accumulator range (6.6 dB of headroom) at event shift 0, so full-scale echoes
compound over 32 angles without saturation. The convex probe has its elements on a
circle through (0, 0) with the centre at (0, -40) mm and radial normals, and its lines
start at the centre of curvature with SURFACE_RANGE set to the radius.

The near-field cases fill a third of the ADC range, and about 15 channels see their point
at F-number 2. Their accumulator peaks at 32,126 (3.5 MHz) and 32,527 (5 MHz), 48 dB below
full scale. The datapath rounding alone lies 58.1 and 54.7 dB below the signal and both
tables 73.0 and 70.5 dB, so the bit-exact prediction itself misses the 66 dB target and
both cases are listed in ``dv/known_failures.txt``.

RTB cases
~~~~~~~~~

The RTB cases are focused groups with the rtb bit set. Event ``k`` of a linear group starts
at image line ``LINE_BASE + k x LINE_STEP``, places its lines on the image grid, which is
centred at x = 0, and fires the elements centred on its own lines, focused on its middle
line. A sector group does the same with directions. The receive F-number is 2.5 in the
linear groups and 1.5 in the sector groups, and every LINE_WEIGHT entry is 32768 unless
stated.

==================  ==================================================  ==========================  ======  =======  =========
Case                Events                                              Phantom                     Frames  Records  Bit-exact
==================  ==================================================  ==========================  ======  =======  =========
``rtb_linear``      16 events of 8 lines 0.5 mm apart, LINE_STEP 1,     points at (0, 6), (0, 12),  24175   23       68.1 dB
                    dec 4, 4 to 26 mm, 24 transmit elements, focus at   (0, 24) and (1.2, 18) mm
                    12 mm
``rtb_speckle``     10 events as ``rtb_linear``, 9 to 15 mm, CHANNEL    800 Gaussian scatterers,    8963    17       69.8 dB
                    fine gain 3.0                                       AFE offsets, sensitivity
                                                                        and noise as
                                                                        ``focused_speckle``
``rtb_dec4_16``     6 events of 16 lines 0.25 mm apart, LINE_STEP 2,    points at (0, 14), (0.6,    6472    26       68.2 dB
                    dec 4, 10 to 18 mm, 32 transmit elements, focus at  11) and (-0.9, 16.5) mm
                    14 mm, raised-cosine weights from 10,605 at lines
                    0 and 15 to 32,573, entry 8 written as 40000
                    (taken as 32768)
``rtb_dec2``        6 events of 8 lines 0.3 mm apart, LINE_STEP 2, dec  points at (0, 12) and       5333    18       67.2 dB
                    2, 9 to 15 mm, 24 transmit elements, focus at 12    (0.3, 10) mm
                    mm
``rtb_phased``      6 events of 8 lines 1 degree apart, LINE_STEP 2,    points at 30 mm and 0.5     14960   18       74.9 dB
                    25 to 42 mm, phased probe of ``phased_sector``,     and 3.5 degrees, and at 38
                    whole aperture, focus at 30 mm, CHANNEL fine gain   mm and -0.5 degree
                    3.0
``rtb_convex``      6 events of 8 lines 0.5 degree apart, LINE_STEP 2,  points at 65 mm and 0.25    13312   18       71.1 dB
                    60 to 76 mm from the centre of curvature, probe of  degree, and at 71 mm and
                    ``convex_sector``, the 40 elements facing the       1.75 degrees from the
                    middle line, focus at 70 mm, CHANNEL fine gain 3.0  centre
``rtb_base_wrap``   8 events of 8 lines 0.3 mm apart, LINE_STEP 1,      points at (0, 12) and       6761    15       67.6 dB
                    LINE_BASE 250 to 1, dec 4, 10 to 14 mm, 24          (-0.9, 11) mm
                    transmit elements, focus at 12 mm
``rtb_steps``       3 events at LINE_STEP 0 focused at x = -1.5, 0 and  points at (0, 12) and       6729    48       70.3 dB
                    1.5 mm, 3 at LINE_STEP 8 and 2 at LINE_STEP 12,     (-1.5, 10.8) mm
                    each group first to last, 8 lines 0.3 mm apart, 10
                    to 14 mm, CHANNEL fine gain 3.0
``rtb_mixed``       6 events of 8 lines 0.3 mm apart, LINE_STEP 2, dec  points at (0, 12), (-1.5,   17935   46       73.6 dB
                    4, 10 to 14 mm, 24 transmit elements, focus at 12   10.8), (1.2, 13.6), (-1,
                    mm, weights from 12,514 at lines 0 and 7 to         13.8) and (2.1, 9.4) mm
                    32,076, a 4-line ensemble of 3 firings (rtb clear)
                    after event 2, then 11 plane waves of 16 lines 0.3
                    mm apart at -10 to 10 degrees, 9 to 15 mm, angle
                    tags sign-extended over word 15, CHANNEL fine gain
                    3.0
``rtb_abort_rate``  8 events as the RTB events of ``rtb_mixed``, unit   points at (0, 12) and       6730    14       69.0 dB
                    weights, event 3 aborted by a frame-rate error,     (1.5, 10.8) mm
                    CHANNEL fine gain 3.0
``rtb_abort_afe``   as ``rtb_abort_rate``, event 3 aborted by an AFE    as ``rtb_abort_rate``       6729    14       68.5 dB
                    reset
``rtb_skip``        6 events as ``rtb_abort_rate``, word 0 of entry 3   points at (0, 12) and       4220    14       67.1 dB
                    never written, so that preparation skips it         (0.9, 10.6) mm
==================  ==================================================  ==========================  ======  =======  =========

Bit-exact is the error power that ``make cases`` printed at 86d747b (``rtb_speckle``,
``rtb_phased``, ``rtb_convex`` and ``rtb_mixed`` by ``python3 dv/model/gen_cases.py`` at
28871d6). The channel gain of 3.0 and the ensemble of ``rtb_mixed``, which fires the same
24 elements as the RTB events, keep the RTB records above the lane rounding, because the
ADC fill is set by the largest echo of the whole case.

The model gives these records, drops and GROUP_INVALID firings for the rule cases:

==================  ==========================================================================
Case                Outcome
==================  ==========================================================================
``rtb_steps``       LINE_STEP 0: the last event writes image lines 0 to 7, all compounded.
                    LINE_STEP 8 and 12: every event writes its 8 lines (0 to 23, then 0 to 7
                    and 12 to 19), none compounded. No drop.
``rtb_base_wrap``   Image lines 250 to 255 and 0 to 8 in order, in slots 10 to 15 and 0 to 8
``rtb_abort_rate``  Events 0 to 2 write image lines 0 to 5. Event 3 is aborted and rolls back
                    lines 6 and 7. Events 4, 5 and 6 drop lines 8 and 9, 10 and 11, and 12 and
                    13, whose first contributions came before the abort. Event 7 writes lines
                    14 to 21. DROP_COUNT 8, GROUP_INVALID set by events 3 to 6
``rtb_abort_afe``   as ``rtb_abort_rate``
``rtb_skip``        Image lines 6 and 7 are never written. The last event drops lines 12 and
                    13, whose first contribution was the skipped entry's, and writes 10, 11
                    and 14 to 17. DROP_COUNT 2, GROUP_INVALID once, REJECT_COUNT 1 per frame
``rtb_mixed``       The RTB group writes 18 image lines, the ensemble 12 records and the
                    plane group 16 lines, all without drops
==================  ==========================================================================

Point figures
-------------

The generator lists in ``figures.hex`` the figures that the testbench measures on the
output and on the float64 reference of the same records. For every measured point of a
case and every firing (or compounding group), the line nearest the point is taken if it
passes within 0.25 mm, with a depth window of 1 mm either side of the point's range. The
point's position is taken at the firing's first pulse.

=============  ==========================================================================
Figure         Rule
=============  ==========================================================================
Axial peak     The largest envelope sample in the window, refined by a parabola through
               the logarithm of it and its two neighbours, in wavelengths
               (``c / f0`` = 0.308 mm). A peak on the window edge is not measured.
               Target: the output's peak within 1/8 wavelength of the model's.
Lateral width  The largest envelope in the window on each line of the firing, normalized
               to the largest line, and the distance between the half-amplitude
               crossings found by linear interpolation outward from that line, in mm
               from the line spacing at the point's range. Target: within 3 % of the
               model's width.
=============  ==========================================================================

A lateral figure needs at least three lines and a profile that falls below half on both
sides. It is left out where another scatterer lies within 2 mm of the point's range and
less than 2 mm outside the lines' span, which rules out ``plane_compound`` with its
diagonal of points. The near-field cases measure the width of their point across the
surrounding speckle, which lies about 10 dB below it. The generator
fails if a listed figure cannot be measured on the float64 reference.

=======================  ================================================================
Case                     Figures
=======================  ================================================================
``focused_point``        axial at (0, 15), (0, 40) and (0, 65) mm
``dec2_point``           axial at (0, 20) and (0, 40) mm
``focused_mla8``         axial at all three points, lateral at (0, 40) mm
``plane_compound``       axial at each of the 16 points
``ensemble``             axial at both points in each of the 12 firings
``focused_lines``        axial and lateral at (0, 40) mm at dec 4 and at dec 2, for the
                         events of ``focused_point`` and ``dec2_point``
``ensemble_lines``       axial and lateral in each of the 4 firings
``compound32``           axial and lateral at (0, 10) mm after plane-wave compounding
``diverging_compound``   axial and lateral at (0, 20) mm after compounding
``phase_sweep``          axial at (0, 40) mm in each of the 10 firings
``fir_default``          axial at (0, 40) mm at dec 4 and at dec 2
``focus_beyond_offset``  axial at each of the four points
other cases              axial and lateral at every point listed in the cases table
``focused_speckle``      none
``window_edge``          none
``window_cut``           none
``plane_beyond_start``   none
``depth_clamp``          none
``group_abort``          axial at (0, 10) mm after compounding in the second group
``group_abort_last``     axial at (0, 10) mm after compounding in the second group
``near_speckle_3m5``     axial and lateral at (0, 9) mm, inside the speckle
``near_speckle_5m``      axial and lateral at (0, 9) mm, inside the speckle
=======================  ================================================================

The single-chip cases list 98 axial and 30 lateral figures. Measured on the bit-exact
prediction, 78 axial peaks lay within 0.0006 wavelength of the float64 reference's and
21 lateral widths within 0.03 % of it, as ``make cases`` printed them at f61910f. The
figures of ``fir_default``, ``tone1``, ``tone15``, ``remap`` and ``ch64_lines`` (six
axial and one lateral) have no recorded comparison with the float64 reference.
``focus_beyond_x`` and ``focus_beyond_xz`` add four axial and four lateral figures, within
0.0001 wavelength and 0.01 % as ``python3 dv/model/gen_cases.py`` printed them at 294780b.
The focus of these two cases lies beyond the conversion range, so the transmit wave is
steered by about 56 and 45 degrees, and the lines are placed 14 mm off the axis where it
reaches them.
``group_abort`` and ``group_abort_last`` add one axial figure each, within 0.0001
wavelength as ``make cases`` printed them at d005047. ``near_speckle_3m5`` and
``near_speckle_5m`` add one axial and one lateral figure each, within 0.0001 wavelength
and 0.01 % as ``python3 dv/model/gen_cases.py`` printed them at 7bc55d2.

The four cases of held words add ten axial and four lateral figures, within 0.0001
wavelength and 0.01 % as ``python3 dv/model/gen_cases.py`` printed them at 85c5c1b.
Each places one word beyond the conversion range in a geometry where its held value
still gives a consistent wave, so that the records carry echoes. ``diverging_beyond_z``
has its virtual source behind the probe at TX_Z -700 mm, which the model holds at
-593.7 mm, a nearly plane wave whose firing times run from 0 to 84 cycles.
``focus_beyond_ref`` is ``cascade_beyond_ref`` on one chip in the single role: TX_REF
holds at 593.7 mm and the firing times of 82 middle elements are held at 65535 cycles.
In ``element_beyond`` element 127 lies at x = +700 mm and fires first in a plane wave
steered by -0.5 degree, so its held position sets ``M`` and every other firing time
(1,385 to 1,476 cycles), while its own channel has no weight. ``origin_beyond`` starts its
lines at the held ORIGIN_X of 593.7 mm and runs them back along -x at depths of 20 to
20.75 mm, with START_RANGE chosen so that the points lie between x = +8 and -8 mm. Every
element has the same lateral offset there, so the edge renormalization gain is GAIN_MAX.

The two cases of held line quantities add four axial figures, within 0.0001 wavelength as
``python3 dv/model/gen_cases.py`` printed them at 9522a5b. In ``focus_beyond_offset`` the
offset ``F - o_l`` of lines 1 to 3 lies 110.4, 220.8 and 331.2 spu beyond its bound. The
sign and the focal zone follow the held offset, and the zone's end values are taken off
the line, so ``d_tx`` steps by 79.5, 160 and 240 spu at the zone ends. The echoes of
records 1 and 3 therefore sum to peaks of only 635,686 and 406,732, and the bit-exact
prediction reaches 65.1 dB (55.5 dB on record 1), short of the 66 dB target. In
``plane_beyond_start`` the plane transmit value at ``r_0`` lies 41.5 and 262 spu above
its bound, and the transmit distance falls from the held value from sample 1 on. The case
lists no figure.

The RTB cases list their figures on runs of records that hold consecutive image lines on
one depth grid, whichever events wrote them. The line nearest a point is taken from its own
event's geometry, and a lateral figure spans the whole run. Measured on the bit-exact
prediction, every axial peak of the RTB cases lay within 0.0001 wavelength of the float64
reference's and every lateral width within 0.01 % of it, as the generator printed them at
86d747b and 28871d6. The generator also prints the width of each lateral figure on the
single-transmit image of the same firings:

=================  ========================  ============  ==================
Case               Point                     RTB           Single transmit
=================  ========================  ============  ==================
``rtb_linear``     (0, 6) mm, half focus     0.599 mm      1.753 mm
``rtb_linear``     (0, 12) mm, focus         1.713 mm      0.991 mm
``rtb_linear``     (0, 24) mm, twice focus   0.858 mm      1.725 mm
``rtb_dec4_16``    (0, 14) mm, focus         1.428 mm      1.011 mm
``rtb_dec4_16``    (0.6, 11) mm              0.704 mm      1.273 mm
``rtb_dec4_16``    (-0.9, 16.5) mm           0.787 mm      1.097 mm
``rtb_dec2``       (0, 12) mm, focus         1.661 mm      1.183 mm
``rtb_phased``     38 mm, -0.5 degree        0.716 mm      0.980 mm
``rtb_convex``     65 mm, 0.25 degree        0.655 mm      0.943 mm
``rtb_convex``     71 mm, 1.75 degrees       0.954 mm      0.823 mm
=================  ========================  ============  ==================

Away from the focus the RTB image is the narrower one. At the focus the sum over a line
set widens the point, because the contributions of neighbouring transmits
add to a beam that is already narrow there. The edge image lines of a group have fewer
contributions and carry a lower level, which firmware would normalize.

Case files
----------

All files hold one hex word per line after a first comment line that names the
generator. Words may be shorter than 8 digits.

================== ==========================================================================
File               Contents
================== ==========================================================================
``meta.hex``       16 words, listed below
``setup.hex``      APB writes as address and data pairs, in order
``pulses.hex``     ``P_k`` of every firing in firing order
``frames.hex``     128 words per frame, channel 0 first, the 14-bit sample in bits [13:0]
``expected.hex``   Float64 samples, per record and depth: I then Q, each a signed 64-bit value
                   with 16 fraction bits in output LSB units (high word first)
``quantized.hex``  Bit-exact samples, per record and depth: I then Q, sign-extended 32 bits
``tolerance.hex``  Per record and depth: I then Q, the largest change of the bit-exact sample
                   that delays which may round either way can make, in LSB (unsigned)
``records.hex``    8 words per record: event, line, firing, flags byte, angle tag, count,
                   ``d_0``, record length in 64-byte units
``firing.hex``     128 words per event of the frame: ``t_e`` of each channel, or FFFFFFFF
``delays.hex``     Sample of ``D`` of the first firing: line, channel, depth, ``D``
``newest_tap.hex`` Per record and depth: ``d_j`` minus the newest live tap ``i + 3``, or
                   FFFFFFFF where the depth has no live tap. A single-chip case counts
                   only taps inside the window, a cascade case every tap of non-zero
                   weight, so that its testbench can check that none lies after ``d_j``
``figures.hex``    8 words per figure: kind (1 axial, 2 lateral), point, first record,
                   records, first and last depth of the window, step with 16 fraction
                   bits (wavelengths per depth sample, or mm per line), 0
``aborts.hex``     Only in a case with aborted firings or lines that the model drops:
                   DROP_COUNT, the firings that set GROUP_INVALID, the aborted firings, then
                   one word per firing (0 written, 1 aborted, 2 dropped for an invalid group,
                   which for an RTB firing means that some of its record lines were dropped
                   for a clear slot bit and the others written)
``firings.hex``    Only in a case with an RTB event or a skipped entry: DROP_COUNT, the
                   firings that set GROUP_INVALID, the aborted firings, REJECT_COUNT of one
                   frame (its skipped entries), the firings and three zeros, then 8 words
                   per firing: event, firing, outcome as in ``aborts.hex``, abort cause
                   (0 none, 1 frame-rate error, 2 AFE reset), records written, lines
                   dropped for a clear slot bit, lines rolled back by the abort, and 1 if
                   the firing sets GROUP_INVALID
================== ==========================================================================

Records appear in firing order and in line order within a firing. The flags byte is
header bits [31:24] (bit 0 compounded, bit 1 ensemble). Sequence and frame numbers are
left to the testbench. The line of an RTB record is its image line, and its compounded
flag is set for a line with an earlier contribution, so it can differ between the records
of one firing. An RTB first or accumulate event writes records too (lines 0 to ``R - 1``).

The RTB cases keep format version 1 and add ``firings.hex``. A case with non-unity line
weights writes the LINE_WEIGHT table in ``setup.hex`` before the event table. A skipped
entry has no write to its word 0 in ``setup.hex`` (so it holds lines = 0) and no pulse in
``pulses.hex``. The testbench triggers no firing for it, and its preparation advances
REJECT_COUNT once per frame. An aborted firing whose cause is an AFE reset is aborted by
``afe_rst_ni`` in place of the gap in ``afe_valid_i`` that makes a frame-rate error. The
records, drops and GROUP_INVALID of the two causes are the same, and both advance
AFE_ERROR_COUNT by one.

====  =========================================================================
Word  ``meta.hex``
====  =========================================================================
0     Format version, 1
1     Frames after expanding zero runs
2     APB writes in ``setup.hex``
3     ``P_0``
4     Records
5     Depth count of event 0 as taken (1 to 2048)
6     Lines of event 0
7     Latency from frame entry to the DMA FIFO write, 90
8     Firing channels of event 0
9     Trigger source, 2 (software)
10    Firings, the length of ``pulses.hex``
11    1 if ``frames.hex`` holds zero runs
12    Figures in ``figures.hex``
13    Largest float64 accumulator or output magnitude at the event shift, rounded
14    Live taps out of the window over every firing, as OOW_COUNT counts them
15    Marked taps whose window test the other rounding changes
====  =========================================================================

A frame word with bit 31 set stands for ``word & 0x7FFFFFFF`` zero samples and may span
frame boundaries. The generator uses such words only when the plain file would exceed
4 MB (``plane_compound`` and ``ensemble``).

Timing. The clock periods are 2352 ps for ``clk_i`` and exactly ten times that for
``afe_clk_i``, whose rising edges lie 1176 ps after ``clk_i`` edges. Frame ``f`` is
sampled at ``afe_clk_i`` edge ``f``. With ``c0`` the ``clk_i`` edge that follows frame
0's sampling edge by 1176 ps, frame ``f`` enters in cycle ``E_f = c0 + 10 f + 2``, the
first pulse of firing ``k`` is cycle ``T_k = c0 + P_k`` (the CMD write of the software
trigger completes at ``T_k - 66``), sample 0 is the first frame with ``E_f > T_k`` and
``tc = E_0 - 3 - T_k``. The ARM write must complete at least 1,000 cycles before the
first trigger, and the schedule leaves room for every later trigger to be accepted.
The setup commits while the sequencer is stopped, so the swap happens before the ARM
write completes.

Self-checks
-----------

``test_model.py`` checks the size and end points of both trigonometric tables, the
rounding and wrap of their indices, and that every entry lies within half a step (plus
one LSB) of its phase. It checks the Lagrange table and the figure rules on a Gaussian
envelope and a triangular profile, demodulates a pure tone at the NCO frequency at dec
2 and dec 4 in both versions (magnitude and phase), checks the default FIR banks (sum
32768, symmetry, agreement with ``scripts/gen_fir_defaults.py``, centres that give the
reset group delays 208 and 200, and a setup with one FIR word written keeping the other
47 defaults), compares the delays and firing
times of the focal point with the programmed geometry and the float64 rotation with
``exp(j 2 pi f0 tau)`` of the quantized delay, measures the point target and regenerates
``focused_point`` to compare it byte for byte with the committed files. A cascaded plane
wave with TX_REF -6801 (0xFFFFE56F) must give a negative reference and its firing times.
TX_REF of -600 and +600 mm must give the references -8192 and ``8192 - 2^-12`` spu, and
every firing time at 65535 (the exact times lie beyond it) and at 0. Focused events with
the focus at (+600, +400), (-600, +700) and (+100, -700) mm must hold the focus at the
limits, give the firing times computed from the held focus and the firing times and
delays of a focus further out on the same sides. Element 127, element 0 and PROBE_END1 at plus
and minus 700 mm must hold at the limits, set ``M`` of a steered plane wave from the held
position and give the firing times, delays and gains of the same words at 2000 mm, and
ORIGIN_X, ORIGIN_Z and START_RANGE at 700 mm the same against 2000 mm. At the largest
SOUND_SCALE, 16 lines stepped 31.9 mm from the limits must stop at plus and minus 16384
spu, and a DIRECTION_STEP of 32767 in both components must stop the direction at 2 and
-2. A focus and an origin at opposite corners at dec 2 must hold ``D`` at ``2^21 - 1``
and ``i`` at 32767 with every tap set out of the window. A line along x at 5 mm under a
focus at 500 mm with elements 63 and 64 firing must rise through the zone at the slope
limit from its lower end. On ``focus_beyond_offset`` the transmit distance must follow
the held offset in the sign, the zone and the points ``F + r_A u_l - w`` and
``F + r_B u_l - w`` of the zone's end values, step at the zone ends of lines 1 to 3 and
not on line 0, and far along line 1 take its sign from the held offset. Four focused
lines from the probe centre at 43.66 degrees in steps of 0.05 degree under a focus at
(0, 20) mm lie nearly parallel to the line through ``F`` and element 0, so ``r_A`` lies
53,000 to 204,000 spu behind the origin. Their zones must take ``|e - F|`` without the
point hold, and ``d_tx`` at 3 mm on line 0 lies 132 spu from the value that a held end
point would give. A direction of 1.5 times the unit vector from ``F`` toward element 0,
turned by 2^-40 rad, must hold ``r_A`` and ``|e - F|`` at ``2^30 - 2^-24`` spu. On
``plane_beyond_start`` the value at ``r_0`` must be held before its steps are added, a
value below the lower bound must rise from it at once, and a plane line inside the
bounds must give ``p . n - M``. Depth counts of 0, 1, 2048, 2049 and 4095 must be taken
as 1, 1, 2048, 2048 and 2048 with the delays, weights and gains of the count taken, the
receive window, the record's sample count and length, and the ring space of the records.
On ``group_abort`` the outcomes must be written, aborted, group invalid, written and
written with the lines of the aborted and the invalid event dropped, its records must be
those of the second group run alone, and without the abort the first group's last event
must give the records of its first and last event run alone. On ``group_abort_last`` the
outcomes must be written, written, aborted, written and written, with the aborted last
event's lines dropped and counted as one invalid group, and its records must be those of
the second group run alone. The tolerance of
``focused_point`` is checked by recomputing the prediction with every marked tap rounded
the other way, and with four random halves of them, where every sample must stay within
its bound, each tap set taking its own window test, and the out-of-window count of every
trial must lie within the model's count plus or minus its number of marked taps whose
window test changes. The same checks run on ``focused_point`` with ``d_0`` placed 11
samples below the rule, where such taps exist.

For RTB the self-checks run the six-event example of the Interface specification through
``line_plan`` and ``SlotBuffer`` with a distinct value for every event and line. The roles,
slots, records and compounded flags must be those of the example, and every image line must
be the sum of its one to four contributions. With an abort in event 2, event 2 must roll
back image lines 4 and 5, events 3, 4 and 5 must drop lines 6 to 11, event 5 must write
lines 12 to 17 as the sum of events 3 to 5 only, and events 2 to 5 must set GROUP_INVALID.
LINE_STEP 0 must give every line the event's role, LINE_STEP 8 and 12 with 8 lines must
give role none and 8 records, and a sign-extended angle tag with CTRL.rtb clear must leave
LINE_BASE and LINE_STEP at zero. A LINE_WEIGHT table with an entry of 40000 must leave the
gains of an event with CTRL.rtb clear unchanged and give the lines of an RTB event
``rnd(g x w_l, 15)`` and ``g x w_l / 32768``, with the 40000 taken as 32768. ``run_slots`` must give the records, outcomes, DROP_COUNT
and GROUP_INVALID firings of ``run`` on ``group_abort`` and ``group_abort_last``. On
``rtb_linear`` the lateral width of the RTB image must be below that of the single-transmit
image for the points at half and at twice the focal depth, and the bit-exact prediction
must reach the 66 dB target.

On ``focused_point`` it also separates the two parts of the error. The bit-exact output
must agree with the float64 path that uses both trigonometric tables to better than
70 dB, which checks the datapath rounding alone. The error of the tables alone is
measured against the reference and printed for each table. Because the two parts are
uncorrelated, their powers must add up to the bit-exact figure within 0.5 dB, and that
figure must reach the 66 dB target.

The results below were printed by the ``model`` test in the ``make test`` of ``.ci/run``
at 271698b.

========================================  ==================================================
Result on ``focused_point``               Value
========================================  ==================================================
Table phase error, mixer and rotation     7.88e-4 rad each (half step 7.67e-4 rad)
Tone magnitude and phase                  within 5e-5 and 3e-4 rad in both versions
Delay error at the focus                  0.0078 IQ sample (D rounding and position words)
Firing time error                         0.500 cycle at most
Float64 rotation against the formula      6e-13
Bit-exact against float64 with tables     72.2 dB
Trigonometric tables alone                78.6 dB (mixer 84.1 dB, rotation 83.2 dB)
Bit-exact against float64                 71.2 dB (78.6 and 72.2 dB added: 71.3 dB)
Axial peak error at 40 mm                 +0.0035 wavelength (target within 1/8)
Lateral -6 dB width at 40 mm, two-way     0.383 mm (1.24 wavelengths)
Lateral -6 dB width, receive only         0.932 mm (3.03 wavelengths)
========================================  ==================================================

The two-way width moves the point across one line and fires again for every position.
The receive-only width uses 31 lines through one firing, as MLA lines see it.

Cascade
-------

``run_cascade`` in ``rkb_model.py`` models two chips that serve a 256-element linear
probe, chip 0 (primary) with elements 0 to 127 and chip 1 (secondary) with elements
128 to 255. Each chip has its own configuration from its own APB writes, its own
128 channels, its own AFE frames and its own ``tc``. The raw line sum ``S`` of each chip
is computed in both versions. The primary's output is ``(S_0 + S_1) x g / 2^(14 + shift)``
and the secondary's is ``S_1 x g / 2^(14 + shift)``, each with its own gain (both chips
compute the same gain from the whole-probe PROBE_END), followed by each chip's own
compounding. The primary's records carry the cascade-sum flag.

``dv/model/gen_cascade_cases.py`` writes the cascade cases, which the cascade
testbench replays. The pulse-echo simulator runs over all 256 elements, each firing
element at its firing time from TX_REF (times below zero taken as zero), and samples
the secondary's channels a whole
number of core cycles (the lag) after the primary's. Both chips sample the same frame
numbers, so the secondary's sample 0 is the primary's frame number and its ``tc`` is the
primary's plus the lag. Every event sets the cascade reference, with TX_REF the firing
reference over the firing elements of both chips. ``d_0`` is the largest of the two
chips' placements, each made as firmware makes it for a cascaded event, with the
smallest ``tc`` of either chip (-6). The event shift keeps both chips' outputs and
partial sums below 0.75 of the 24-bit range.

=======================  ==========================================  ===========================  ====  ======  =======  ==============
Case                     Events                                      Phantom                      Lag   Frames  Records  Bit-exact
=======================  ==========================================  ===========================  ====  ======  =======  ==============
``cascade_point``        1 focused line at (0, 40) mm, dec 4, 2 to   points at (0, 40), (0, 15),  +1    15510   4 each   70.9 dB,
                         60 mm, 4 firings at sample-0 distances of   (0, 55), (6, 30), (-12, 48)                         69.1 dB
                         1, 4, 7 and 10 cycles                       mm
``cascade_plane``        3 plane waves at -6, 0 and 6 degrees,       80 points, 5 per line at     -1    5729    16 each  69.9 dB,
                         first, accumulate, last, 16 lines 2.4 mm    z = 13 to 35 mm                                     69.3 dB
                         apart, dec 4, 4 to 30 mm, F-number 1.0,
                         CHANNEL fine gain 2.0
``cascade_point_late``   as ``cascade_point``                        as ``cascade_point``         +4    15513   4 each   71.2 dB,
                                                                                                                         69.2 dB
``cascade_point_early``  as ``cascade_point``                        as ``cascade_point``         -4    15510   4 each   71.1 dB,
                                                                                                                         69.2 dB
``cascade_steer``        5 plane waves at -10, -5, 0, 5 and 10       80 points, 5 per line at     +1    9775    16 each  71.8 dB,
                         degrees, first, accumulate, last, probe at  z = 8 to 30 mm                                      71.4 dB
                         z = 0, otherwise as ``cascade_plane``
``cascade_beyond_ref``   1 focused line, focus at (0, 356) mm,       points at (0, 20), (0, 35)   +1    9468    1 each   76.5 dB,
                         TX_REF +700 mm (held at 593.7 mm), dec 4,   and (0, 48) mm                                      75.3 dB
                         10 to 50 mm, 1 firing, CHANNEL fine gain
                         2.0
=======================  ==========================================  ===========================  ====  ======  =======  ==============

The cascade cases are regenerated with ``python3 dv/model/gen_cascade_cases.py [case
...]``, which ``make cases`` runs after the single-chip generator. Bit-exact gives the
error power that the generator printed at 194d330 (``cascade_beyond_ref`` at 294780b) for
the primary, then for the secondary, against the float64 reference with exact trigonometry. As in the single-chip cases, a
figure below 69 dB is reported and the case is still written, while a live tap of either
chip outside the window makes the generator exit with an error. The probe of
``cascade_plane`` lies at z = 5 mm, so that the smallest ``P . n`` and its TX_REF stay
positive. ``cascade_steer`` keeps the probe at z = 0, where TX_REF is negative at every
steered angle (-6.64 mm at 10 degrees). The lag cases reach the secondary's ``tc`` of 11
and -6, the placement bound. The CHANNEL gain of 2.0 lifts the IQ samples of the sparse
plane-wave echoes above the lane rounding. ``cascade_beyond_ref`` sets TX_REF instead of
taking the firing reference. The held reference and the focus depth put the firing times
of the 41 middle elements of each chip beyond 65535 cycles, where they are held, and the
outer elements fire from 65028 cycles on.

Each case has a ``primary`` and a ``secondary`` folder in the format of the single-chip
cases. ``setup.hex`` holds every write up to the CTRL write with the chip's role
(trigger source none on the secondary) and, on the primary, the commit. Neither holds
the ARM write, because the secondary must be armed after the primary's commit message
and before the primary. Meta word 9 holds the chip's trigger source (2 on the primary,
3 for none on the secondary), words 12 and 13 hold the role (1 primary, 2 secondary) and
the lag in core cycles of that chip's AFE clock behind the primary's (signed), and words
14 and 15 are zero.

Not modelled
------------

The model has no notion of cycles beyond the timeline above. It does not model the
cascade messages and their timing, frame-rate errors, AFE resets, the ring wrap and
ring space, DMA FIFO overflow, AXI errors, the test-pattern checker or interrupts.
Aborts are modelled only for the firings that a case names, through the group-valid rule
with the last events that set GROUP_INVALID, and DROP_COUNT (see Datapath), or through the
slot valid bits (see Retrospective transmit beamforming). A refused start of a secondary
is left to the cascade generator, which can call ``SlotBuffer.invalidate``. Of the
counters the model gives only OOW_COUNT, the samples behind SAT_COUNT and that
DROP_COUNT. Of the geometry limits it holds every converted word and every bound of the
delay geometry. Its 64-channel events and channel map are used by the cases ``ch64_lines`` and ``remap``. The
simulator does not model the pulser pattern waveform, element size, directivity or bandwidth, attenuation or multiple
scattering.
