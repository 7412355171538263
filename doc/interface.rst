Rankinite-BF interface specification
====================================

Rankinite-BF is a 128-channel ultrasound transmit and receive beamformer. Channel data
arrives from an AFE deserializer, is demodulated to complex baseband, held in a
per-channel delay window and summed into up to 16 receive lines per transmit event.
Line records are written over AXI into a ring in system memory. A transmit sequencer
fires the probe elements from the same geometry that the receive side uses.

This document specifies what is seen at the ports and registers. It is complete enough
to write a reference model and the top-level tests from it alone. Every number in it
is normative unless it is marked as an example.

Conventions
-----------

Core cycles are cycles of ``clk_i``. A frame is one sample of all 128 channels.
``rnd(x, n)`` is ``floor((x + 2^(n-1)) / 2^n)`` for integer ``x`` and ``n >= 1``
(round half up, arithmetic shift). ``sat_b(x)`` clamps ``x`` to the signed range of
``b`` bits. ``floor`` of a negative value rounds toward minus infinity. Registers are
32 bits wide and little-endian. Reserved bits read as zero and ignore writes.

Clocks and resets
-----------------

===============  ================================================================
Signal           Description
===============  ================================================================
``clk_i``        Core clock, 425 MHz. Every port other than the AFE bus is
                 synchronous to it.
``rst_ni``       Core reset, active low, asynchronous assertion. Released
                 inside the block through a two-stage reset synchronizer, so core
                 logic leaves reset on the second rising ``clk_i`` edge after
                 ``rst_ni`` rises.
``afe_clk_i``    AFE frame clock, 42.5 MHz nominal, asynchronous to ``clk_i``.
``afe_rst_ni``   AFE-domain reset, active low, asynchronous assertion, released
                 through its own two-stage synchronizer on ``afe_clk_i``.
===============  ================================================================

The core must see a new frame every 9 to 11 core cycles (frame-clock drift included).

Top-level ports
---------------

AFE deserializer
~~~~~~~~~~~~~~~~

=================  =====  =========================================================
Port               Width  Description
=================  =====  =========================================================
``afe_valid_i``    1      Frame valid, sampled on the rising edge of ``afe_clk_i``.
``afe_data_i``     1792   128 channels of 14-bit two's complement samples. Channel
                          ``c`` occupies bits ``[14c+13:14c]``. AFE lane ``k``
                          carries channels ``8k`` to ``8k+7``.
=================  =====  =========================================================

A frame is taken on every rising ``afe_clk_i`` edge with ``afe_valid_i`` high, unless
either clock domain is in reset or has just left it (see Resets). The frame's sample
time is that edge. The frame enters the core when it is read out of the ingress FIFO.
Cycle ``n`` is the ``clk_i`` period that starts with rising edge ``n``, and a registered
signal that rises at edge ``n`` is high in cycle ``n``. A frame sampled by an
``afe_clk_i`` edge that lies between ``clk_i`` edges ``c - 1`` and ``c``, at least
0.3 ns from both, enters in cycle ``c + 2``. Its sample time is therefore 2.5 cycles
before the entry, which the time correction counts as ``CrossingLatency`` = 3 cycles.
The entry cycle is observable for verification at ``u_afe_ingress.frame_entry_o``
(high for one cycle).

APB4 slave
~~~~~~~~~~

``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[15:0]``, ``pwdata_i[31:0]``,
``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
follow AMBA APB4. ``pstrb_i`` and ``pprot_i`` are ignored (every write writes the whole
word). Register writes complete in their first access cycle. Register reads take one
wait state: ``pready_o`` is low in the first access cycle and high in the second, with
``prdata_o`` registered. Table accesses hold ``pready_o`` low until the table answers,
at most 8 cycles. The one exception is the
event table in the 4,200 cycles after a core reset, while both banks are cleared to
zero: an access to it then waits for the clear. While the core is in reset
``pready_o`` and ``pslverr_o`` are low, so no transfer completes. ``pslverr_o`` is
asserted with ``pready_o`` for the cases listed in Register access errors. An erroring
write changes nothing.

AXI4 write master
~~~~~~~~~~~~~~~~~

``m_axi_aw*``, ``m_axi_w*`` and ``m_axi_b*`` follow AMBA AXI4 with a 40-bit address and
128-bit data. There are no read channels. Every burst has ``awid`` 0, ``awlen`` 3,
``awsize`` 4 (16 bytes), ``awburst`` INCR, ``awcache`` 0b0011, ``awprot`` 0b000 and
``wstrb`` all ones. Burst addresses are 64-byte aligned, so no burst crosses a 4 KB
boundary. At most 32 bursts are outstanding (address issued, response not yet
received). W data of a burst may start before its AW handshake. ``m_axi_bready_o`` is
high whenever the core is out of reset. While the core is in reset ``m_axi_awvalid_o``,
``m_axi_wvalid_o`` and ``m_axi_bready_o`` are low. A response other than OKAY is an AXI
error (see Output DMA).

A core reset abandons every burst in progress. The block sends no more W data for it,
waits for none of its responses and leaves reset with no burst outstanding. The
interconnect port of the master must therefore be reset with the core, from the same
``rst_ni``, so that the reset also discards those bursts. The block cannot tell a late
response of an abandoned burst from the response of a new one, and an interconnect that
still waits for the rest of an abandoned burst's W data would take the next burst's data
for it.

Interrupt, trigger and pulser
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  =====  =========================================================
Port               Width  Description
=================  =====  =========================================================
``irq_o``          1      Level, high while ``INT_STATUS & INT_ENABLE`` is non-zero.
``trig_i``         1      External trigger. A rising edge is detected on ``clk_i``
                          through a two-stage synchronizer.
``trig_o``         1      One-cycle pulse in the cycle of the event's first pulse.
``tx_pos_o``       128    Pulser positive drive, one bit per channel.
``tx_neg_o``       128    Pulser negative drive. Both low is the zero level. Both
                          high is never driven.
``tr_o``           1      T/R switch, high for transmit.
``tgc_start_o``    1      One-cycle pulse, ``TGC_DELAY`` cycles after the first
                          pulse.
=================  =====  =========================================================

Pulser outputs change only on ``clk_i`` edges and are low in reset.

Cascade
~~~~~~~

``casc_sum_o``/``casc_sum_i`` carry raw line sums (``casc_sum_t``: valid, line, depth,
event, firing, frame tag and a 26+26-bit sum). ``casc_mark_o``/``casc_mark_i`` carry
frame markers and start, commit and abort messages (``casc_mark_t``). The output of one
chip is wired to the input of the other. Both are registered on both sides, so the link
latency is ``CascadeLinkLatency`` = 2 cycles: a value that is on ``casc_mark_o`` in
cycle ``c`` acts in the partner from cycle ``c + 1``. While the core is in reset both
outputs are zero. In the single role the inputs are ignored and the outputs carry this
chip's frame markers and sums, but no start, commit or abort messages. See Cascade for
the protocol.

Register map
------------

Access types: RW read and write, RO read only (writes answer PSLVERR), W1C write one to
clear, WO write only (reads return zero), RWL read and write while the sequencer is
stopped (a write while it runs answers PSLVERR), RWD read and write while the sequencer
is stopped and the DMA is idle (a write while STATUS.running or STATUS.DMA busy is set
answers PSLVERR, see Ring registers).

=========  ====================  =====  ============  ==========================================
Offset     Name                  Type   Reset         Fields
=========  ====================  =====  ============  ==========================================
0x000      ID                    RO     0x524B4246    Block identifier.
0x004      VERSION               RO     0x00010000    Specification version.
0x008      CTRL                  RWL    0             [1:0] trigger source (0 external, 1 PRF
                                                      timer, 2 software, 3 none). A
                                                      secondary starts on start messages
                                                      whatever this field holds.
                                                      [3:2] cascade role (0 single, 1 primary,
                                                      2 secondary).
0x00C      CMD                   WO     0             [0] ARM, [1] STOP, [2] COMMIT,
                                                      [3] SOFT_TRIGGER, [4] RING_REARM.
                                                      A write to CMD acts in the cycle
                                                      after its access cycle.
0x010      STATUS                RO     0             [0] running, [1] commit pending,
                                                      [2] active bank, [3] event in flight,
                                                      [4] DMA stopped, [5] DMA busy,
                                                      [15:8] event in flight (entry
                                                      number), [23:16] firing in flight.
0x014      FRAME_LEN             RW     0             [8:0] events per frame of the shadow
                                                      bank (0 to 256, a larger value is
                                                      stored as 256). Locked while a commit
                                                      is pending.
0x018      FRAME_LEN_ACTIVE      RO     0             [8:0] events per frame of the active bank.
0x020      PRF_PERIOD            RW     42500         Internal trigger period in core cycles.
0x024      TR_LEAD               RWL    0             [5:0] T/R lead before the first pulse.
0x028      TR_LAG                RWL    0             [15:0] T/R lag after the last pulse ends.
0x02C      TGC_DELAY             RWL    0             [15:0] TGC start after the first pulse.
0x030      STATE_LENGTH          RWL    1             [7:0] core cycles per pattern state (0 is 1).
0x034      SOUND_SCALE           RWL    14468987      [24:0] round(2^20 x 21250 / c), c in m/s.
0x038      LENS_DELAY            RWL    0             [15:0] one-way lens delay in 1/16 ns.
0x03C      NCO_INC               RWL    505290270     NCO increment, round(2^32 x f0 / 42.5 MHz).
0x040      GROUP_DELAY2          RWL    208           [11:0] FIR group delay at dec 2, 1/64 IQ
                                                      sample.
0x044      GROUP_DELAY4          RWL    200           [11:0] same at dec 4.
0x048      TEST_PATTERN          RW     0             [1:0] checker mode (0 off, 1 ramp,
                                                      2 PRBS, 3 off). A write that changes
                                                      the mode clears PATTERN_ERR.
0x04C      GAIN_MAX              RWL    65535         [15:0] renormalization gain limit, Q2.14.
0x050      PROBE_END0_X          RWL    0             Centre of the first element of the whole
                                                      probe, x.
0x054      PROBE_END0_Z          RWL    0             same, z.
0x058      PROBE_END1_X          RWL    0             Centre of the last element of the whole
                                                      probe, x.
0x05C      PROBE_END1_Z          RWL    0             same, z.
0x060      DEAD_MASK0..3         RWL    0             Bit e of word w marks element 32w+e dead
                                                      (0x060, 0x064, 0x068, 0x06C).
0x070      RING_BASE_LO          RWD    0             [31:12] ring base address bits [31:12].
0x074      RING_BASE_HI          RWD    0             [7:0] ring base address bits [39:32].
0x078      RING_SIZE             RWD    0             [31:12] ring size in bytes (a multiple
                                                      of 4 KB, 0 means no ring).
0x07C      RING_WRITE            RO     0             Hardware write offset in bytes.
0x080      RING_READ             RW     0             [31:6] software read offset in bytes.
0x084      INT_STATUS            W1C    0             Interrupt status, bits below.
0x088      INT_ENABLE            RW     0             Interrupt enable, same bits.
0x08C      SEQUENCE              RO     0             Next sequence number to allocate.
0x090      FRAME_COUNT           RW     0             Frames completed.
0x094      DROP_COUNT            RW     0             Line records dropped.
0x098      OVERFLOW_COUNT        RW     0             Events dropped at a full DMA FIFO.
0x09C      REJECT_COUNT          RW     0             Event control words rejected, and
                                                      commits written to a secondary.
0x0A0      MISSED_TRIG_COUNT     RW     0             Triggers ignored while not ready, and
                                                      local triggers of a secondary.
0x0A4      OOW_COUNT             RW     0             Live taps outside the window.
0x0A8      SAT_COUNT             RW     0             Cycles with a saturating stage.
0x0AC      AFE_ERROR_COUNT       RW     0             Frame-rate errors and AFE resets in a
                                                      receive window.
0x0B0      CASCADE_ERROR_COUNT   RW     0             Cascade errors.
0x0C0      PATTERN_ERR0..15      RO     0             [15:0] test-pattern error count of AFE
                                                      lane k at 0x0C0 + 4k, saturating.
0x0800     ELEMENT table         RWL    0             128 entries of 4 words, see Tables.
0x1000     WINDOW table          RWL    0             4 windows of 64 words.
0x1400     PATTERN table         RWL    0             4 patterns of 64 words.
0x1800     FIR table             RWL    see text      48 words.
0x1900     CHANNEL table         RWL    gain 1.0      128 words of offset and gain.
0x1C00     MAP table             RWL    identity      128 words, channel-to-element map.
0x1E00     LINE_WEIGHT table     RWL    32768         16 words, RTB line weights.
0x4000     EVENT table (shadow)  RW     0             256 entries of 16 words.
0x8000     EVENT table (active)  RO     0             256 entries of 16 words.
=========  ====================  =====  ============  ==========================================

Geometry values in registers and tables are signed 32-bit numbers in 1/1024 mm unless a
field says otherwise.

Counters are 32 bits and wrap. A write sets a counter to the written value. A hardware
increment in the same cycle as an APB write is added to the written value, so no
increment is lost.

Interrupt bits (INT_STATUS and INT_ENABLE):

===  ================  ========================================================
Bit  Name              Set when
===  ================  ========================================================
0    FRAME_DONE        A frame boundary is reached.
1    EVENT_DONE        A firing that was not aborted drains (every firing of an
                       event of several firings).
2    DROP              Line records are dropped for lack of ring space.
3    OVERFLOW          An event is dropped at a full DMA FIFO.
4    AXI_ERROR         An AXI error stops the DMA.
5    AFE_ERROR         A frame-rate error, or an AFE reset in a receive window.
6    CASCADE_ERROR     A cascade error.
7    ARM_REFUSED       ARM finds an empty active frame.
8    MISSED_TRIGGER    A trigger is ignored because the sequencer is not ready.
9    COMMIT_DONE       The banks swap.
10   GROUP_INVALID     A line of role last finds its slot invalid and is
                       dropped, or an event with such a line is aborted
                       (see Compounding).
===  ================  ========================================================

DROP is set only by records dropped for lack of ring space. Records dropped by a DMA
FIFO overflow, by an AXI error or a stopped DMA, or by an abort advance DROP_COUNT and
leave DROP unchanged, and the bit of the cause (OVERFLOW, AXI_ERROR, AFE_ERROR or
CASCADE_ERROR) reports them.

A write of one to a status bit in the same cycle as a new setting event for that bit
leaves the bit set.

Register access errors
~~~~~~~~~~~~~~~~~~~~~~

PSLVERR is answered, and nothing changes, for:

* an address that is not mapped (including reserved words of a table entry beyond the
  table's size, and offsets 0x01C, 0x0B4 to 0x0BC and 0x100 to 0x7FC);
* a write to an RO register or the active event table;
* a write to an RWL register or table while the sequencer is running;
* a write to an RWD register while the sequencer is running or the DMA is busy;
* a write to the shadow event table or FRAME_LEN while a commit is pending;
* a write to word 0 of a shadow event entry whose control word fails the capacity
  check (REJECT_COUNT then advances by one).

Reads of WO registers return zero without error.

Tables
------

============  ==========================================================================
Table         Entry layout
============  ==========================================================================
ELEMENT       Entry e (element e) at 0x0800 + 16e. Word 0 x, word 1 z, word 2 normal
              ([15:0] n_x, [31:16] n_z, signed Q1.15), word 3 reserved (reads zero,
              writes are ignored without PSLVERR).
WINDOW        Window w, tap k at 0x1000 + 256w + 4k. [15:0] weight, 0 to 32767 (Q0.15). A
              larger value is stored as 32767.
PATTERN       Pattern p, state s at 0x1400 + 256p + 4s. [1:0] state: 0 zero, 1 positive,
              2 negative, 3 end of pattern.
FIR           Word t at 0x1800 + 4t. Words 0 to 15 are the dec-2 taps h2[t], words 16 to
              47 the dec-4 taps h4[t - 16]. [15:0] signed Q1.15.
CHANNEL       Channel c at 0x1900 + 4c. [13:0] offset (signed), [31:16] fine gain
              (unsigned Q2.14, reset 16384).
MAP           Channel c at 0x1C00 + 4c. [6:0] element carried by channel c (reset c).
LINE_WEIGHT   Line l at 0x1E00 + 4l. [15:0] weight, unsigned, 32768 is one (reset
              32768). A larger value is stored as 32768.
EVENT         Entry n, word k at 0x4000 + 64n + 4k (shadow) or 0x8000 + 64n + 4k (active).
============  ==========================================================================

The FIR table resets to default low-pass filters. Each bank is a Hamming-windowed
sinc of ``T = 8 x dec`` taps with the cutoff at the output Nyquist rate:
``h[t] = 2 f sinc(2 f (t - (T - 1) / 2)) x (0.54 - 0.46 cos(2 pi t / (T - 1)))`` with
``f = 0.5 / dec``, scaled by ``32768 / sum(h)`` and rounded half up. The rounding
residue is split equally over the two centre taps, so every bank is symmetric and sums
to exactly 32768.

Event entry
~~~~~~~~~~~

====  ================  ===============================================================
Word  Name              Fields
====  ================  ===============================================================
0     CTRL              [1:0] transmit mode (0 focused, 1 plane, 2 diverging),
                        [6:2] lines (1 to 16), [7] dec 4 (else dec 2), [8] 128 channels
                        (else 64, channels 0 to 63), [10:9] compound (0 none, 1 first,
                        2 accumulate, 3 last), [18:11] firings (0 and 1 both mean one),
                        [20:19] pattern, [22:21] window, [26:23] event shift,
                        [27] cascade reference, [28] ensemble (sets the record flag only),
                        [29] rtb (see Retrospective transmit beamforming), [31:30]
                        reserved.
1     TIMING            [15:0] first due sample d_0, [27:16] depth count (1 to 2048). A
                        count of 0 is taken as 1 and a count above 2048 as 2048, for
                        the receive window, focusing, apodization and the record's
                        sample count.
2     TX_X              Focus or virtual source x.
3     TX_Z              Focus or virtual source z.
4     STEER             [15:0] cos(theta), [31:16] sin(theta), signed Q1.15. The plane
                        normal is ``n = (sin theta, cos theta)`` in (x, z).
5     ORIGIN_X          Line 0 origin x.
6     ORIGIN_Z          Line 0 origin z.
7     ORIGIN_STEP       [15:0] z step, [31:16] x step, signed 1/1024 mm.
8     DIRECTION         [15:0] cos(phi_0), [31:16] sin(phi_0), signed Q1.15.
9     DIRECTION_STEP    [15:0] cos(delta_phi), [31:16] sin(delta_phi), signed Q1.15.
10    START_RANGE       Range r_0 of output sample 0, unsigned.
11    SURFACE_RANGE     Range r_s of the line's surface point, unsigned.
12    TX_REF            Transmit reference distance for cascaded events, signed 32-bit
                        (two's complement) in 1/1024 mm.
13    APERTURE          [7:0] F-number (unsigned Q4.4), [14:8] first transmit element,
                        [22:16] last transmit element.
14    DIRECTIVITY       [15:0] cosine of the directivity cutoff, unsigned Q1.15.
15    ANGLE             [15:0] angle tag for the record header, signed, free format,
                        [23:16] LINE_BASE, [28:24] LINE_STEP, [31:29] reserved.
                        LINE_BASE and LINE_STEP read back as written and are taken
                        as zero when CTRL.rtb is clear.
====  ================  ===============================================================

Capacity check. A write to word 0 is accepted only if lines is between 1 and 16 and
``lines x (channels / 64) <= 8 x dec``. Otherwise it answers PSLVERR, the entry is
unchanged and REJECT_COUNT advances. The other words are not checked. An entry whose
word 0 was never written holds lines = 0. Preparation skips such an entry, advances
REJECT_COUNT and prepares the next one. A frame whose entries are all skipped still
reaches its frame boundary.

Event sequencing
----------------

The event table has two banks. APB writes the shadow bank. The active bank is run.
A frame is the sequence of entries 0 to FRAME_LEN_ACTIVE - 1, each fired ``firings``
times in a row. The event index of a record is the entry number.

Arm and stop
~~~~~~~~~~~~

CMD.ARM while stopped starts the sequencer if FRAME_LEN_ACTIVE is non-zero. Otherwise it
is refused, ARM_REFUSED is set and nothing else changes. On start the sequencer loads
the probe geometry into the receive and transmit units, prepares event 0 of the
active bank and then becomes ready for triggers. STATUS.running is set from the ARM
write on. CMD.STOP blocks further triggers. The sequencer is stopped once the geometry
load or the preparation in progress, if any, is complete and the event in
flight, if any, has drained. ARM and STOP in one write act as STOP. ARM while running
and STOP while stopped do nothing.

ARM in the same write as COMMIT, while stopped, is decided on FRAME_LEN_ACTIVE after the
swap of that commit. The sequencer therefore starts on the committed frame when FRAME_LEN
is non-zero, even from an empty active frame, and the ARM is refused when FRAME_LEN is
zero.

The geometry load and the preparation of the first event take at most 1,400 cycles
from the access cycle of the ARM write, so a trigger or start message judged 1,400
cycles or more after that cycle can be taken. Each APB read of the ELEMENT table during
the geometry load adds one cycle, and each entry skipped before the first event adds
2 cycles.

Commit
~~~~~~

CMD.COMMIT locks the shadow bank and FRAME_LEN (writes answer PSLVERR) and sets
STATUS.commit pending. The swap exchanges the roles of the two banks and copies
FRAME_LEN into FRAME_LEN_ACTIVE. FRAME_LEN keeps its written value. The swap happens
only at a frame boundary and sets COMMIT_DONE:

* A stopped sequencer swaps 2 cycles after the access cycle of the write, as it is at
  a boundary.
* A running sequencer swaps at the next frame boundary, which is the cycle in which
  the last slot of the frame's last firing is launched (the end of that firing's
  receive window). Event 0 of the next frame is prepared after the boundary, from the
  bank that is active after the swap. A COMMIT that acts in the boundary cycle or
  earlier takes effect for the whole next frame.

A swap made in cycle X shows in STATUS, FRAME_LEN_ACTIVE and COMMIT_DONE from cycle
X + 1. A commit pending when the sequencer stops swaps in the cycle in which it stops.
A swap that makes FRAME_LEN_ACTIVE zero at a frame boundary stops the sequencer there.
A commit while a commit is pending does nothing more.

Triggers
~~~~~~~~

CTRL.trigger source selects the external pin, the PRF timer (a trigger every
PRF_PERIOD cycles while running, counted from the ARM), software (CMD.SOFT_TRIGGER) or
none. A secondary starts only on the primary's start messages (see Cascade). A trigger
is accepted when the sequencer is running, the next event is prepared, and the previous
event has drained (its last slot has left the compounding stage). Otherwise it is ignored, MISSED_TRIG_COUNT advances and
MISSED_TRIGGER is set, unless the sequencer is stopped, when it is ignored silently.
A trigger judged in the cycle in which a STOP acts, or later, is ignored silently. One
judged in the access cycle of the STOP is taken.

The first pulse of an accepted event follows the trigger by a fixed count with zero
jitter:

===============  ==============================================================
Source           First pulse (and ``trig_o``)
===============  ==============================================================
external         67 cycles after the first rising ``clk_i`` edge that samples
                 ``trig_i`` high after at least two samples low
software         66 cycles after the rising edge that completes the APB write
                 to CMD
PRF timer        n x ``PRF_PERIOD`` + 66 cycles after the rising edge that
                 completes the APB write of ARM to CMD, for the n-th timer
                 trigger (n = 1, 2, ...)
cascade start    ``CascadeStartLead`` = 65 cycles after the cycle in which the
                 start message is on ``casc_mark_i`` (secondary)
===============  ==============================================================

Preparation of the next event starts when an event is accepted and takes at most
1,000 cycles, and 2 more for each entry skipped before the next event. A trigger during preparation is ignored and counted.

STATUS.event in flight, with the event's entry and firing in STATUS[15:8] and [23:16],
is set from cycle ``T - 63`` of an accepted event up to the cycle before the firing has
drained (see Receive timeline), and is clear from the drain cycle on. A register read
returns the value of its first access cycle.

Receive timeline
~~~~~~~~~~~~~~~~

Receive time zero of an event firing is its first pulse, cycle ``T``. Sample 0 is the
first frame whose entry cycle ``E_0`` is later than ``T``. At sample 0 the NCO phase
and the decimation phase restart and the FIR history is cleared. The time correction
is ``tc = E_0 - CrossingLatency - T`` core cycles (from -2 to 8),
which is the sample time of frame 0 relative to the first pulse.

Frames since sample 0 are numbered ``n = 0, 1, ...``. IQ sample ``k`` is completed by
frame ``n = dec x k + dec - 1``. Each completed IQ sample launches a slot at
``L = E_n + 3`` (``SlotLaunchOffset``). In a cascade role ``E_n`` is the later of the
two chips' entries of frame ``n``, and the secondary takes sample 0 and ``T`` as
Cascade states. Slots with ``d_0 <= k <= d_0 + count - 1`` form output
sample ``j = k - d_0`` of every line. The receive window of the firing closes with the
launch of slot ``j = count - 1``. The firing has drained ``CompoundOutOffset`` = 86
cycles after that launch. A frame entering sooner than 9 cycles after the previous
one is a frame-rate error at any time. While a receive window is open, a frame-rate
error also occurs in the cycle in which 12 cycles have passed without a frame entry
since the later of the previous entry and the first pulse.

Latency. An output sample depends on its event's IQ samples up to its due sample
``d_j = d_0 + j``. Every line sample of slot ``j`` enters the DMA FIFO exactly
``FrameToFifoLatency`` = 90 cycles after the entry of the frame that completes
``d_j``, in every mode, line count, decimation and cascade role. (In a cascade the
frame is the later of the two chips' frames.) The DMA FIFO write is observable for
verification at the internal signal ``u_out_dma.fifo_write`` (one-cycle pulse, with the
slot's output sample index at ``u_out_dma.fifo_depth``).

Taps of output sample ``j`` lie in the window ``[d_j - 511, d_j]``. Firmware places
``d_0`` as the smallest value that holds every live tap of the event, so only the
worst line, channel and depth reaches ``d_j`` itself. Because ``tc`` is known only
after the trigger and a hardware ``D`` may exceed ``64 tau`` by one unit, firmware
evaluates the newest tap with the smallest ``tc`` (-2) and ``D + 1``. For a cascaded
event firmware evaluates it with the smallest ``tc`` of either chip, -6, and places the
same ``d_0`` on both chips. The secondary's frames may lie up to 4 cycles either side of
the primary's, so its ``tc`` lies between -6 and 12.

Transmit
--------

Geometry conversion
~~~~~~~~~~~~~~~~~~~

Lengths are converted to sample-path units (spu), one spu being the path that sound
travels in one dec-2 sample (``c / 21.25 MHz``). A value ``v`` in 1/1024 mm becomes
``g(v) = rnd(v x SOUND_SCALE, 18)`` in 1/4096 spu. This conversion, applied to element
positions, probe ends and every geometry word of an event (including the origin
step), is part of the programmed geometry. The lens term is
``lens = LENS_DELAY / 16 x 0.02125`` spu (the exact value). One spu of path takes
exactly 20 core cycles.

The block holds a converted value in the signed 26-bit range, from ``-2^25`` to
``2^25 - 1`` in 1/4096 spu (-8192 spu up to 2^-12 spu below 8192 spu). Where ``g(v)``
of an element position, a probe end, ORIGIN_X, ORIGIN_Z, START_RANGE, SURFACE_RANGE,
TX_X, TX_Z or TX_REF lies outside this range, it saturates at the nearer limit. The
delays, weights and gains then follow the limit, as do the firing times where the word
is an element position, TX_X, TX_Z or TX_REF. START_RANGE and SURFACE_RANGE are
unsigned, so they saturate at the upper limit only. The range holds words within plus
and minus 593 mm at the reset SOUND_SCALE (1540 m/s) and within plus and minus 256 mm
at the largest SOUND_SCALE. ORIGIN_STEP never reaches a limit.

Positions below are in spu (the converted values divided by 4096). Element ``e`` is at
``P_e``. Channel ``c`` carries element ``m(c)`` (MAP table).

Firing
~~~~~~

An element fires if it lies in the transmit aperture (first to last transmit element,
inclusive), it is not dead, and its channel is used by the event (channels 0 to 63 for
a 64-channel event). Each firing element plays the event's pattern from state 0 until
state 63 or an end-of-pattern state, each state lasting STATE_LENGTH cycles, starting
at its firing time ``T + t_e``:

=============  ==========================================================================
Mode           Firing time ``t_e`` in core cycles
=============  ==========================================================================
focused        ``round(20 x (R - |P_e - F|))``, ``R = max_f |P_f - F|``
plane          ``round(20 x (P_e . n - M))``, ``M = min_f P_f . n``, ``n`` = STEER
diverging      ``round(20 x (|P_e - V| - M))``, ``M = min_f |P_f - V|``
=============  ==========================================================================

Maximum and minimum run over the firing elements (``f``). ``F`` and ``V`` are TX_X,
TX_Z. ``round`` is round half up. A hardware firing time may differ by one cycle where
the rounded quantity lies within 0.01 of a half-integer. The first pulse is the cycle
``T`` of the earliest state start (``t_e = 0``). With CTRL.cascade reference set, ``R`` (focused) and ``M``
(plane, diverging) are ``g(TX_REF) / 4096`` spu, so that both chips of a cascade fire
from one reference. TX_REF is read as a signed number and converted by ``g`` like any
other geometry word, and ``g(TX_REF) / 4096`` is used as it is in ``t_e`` and ``d_tx``.
It may be below zero, as ``M`` is for a steered plane wave on a probe centred at x = 0.
For example, on a 256-element probe of 0.3 mm pitch centred at x = 0 and steered to -10
or +10 degrees, the smallest ``P_f . n`` over both chips is -6.642 mm (at an end element,
38.25 mm from the centre), and TX_REF is -6801 (0xFFFFE56F).
Where ``g(TX_X)``, ``g(TX_Z)`` or ``g(TX_REF)`` lies outside the signed 26-bit range
(beyond plus or minus 593 mm at 1540 m/s), the saturated value of Geometry conversion
is used for the firing times and for ``d_tx`` alike, so the transmit and receive sides
always use the same focus, virtual source and reference. A firing time above 65535
cycles is taken as 65535. A firing time below zero is taken as zero, and ``T``
is the cycle at which ``t_e = 0`` would start, whether or not an element of the chip has
it. A channel whose element does not fire holds the zero level.
``tr_o`` is high from ``T - TR_LEAD`` to the end of the last state of the last firing
element plus TR_LAG cycles. ``tgc_start_o`` pulses at ``T + TGC_DELAY``.
An accepted firing ends the transmit of the firing before it: that firing's remaining
pulses and its ``tgc_start_o`` pulse are not driven, and ``tr_o``, if still high, stays
high into the new firing.

Receive geometry
----------------

Lines and points
~~~~~~~~~~~~~~~~

Line ``l`` has origin ``o_l = o_0 + l x delta_o`` and unit direction
``u_l = (sin phi_l, cos phi_l)``, where ``u_0`` is DIRECTION and
``u_(l+1)`` is ``u_l`` rotated by DIRECTION_STEP:
``sin phi_(l+1) = sin phi_l cos dphi + cos phi_l sin dphi`` and
``cos phi_(l+1) = cos phi_l cos dphi - sin phi_l sin dphi`` with the Q1.15 values read as
reals (a Q1.15 word of 32767 stands for 32767/32768, and no vector is normalized).
Point ``j`` of line ``l`` is ``p = o_l + r_j u_l`` with ``r_j = r_0 + j x dec / 4``
spu.

Each component of ``u_l`` holds the range from -2 to ``2 - 2^-30``. A DIRECTION_STEP
that is not a rotation (``cos^2 + sin^2 > 1``) lengthens the vector at every line, and
a component that passes the range saturates at the nearer limit. ``u_(l+1)`` is rotated
from the saturated ``u_l``, and the points, delays and lateral offsets of line ``l`` use
the saturated vector.

Transmit distance
~~~~~~~~~~~~~~~~~

===========  ===============================================================================
Mode         ``d_tx(p)`` in spu
===========  ===============================================================================
focused      ``R + s |p - F|``, ``s = -1`` if ``(p - F) . u_l < 0``, else ``+1``, outside the
             focal zone. Inside it, linear in range between the zone ends.
plane        ``p . n - M``
diverging    ``|p - V| - M``
===========  ===============================================================================

``R`` and ``M`` are the firing references above. With CTRL.cascade reference set, the
reference (``R`` or ``M``) is ``g(TX_REF) / 4096`` spu instead, the same signed value
that sets the firing times.

Focal zone. Let ``A`` and ``B`` be the positions of the first and last firing elements
in element order. For line ``l`` the zone ends are the ranges at which ``p`` lies on
the line through ``F`` and ``A``, and on the line through ``F`` and ``B``:
``r_A = cross(A - F, F - o_l) / cross(A - F, u_l)``, likewise ``r_B``, with
``cross(a, b) = a_x b_z - a_z b_x``. Inside ``[min(r_A, r_B), max(r_A, r_B)]``
``d_tx`` is interpolated linearly in range between its values at the two ends. If either
denominator is zero the zone is empty.

The slope of ``d_tx`` against range inside the focal zone is limited to 512 (exactly
``512 - 2^-28``). A zone whose ends would give a steeper slope rises at the limit from
the end nearer ``r_0``, or from ``min(r_A, r_B)`` when both are equally near. Such
zones occur when the two firing elements at the aperture ends lie close together and the
focus is far away. In focused and diverging modes the distance ``|p - F|`` (or
``|p - V|``) is taken with each coordinate of ``p`` held between -16384 and
``16384 - 2^-17`` spu, while the sign ``s`` follows ``p`` itself. The values at the
zone ends are taken without this hold (see Range of the delay geometry). The sum
``d_tx + 2 x lens`` is held between -32768 and ``32768 - 2^-18`` spu before it enters
the two-way delay.

Two-way delay
~~~~~~~~~~~~~

For channel ``c`` with element position ``P = P_m(c)``:

``tau = (d_tx(p) + |p - P| + 2 x lens) x 2 / dec - tc / (10 x dec)`` IQ samples, and
``D = floor(64 tau + 1/2)``, in 1/64 IQ sample. ``tc`` is exact until this rounding.
The hardware's ``D`` follows this rounding, except that where ``64 tau`` lies within
2^-7 of a half-integer it may be the other of the two neighbouring integers. Every
``D`` is therefore within 0.508 unit of ``64 tau``, and always within one unit (1/64
sample).
The read position is ``P_r = D + G`` with ``G`` the group-delay register of the event's
decimation. The taps are the IQ samples ``i, i + 1, i + 2, i + 3`` with
``i = floor(P_r / 64) - 1`` at fraction ``mu = (P_r mod 64) / 64``. A tap with a
negative index reads as zero. A tap set with ``i < d_j - 511`` or ``i + 3 > d_j`` is out
of the window. The group delay does not enter the rotation phase.
The taps, the window test and the rotation index all follow the hardware's ``D``. Where
``D`` may take either value, the two tap sets can lie on opposite sides of a window edge,
so the channel may be weighted or zeroed, and OOW_COUNT may differ by one for each such
channel and output sample from a count made with the rounding above.

Range of the delay geometry. The hardware holds each quantity below between its bounds
and forms ``D`` from the held values by the rules above. Apart from the zone slope, the
bounds lie far beyond any probe and depth. They are reached only by geometry words near
the conversion limits, line origins stepped beyond them, a DIRECTION_STEP that is not a
rotation, a STEER word that is not a unit vector, a SOUND_SCALE far above that of
tissue, or a focused line nearly parallel to the line through ``F`` and ``A`` or ``B``.

=============================================  =========================================
Quantity                                       Held between
=============================================  =========================================
each coordinate of ``o_l``                     -16384 and ``16384 - 2^-12`` spu
each component of ``u_l``, after every         -2 and ``2 - 2^-30``
rotation
each coordinate of ``p`` in ``|p - F|`` and    -16384 and ``16384 - 2^-17`` spu
``|p - V|``
each coordinate of ``w = F - o_l`` (focused)   -16384 and ``16384 - 2^-12`` spu
zone end ranges ``r_A`` and ``r_B`` (focused)  ``-(2^30 - 2^-24)`` and ``2^30 - 2^-24`` spu
zone end distances ``|e - F|`` (focused)       0 and ``2^30 - 2^-24`` spu
slope of ``d_tx`` inside the focal zone        at most ``512 - 2^-28`` (Transmit distance)
``p_0 . n - M + 2 x lens`` (plane)             -32768 and ``32768 - 2^-18`` spu
``d_tx + 2 x lens``                            -32768 and ``32768 - 2^-18`` spu
each coordinate of ``p - P``                   ``-(8192 - 2^-17)`` and ``8192 - 2^-17`` spu
``D``                                          ``-2^21`` and ``2^21 - 1``
``i``                                          -32768 and 32767
=============================================  =========================================

The held values of ``o_l`` and ``u_l`` are used for every later line and every point of
the line. The window test is made on ``i`` before it is held. With the transmit
distance held at 32768 spu, ``D`` reaches its upper bound at dec 2, and ``i`` passes
32767 when ``G`` is above 64.

In focused mode the sign ``s`` and the focal zone are taken from the line's offset ``w``
as held. The sign is -1 where ``(r_j u_l - w) . u_l < 0``, and the zone ends are
``r_A = cross(A - F, w) / cross(A - F, u_l)`` and likewise ``r_B``. The values that the
zone interpolates are ``R + s |e - F|`` at the end points ``e = F + r_A u_l - w`` and
``F + r_B u_l - w``, with ``|e - F|`` taken without the coordinate hold of Transmit
distance. While ``w`` lies within its bounds the two end points are ``o_l + r_A u_l``
and ``o_l + r_B u_l``.
The hold does not move the points of the line, at which ``|p - F|`` is taken as under
Transmit distance. Where ``w`` is held, the end points lie off the line by the part of
the offset beyond its bounds, so ``d_tx`` is not continuous at the zone ends.

In plane mode ``d_tx + 2 x lens`` is formed from its value at ``r_0`` and a step per
sample. The value ``p_0 . n - M + 2 x lens``, with ``p_0 = o_l + r_0 u_l``, is held
first. Output sample ``j`` takes the held value plus ``j x (dec / 4) x (u_l . n)``, and
this sum is held again as ``d_tx + 2 x lens``. Where the value at ``r_0`` lies above its
upper bound and ``u_l . n`` is negative, the transmit distance therefore falls from the
bound at sample 1 and stays below ``p . n - M`` by the excess held at ``r_0``. A value
below the lower bound with a positive ``u_l . n`` rises from the bound in the same way.

These rules hold only while one further quantity stays in range, for which the hardware
has no such rule. Inside the focal zone the zone's straight line at ``r_0`` plus
``2 x lens`` must lie within the bounds of ``d_tx + 2 x lens``, because the hardware
forms ``d_tx`` there from its value at ``r_0`` and its slope.

Apodization
~~~~~~~~~~~

Element ``P`` of line ``l`` has the lateral offset ``q = (P_x - o_x) cos phi_l - (P_z -
o_z) sin phi_l``. At range ``r_j`` the aperture half-width is
``a = (r_j - r_s) / (2 x fnum)`` with ``r_s`` = SURFACE_RANGE and
fnum = F-number / 16. The window index is ``k = floor(32 x (1 + q / a))``.
The weight of a channel is the window table entry ``W[k]`` of the event's window, or
zero if any of these holds:

* ``r_j <= r_s``, or ``k < 0`` or ``k > 63``;
* the element is dead;
* ``n . (p - P) < (cutoff / 32768) x |p - P|``, with ``n`` the element normal
  (directivity);
* the tap set is out of the window (such a channel is counted in OOW_COUNT when its
  weight would otherwise be non-zero);
* the channel is not used by the event (64-channel event, channels 64 to 127).

A hardware index may differ from this rule by one only where ``32 x (1 + q / a)`` lies
within 2^-12 of an integer, and a hardware directivity decision may differ only where
``n . (p - P) / |p - P|`` lies within 2^-12 of the cutoff.

Edge renormalization. Let ``q_0`` and ``q_1`` be the lateral offsets of PROBE_END0 and
PROBE_END1 for the line and ``k_lo = max(0, index(min(q_0, q_1)))``,
``k_hi = min(63, index(max(q_0, q_1)))``. If ``k_lo = 0`` and ``k_hi = 63`` the gain is
16384. Otherwise, with ``W_in = sum of W[k]`` for ``k_lo <= k <= k_hi`` and ``W_tot``
the sum of all 64 entries, the gain is ``min(floor(16384 W_tot / W_in), GAIN_MAX)``,
and 16384 when ``W_in`` is zero or ``k_lo > k_hi`` or ``r_j <= r_s``. The gain is a
property of the line and depth. Dead elements do not change it.

The offsets ``q_0`` and ``q_1`` hold the range from -32768 to ``32768 - 2^-24`` spu. An
end offset outside it saturates at the nearer limit before its index is taken, so
``k_lo`` and ``k_hi`` follow the saturated value. Because ``r_j`` stays below 10240 spu,
the gain can differ from that of the exact offset only where the half-width ``a`` is
above 32768 spu, at an F-number below 3/16. The offset ``q`` of an element has no
limit, and its index ``k`` follows the rule above for every position.

Datapath arithmetic
-------------------

Ingress
~~~~~~~

``x_c = sat_16(rnd((s_c - offset_c) x gain_c, 14))`` for the raw sample ``s_c``.

The test-pattern checker compares each raw sample with the step of the previous sample
of the same channel. Ramp: ``s' = s + 1 mod 2^14``. PRBS: ``s' = {s[12:0], s[13] ^
s[12] ^ s[11] ^ s[1]}`` (the Fibonacci LFSR of x^14 + x^13 + x^12 + x^2 + 1). The
first frame after a reset or a change of mode is not checked. PATTERN_ERR of AFE lane
``k`` advances by one for every frame in which any of its 8 channels mismatches.

Demodulation
~~~~~~~~~~~~

The NCO phase at frame ``n`` is ``phi_n = n x NCO_INC mod 2^32``. The mixer takes its
cosine and sine from the rotation's table of 4096 steps per turn (``C4`` and ``S4``
under Interpolation, rotation and weighting), so that both carry the phase in the same
step. The table index of a phase ``phi`` is ``k = rnd(phi, 20) mod 4096`` (12 bits,
the top 12 bits of the phase rounded on bit 19, with a carry out of bit 31 dropped).
The mixer gives ``m_I = sat_16(rnd(x C4[k], 15))`` and ``m_Q = sat_16(rnd(-x S4[k], 15))``.
The largest phase error of the index is ``pi / 4096`` rad, so a mixer output differs
from ``x cos(2 pi phi / 2^32)`` and ``-x sin(2 pi phi / 2^32)`` by at most
``|x| pi / 4096 + 2`` LSB. The 2 LSB cover the table's scale of 32767 against the
shift of 15 bits, the half LSB of each entry and the rounding of the output.

IQ sample ``k`` is
``y = sat_16(rnd(sum_t h[t] m[dec k + dec - 1 - t], 15))`` for I and Q, over the
``8 x dec`` taps of the decimation's bank, with ``m[n] = 0`` for ``n < 0``.

Interpolation, rotation and weighting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lagrange coefficients, for ``mu = f / 64``, ``f = 0 .. 63``, in signed Q2.14:
``L0 = round(16384 x (-mu (mu - 1)(mu - 2) / 6))``,
``L1 = round(16384 x ((mu + 1)(mu - 1)(mu - 2) / 2))``,
``L2 = round(16384 x (-(mu + 1) mu (mu - 2) / 2))``,
``L3 = round(16384 x ((mu + 1) mu (mu - 1) / 6))`` (round half away from zero), applied
to taps ``i`` to ``i + 3``. The interpolated value is
``y = sat_16(rnd(sum L_t s_(i+t), 14))`` for I and Q.

The rotation index is ``k = rnd((NCO_INC x D x dec) mod 2^38, 26) mod 4096`` (12 bits),
with ``D`` as a signed integer. The rotation has its own table of 4096 steps per turn,
``C4[k] = round(32767 cos(2 pi k / 4096))`` and ``S4[k] = round(32767 sin(2 pi k / 4096))``
(round half away from zero), which is not the mixer table. With ``C = C4[k]`` and
``S = S4[k]``:
``z_I = sat_16(rnd(y_I C - y_Q S, 15))``, ``z_Q = sat_16(rnd(y_I S + y_Q C, 15))``.
The lane output is ``v = rnd(z w, 13)`` (18 bits) for the weight ``w``.

Summation
~~~~~~~~~

The raw line sum ``S`` is the exact sum of ``v`` over the event's channels (26+26 bits).
A primary chip adds its partner's raw sum. The output sample is
``out = sat_24(rnd(S x g, 14 + shift))`` with ``g`` the renormalization gain and
``shift`` the event shift. An event with CTRL.rtb set uses the weighted gain ``g'`` of
Retrospective transmit beamforming in place of ``g``.

Compounding
~~~~~~~~~~~

The compounding buffer holds one 24+24-bit accumulator for each of 16 slots at each
depth ``j``. Line ``l`` of an event uses slot ``(B + l) mod 16``, where ``B`` is the
event's LINE_BASE (zero for an event with CTRL.rtb clear). Each line takes one of
four roles, which select what is done with its output sample ``out``:

=============  ====================================================================
Role           Buffer and record
=============  ====================================================================
none           ``out`` is the record sample.
first          The slot is written with ``out``.
accumulate     The slot is written with ``sat_24(acc + out)``.
last           ``sat_24(acc + out)`` is the record sample.
=============  ====================================================================

A group is a first event, any number of accumulate events and a last event. The
event's compound field says whether its group has earlier events (accumulate, last)
and later events (first, accumulate). An event with CTRL.rtb clear gives every line
its compound role, and it uses all 16 slots with that role, lines at and above its
line count included, as the whole buffer word is read and written. Lines at and above
the line count have ``out = 0``. Only lines below the line count write records, so such
an event writes records only when its compound field is none or last. The roles of an
event with CTRL.rtb set are given in Retrospective transmit beamforming.

Slot valid bits. Each slot has a valid bit, which says that the slot holds the first
contribution of a line and every later one since. The bits change as follows, in this
order of precedence:

* An abort of any firing (AFE reset, frame-rate error or cascade error) and a start
  refused by a secondary (see Cascade, Start) clear every bit.
* At the first slot of an event whose compound field is first, every bit is cleared,
  because no slot holds a live line at the start of a group.
* At the first slot of an event, the bit of each slot used with role last is cleared.
* When an event firing drains, the bits of the slots that it used with role first are
  set, unless the firing, or any firing, was aborted, or a start was refused, within
  ``CompoundOutOffset`` = 86 cycles before the drain cycle or in it.

A line with role last whose slot bit is clear at the event's first slot writes no
record. It advances DROP_COUNT by one and sets GROUP_INVALID, and the event's other
records are allocated in line order as usual (see Ring). GROUP_INVALID is also set
when an event with a record line of role last is aborted, before its first slot or
after it, unless its first slot has already set it. It is set at most once per firing. Lines with the roles none,
first and accumulate do not depend on the bits, and a skipped entry (see Event entry)
changes no bit.

For events with CTRL.rtb clear these rules are the group-valid rules of a single flag:
a first event that drains without an abort validates the group, and an abort of any
event between the first event's first slot and the last event's last slot, or a start
refused by a secondary in that time, invalidates it. A last event of an invalid group
drops all its records and counts them, and a last event that is aborted sets
GROUP_INVALID. A start refused by a secondary invalidates the group that
it breaks on the secondary.

Saturation anywhere in the datapath (lane, summation, compounding) advances SAT_COUNT
by one in each cycle in which it occurs.

Retrospective transmit beamforming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An event with CTRL.rtb set takes part in retrospective transmit beamforming (RTB). Its
line ``l`` is image line ``(LINE_BASE + l) mod 256``, which the record header carries,
and uses slot ``(LINE_BASE + l) mod 16``. A group of RTB events steps its line set
sideways, so each image line adds up the contributions of every event whose line set
covers it, each formed with that event's own focus, and is written once, as one record,
by the event that makes its last contribution.

Roles. Let ``M`` be the event's line count and ``S`` its LINE_STEP. Line ``l`` has an
earlier contribution if the group has earlier events and ``l + S <= M - 1``, and a
later contribution if the group has later events and ``l >= S``. Its role is first
(later only), accumulate (both), last (earlier only) or none (neither). The event
writes records for the lines with no later contribution, which are lines 0 to
``R - 1``, with ``R = min(S, M)`` when the group has later events and ``R = M``
otherwise. With ``S = 0`` every line takes the event's compound role. With ``S >= M``
no line has an earlier or later contribution and every line has role none.

Buffer. An event whose group has earlier events reads the buffer word of depth ``j``,
and an event whose group has later events writes the whole word back. In the word
written back, a slot used by a line of role first or none takes ``out``, a slot used by
a line of role accumulate or last takes ``sat_24(acc + out)``, and a slot that no line
of the event uses keeps the value read. An event whose compound field is first does
not read and writes zero into the slots that it does not use.

Weights. The LINE_WEIGHT table scales line ``l`` of every RTB event: the line's
renormalization gain ``g`` is replaced by ``g' = rnd(g x w_l, 15)``, with ``w_l`` entry
``l`` of the table, before the output sample is formed (see Summation). Events with
CTRL.rtb clear use ``g`` unchanged. Firmware sets the table to the transmit beam profile
across the line set and normalizes the edge lines of a frame, whose contribution count
it knows, itself.

Firmware rules. The events of an RTB group are programmed with LINE_BASE advancing by
LINE_STEP from one event to the next, and with equal line count, decimation,
START_RANGE, depth count and line spacing (ORIGIN_STEP and DIRECTION_STEP). Line 0 of
each event has the origin and direction of image line LINE_BASE. The hardware checks
none of this and applies the rules above to whatever values the table holds. A group
holds at most 16 lines in flight, so ``M`` of at most 16 and any ``S`` keep every line's
contributions in its own slot.

Example. A group of six events of 8 lines with LINE_STEP 2 and LINE_BASE 0 to 10
(roles: N none, F first, A accumulate, L last):

=====  ============  =========  ================  ==========  ====================
Event  Compound      LINE_BASE  Roles, lines 0-7  Slots       Records (image lines)
=====  ============  =========  ================  ==========  ====================
0      first         0          N N F F F F F F   0 to 7      0, 1
1      accumulate    2          L L A A A A F F   2 to 9      2, 3
2      accumulate    4          L L A A A A F F   4 to 11     4, 5
3      accumulate    6          L L A A A A F F   6 to 13     6, 7
4      accumulate    8          L L A A A A F F   8 to 15     8, 9
5      last          10         L L L L L L N N   10 to 15,   10 to 17
                                                  0, 1
=====  ============  =========  ================  ==========  ====================

Image lines 0, 1, 16 and 17 have one contribution, lines 2, 3, 14 and 15 two, lines
4, 5, 12 and 13 three and lines 6 to 11 four. An abort in event 2 clears every bit and
drops event 2's records. Event 3 then drops image lines 6 and 7 and event 4 image lines
8 and 9, and event 5 drops image lines 10 and 11, whose first contribution came from
event 2, and writes image lines 12 to 17, whose first contributions came after the
abort. The group recovers within ``M / S`` = 4 events.

Output DMA and records
----------------------

Line record
~~~~~~~~~~~

Every record line of an event firing (see Compounding) that is not dropped produces one
record: a 64-byte header and ``count`` samples of 8 bytes (I then Q, each sign-extended
to 32 bits), padded with zeros to a multiple of 64 bytes.

======  ==============================================================================
Offset  Header field
======  ==============================================================================
0x00    Magic 0x524B4231.
0x04    [7:0] event index, [15:8] line, [23:16] firing index, [31:24] flags:
        bit 24 compounded (the line has an earlier contribution, so every line of
        a last event with CTRL.rtb clear), bit 25 ensemble, bit 26 cascade sum.
        The line is the line number within the event, or the image line
        ``(LINE_BASE + l) mod 256`` for an event with CTRL.rtb set.
0x08    Sequence number.
0x0C    Frame number: frame boundaries passed since reset, at the event's trigger.
0x10    [15:0] angle tag, [31:16] sample count.
0x14    [15:0] first due sample d_0, [31:16] record length in 64-byte units.
0x18    Zero to the end of the header.
======  ==============================================================================

Ring
~~~~

The ring occupies RING_SIZE bytes from RING_BASE. The hardware keeps an allocation
offset and the write offset RING_WRITE. Software owns RING_READ. Records are placed in
order and wrap from offset RING_SIZE - 64 to 0 at any 64-byte boundary. Software may
read every byte from RING_READ up to RING_WRITE and then writes RING_READ.

Allocation. When the first slot of an event firing that writes records reaches the DMA
FIFO, one record is allocated for each of its record lines, in line order, except the
lines of role last dropped for a clear slot bit (see Compounding), which get no
allocation. A record of ``B`` bytes fits if
``(alloc - RING_READ) mod RING_SIZE + B <= RING_SIZE - 64``. The first record that
does not fit is dropped with every later record line of the firing. Dropped lines get no
sequence number, advance DROP_COUNT by one each and set DROP. Sequence numbers are
given to allocated records only and start at zero after reset.

Writing. Data bursts carry 8 consecutive samples of one line. Headers are written after
the line's last data burst. RING_WRITE advances over a firing's records once every write
response of that firing has returned OKAY, so software never sees a partial record.

Drops and rollback. The following drop a whole event firing. Its allocation is rolled
back (the allocation offset and the sequence number return to the firing's first
record), its records are counted in DROP_COUNT, and later firings are unaffected. Each
record line is counted once: a line dropped for a clear slot bit is not counted again
when its firing is dropped later, and a firing dropped whole at its first slot counts
each of its record lines once, whatever its slot bit:

* the DMA FIFO is full when a slot of the firing reaches it (OVERFLOW_COUNT advances
  and OVERFLOW is set);
* the firing is aborted (AFE reset or frame-rate error in its receive window, or a
  cascade error);
* every record line of the firing has role last and finds its slot bit clear (no
  allocation is made).

A firing aborted before its first slot allocates nothing and rolls back nothing.

The DMA FIFO has ``DmaFifoDepth`` = 64 entries. An entry holds one slot of a firing of
more than 8 lines, or the slots of an even output sample and the next one for a firing of
up to 8 lines, so the FIFO holds 64 or 128 slots.

AXI error. An error response drops the firing that holds it and every later firing.
The allocation offset and the sequence number return to that firing's first record,
every record dropped is counted in DROP_COUNT, AXI_ERROR is set and the DMA stops
(STATUS.DMA stopped). RING_WRITE stays at the end of the last fully acknowledged firing.
While stopped, the DMA issues no new bursts, accepts outstanding responses and drops
every new firing's records, counting them. CMD.RING_REARM restarts allocation at
RING_WRITE.

Ring registers
~~~~~~~~~~~~~~

Writes to RING_BASE_LO, RING_BASE_HI and RING_SIZE (type RWD) are accepted only while
STATUS.running and STATUS.DMA busy are both clear. STATUS.DMA busy is set while the
DMA holds any part of a firing: a beam slot at its input, an entry in the DMA FIFO, an
allocation in progress, or a record-writing firing that is not yet retired (a burst
waiting for its write response included). After STOP, firmware waits until both bits
read zero and then writes the ring.

A write that finds either bit set answers PSLVERR, changes nothing and advances no
counter, like an RWL write while the sequencer runs. The write is decided by the two bits
as they stand in the write's access cycle, the values that a read in that cycle would
return.
STATUS.DMA busy is a registered flag. When the last write response is taken in cycle
``c`` (``m_axi_bvalid_i`` and ``m_axi_bready_o`` high) and the DMA holds nothing else, the
bit is set up to cycle ``c + 2`` and clear from cycle ``c + 3``. A ring register write
whose access cycle is ``c + 2`` therefore answers PSLVERR, and one in cycle ``c + 3`` is
accepted.

Every accepted write to one of the three registers starts an empty ring. RING_READ,
RING_WRITE and the allocation offset are zero for every later APB access and for the
next allocation. SEQUENCE keeps its value, and a DMA stopped by an AXI error stays
stopped until CMD.RING_REARM. Firmware writes RING_READ, if it needs a value other than
zero, after the ring registers.

Concurrent requests
-------------------

=====================================================  ==================================
Requests meeting in one cycle                          Outcome
=====================================================  ==================================
APB write and hardware increment of a counter          written value plus the increment
W1C of an interrupt bit and a new event for that bit   the bit stays set
COMMIT acting in the boundary cycle                    the swap happens at this boundary
RING_READ write and an allocation                      the allocation uses the old value
RWD register write and STATUS.DMA busy clearing        decided by STATUS.DMA busy in the
                                                       write's access cycle (see Ring
                                                       registers)
Trigger and preparation of the next event              trigger ignored and counted
ARM and STOP in one CMD write                          STOP
ARM and COMMIT in one CMD write                        the commit acts as while stopped
                                                       (see Commit), and ARM sees the
                                                       frame length after the swap (see
                                                       Arm and stop)
Trigger judged in the cycle in which STOP acts         the trigger is ignored silently
Table write and ARM in the same APB write sequence     each APB access completes in
                                                       order, a write after ARM fails
=====================================================  ==================================

Resets and errors
-----------------

===========================  ============================================================
Case                         Outcome
===========================  ============================================================
core reset alone             Every core register, counter and table returns to its reset
                             value (tables too). The AFE side discards frames until the
                             core has left reset. APB and AXI complete no transfer while
                             the core is in reset. An access in the first cycle after
                             reset completes normally.
AFE reset alone              The ingress FIFO is emptied and frames are ignored until
                             both sides are out of reset. The first frame taken is the
                             one sampled on the fourth ``afe_clk_i`` edge after the
                             release of ``afe_rst_ni``. An open receive window is
                             aborted, AFE_ERROR_COUNT advances, AFE_ERROR is set and
                             the firing's records are dropped. APB, AXI and the sequencer continue. A trigger
                             while the AFE side is in reset is accepted and its event
                             aborts as soon as no frame enters within 11 cycles of the
                             first pulse.
frame-rate error             AFE_ERROR_COUNT advances and AFE_ERROR is set. The event
                             firing with an open receive window is aborted.
tap outside the window       zero weight, OOW_COUNT
saturation                   saturated value, SAT_COUNT
cascade error                CASCADE_ERROR_COUNT, the firing is aborted
===========================  ============================================================

An abort stops the firing's slots at once and ends its receive window in the next cycle,
which is the frame boundary when the firing is the last of its frame. It counts as the
firing's end for the sequencer (the next trigger can be accepted once the aborted firing's slots in flight
have drained) and rolls back its records. The sequencer stays running.
The next firing prepared is the one that follows the aborted firing in the frame. An
aborted last firing of a frame passes the frame boundary like a completed one, so
FRAME_COUNT advances, FRAME_DONE is set and later headers carry the new frame number.

Cascade
-------

Two cascaded chips serve a 256-element probe, 128 elements each. They share ``clk_i``,
and their AFE clocks must come from one reference, so that the two chips sample each
frame within one core cycle of each other. CTRL.cascade role makes one chip the primary
and the other the secondary. Both hold the same event table and frame length, each holds
the geometry of its own 128 elements, PROBE_END describes the whole probe, and every
cascaded event sets the cascade reference with a TX_REF that covers both chips. The
single role ignores the partner.

Messages
~~~~~~~~

``casc_mark_t`` carries in each cycle a frame marker, a start message, a commit message
and an abort message, each with its own valid bit. ``casc_sum_t`` carries one raw line
sum.

===================  ==================================================================
Field                Meaning
===================  ==================================================================
``frame``            A frame entered this chip's core in the previous cycle.
``window``           With ``frame``: the frame lies in a receive window, from sample 0
                     on, up to the frame that completes the window's last due sample.
``frame_tag``        With ``window``: the frame index ``n`` since sample 0, mod 256.
``start``            Start message of the primary, with ``event_index`` and ``firing``.
``commit``           Commit message of the primary.
``abort``            Abort message, with ``event_index`` and ``firing`` of the firing.
``event_index``      Event of a start or abort message.
``firing``           Firing of a start or abort message.
===================  ==================================================================

When messages meet in one cycle, the start message keeps its cycle and each abort
message follows in the next free cycle, the abort of the chip's own firing before the
abort of a refused start.

A partner sum carries line, output sample index ``j`` (depth), event, firing and the
frame tag of the frame that completes ``d_j``.

Start
~~~~~

Only the primary accepts triggers, from its own source as in Triggers. It drives the
start message, with the event and firing of the accepted event, in cycle
``T - CascadeStartLead`` (see Triggers), where ``T`` is its first pulse.
The primary therefore judges its readiness one cycle ahead of a single chip, in the
cycle in which the trigger reaches its sequencer (``T - 66``). A
secondary that is running and ready (next event prepared, previous event drained) in
the cycle after the message is on its ``casc_mark_i``, and
whose prepared event and firing are the ones named, takes the start, and its first
pulse and ``trig_o`` are in the same cycle ``T``. A secondary that is not ready, or that
has prepared another event or firing, does not fire. It counts a cascade error, clears every slot valid bit (see Compounding), sends an
abort message naming the event and firing of the start, and prepares next the firing
that follows the named one in its active frame, passing the frame boundary
(FRAME_COUNT, FRAME_DONE) when the named firing is the last of its frame. A firing still
draining on the secondary is not aborted by a refused start. A stopped secondary ignores
start messages silently. A trigger from a running secondary's own source advances
MISSED_TRIG_COUNT and sets MISSED_TRIGGER.

Sample 0 and launch
~~~~~~~~~~~~~~~~~~~

The primary takes sample 0 by the rule of Receive timeline. The secondary takes as
sample 0 its frame whose entry lies within 4 cycles of the entry of the primary's
sample-0 frame, and each chip measures its own ``tc`` from its own ``E_0`` and the common
``T``. The secondary first marks its first frame entering after ``T - 4`` as frame 0. If
the primary's frame that pairs with it (entries within 4 cycles) is not marked as frame
0 in a window, the secondary marks its next frame as frame 0 instead, and the first
frame is not used. The partner's entry of a frame is the cycle before its marker is on
``casc_mark_i``.

Each chip pairs its frame ``n`` with the partner's marker of frame ``n``. Both chips
launch the slot of IQ sample ``k`` 3 cycles after the later of the two entries of frame
``n = dec x k + dec - 1``, so they launch together, and the channel buffer writes of
that sample wait for the launch. The latency from the later entry to the DMA FIFO is
``FrameToFifoLatency`` in every role. A partner marker of frame ``n`` that is not on
``casc_mark_i`` by cycle ``E_n + 5`` (the partner's frame more than
``CascadeSkewLimit`` = 4 cycles late) is a cascade error. A partner marker of frame
``n`` that arrives before ``E_n - 3`` (more than 4 cycles early) is ignored, so a
partner that is always more than 4 cycles early is seen as missing. The limit is the
skew that the pairing of sample 0 resolves.

Sums
~~~~

Both chips drive their raw line sums on ``casc_sum_o`` at the same fixed offset from the
launch. Line ``l`` of a 128-channel event is on ``casc_sum_o`` in cycle ``L + 41 + 2l``,
with ``L`` the launch of its slot, and line ``l`` of a 64-channel event in cycle
``L + 40 + l``, in every mode, decimation and role. The primary adds to each of its
line sums the partner's sum of the same line and depth. The partner's sum must be on ``casc_sum_i`` no more than 8 cycles before or
after the cycle in which the primary drives its own sum of that line and depth on
``casc_sum_o``, with the same event, firing, line, depth and frame tag. A sum that is
missing at the end of that window, a sum that arrives before its window, or a sum whose
event, firing, line, depth or frame tag differs is a cascade error. Such an error belongs
to the firing that the sum names, so a late sum of an aborted firing does not abort the
next one. The primary's records set the cascade-sum flag. The secondary writes records
of its own sum and does not use or check the partner's sums.

Errors and aborts
~~~~~~~~~~~~~~~~~

A cascade error aborts the firing on the chip that sees it, with the outcome of any
abort: its records are dropped whole and counted, their allocation is rolled back,
CASCADE_ERROR_COUNT advances, CASCADE_ERROR is set, and every slot valid bit is
cleared, whichever event the firing belongs to.
CASCADE_ERROR_COUNT advances once for each firing aborted by a cascade error and once
for each refused start message. Errors found in a firing that is already aborted, or
while no firing is in flight, are not counted. A chip
that aborts a firing for any reason (AFE reset, frame-rate error, cascade error) sends an
abort message naming it. An abort message for the firing in flight aborts it as a
cascade error. An abort message for any other firing is ignored.

Commit
~~~~~~

The primary commits as in Commit and sends the commit message in the cycle after the
swap. The secondary swaps only on a commit message and sets COMMIT_DONE then, and the
swap shows in STATUS, FRAME_LEN_ACTIVE and COMMIT_DONE from the next cycle as in Commit.
Cycle M below is the cycle after the commit message is on ``casc_mark_i``.

* A secondary that is stopped, loads the geometry after ARM, is in its frame boundary
  cycle or waits after it to prepare event 0 swaps in cycle M, unless it owes an
  old-frame step (third case).
* A running secondary that owes no old-frame step and has fired nothing since its ARM,
  its last frame boundary or the last start message that it refused (see Start) is at a
  frame boundary in effect, because the primary's next start names event 0 of the
  committed frame. This holds from cycle M, or from the cycle R after M in which it
  refuses a start. If its event is prepared and it takes no start in that cycle, it
  swaps in that cycle. If it is fetching or preparing an event, it swaps in the cycle in
  which that fetch or preparation ends, at most 1,000 cycles later. After the swap it
  prepares event 0 again from the new active bank, within 1,000 cycles, and never fires
  the event prepared from the old bank. Where it refused a start in cycle M or later, it
  then steps past the named firing in the new frame as in Start, or stays on event 0
  when the named event lies beyond the new frame, so the pair is in step again after
  that one lost firing. A start message that finds it not ready again is refused as in
  Start. If a STOP acts by the cycle of the swap, the secondary swaps in the cycle in
  which it stops instead.
* A secondary that refused a start before cycle M and has not yet begun to step past the
  named firing owes that step in the old frame (old-frame step), so that it passes the
  old frame's boundary exactly when the primary did. It does not swap before the step
  ends. A step past an earlier refused start that is in progress in cycle M runs to its
  end first, passing a boundary where its own named firing is the last. The old-frame
  step starts in the first cycle after that, from M on, in which the secondary would
  otherwise swap as in the previous case, at the end of its geometry load, or where it
  would start the preparation of event 0 after a frame boundary that it reaches first.
  The step reads from the old active bank the named entry, any skipped entries after it
  and, where the next firing lies in a later entry, that entry. It ends within 40
  cycles of its start, 2 more for each skipped entry and 1 more for each APB access to
  the event table in that time. When the named firing is the last of the old frame, the
  step ends at that frame's boundary, which advances FRAME_COUNT and sets FRAME_DONE, and
  the secondary swaps in the boundary cycle and prepares event 0 of the committed frame
  as after any boundary. Otherwise the step ends when it has found the next firing of
  the old frame, and the secondary swaps in that cycle and prepares event 0 of the
  committed frame as in the previous case, never firing the firing found. A step past a
  refused start that is in progress in cycle M, with no other refused start pending,
  ends in the same way. A start refused while the step is owed or in progress names a
  firing of the committed frame, and the secondary steps past it in the new frame after
  the swap. A STOP that acts by the cycle in which the step ends cancels the swap there,
  and the secondary swaps in the cycle in which it stops.
* Any other running secondary, including one that takes a start in cycle M, holds the
  message until its next frame boundary, where it swaps, or until it is stopped, when it
  swaps in the cycle in which it stops.

A CMD.COMMIT written to a secondary is ignored and advances REJECT_COUNT, and its shadow
bank is never locked, so firmware writes the secondary's shadow bank before it commits
on the primary. A secondary that is stopped, or armed and not yet firing, when the
primary commits therefore runs the committed frame from its event 0, as the primary does,
and one that is running elsewhere in the old frame joins the committed frame on the first
start that it refuses.

In both cascade roles the preparation of event 0 of the next frame starts 4 cycles after
the frame boundary. A secondary whose last firing of the frame is aborted counts these 4
cycles from the later of its own boundary and the cycle in which the primary's abort
message for that firing is on ``casc_mark_i``, or from 8 cycles after its own boundary
when no such message comes. The secondary therefore takes the commit message, which the
primary sends in the cycle after its boundary, before it prepares.

Resets
~~~~~~

A chip in core reset drives zero on its cascade outputs and ignores its inputs. The
partner then sees missing markers and sums, and its firings abort with cascade errors.
After the reset the chip is stopped until firmware reloads and arms it. The first start
message that finds it ready is taken if it names the prepared firing, and otherwise
resynchronizes it as in Start, so that the pair is in step again after at most one lost
firing. An AFE reset of one chip aborts the firing in flight on that chip, and its abort
message aborts the firing on the partner.

Limits
------

Against a float64 model on synthetic point and speckle data, the error power must be at
least 66 dB below the signal. The design misses this target on a near-field point in
sparse speckle. For a point at 9 mm among 40 scatterers at a third of the ADC range with
3 LSB of noise, beamformed on 16 lines at F-number 2 with about 15 channels live at the
point, ``make test`` measures 57.8 dB at 3.5 MHz (case ``near_speckle_3m5``) and 54.6 dB
at 5 MHz (``near_speckle_5m``). The bit-exact arithmetic of this specification gives the
same figures, because the rounding noise of the lanes is fixed in size. The target is
also missed, at 64.9 dB, on lines whose offset from the focus lies beyond its bound
(``focus_beyond_offset``), where the held values of Two-way delay put the bit-exact
arithmetic at 65.1 dB.

The crossing of the asynchronous AFE clock adds up to one cycle of uncertainty to
``tc`` while the frame clock drifts. Accuracy is specified with a fixed clock ratio and
phase.

In a cascade the skew check bounds the difference between the two chips' frame entries
to 4 cycles, less than half the shortest frame period of 9 cycles, so that sample 0 pairs
with one frame only. The partner-sum window of plus and minus 8 cycles is a separate
budget for the sums of chips that launch together. A drift of one chip's AFE clock
against the other's within the skew bound is not detected and is not corrected by
``tc``, which is why both AFE clocks must come from one reference.
