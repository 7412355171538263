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
