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
and reciprocal pipelines.

Slot pipeline
-------------

Every stage has a fixed offset from the slot launch ``L``, which is
``SlotLaunchOffset`` = 3 cycles after the entry ``E`` of the frame that completes the IQ
sample. Nothing in the slot pipeline stalls. Each unit delays the slot control word
(``slot_t``) by its own depth. Lane cycle ``t`` runs from 0 to 31 at dec 4 and 0 to 15
at dec 2. In cycle ``t`` of a 128-channel event the lanes work on line ``t / 2`` and
phase ``t mod 2`` (phase 0 is channels 0 to 63, phase 1 channels 64 to 127). A
64-channel event uses line ``t`` and phase 0. Cycles past the event's lines are idle.

=========================  ===================  =============================================
Step                       Cycle                Signal
=========================  ===================  =============================================
frame entry                ``E``                ``rkb_afe_ingress.frame_entry_o``
ingress output             ``E + 3``            ``frame_valid_o``, ``frame_o``; sequencer
                                                ``rx_tag_o`` in the same cycle
slot launch                ``L = E + 3``        ``rkb_event_seq.slot_o``
demodulator output         ``E + 18``           ``rkb_iq_demod.iq_valid_o``, held 18 cycles
buffer writes              ``L + 18, L + 19``   channels ``k`` then ``k + 64`` of each lane
generator words            ``L + 20 + t``       ``delay_o``, ``weight_o``, ``tag_o``;
                                                ``gain_o`` at ``L + 20``
buffer taps                ``L + 22 + t``       ``rkb_chan_buffer.taps_o``
lane output                ``L + 35 + t``       ``rkb_lane_array.lane_o``
line sum (cascade out)     ``L + 40 + t``       for the cycle ``t`` that ends the line
slot vector after deskew   ``L + 79``           inside ``rkb_summation``
rounded slot vector        ``L + 83``           ``rkb_summation.sum_o``
compounded slot vector     ``L + 85``           ``rkb_compound_buf.out_o``
DMA FIFO write             ``L + 86``           ``rkb_out_dma`` internal ``fifo_write``
=========================  ===================  =============================================

The DMA FIFO write is therefore ``FrameToFifoLatency`` = 89 cycles after the frame
entry. A dec-2 slot finishes its lane cycles 16 cycles early and waits in the summation
so that the offsets hold at both decimations.

Slot spacing and buffer writes. At dec 2 the slots are at least 18 cycles apart under
drift, with 16 reads and 2 writes. The writes of sample ``d_j`` at ``L + 18`` and
``L + 19`` therefore fall in the two cycles before the slot's first read at ``L + 20``,
and the next sample's writes follow the last read. Writing ``d_j + 1`` overwrites
``d_j - 511``, which is why the read window ends there.

Preparation
-----------

When an event is accepted the sequencer reads the next entry and pulses
``prepare_o`` with ``event_o``. The transmit sequencer computes the 128 firing times
and hands its reference (``tx_ref_t``) to the delay generator, whose front computes
each line's origin, direction and focal zone. The apodization front converts the
event's aperture data. Each unit raises its ``prep_done_o`` and holds the result in a
second register set until ``fire_o`` makes it current.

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
register per entry). Its gray pointers cross through two-stage synchronizers, and a
frame read out on the core side raises ``frame_entry_o`` in the cycle that the crossing
rule names. A reset of either side flushes the FIFO, and the first frame after a reset
is the one sampled on the fourth AFE edge after the raw release. The core side runs the
ramp and PRBS checker on the raw samples and applies offset and gain in three stages.
The offset is subtracted as the frame is read out, in the cycle before ``E``. Channels
``c`` and ``c + 64`` share one of 64 gain multipliers, in cycles ``E`` and ``E + 1``,
and their rounded samples are written in ``E + 1`` and ``E + 2``. The pairing needs
entries at least two cycles apart, which the frame-rate rule more than covers.
In test the FIFO never held more than 2 of its 4 entries at frame periods of 9 to 11
cycles (``tb_ingress_crossing``).

IQ demodulator
~~~~~~~~~~~~~~

Each of the 16 lanes works on its 8 channels in turn. The shared NCO restarts at sample
0. The polyphase FIR keeps 8 partial sums per channel, for I and Q, in flops (about
76,000 bits), and every input sample adds to the 8 outputs in flight, so the multiplier
count does not depend on the decimation. Each channel owns one row of partial sums in
place, and only the row of the channel in the accumulator is read and written in a
cycle. The row select, write enable and shift of the row are registered in every lane a
cycle ahead, and sample 0 reads the row with no select bit set, which gives the cleared
row. The output of all 128 channels is held for the channel buffer, which writes it
without a copy of its own. A frame closer than the frame period (a frame-rate error)
drops the slots of the previous frame that have not reached the mixer, so that it is
demodulated whole and the frames after it keep their timing. The rows of the dropped
channels stay wrong until the next sample 0 clears them.

Channel delay buffer
~~~~~~~~~~~~~~~~~~~~

Lane ``k`` holds channels ``k`` and ``k + 64`` in four ``rkb_ram_sp`` banks of 256 x 32
bits, bank ``b`` holding the samples with index ``b`` mod 4 and address
``{phase, (index / 4) mod 128}``. A read of four consecutive samples takes one access
per bank. Writes and reads never meet, which is asserted.

Focusing-delay generator
~~~~~~~~~~~~~~~~~~~~~~~~

The loader reads the element table through the channel-to-element map and broadcasts
converted positions. Preparation computes each line's origin and direction and, for a
focused event, the focal zone ends with a bit-serial divider. The front runs up to four
output samples ahead of the slot, and each slice keeps its words in a 32-entry ring
until its lane cycle. Each slice computes ``|p - P|`` with ``rkb_sqrt_pipe``, applies
the lens term as a fixed-point constant and subtracts ``tc`` exactly before the final
rounding. The unit test measured a worst error of 0.553 of 1/64 sample over 48.9
million words (``tb_delay_gen``).

Apodization generator
~~~~~~~~~~~~~~~~~~~~~

The front computes per line and slot the reciprocal aperture with ``rkb_div_pipe`` and
the edge renormalization gain from the cumulative window table, which is rebuilt from
the window table when the sequencer starts. The slices compute the lateral offset, the
window index, the directivity test on squared values and the masks.

Lanes
~~~~~

Each lane interpolates with the Lagrange table, rotates with a quarter-wave form of the
trigonometric table and weights. Every stage holds at most one multiply or one add in
series, for 15 stages from the delay word to the lane output, two of them in the
channel buffer.

Summation
~~~~~~~~~

The adder tree reduces the 64 lane outputs with carry-save compressors, two levels per
stage, and ends in one 24-bit add, because a plain tree with one add per stage does not
fit the five stages to ``L + 40``. The deskew stage delays every line sum by 8 cycles in
every role, and a primary adds the partner sum in a stage of its own. One shared
renormalization pipeline rounds each line as it arrives.

Compounding buffer
~~~~~~~~~~~~~~~~~~

One ``rkb_ram_sp`` of 2,048 x 768 bits holds the accumulators of all 16 lines at one
depth per word. Each slot reads its depth early and writes it at the end. The
group-valid flag is cleared by any abort inside a group and when a last event uses it.

Output DMA
~~~~~~~~~~

The DMA FIFO is one ``rkb_ram_1r1w`` of 64 x 768 bits. A ping-pong transpose buffer of
8 entries turns 8 depths of 16 lines into one 64-byte burst per line. The ring
allocator tracks up to 8 firings with their event and firing tags, so an abort or an
AXI error rolls back only what it must. The AXI writer keeps at most 8 bursts
outstanding. In test the FIFO peaked at 36 to 47 of 64 entries with 16 lines at dec 4,
36-cycle slots and the slave stalled on about 58% of cycles in runs up to 850 cycles
(``tb_out_dma.throughput``).

Transmit sequencer
~~~~~~~~~~~~~~~~~~

At preparation the element positions are read from a ``rkb_ram_sp`` of 128 x 52 bits,
one channel per cycle, through a pipeline that forms the squared distance or the
projection and a square root. A second pass turns each path into a firing time in core
cycles. Each channel then plays the event's pattern from its own start cycle. The
start cycles are found by comparing every channel's firing time with one shared count
of the cycles since the first pulse, and a channel's pattern ends at the pattern length
found once for the event, so the channels do not look up the end marker themselves.

Event sequencer and register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event table is two banks of ``rkb_ram_sp`` of 4,096 x 32 bits, cleared by a sweep
after reset. The receive timeline counts frames since sample 0, launches a slot for
every completed IQ sample and detects frame gaps. The register file forwards table
accesses and holds PREADY low until the owning unit answers.
