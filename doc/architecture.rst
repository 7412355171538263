Rankinite-BF architecture
=========================

The block is built from twelve units around one slot pipeline. Channel data enters
through the AFE ingress, is demodulated to complex baseband and written into a
512-sample window per channel. For every completed IQ sample the event sequencer
launches a slot. In a slot the delay and apodization generators issue one word per lane
and cycle, the 64 lanes interpolate, rotate and weight one channel of one line each,
and the summation forms every line's sample. The compounding buffer and the output DMA
then place the samples into line records in system memory.

Units
-----

==========================  ======================  ===========================================
Unit                        Module                  Storage
==========================  ======================  ===========================================
AFE ingress                 ``rkb_afe_ingress``     4-frame asynchronous FIFO (flops)
IQ demodulator              ``rkb_iq_demod``        flops
Channel delay buffer        ``rkb_chan_buffer``     256 x ``fakeram7_256x32``
Focusing-delay generator    ``rkb_delay_gen``       element table (2 x ``fakeram7_256x32``)
Apodization generator       ``rkb_apod_gen``        flops
Interpolate-and-rotate      ``rkb_lane_array``,     flops
lanes                       64 x ``rkb_bf_lane``
Summation                   ``rkb_summation``       flops
Compounding buffer          ``rkb_compound_buf``    20 x ``fakeram7_2048x39``
Transmit sequencer          ``rkb_tx_seq``          element positions (``fakeram7_128x64``)
Event sequencer             ``rkb_event_seq``       2 banks of 2 x ``fakeram7_2048x39``
Output DMA                  ``rkb_out_dma``         12 x ``fakeregfile_64x64``
APB register file           ``rkb_regfile``         flops
==========================  ======================  ===========================================

Shared definitions live in ``rkb_pkg``. RAMs are reached only through ``rkb_ram_sp``
and ``rkb_ram_1r1w``, clock crossings only through ``rkb_sync``, ``rkb_reset_sync`` and
``rkb_async_fifo``. ``rkb_sqrt_pipe`` and ``rkb_div_pipe`` are the shared square root
and divider pipelines.

Slot pipeline
-------------

Every stage has a fixed offset from the slot launch ``L``, which follows the entry ``E``
of the frame that completes the IQ sample by the offset that the Rankinite-BF interface
specification (Receive timeline) gives. In a cascade role ``E`` is the later of the two
chips' entries of that frame (see Cascade). Nothing in the slot pipeline stalls. Each unit
delays the slot control word (``slot_t``) by its own depth. Lane cycle ``t`` runs from 0
to 31 at dec 4 and 0 to 15 at dec 2. In cycle ``t`` of a 128-channel event the lanes work
on line ``t / 2`` and phase ``t mod 2`` (phase 0 is channels 0 to 63, phase 1 channels 64
to 127). A 64-channel event uses line ``t`` and phase 0. Cycles past the event's lines are
idle.

=========================  ===================  =============================================
Step                       Cycle                Signal
=========================  ===================  =============================================
frame entry                ``E``                ``rkb_afe_ingress.frame_entry_o``
ingress output             ``E + 3``            ``frame_valid_o`` with slot 0 of ``frame_o``
                                                (slot ``j`` at ``E + 3 + j``); sequencer
                                                ``rx_tag_o`` in the same cycle
slot launch                ``L = E + 3``        ``rkb_event_seq.slot_o``
demodulator output         ``E + 18``           ``rkb_iq_demod.iq_valid_o`` for one cycle,
                                                ``iq_o`` held until the next sample
buffer writes              ``L + 18, L + 19``   channels ``k`` then ``k + 64`` of each lane
generator words            ``L + 20 + t``       ``delay_o``, ``weight_o``, ``tag_o`` and
                                                ``tag_copy_o``; ``gain_o`` at ``L + 20``
buffer taps                ``L + 22 + t``       ``rkb_chan_buffer.taps_o``
lane output                ``L + 35 + t``       ``rkb_lane_array.lane_o``
line sum (cascade out)     ``L + 40 + t``       for the cycle ``t`` that ends the line
slot vector after deskew   ``L + 80``           inside ``rkb_summation``
slot word to compounding   ``L + 83``           ``rkb_summation.slot_o``
rounded slot vector        ``L + 84``           ``rkb_summation.sum_o``
compounded slot vector     ``L + 86``           ``rkb_compound_buf.out_o`` with ``record_lines_o``
accumulator write-back     ``L + 87``           inside ``rkb_compound_buf``
DMA FIFO write             ``L + 87``           ``rkb_out_dma`` internal ``fifo_write``
=========================  ===================  =============================================

The DMA FIFO write at ``L + 87`` therefore gives the fixed latency of the Rankinite-BF
interface specification (Receive timeline). A dec-2 slot finishes its lane cycles 16
cycles early and waits in the summation so that the offsets hold at both decimations.

Slot spacing and buffer writes. At dec 2 the slots are at least 18 cycles apart under
drift, with 16 reads and 2 writes. The writes of sample ``d_j`` at ``L + 18`` and
``L + 19`` therefore fall in the two cycles before the slot's first read at ``L + 20``,
and the next sample's writes follow the last read. Writing ``d_j + 1`` overwrites
``d_j - 511``, which is why the read window ends there.

Preparation
-----------

When an event is accepted the sequencer reads the next entry and pulses ``prepare_o``
with ``event_o``. The depth count in ``event_o`` is already held to its range
(Rankinite-BF interface specification, Event entry), and every unit, the receive timeline
included, reads it from there. The transmit sequencer computes the 128 firing times and
hands its reference and the aperture ends (``tx_ref_t``) to the delay generator, whose
preparation computes each line's origin, direction and focal zone. The delay generator
uses the aperture ends and takes the reference again from the positions. The apodization
preparation converts the event's geometry, turns each line's direction and sums the
event's window cumulatively. Each unit raises its ``prep_done_o`` and holds the result in
a second register set until ``fire_o`` makes it current.

Geometry load
-------------

On ARM the sequencer pulses ``load_start_o``. The delay generator reads the element
table through the channel-to-element map, converts each position to 1/4096 spu and
broadcasts one ``geo_beat_t`` per channel. The delay and apodization slices and the
transmit sequencer each keep the beats of their own channels.

Units as built
--------------

AFE ingress
~~~~~~~~~~~

The AFE side writes whole frames into ``rkb_async_fifo`` (4 entries of 1,792 bits, one
register per entry). Its gray pointers cross through two-stage synchronizers, and a frame
read out on the core side raises ``frame_entry_o`` in the cycle that the crossing rule
names. A reset of either side flushes the FIFO. The AFE reset passes a two-stage
synchronizer, and the write side takes frames from the edge after its run flag is set,
which gives the first frame of the Rankinite-BF interface specification (Resets and
errors).

The AFE reset stops writes at once but clears neither pointer, and only the core reset
returns both pointers to zero. Each pointer is held in gray code alone, so a write cut
off by the AFE reset leaves either the old or the new pointer, and both are valid on the
other side. On the core side the AFE reset passes the FIFO's peer reset synchronizer and
two more stages on ``clk_i`` and becomes ``afe_in_reset_o``. While it is high the read
side takes no frame and loads its read pointer with the synchronized write pointer,
which empties the FIFO. It falls four to five core cycles after the AFE side's own
synchronized reset is released, long before the first write two AFE edges later. No
flop on the core side is cleared by the AFE reset, so every core flop sees it on
``clk_i`` edges only. A frame read out just before ``afe_in_reset_o`` rises can enter in
its first cycle. ``afe_in_reset_o`` clears the frame-rate count, restarts the pattern
checker and, in the receive timeline, aborts an open window. The testbench checks that
``afe_in_reset_o``, ``frame_entry_o``, the FIFO's read valid and valid read data, and
the receive timeline's inputs change only on ``clk_i`` edges (``rkb_dv_edge_check``).

The synchronized core reset reaches the write side through the FIFO's own reset
synchronizer on ``afe_clk_i``, which asserts at once and releases on the second
``afe_clk_i`` edge after the reset ends. The write side's run state (``wrun_o``) rises on
the third edge and the first frame is written on the fourth, also where no ``afe_clk_i``
edge fell inside the reset. The ingress check that the FIFO never refuses a frame is
therefore disabled by ``wrun_o`` and not by the two reset inputs.

The core side runs the ramp and PRBS checker on the raw samples and applies
offset and gain on the demodulator's eight-slot channel schedule. The offset is subtracted
as the frame is read out, in the cycle before ``E``. Each AFE lane has one gain
multiplier, which scales channel ``8k + j`` in cycle ``E + 1 + j``. The rounded word is on
``frame_o`` from ``E + 3 + j`` until slot ``j`` of the next frame, so slot 0 comes with
``frame_valid_o`` and the last slot seven cycles later.

An entry restarts the slots. When a frame enters at ``E'`` too soon after ``E`` (a
frame-rate error), the slots of the previous frame from ``j = E' - E - 1`` on are not
written, and the demodulator drops exactly those slots. An AFE reset blocks further
entries but does not stop the slots of a frame that has already entered. At e04c657 the
FIFO never held more than 2 of its 4 entries at frame periods of 9 to 11 cycles
(``make test TESTS=ingress_crossing``).

IQ demodulator
~~~~~~~~~~~~~~

Each of the 16 lanes works on its 8 channels in turn. A lane fetches the word of slot
``j`` from ``frame_i`` in cycle ``E + 4 + j``, one cycle after the ingress writes it, and
mixes it in the next cycle. The shared NCO restarts at sample 0. The mixer reads the
quarter-wave table of the lane rotation. The NCO is kept half a table step ahead of the
phase, so that its top 12 bits are the rounded index, the table is read in the frame cycle
and the quadrant is folded in the next. The polyphase FIR keeps 8 partial sums per
channel, for I and Q, in flops (about 76,000 bits), and every input sample adds to the 8
outputs in flight, so the multiplier count does not depend on the decimation. Each channel
owns one row of partial sums in place, and only the row of the channel in the accumulator
is read and written in a cycle. The row select, write enable and shift of the row are
registered in every lane a cycle ahead, and sample 0 reads the row with no select bit set,
which gives the cleared row. The output of all 128 channels is held for the channel
buffer, which writes it without a copy of its own. A frame closer than the frame period (a
frame-rate error) drops the slots of the previous frame that have not reached the mixer,
so that it is demodulated whole and the frames after it keep their timing. The rows of the
dropped channels stay wrong until the next sample 0 clears them.

Channel delay buffer
~~~~~~~~~~~~~~~~~~~~

Lane ``k`` holds channels ``k`` and ``k + 64`` in four ``rkb_ram_sp`` banks of 256 x 32
bits, bank ``b`` holding the samples with index ``b`` mod 4 and address
``{phase, (index / 4) mod 128}``. A read of four consecutive samples takes one access
per bank. Writes and reads never meet, which is asserted.

Focusing-delay generator
~~~~~~~~~~~~~~~~~~~~~~~~

The loader reads the element table through the channel-to-element map and broadcasts
converted positions. Preparation is sequenced by ``rkb_delay_steps`` over a shared
multiply-add, divider and square root. The operands of every multiply-add step and the
line registers that its results are written to are held in ``rkb_delay_products``. In the
cycle of an issue the step is decoded into one-hot source selects for every operand, and
the line into one-hot line selects, and both are registered. Each line register read, each
operand and each group of written line registers has its own copy of its select, so a
select flop drives at most one register's width (90 loads, for the divider numerator). In
the next cycle the line values and operands are formed by and-or and registered at the
multiply-add and the zone unit, the square root takes the selected end square, and the
line origins are written. The offsets to the focus are written one cycle later from a
register that holds the new origin, so that the saturating adds of the origin and of the
offset fall in different cycles. The first step that reads the offsets follows the
barrier of the point steps. The converter's operand is registered after its word select.
The select copies carry the ``keep`` attribute (see below). Yosys merges copies of a
single bit that are replicated into one vector, so the two copies of the first rotation's
start (one for the reference sweep, one for the first line's direction) are separate
registers. The sequencer counts the operations in flight, so these stages lengthen the
barriers between steps but change no result.

The multiply-add (``rkb_delay_dot2``) forms ``a1 b1 + a2 b2 + addend`` or
``a1 b1 - a2 b2 + addend`` in 5 stages. The absolute cross product and the anchor offset
that two steps take as ``a1`` are formed in the cycle after the operand registers of
``rkb_delay_products``, so that neither sits behind the line select. The first stage
registers the operands, and a step that subtracts its second product negates ``a2``
there. The negation is exact because every ``a2`` source is at most 46 bits wide. The
second stage forms the signed 16 x 16 partial products of the operand pieces, and the
third reduces the 24 partial products of both terms and the addend to a sum and a carry
word with 3:2 compressors and adds the lower 22 bits of the 88-bit result. The fourth and
fifth stages add the next 33 and the last 33 bits with the carry of the part below. The
multipliers of the converter, the front, the reference sweep and the time correction
(``rkb_delay_mult``) take 3 stages in the same way: the partial products, their reduction
with the add of the lower part of the product, and the add of the upper part.

The divider's line values are registered in an operand stage of their own, together with
the magnitudes of the two end cross products, and its numerator and denominator are
formed from them and registered at the divider a cycle later. The divider
(``rkb_delay_sdiv``) registers the denominator's magnitude and the bias ``|den| - 1``
with the operands. In the next stage the numerator, inverted where it is negative, is
added to one addend of 0, 1, ``|den| - 1`` or ``|den|``, which gives the numerator's
magnitude and the bias of a quotient rounded away from zero in one add. That stage adds
the lower 35 bits and the next the upper 55 bits with their carry. The quotient takes its
sign from the signs of both operands, because a zero numerator gives a zero quotient with
either sign. The restoring division then finds one quotient bit per stage, and the divider
returns its result 59 cycles after the operands.

Preparation computes each line's origin and direction and, for a focused event, the focal
zone ends (``rkb_delay_zone``), and ``rkb_delay_params`` holds the result until the
firing. The final values of a line are selected in the cycle after its ``StepFinal`` issue
and registered once more. ``rkb_delay_params`` forms the points, the slopes and the low
halves of its two long sums from those registers and writes the shadow set in the next
cycle, three cycles after the issue. The ALU retires the issue six cycles after it, the
sequencer raises ``prep_done_o`` only once every issue has retired, and ``fire_i`` needs
``prep_done_o``, so every write ends before a firing copies the set.

The transmit reference is not taken from the transmit sequencer's rounded value.
``rkb_delay_ref`` sweeps the channels of the event once, reading the positions that the
slices keep, and finds the largest squared distance from the focus, the smallest from the
virtual source or the smallest projection on the steering vector, exactly. It adds its two
products over two stages, the lower 27 bits first. The front runs up to four output
samples ahead of the slot, and each slice keeps its words in a 32-entry ring until its
lane cycle. The front reads one line per cycle and writes the line's point and transmit
distance into the bank of its output sample in stage 28, after the root of the squared
offset from the focus. The sum of the two squares and the interpolated distance
``lin0 + jh x lin1`` are each added over two stages. Each slice computes ``|p - P|`` with
``rkb_sqrt_pipe`` and subtracts ``tc`` exactly before the final rounding.

Every input of the slices comes from one of eight register copies, one for each group of
eight slices, so no net drives more than eight slices. Each copy is loaded as the single
register it stands for, so the slices see the same values in the same cycles and the
copies add no latency. The loader makes the geometry copies next to ``geo_o``. The copies
of the group delay and the NCO increment follow their registers a cycle late, which is
harmless because both are written only while the sequencer is stopped. The copies carry
the ``keep`` attribute, because yosys would otherwise merge identical flops back into one.
The word cycle counter carries it as well, because each read cycle copy is loaded exactly
like the counter and would be merged with it. The read cycle copies are loaded with the
counter's next value in every cycle and never hold. A hold would feed each copy's output,
which drives eight slices, back into its own input. The time correction offset and tenths
are kept the same way: one master register each (``read_offset_q``, ``read_tenths_q``,
with the ``keep`` attribute) holds the value and drives only the copies, and every copy
loads the master's next value in every cycle. The lane tag (``tag_o``) is loaded into
eight more copies (``tag_copy_o``) in the same cycle, and copy ``g`` drives lanes ``8g``
to ``8g + 7`` of the lane array. ``tag_o`` itself feeds the channel buffer and the tag
delay of the lane array.

Delay error budget
^^^^^^^^^^^^^^^^^^

Every term below reaches the rounding ``D = floor(64 tau + 1/2)`` as a path error. The
fine unit ``f`` is 2^-17 spu (``FineFrac`` = 5), in which the points, both square roots
and the lens are carried. The reference, the transmit distance and the path sums are
carried in 2^-18 spu (``RefFrac`` and ``DtxFrac`` = 6), and the ranges and values of the
focal zone ends in 2^-24 spu (``ZoneFrac`` = 12). One spu of path is 64 units of ``D`` at
dec 2 and 32 at dec 4, so ``f`` is 0.00049 unit at dec 2. A term of worst error ``e`` can
change the rounding only of taps whose ``64 tau`` lies within ``e`` of a half-integer,
which is at most ``2e`` of all taps for an error of either sign and ``e`` for a one-sided
error. The figures are for dec 2 and halve at dec 4.

==========================  ==============================================  ==========  ===========
Term                        Arithmetic                                      Worst (f)   Taps, dec 2
==========================  ==============================================  ==========  ===========
Receive distance            exact square, root truncated to ``f``           -1 to 0     0.05 %
Transmit distance           as above, one ``f`` added on the far side of    -1 to +1    0.10 %
                            the focus and for a virtual source
Line points                 coordinates rounded to ``f``                    +-1.41      0.14 %
Line directions             rotation carried in 2^-44, copy rounded to      +-0.1       0.01 %
                            2^-30, 16 lines, range up to 1,100 spu
Transmit reference          ``R`` root of the exact maximum and ``M``       -0.5 to     0.04 %
                            exact, both rounded to 2^-18 spu                +0.25
Lens                        rounded to ``f``, scale 22817014 / 2^18          +-0.74      0.07 %
                            for 87.04
Reference and lens          sum kept in 2^-18 spu, next to roots in ``f``   +-0.5       0.05 %
Zone and plane distance     linear form in 2^-40 spu, rounded to 2^-18      +-0.25      0.02 %
                            spu
Zone ends                   end values and ranges rounded to 2^-24 spu,     +-2         0.20 %
                            cross products to 2^-32 spu from the direction
                            in 2^-44, slope to 2^-28, at the slope limit
                            (see below)
Time correction             exact, split into an offset and tenths          0           0
Element positions, sound    converted positions are the specified ones      0           0
speed scale
==========================  ==============================================  ==========  ===========

Both square roots truncate, and the truncation is offset where it is made. A distance
away from the focus gets one ``f`` back, a distance toward it loses and regains about
the same, and the zone and plane distance gets half an ``f`` for the receive root, so
no path is biased by more than a fraction of ``f``. The worst sum outside a focal zone
is about 5.3 ``f`` (0.0026 unit of ``D`` at dec 2), so at most 0.5 % of the taps at dec 2
and 0.26 % at dec 4 can round apart from the rule. The quotients of the focal zone are
rounded rather than truncated for the same reason. The terms are small and mostly
independent, so far fewer do. The fine unit of 2^-17 spu is the finest that keeps the slice
offsets at 31 bits, which split into 16-bit pieces for the squares. The transmit
distance and the path sum have one more bit than the roots, so the reference and lens of
an event, a constant for all its taps, reach the final rounding unrounded. Because every
other part of the path is a multiple of ``f``, that constant can still move the rounding
of an event's taps by up to half an ``f``.

Inside a focal zone the transmit distance is a line through one end of the zone at the
zone slope ``s``, so an error in the range of either end reaches the path multiplied by
``s``, which goes up to 512 for two firing elements under a distant focus. The ranges and
values of the ends are therefore carried in 2^-24 spu, and the cross products
``cross(A - F, u_l)`` and ``cross(B - F, u_l)`` that divide them in 2^-32 spu. Rounding a
range costs up to ``s / 256`` f, the 2 f of the table at the slope limit. Rounding its
cross product costs up to ``s r / (65536 |cross|)`` f for an end at range ``r``. For two
firing elements ``a`` apart ``s`` is close to ``2 |cross| / a``, so this term is about
``r / (32768 a)`` f and reaches 2 f for an end 65,536 apertures along the line. An error
``e`` in a component of the line direction moves the range of an end by up to about
``1.4 r e |A - F| / |cross|``, which the slope multiplies as well. The rotation therefore
carries each direction in 2^-44 (rounded at every line), the cross products of the ends
take that value, and the points and all other products take its copy rounded to 2^-30. The
multiply-add forms the anchor term ``s (r_0 - r_anchor)`` as the anchor offset in 2^-18
spu times ``s``, less the six lower bits of the anchor range times ``s`` shifted down by
six bits. The shift truncates by less than 2^-40 spu.

The time correction has a bias of its own that the budget leaves out, because the
specification fixes it. A frame is sampled 2.5 cycles before its entry on average, but
``tc`` counts the ``CrossingLatency`` of the Rankinite-BF interface specification (AFE
deserializer), which is half a cycle more. Every delay of a firing is therefore
computed for a sample time half a core cycle (1.18 ns) early, and ``D`` exceeds the
physical delay by 0.05 / dec sample, 1.6 units at dec 2 and 0.8 at dec 4. The shift is
common to every channel and line, so it does not defocus. It moves the image by 0.9 µm
in range and turns its phase by 2.1 degrees at 5 MHz and 6.4 degrees (0.11 rad) at 15
MHz. The reference model follows the same rule, so the accuracy figures do not contain
it.

Delay generator results
^^^^^^^^^^^^^^^^^^^^^^^

In the delay generator test at 1262811, 9,287 of 49,165,248 delay words (0.0189 %) round
apart from the rule, each within 0.0019 unit of a half-integer, and the worst
``abs(D - 64 tau)`` is 0.502. Of the 2,569,472 focal zone words among them 478 round
apart (``make test TESTS=delay_gen``).

========================================================  ========================  ========================================
Measurement                                               Result                    Make target
========================================================  ========================  ========================================
Steep focal zones of slopes 240, 480 and 512, focal zone  13 of 16,256 (0.080 %)    ``make test TESTS=delay_gen.steep_zone``
words rounded apart
Same, largest distance of ``64 tau`` from a half-integer  0.00079                   ``make test TESTS=delay_gen.steep_zone``
where ``D`` rounds apart
Same, worst ``abs(D - 64 tau)``                           0.5008                    ``make test TESTS=delay_gen.steep_zone``
Random foci, ratios of the end's range to the firing      39 of 116,544, each       ``make test TESTS=delay_gen.steep_random``
spacing from 20 to 40,000 (300 events), focal zone words  within 0.0010 unit of a
rounded apart                                             half-integer
Same, worst ``abs(D - 64 tau)``                           0.5010                    ``make test TESTS=delay_gen.steep_random``
========================================================  ========================  ========================================

The longest preparation is counted from the transmit reference. In the delay generator
test it is 784 cycles from the reference and 836 cycles from ``prepare_i``, against the
1,000 cycles that the Rankinite-BF interface specification (Triggers) allows, which the
test checks (``make test TESTS=delay_gen`` at 1262811).

Apodization generator
~~~~~~~~~~~~~~~~~~~~~

The preparation (``rkb_apod_prep``) converts the event's geometry words through one
multiply-accumulate pipeline, turns each line's direction by the rotation step, takes
both probe ends as lateral offsets from every line origin and sums the event's window
cumulatively. ``rkb_apod_gen`` holds the result until ``fire_i`` makes it current.

From the firing on, ``rkb_apod_depth`` works ahead of the slots, one depth at a time,
and keeps its results in a ring until the slot of that depth. For each depth it forms the
reciprocal aperture with ``rkb_div_pipe``. For each line it finds the window indices of
the probe ends, the window sum inside the probe from the cumulative sums and the edge
renormalization gain ``16384 W_tot / W_in`` with a second ``rkb_div_pipe``, limited to
GAIN_MAX. The front (``rkb_apod_front``) forms each line's origin, point and slopes in
its lane cycle and passes them on with the depth's aperture scale. The slices compute the
lateral offset, the window index, the directivity test on squared values and the masks.
The gains of all lines are loaded into ``gain_o`` at the depth's slot and held until the
next one.

The line word, the geometry beat, the dead flag, the directivity cutoff and the selected
window reach the slices through eight register copies with the ``keep`` attribute, one for
each group of eight slices, as in the focusing-delay generator. The front makes the line
word copies itself. The window copies (8,192 flops) follow the window table a cycle late,
which is harmless because the table is written only while the sequencer is stopped.

Lanes
~~~~~

Each lane interpolates with the Lagrange table, rotates with a quarter-wave form of the
trigonometric table and weights. Every stage holds at most one multiply or one add in
series, for 15 stages from the delay word to the lane output, two of them in the
channel buffer. The lanes take their valid bit from the tag copies (``tag_copy_i``), one
copy for each group of eight lanes, and the out-of-window count of a group uses the same
copy.

Summation
~~~~~~~~~

The adder tree reduces the 64 lane outputs with carry-save compressors, two levels per
stage, and ends in one 24-bit add, because a plain tree with one add per stage does not
fit the five stages to ``L + 40``. The deskew stage delays every line sum in every role by
one cycle more than the partner-sum window of the Rankinite-BF interface specification
(Cascade), so that a partner sum driven at the end of the window has reached its receive
register when the own sum is due, and a primary adds the partner sum in a stage of its
own. One shared renormalization pipeline rounds each line as it arrives. The slot word
leaves one cycle ahead of its rounded vector.

Compounding buffer
~~~~~~~~~~~~~~~~~~

One ``rkb_ram_sp`` of 2,048 x 768 bits holds the accumulators of all 16 slots at one depth
per word. The slot word, the rounded vector and the abort are registered at the ports,
because the RAM macros are placed in rows away from the die edge and a path from a port
has no time for logic there. The slot reads its depth from the registered slot word at
``L + 84``. At ``L + 85`` the read word is rotated from slot order into line order on its
way to the adders, so the add and ``out_o`` at ``L + 86`` stay in line order. The result
is rotated back into slot order in a register stage and written at ``L + 87``. Slots are
at least 18 cycles apart, so a read never meets a write and a depth is written back long
before the next event reads it. The line roles, the slot valid bits and the record masks
are described in Retrospective transmit beamforming below.

Output DMA
~~~~~~~~~~

The DMA FIFO is one ``rkb_ram_1r1w`` of 64 x 768 bits. A firing of at most 8 lines keeps
two consecutive depths in one entry, the even depth in the lower half, so the FIFO holds
128 slots of such a firing and covers the same time at dec 2 as 16 lines at dec 4. A
ping-pong transpose buffer of 8 entries turns 8 depths of 16 lines into one 64-byte burst
per line. Up to 8 firings are tracked in descriptors that hold their event and firing tags
and the ring offset and sequence number of their first record, so an abort or an AXI error
rolls back only what it must.

The AXI writer holds up to 64 bursts from their first beat to their response and a
queue of one burst of W beats. W beats leave whenever the queue holds one and WREADY
allows, without waiting for the address or for the responses of earlier bursts. An
address is issued as soon as its burst's first beat is queued, unless the outstanding
limit of the Rankinite-BF interface specification (AXI4 write master) is reached, so W
data can lead its address by up to 32 bursts. Responses return in address order and
carry the firing tag of their burst.

The outstanding limit is sized for a slave that answers up to 200 cycles after the last
beat. At 16 lines and dec 4 the DMA writes one burst every 20 cycles on average. A slave
stalled on half its cycles must take them at twice that rate while it is free, which keeps
about 20 bursts in flight at a 200-cycle response latency. At d151c7a the writer reached
the limit under that load and the FIFO peaked at 42 of 64 entries, the same peak as
without the response latency (``make test TESTS=top_throughput.latency``).

``rkb_out_dma`` holds the FIFO write point, the firing descriptors with their kills and
in-order retirement, and the drop and overflow counts. An even depth of a packed firing
waits in a half-entry register for its partner, and is written alone when it is the
firing's last depth or the firing is killed, so the entry count of a killed firing is
always complete in the FIFO. ``rkb_dma_fill`` reads a firing's FIFO entries into the
two transpose banks, two depths per packed entry, and discards those of a killed or
unallocated firing. ``rkb_dma_drain`` sends a full bank as line-major bursts and writes
each line's header after its last data burst. The record layout, the descriptor type
and the ring arithmetic are shared through ``rkb_dma_pkg``. A core reset clears the
writer's queues, so bursts in progress at the reset are abandoned and the AXI port must
be reset with the core. At e04c657 the FIFO peaked at 36 to 47 of 64 entries with 16
lines at dec 4, 36-cycle slots and the slave stalled on about 58% of cycles in runs up to
850 cycles (``make test TESTS=out_dma.throughput``).

Transmit sequencer
~~~~~~~~~~~~~~~~~~

At preparation the element positions are read from a ``rkb_ram_sp`` of 128 x 52 bits, one
channel per cycle, through a pipeline that forms the squared distance or the projection
and a square root. Whether a channel fires is decided in the same pass, as its position is
read, from the aperture and dead mask applied per element, so one element lookup serves
every channel. A second pass turns each path into a firing time in core cycles, one
channel per cycle through four registered steps: the path is read, its lead on the
reference is taken, the lead is converted to cycles with rounding and saturation, and the
firing time is written. Each channel then plays the event's pattern from its own start
cycle. The start cycles are found by comparing every channel's firing time with one shared
count of the cycles since the first pulse, and a channel's pattern ends at the pattern
length found once for the event, so the channels do not look up the end marker themselves.

Cascade
~~~~~~~

One build serves the single, primary and secondary roles, chosen by CTRL. Both
cascade ports are registered on output and input. The cascade link holds the received
marker word in ``mark_in_q``, which is cleared in the single role.

Start. The trigger unit offers each trigger one cycle before its registered pulse. A
primary accepts on that early pulse, drives the start message in the next cycle and
fires one cycle later, which is the cycle in which a single chip fires. A secondary
compares the start message on ``casc_mark_i`` with its prepared event in the cycle the
message enters the receive register, checks that it will be ready in the next cycle and
registers the result. ``fire_o`` then rises from that flop in the cycle the receive
register shows the start, and only a CMD.STOP in that cycle can still hold it back. This
puts the 16-bit compare on the path from the ``casc_mark_i`` port, which the constraints
give three quarters of the period. Both chips therefore fire 64 cycles before the common
first pulse. A refused start is recorded, and once the secondary is ready again it reads
the named entry only to step past it, so the following firing is prepared.

Frame pairing. The receive timeline brings each of its own frames in a window to a pairing
stage at ``E + 2``, where the partner's marker of the same frame leaves the receive
register at ``P + 2``. A frame whose marker has not come waits in a one-entry register,
and a marker whose frame has not come waits in another, each with an age count. The launch
is registered from the stage or the wait register in the cycle the pair completes, which
gives ``max(E, P) + 3``. A frame still unpaired at the age ``CascadeSkewLimit`` is a
cascade error, and an older marker is dropped. The secondary opens its window
``CascadePairWindow`` cycles before the first pulse and treats its first frame as
provisional: if no marker of the primary's frame 0 arrives within ``CascadePairWindow``
cycles of it, the timeline clears its sample-0 state without an error, so the next frame
restarts the NCO, the decimation and ``tc`` (``CascadePairWindow`` equals
``CascadeSkewLimit``). The demodulator always follows the chip's own frames, and the
channel buffer writes are timed from the launch, so they wait with it.

Sums, aborts and commits. The primary's deskew compares line, depth, event, firing and
frame tag, where the tag is the index of the frame that completes the slot's IQ sample.
Every cascade error enters the timeline as an abort of the firing in flight, which is
counted once and sent as an abort message. An abort that finds the marker port taken by a
start message or by another abort waits in a register of its kind, so no message is
dropped. In both cascade roles the sequencer fetches event 0 ``CascadePrepareDelay``
cycles after a frame boundary, the delay of the Rankinite-BF interface specification
(Cascade, Commit). A secondary whose last firing was aborted holds this count until the
primary's abort message of that firing leaves the receive register, because the primary
reaches its boundary, and sends the commit message, only after it has taken the
secondary's abort message. The hold ends after ``AbortReplyLimit`` (8) cycles when no
message comes, as from a primary in core reset, and a STOP ends it too.

The secondary takes a commit message while it is stopped, loads the geometry, waits to
fetch event 0 or is at its boundary. It also takes it while it has fired nothing since
its ARM, its boundary or the last start that it refused (``unfired_q`` of
``rkb_event_fsm``, and the cycle of the refusal itself), because the primary's next start
after the message names event 0 of the committed frame. A message that finds a fetch or
a preparation in flight waits for its end, and the sequencer swaps and returns to the
fetch of event 0, dropping what it took from the old bank. A ready sequencer swaps in the
cycle of the message unless it takes a start in that cycle, and a pending STOP leaves the
swap to the first stopped cycle. The resynchronization of a start refused from the
message on is kept over this restart and made in the new frame, or dropped when the
named event lies beyond it. At any other time the message is kept until the next
boundary, so no swap falls into a fetch or a preparation.

A resynchronization that is still pending when the message arrives names a firing of the
old frame. It is moved aside into ``old_step_q`` and made in the old bank first (old-frame
step), and no swap is made until the step ends. The step starts in the first cycle with
no fetch or preparation in flight, at the end of the geometry load, or in the cycle in
which the secondary would fetch event 0 after a boundary that it reaches first. It reads
the named entry and any skipped entries after it from the old bank. When the named
firing is the last of the old frame, the step ends at that frame's boundary, where
FRAME_COUNT advances and the banks swap, and event 0 of the new bank is fetched after the
settle count as after any boundary. Otherwise the step ends at the next firing of the old
frame, which is not prepared, and the secondary swaps there and fetches event 0 of the
new bank. A step past a refused start that is already in progress when the message
arrives ends in the same way. A start refused while the step is owed or in progress
names a firing of the new frame, and its resynchronization is made after the swap. A
STOP cancels a step that has not ended, and the swap falls into the first stopped cycle.

Event sequencer and register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rkb_event_seq`` joins five modules. ``rkb_event_fsm`` fetches the entries, steps
through the firings of a frame and swaps the banks at the boundary. ``rkb_cascade_link``
holds the partner's marker word, decides a secondary's starts and sends the messages.
``rkb_event_table``, ``rkb_rx_timeline`` and ``rkb_trigger`` hold the table, the receive
window and the trigger sources.

A STOP during the geometry load or a preparation does not cut it short. The sequencer
waits in ``SeqLoad`` or ``SeqPrepWait`` until the units report done and then in
``SeqStopping`` until the event in flight has drained. A unit's done rises only when
none of its operations is left in a pipeline. The delay steps, the transmit sequencer
and the geometry loader assert that no prepare or load start arrives while one is. The
delay steps count the operations in the shared divider, root and multiply-add pipelines
and would lose that count if prepared again with operations in flight, and the transmit
sequencer takes a prepare only when idle or done. The apodization preparation can be
restarted at any time, because its 6-stage multiply-accumulate drains during the 40
cycles of the new conversion, before any result is read.

The event table is two banks of ``rkb_ram_sp`` of 4,096 x 32 bits, cleared by a sweep
after reset. The receive timeline counts frames since sample 0, launches a slot for
every completed IQ sample and detects frame gaps. The register file forwards table
accesses and holds PREADY low until the owning unit answers. A register read is decoded
in its first access cycle into a data flop, which drives PRDATA in the second. Table
read data is passed on only while the unit's ready is high, so no path runs from PADDR
to PRDATA.

Retrospective transmit beamforming
----------------------------------

Retrospective transmit beamforming (RTB) is built as a generalization of compounding. The
focused mode already gives every point the virtual-source transmit distance of its own
event, so the contributions of successive focused events to one image line add up
coherently, and the delay, apodization front and transmit units are unchanged. The
event sequencer zeroes LINE_BASE and LINE_STEP in ``event_o`` when CTRL.rtb is clear and
puts ``rtb``, the slot of line 0 (LINE_BASE mod 16) and LINE_STEP into every slot word.

Roles and slots. ``rkb_line_roles`` forms the line-order masks of the covered lines, the
lines with an earlier and a later contribution and the record prefix from the slot word.
Line ``l`` uses slot ``(base + l) mod 16``. An event with CTRL.rtb clear takes all 16
lines with its compound role, which is the behaviour of release 1.0.

Buffer. The word read at ``L + 84`` is rotated into line order on its way to the adders
at ``L + 85``, so the add and ``out_o`` stay in line order at the cycles of release 1.0
and the latency is unchanged. The result word is rotated back into slot order in a
register stage and written at ``L + 87``, one cycle later than before. No read sees the
later write, because the next slot reads at least 18 cycles after. Each slot of the
written word takes the new sum, the saturated sum with the accumulator, or the value read
(a slot that the event does not use), and a first event, which does not read, writes zero
into the slots it does not use. The rotators are two 768-bit multiplexers of four levels.

Slot valid bits. ``rkb_slot_valid`` holds one bit per slot. It decides at an event's first
slot which last-role lines keep their records and clears their bits, clears every bit at
the first slot of a group's first event and on any abort or refused start, and sets the
bits of the first-role slots when the event's last slot leaves with no abort or refused
start in the ``CompoundOutOffset`` cycles before it. The record masks (prefix, kept lines
and lines with an earlier contribution) go to the DMA with every slot word. An event whose
record lines are all dropped carries the drop mark on its slots, as a last event of an
invalid group did before.

Gain. ``rkb_apod_depth`` multiplies each line's renormalization gain by its LINE_WEIGHT
entry in a pipeline stage of its own after the divider and the GAIN_MAX limit, for RTB
events only. The gains are formed ahead of their slot, so the extra stage does not move
``gain_o``.

DMA. At an event's first slot the DMA allocates one record per kept line in line order
and counts the prefix lines that were not kept. Each descriptor keeps the kept-line mask,
the LINE_BASE and the earlier mask, and the drain walks the mask to the next set bit for
each record, writing the image line and the compounded flag into its header.

Accuracy budget
---------------

The accuracy target of the Rankinite-BF interface specification (Limits) is taken against
the float64 reference of the reference model, which uses the delays ``D``, the index rules
and the programmed tables of the specification without rounding and with exact
trigonometry. The model measures each error source alone by changing one stage of its
float64 path and comparing the result with the reference:

* mixer table: the mixer takes ``C4`` and ``S4`` at ``k = rnd(phi, 20) mod 4096`` in place
  of the exact cosine and sine;
* rotation table: the rotation takes ``C4`` and ``S4`` at its 12-bit index;
* delay quantization: interpolation and rotation use ``64 tau`` in place of ``D``, with the
  Lagrange weights evaluated at the exact fraction and the rotation at the exact phase;
* datapath rounding: the bit-exact prediction against the float64 path that uses the table
  in both the mixer and the rotation.

The total is the bit-exact prediction against the reference. The delay quantization is
part of the specification and of the reference, so it is not contained in the total. It
shows what the step of 1/64 IQ sample costs against exact delays. The table errors and
the rounding are uncorrelated, and the powers of both tables together and of the
rounding add up to the total within 0.5 dB. Figures are in dB of error power below the
signal power over all records of a case, as ``make cases`` printed them at 71046cd. The
table does not contain the window-edge cases ``window_edge`` and ``window_cut``.

===================================  ===========  ==============  ==================  =================  ===========  =========
Case                                 Mixer table  Rotation table  Delay quantization  Datapath rounding  Both tables  Total
===================================  ===========  ==============  ==================  =================  ===========  =========
``focused_point``                    84.1 dB      83.2 dB         47.2 dB             72.2 dB            78.6 dB      71.2 dB
``focused_speckle``                  80.6 dB      77.4 dB         46.4 dB             69.7 dB            75.7 dB      68.8 dB
``focused_mla8``                     83.6 dB      82.9 dB         54.0 dB             73.7 dB            78.7 dB      72.8 dB
``plane_compound``                   82.0 dB      74.3 dB         44.0 dB             69.3 dB            73.4 dB      67.9 dB
``ensemble``                         83.5 dB      82.2 dB         51.0 dB             76.3 dB            79.0 dB      74.5 dB
``dec2_point``                       83.6 dB      83.1 dB         60.1 dB             76.3 dB            78.7 dB      74.1 dB
``focused_lines``                    81.2 dB      81.0 dB         54.7 dB             79.2 dB            77.2 dB      75.0 dB
``ensemble_lines``                   84.9 dB      79.5 dB         51.0 dB             77.2 dB            78.5 dB      74.9 dB
``edge_clip``                        78.6 dB      71.6 dB         42.8 dB             69.9 dB            70.7 dB      67.7 dB
``dead_centre``                      89.6 dB      79.8 dB         50.5 dB             78.5 dB            78.6 dB      75.7 dB
``steered_cutoff``                   83.0 dB      81.6 dB         52.2 dB             78.1 dB            77.9 dB      75.4 dB
``convex_sector``                    82.0 dB      75.9 dB         45.3 dB             70.2 dB            74.6 dB      68.7 dB
``phased_sector``                    86.4 dB      82.7 dB         55.2 dB             73.7 dB            80.4 dB      72.8 dB
``diverging_compound``               83.8 dB      80.0 dB         49.9 dB             77.6 dB            78.2 dB      75.0 dB
``focal_zone``                       84.2 dB      79.7 dB         50.3 dB             74.9 dB            78.4 dB      73.2 dB
``compound32``                       82.2 dB      84.1 dB         56.1 dB             79.1 dB            78.6 dB      75.9 dB
``phase_sweep``                      84.2 dB      83.8 dB         52.2 dB             79.1 dB            79.3 dB      76.0 dB
``cascade_point`` primary            85.7 dB      86.6 dB         54.0 dB             71.3 dB            81.3 dB      70.9 dB
``cascade_point`` secondary          85.9 dB      84.5 dB         48.3 dB             69.4 dB            80.1 dB      69.1 dB
``cascade_plane`` primary            80.9 dB      72.9 dB         42.9 dB             73.9 dB            72.0 dB      69.9 dB
``cascade_plane`` secondary          80.2 dB      72.4 dB         42.3 dB             73.4 dB            71.5 dB      69.3 dB
``cascade_point_late`` primary       86.4 dB      87.1 dB         55.0 dB             71.6 dB            82.1 dB      71.2 dB
``cascade_point_late`` secondary     87.2 dB      84.5 dB         52.3 dB             69.5 dB            80.9 dB      69.2 dB
``cascade_point_early`` primary      85.1 dB      87.5 dB         54.0 dB             71.4 dB            81.3 dB      71.1 dB
``cascade_point_early`` secondary    84.5 dB      84.3 dB         48.3 dB             69.5 dB            79.8 dB      69.2 dB
``cascade_steer`` primary            82.7 dB      75.3 dB         45.2 dB             75.5 dB            74.3 dB      71.8 dB
``cascade_steer`` secondary          82.0 dB      74.9 dB         44.7 dB             75.0 dB            73.9 dB      71.4 dB
===================================  ===========  ==============  ==================  =================  ===========  =========

Every case reaches the target. The smallest margins are in ``edge_clip`` (67.7 dB) and
``plane_compound`` (67.9 dB). With the mixer on the 4096-step table the datapath
rounding is the largest term in every single-chip case, at 69.3 to 69.9 dB in
``focused_speckle``, ``plane_compound`` and ``edge_clip``. The rotation table is the
larger table term in most cases and the largest term of all in ``cascade_plane`` and
``cascade_steer``, down to 71.6 dB in ``edge_clip``, so a finer rotation step is the next
table change that would raise the plane-wave and edge cases.
