Rankinite-BF formal proofs and coverage
=======================================

Several blocks carry properties that random simulation reaches slowly or not at all, so
they are proved with SymbiYosys: the asynchronous FIFO of the AFE ingress, the AXI writer
of the output DMA, the ring allocator, the ring registers and the interrupt status of the
register file, the DMA FIFO and ring state of the output DMA, and the slot valid bits of
the compounding buffer. Code
coverage of the whole RTL is measured with Verilator over every simulation run of
``make test``.

Formal proofs
-------------

Every proof has its own directory ``dv/formal/<name>`` with a wrapper module
``rkb_formal_<name>``, an ``<name>.sby`` file and a testbench ``tb_formal_<name>``. The
wrapper instantiates the unmodified RTL module, states the input assumptions and the
properties, and keeps the small scoreboard that the properties refer to. Yosys reads the
files with ``read_slang -D FORMAL``, which leaves out the RTL's own concurrent
assertions. Every property is a clocked ``assert property`` of one expression, so the
same text runs as a concurrent assertion in the testbench, which drives the wrapper
with random legal stimulus under Verilator and is part of ``make test``. The
assumptions are checked there as assertions, so the stimulus is shown to be legal.

Data, order and bookkeeping are checked with one tracked item. The solver picks any
write (``track_i``), the wrapper records its index and payload, and the property
compares the payload when the item with that index leaves the block. Because the pick
is free, the property holds for every item, which rules out loss, duplication,
reordering and corruption without a full reference queue.

``make formal`` runs every ``.sby`` file under ``dv/formal`` side by side, each in
``build/formal/<name>``, and prints one line per proof and the line
``N passed, M failed``. An undecided proof, a proof that times out
(``FORMAL_TIMEOUT``, 3600 s by default) and a proof that cannot run are failures. A proof
listed in ``dv/formal/known_failures.txt`` with its reason still runs and is reported as a
known failure, and a listed proof that passes is a failure.

=============  ================================  ==================  ===============  ===========
Proof          Module and size                   Engine              Depth            Result
=============  ================================  ==================  ===============  ===========
async_fifo     ``rkb_async_fifo``, AddrW 1       abc pdr             unbounded        passed
               (2 entries), Width 1
axi_writer     ``rkb_axi_writer``, TagW 2,       smtbmc yices        unbounded        passed
               BeatDepth 4, BurstDepth 64        (k-induction)       (induction 4)
ring_alloc     ``rkb_ring_alloc``, RecordBytesW  smtbmc yices        unbounded        passed
               9, rings up to 28 KB              (k-induction)       (induction 4)
ring_lock      ``rkb_regfile``, product size     abc pdr             unbounded        passed
int_status     ``rkb_regfile``, product size     abc pdr             unbounded        passed
dma_ring       ``rkb_out_dma``, product size,    smtbmc yices        unbounded        passed
               writer and data path cut          (k-induction)       (induction 4)
dma_fifo       ``rkb_dma_fifo``, Depth 64,       smtbmc yices        unbounded        passed
               Width 2                           (k-induction)       (induction 2)
slot_valid     ``rkb_slot_valid``, Slots 4,      abc pdr             unbounded        passed
               Hold 3
=============  ================================  ==================  ===============  ===========

Every proof is complete, and none is bounded. A k-induction proof of depth 4 checks every
state reachable within 4 cycles of reset (the base case) and shows that 4 consecutive
cycles satisfying every assertion are always followed by a fifth that does too. The proofs cover
every value of the corner cases, such as 32 bursts outstanding with W data ahead of AW, a
record that fills the ring up to the 64-byte guard and a record that ends exactly at the
ring end.

Lemmas
~~~~~~

A property that holds in every reachable state is not always inductive, because the
induction also starts from unreachable states in which the queues or the allocator's
registers disagree with the wrapper's counters. Each wrapper therefore asserts lemmas
that tie the two together. Lemmas are ordinary assertions, so they are proved together
with the properties and are checked in the testbench as well. Lemmas on the module's
internal registers are written with hierarchical references into ``u_writer``,
``u_alloc``, ``u_dma`` and ``u_fifo``, and a renamed register makes the proof fail to
build.

Asynchronous FIFO
~~~~~~~~~~~~~~~~~

The proof uses a true multiclock model (``multiclock on``). Both clocks and both resets
are free inputs, so the solver chooses any interleaving of ``wclk_i`` and ``rclk_i``
edges and asserts either reset at any time. Both resets are assumed to be asserted until
the first edge of each clock. The synchronizers are modelled as ideal flops, so
metastability is outside the proof. The wrapper counts accepted writes and reads. The
read reset clears both counts at once, because it empties both sides of the FIFO. The
write reset only stops writes, and while the read side flushes (``rpeer_reset_o`` high)
the read count is loaded with the write count as it reached the read side through two
stages, so the flushed entries are counted as read.

=============================  ==============================================================
Property                       Statement
=============================  ==============================================================
``FormalFifoNoOverflow``       ``wready_o`` is never high with Depth entries held.
``FormalFifoNoWriteInReset``   ``wready_o`` is low while either reset is asserted.
``FormalFifoNoRunInReset``     ``wrun_o`` is low while either reset is asserted.
``FormalFifoReadyHeld``        With ``wrun_o`` high, ``wready_o`` is high at every
                               ``wclk_i`` edge that follows an edge with ``wready_o`` high
                               and no write offered.
``FormalFifoNoUnderflow``      ``rvalid_o`` is never high with no entry held.
``FormalFifoNoReadInReset``    ``rvalid_o`` is low while the read reset is asserted.
``FormalFifoNoReadInFlush``    ``rvalid_o`` is low while the read side flushes.
``FormalFifoOrder``            When the read count reaches the tracked write's index,
                               ``rdata_o`` equals the tracked data.
=============================  ==============================================================

``FormalFifoReadyHeld`` is the FIFO's part of the AFE ingress check that the FIFO never
refuses a frame (``FifoNeverFull``, in simulation). Only a write fills the FIFO, so a
running write side that did not write keeps ``wready_o``. A read reset between two
``wclk_i`` edges clears the pointers at once, but the write side runs again only from the
third ``wclk_i`` edge after it, through its synchronizer, so the rule holds only where
``wrun_o`` is high.

The proof at AddrW 1 is timed under Results, and no larger size is proved. The testbench runs the same
wrapper at AddrW 2 and Width 2 with write and read half periods of 7 and 5 time units and
a reset of one side or both after every 500 write cycles.

AXI writer
~~~~~~~~~~

The beat stream is shaped by the wrapper into bursts of four beats, with
``beat_first_i`` on the first and ``beat_last_i`` on the fourth. The drain is assumed to
offer a beat only with ``beat_space_o`` and a first beat only with ``burst_space_o``, and
the slave is assumed to answer on B only after both the AW handshake and the last W
beat of the burst. ``awready_i``, ``wready_i`` and ``bresp_i`` are free. The writer holds
up to 64 bursts (BurstDepth) from the first beat to the response and issues an address
while fewer than 32 (AxiMaxOutstanding) are outstanding, so W data can run up to 32
bursts ahead of AW. The proof runs at the product sizes (BeatDepth 4, BurstDepth 64),
because with a BurstDepth of 32 the address limit could never hold an address back.

Besides the tracked burst (``track_i``), the solver picks any single beat
(``track_beat_i``), which the wrapper follows by its index among all beats pushed, so
the data of every beat of a burst is checked and not only that of the first.

The wrapper feeds the writer 2-bit data and addresses (``-G DataW=2 -G AddrW=2``),
zero-extended to the bus, and compares the payload on those two bits. Every bit of a
queue entry is written and read by the same index, so two free bits are enough to tell
entries apart. The testbench runs the wrapper at the full widths and compares every bit.
The wrapper counts bursts, AW handshakes, complete W bursts and responses modulo 128
(twice BurstDepth), which is wide enough that a count difference is never ambiguous.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalWriterOutstanding``         AW handshakes minus responses never exceed
                                    ``AxiMaxOutstanding`` (32).
``FormalWriterAwValid``             ``awvalid_o`` is high exactly while a held burst has no AW
                                    handshake yet and fewer than 32 are outstanding.
``FormalWriterWValid``              ``wvalid_o`` is high exactly while a beat has no W handshake
                                    yet.
``FormalWriterWLast``               ``wlast_o`` marks every fourth beat and no other.
``FormalWriterAwAddress``           The tracked burst's AW carries its address.
``FormalWriterWData``               The tracked burst's first W beat carries its data.
``FormalWriterWBeatData``           The tracked beat's W handshake carries its data.
``FormalWriterResponseTag``         The tracked burst's response returns its tag.
``FormalWriterBreadyOutOfReset``    ``bready_o`` is high out of reset.
==================================  ============================================================

==================================  ============================================================
Lemma                               Statement
==================================  ============================================================
``FormalWriterAwOrder``             No burst has its AW handshake before its first beat.
``FormalWriterWOrder``              No burst completes on W before all its beats are pushed,
                                    and a partly pushed burst is held.
``FormalWriterBurstSpaceFlag``      At most 64 bursts are held, and ``burst_space_o`` is high
                                    exactly while fewer are.
``FormalWriterBeatSpaceFlag``       At most 4 beats are held, and ``beat_space_o`` is high
                                    exactly while fewer are.
``FormalWriterTrackAge``            The tracked burst is held until its response.
``FormalWriterPointers``            The writer's burst, AW, response and beat pointers equal
                                    the wrapper's counts.
``FormalWriterLastFlags``           The last flag of every held beat is set exactly in slot 3.
``FormalWriterTrackEntry``          The tracked burst's queue entry holds its address and tag.
``FormalWriterTrackBeat``           Slot 0 holds the tracked burst's first beat until it is
                                    sent.
``FormalWriterTrackBeatAge``        The tracked beat is held until its W handshake.
``FormalWriterTrackBeatSlot``       The beat queue slot of the tracked beat holds its data.
==================================  ============================================================

Ring allocator
~~~~~~~~~~~~~~

RING_SIZE is a multiple of 4 KB below 32 KB (zero included). The read offset, rollback
offsets and rearm offsets are 64-byte aligned and inside the ring, record lengths are
nonzero multiples of 64 bytes below 512, ``start_i`` and ``rearm_i`` come only while idle
and ``lines_i`` is at most 16. RING_READ may change in any cycle.

RING_SIZE may change only in the cycle after a rearm to offset zero that comes without a
rollback (``FormalAllocSizeRestart``). This is the design rule that the register file and
the DMA give the allocator. A RING_SIZE write is accepted only while the sequencer is
stopped and STATUS.DMA busy is clear, and the register file then pulses a ring restart in
the cycle in which the new size reaches the DMA. The DMA turns the restart into a rearm
to offset zero and passes the size to the allocator through a register of its own, so
the new size arrives in the cycle after the rearm. An idle DMA holds no firing, so no
rollback can meet the restart, and no start can come while the sequencer is stopped.
The register file's part of the rule is proved by ring_lock and the DMA's part by
dma_ring (``FormalDmaSizeRestart``), under the assumptions given there. A new size in
any idle cycle without the restart would leave the old offset outside a smaller ring.
The wrapper takes the read offset, record length, line count and sequence number when a
start is accepted. The allocator uses the read offset of the start for every line of the
firing, which is safe because software only moves RING_READ towards RING_WRITE.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalAllocInRing``               The allocation offset is aligned and inside the ring.
``FormalAllocFits``                 Every allocated record satisfies
                                    ``(alloc - read) mod size + B <= size - 64``.
``FormalAllocNoRing``               Nothing is allocated with a ring size of zero.
``FormalAllocOffsetStep``           An allocation advances the offset by ``B`` modulo the size.
``FormalAllocOffsetHeld``           Without allocation, rollback or rearm the offset holds.
``FormalAllocSequenceStep``         The sequence number advances by one per allocation and
                                    holds otherwise, except at a rollback.
``FormalAllocSequenceBase``         While busy the sequence number is the start value plus
                                    ``allocated_o``.
``FormalAllocDropOnlyWhenFull``     A firing ends with lines left over only when the next
                                    record does not fit.
``FormalAllocDoneLines``            At done, ``full_o`` is set exactly when lines are left.
``FormalAllocFiringTime``           A firing of ``n`` lines is busy for at most ``n + 3``
                                    cycles.
==================================  ============================================================

The wrapper follows the firing phase (used bytes, space, lines) from the start and
``done_o``, in the order of the allocator's states.

==================================  ============================================================
Lemma                               Statement
==================================  ============================================================
``FormalAllocPhaseBusy``            ``busy_o`` is high exactly outside the idle phase.
``FormalAllocPhaseDone``            ``done_o`` comes only in the lines phase.
``FormalAllocCycleCount``           The cycles since the start are 0 and 1 in the first two
                                    phases and ``allocated_o + 2`` in the lines phase.
``FormalAllocPhaseStart``           ``allocated_o`` is zero in the first two phases.
``FormalAllocLineCount``            ``allocated_o`` never exceeds the line count, and
                                    ``allocated_o + full_lines_o`` equals it.
``FormalAllocCapture``              While busy, the captured read offset is in the ring and
                                    the captured record length is legal.
``FormalAllocStateCopy``            The allocator's state equals the phase.
``FormalAllocFiringCopy``           While busy, the allocator's line count and record length
                                    equal the captured ones, and its record length less the
                                    size and usable size are those of the current RING_SIZE.
``FormalAllocSpaceUsed``,           The allocator's space register holds ``alloc - read``,
``FormalAllocSpaceSpace``,          then ``(alloc - read) mod size``, then
``FormalAllocSpaceLines``           ``size - 64 - (alloc - read) mod size`` in the three phases.
``FormalAllocWrapSign``             In the lines phase the top two bits of the allocator's
                                    wrapped offset sum (``next_wrapped``) are equal.
==================================  ============================================================

Without the lemmas on the allocator's registers, k-induction would need about 24 cycles
(a whole firing of 16 lines). The space lemmas refer to the read offset of the start,
which the allocator does not keep, so they can only be stated in the wrapper.

Ring registers
~~~~~~~~~~~~~~

The proof takes the register file alone, because it holds RING_BASE_LO, RING_BASE_HI and
RING_SIZE and decides every write to them. The DMA sees the ring on ``cfg_o.ring_base``
and ``cfg_o.ring_size``. The sequencer's running flag (``tables_locked_i``) and the DMA's
busy flag (``dma_busy_i``) are free inputs, so the result holds whatever the two units
drive. The sequencer drives ``status_i.running`` from the same flag as
``tables_locked_i``, and the wrapper assumes the two equal (``FormalRingRunning``). The
APB host follows APB4 with word addresses: every access follows a setup cycle, address,
direction and data are held until ``pready_o``, and ``psel_i`` is low in reset. Table
responses, counter increments, interrupt sources and the other status fields are free.

In the statements below, stopped and idle means that both flags are clear in the cycle
named. Writes are decided by the flags of their access cycle, so a write in the cycle in
which STATUS.DMA busy first reads zero is accepted.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalRingChangeIdle``            The ring base and size change only in the cycle after a
                                    cycle in which the sequencer was stopped and the DMA idle.
``FormalRingChangeWrite``           They change only in the cycle after the access cycle of a
                                    write to one of the three registers.
``FormalRingRefused``               A write to one of the three registers while either flag is
                                    set completes in its first access cycle with PSLVERR.
``FormalRingRefusedHolds``          In the cycle after a refused write every field of ``cfg_o``
                                    is unchanged, and ``ring_restart_o`` and ``cmd_o`` are low.
``FormalRingAccepted``              A write with both flags clear completes in its first access
                                    cycle without PSLVERR.
``FormalRingWritten``               An accepted write sets its own field from the written word
                                    (RING_BASE_LO bits 31:12, RING_BASE_HI bits 7:0 as base bits
                                    39:32, RING_SIZE bits 31:12) and keeps the others.
``FormalRingRestart``               ``ring_restart_o`` is high exactly in the cycle after an
                                    accepted write, in which the new value is on ``cfg_o``.
``FormalRingEmpty``                 ``cfg_o.ring_read`` is zero in that cycle.
``FormalRingAligned``               The base and size are multiples of 4 KB.
``FormalRingReset``                 In reset the base and size are zero, and
                                    ``ring_restart_o``, ``pready_o`` and ``pslverr_o`` are low.
==================================  ============================================================

The proof needs no lemma, because PDR finds the invariant on its own.

The proof does not show that ``dma_busy_i`` is right. The DMA ring proof shows that the
flag is clear only while the DMA holds nothing, but neither proof shows that it clears
from cycle ``c + 3`` when the last write response is taken in cycle ``c``. The proof also
leaves out the counters, which only an APB read shows, and addresses that are not word
aligned.

Interrupt status
~~~~~~~~~~~~~~~~

The proof takes the register file alone, with the same APB4 host assumptions as
ring_lock and every other input free. The eleven interrupt sources of ``irq_src_i`` are
mapped to INT_STATUS bits by name in the wrapper, in the bit order of the Rankinite-BF
interface specification (Interrupt bits), so a source wired to the wrong bit fails the
proof. A table is assumed to answer only while it is asked (``FormalW1cTableAsked``), which
is the register file's own ``TableRspOnlyWhenAsked`` check. The properties are stated on
``u_regfile.int_status_q``, and ``FormalW1cRead`` ties that register to what an APB read
returns.

An accepted write to INT_STATUS clears the bits written as one. In the statements below,
an event of a bit is its source pulse, and the cycle named is the access cycle of the
write.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalW1cEventSets``              A bit whose event comes in a cycle is set in the next cycle.
``FormalW1cSameCycle``              A bit written as one in the cycle of its event is set in
                                    the next cycle.
``FormalW1cCleared``                A bit written as one without its event is clear in the next
                                    cycle.
``FormalW1cHeld``                   A bit with neither its event nor a write of one, a write of
                                    zero included, keeps its value.
``FormalW1cAccepted``               A write to INT_STATUS completes in its first access cycle
                                    without PSLVERR, whatever the flags.
``FormalW1cRead``                   A read of INT_STATUS returns, without PSLVERR, the bits as
                                    they stood in its first access cycle, and zero above bit 10.
``FormalW1cIrq``                    ``irq_o`` is high exactly while a bit is set in both
                                    INT_STATUS and INT_ENABLE.
``FormalW1cReset``                  In reset every bit is clear and ``irq_o`` is low.
==================================  ============================================================

The proof needs no lemma. It leaves out which unit pulses each source and when, which the
unit tests and ``tb_top_regs`` check.

``tb_formal_int_status`` runs 40,000 cycles of random APB transfers, 60% of them to
INT_STATUS, with every source pulsing at a rate drawn from 0 to 30% every 1,000 cycles and
four resets. It counts, bit by bit, the accepted INT_STATUS writes that meet an event of the
bit, that clear a set bit and that write zero to a set bit, and fails with fewer than 200,
500 and 500 of them, 1,000 completed INT_STATUS reads, 1,000 cycles with ``irq_o`` high or 3
resets (``make test``, ``formal_int_status``).

DMA ring state
~~~~~~~~~~~~~~

The proof takes ``rkb_out_dma`` whole at the product size, with three submodules read
as black boxes (``--blackboxed-module``) whose outputs ``cutpoint -blackbox`` leaves free:
the AXI writer, the entry RAM of the DMA FIFO (``rkb_ram_1r1w``) and the transpose banks
(``rkb_dma_transpose``). The sample data, the writer's burst queue and the AXI side are
therefore outside the model, while the descriptor table, the FIFO pointers, the fill and
bank flags, the drain, the allocator, the ring registers and STATUS.DMA busy are in it.
The black boxes of ``dv/mutants/eqy/ram_macros.v`` are read only to declare the RAM macro
that ``rkb_ram_1r1w`` names in its synthesis branch. Events, fire, slots, aborts, CMD,
RING_READ and the free outputs of the black boxes take any value, apart from the
assumptions below. The input ``seq_stopped_i`` stands for STATUS.running clear.

==================================  ============================================================
Assumption                          Statement and source
==================================  ============================================================
``FormalDmaRingReset``              The ring base and size are zero in reset
                                    (``FormalRingReset`` of ring_lock).
``FormalDmaRingHeld``               They change only in a cycle with ``ring_restart_i``
                                    (``FormalRingChangeIdle``, ``FormalRingChangeWrite`` and
                                    ``FormalRingRestart`` of ring_lock).
``FormalDmaRestartQuiet``           A restart follows a cycle in which the sequencer was
                                    stopped and STATUS.DMA busy clear (``FormalRingRestart``),
                                    and the sequencer is still stopped, because only a later
                                    APB write (ARM) can start it.
``FormalDmaStoppedQuiet``           A stopped sequencer fires nothing and no slot reaches the
                                    DMA. Not proved.
``FormalDmaResponse``               A write response carries a tag whose count of
                                    outstanding bursts is not zero. Not proved by a solver.
==================================  ============================================================

``FormalDmaStoppedQuiet`` rests on the event sequencer, which leaves its stopping state
only when its event-in-flight flag clears. The receive timeline holds that flag until a
count, restarted at every launched slot and sized from the compounding output offset,
runs out. That the last slot has always reached the DMA by then is not proved. In
simulation the DMA's own assertion ``DmaRestartIdle`` fails if a slot reaches the DMA in
the access cycle of an accepted ring write, and ``top_errors.ring_lock`` makes such
writes after STOP. ``FormalDmaResponse`` follows from the AXI writer proof, which shows
that every response carries the tag of the burst it answers and that bursts are answered
in the order they were pushed, together with the DMA's count of each firing's bursts from
the first beat to the response. ``tb_formal_dma_ring`` checks it against the real writer.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalDmaIdleEmpty``              While STATUS.DMA busy is clear, the DMA holds nothing:
                                    every descriptor is retired, no allocation is running, the
                                    FIFO and the half entry are empty, no FIFO write is in
                                    flight, no bank is full or landing, the fill and the drain
                                    are idle, no burst is counted outstanding and the input has
                                    no current descriptor.
``FormalDmaRestartIdle``            In a restart cycle the DMA holds nothing, STATUS.DMA busy
                                    is clear, and there is no rollback and no accepted first
                                    slot.
``FormalDmaRearmZero``              In the cycle after a restart the allocation offset and
                                    RING_WRITE are zero, the allocator is idle, and the
                                    allocator and the drain see the new size and the drain the
                                    new base.
``FormalDmaSizeRestart``            The size at the allocator changes only in the cycle after a
                                    rearm to offset zero without a rollback, the rule that the
                                    ring allocator proof assumes.
``FormalDmaRearmIdle``              A rearm, from CMD.RING_REARM or a restart, never meets a
                                    busy allocator.
==================================  ============================================================

STATUS.DMA busy is a registered flag, so a slot at the DMA input raises it only in the
next cycle. The restart is safe because no slot arrives while the sequencer is stopped,
which is ``FormalDmaStoppedQuiet``.

==================================  ============================================================
Lemma                               Statement
==================================  ============================================================
``FormalDmaRingCopy``               The DMA's ring base and size registers hold the previous
                                    cycle's ``cfg_i`` values.
``FormalDmaWindow``                 At most 8 descriptors are held, the fill pointer lies
                                    between the retire pointer and the head, a descriptor is
                                    valid exactly inside that window, and only a valid
                                    descriptor has bursts outstanding.
``FormalDmaFillHeld``               A full bank, a landing entry and a running fill belong to
                                    valid descriptors not yet passed by the fill pointer.
``FormalDmaDrainBank``              A drain outside its idle state works on a full bank.
``FormalDmaCurrentHeld``            The input's current descriptor is valid.
``FormalDmaAllocHeld``              A running allocation belongs to the newest descriptor,
                                    which is neither allocated nor killed, the fill pointer has
                                    not passed it and the DMA is not stopped.
==================================  ============================================================

The proof was run against eight copies of ``rkb_out_dma`` with a planted fault (the busy flag
without the FIFO count, without the descriptor window, without the input slot or without
the allocator, the restart rearm at RING_WRITE instead of zero, RING_WRITE not cleared by
the restart, the allocator given ``cfg_i.ring_size`` without the register, and a retire
that does not wait for write responses), at 023d987. Seven failed, with a counterexample
of 3 to 21 cycles from a bounded run (sby ``mode bmc`` to depth 20, 24 for the retire
fault). The copy without the allocator term passed, because a running allocation always
holds a descriptor (``FormalDmaAllocHeld``), so that term of the flag is redundant.

DMA FIFO
~~~~~~~~

The proof takes ``rkb_dma_fifo`` at the product depth of 64 entries with 2-bit entries
(``-G Width=2``). Every bit of an entry is written and read at the same address, so two
free bits are enough to tell entries apart, and the testbench runs the full 768 bits.
Yosys reads the flop branch of ``rkb_ram_1r1w``, the simulation model, so the register
file macros that synthesis picks for 64 x 768 bits are outside the proof.

The FIFO has no flags and no guard of its own. Its users read it as empty at ``count_o``
zero and as full at 64, and must keep to the rules of its own assertions: a write only
with fewer than 64 entries held or with a read in the same cycle (``DmaFifoNoOverflow``),
and a read only with an entry held (``DmaFifoNoUnderflow``). The wrapper assumes both rules
on its own counts of writes and reads (``FormalFifoWriteSpace`` and
``FormalFifoReadHeld``). Write, read and data are otherwise free in every cycle, reset
included. A write at full with a read in the same cycle writes the slot being read, and
the read returns the old entry. The drop of a firing whose slot finds the FIFO full is
decided in ``rkb_out_dma`` (Rankinite-BF interface specification, Drops and rollback) and
is not part of this proof.

Read data leaves a flop in the cycle after the read and holds until the next read. The
wrapper counts writes and reads modulo 128 and follows one tracked write, chosen with
``track_i``.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalFifoCount``                 ``count_o`` equals the writes less the reads since reset,
                                    so it is zero exactly when the FIFO is empty and 64
                                    exactly when it is full.
``FormalFifoDepth``                 ``count_o`` never exceeds 64.
``FormalFifoOrder``                 In the cycle after the read of the tracked write's index,
                                    ``rdata_o`` holds the tracked data.
``FormalFifoDataHeld``              ``rdata_o`` changes only in the cycle after a read.
``FormalFifoReset``                 ``count_o`` is zero in reset.
==================================  ============================================================

==================================  ============================================================
Lemma                               Statement
==================================  ============================================================
``FormalFifoHeld``                  The writes less the reads never exceed 64.
``FormalFifoPointers``              The FIFO's write and read pointers equal the wrapper's
                                    counts.
``FormalFifoTrackHeld``             The tracked write has not been read.
``FormalFifoTrackEntry``            The RAM entry at the tracked index holds the tracked data.
==================================  ============================================================

Yosys does not take an index into a memory through a hierarchical reference, so the
wrapper passes ``u_fifo.u_entries.gen_flops.mem_q`` to a port of
``rkb_formal_dma_fifo_entries``, which returns the entries as one packed vector for
``FormalFifoTrackEntry``.

``tb_formal_dma_fifo`` runs the wrapper at 768 bits for 60,000 cycles, with write and read
rates drawn from 0 to 100% every 500 cycles and a reset every 20,000 cycles. A reference
queue checks every read word and ``count_o`` in every cycle. The test fails with fewer than
2,000 cycles full, 300 writes at full with a read, 2,000 cycles empty, 500 tracked reads or
2 resets (``make test``, ``formal_dma_fifo``).

Slot valid bits
~~~~~~~~~~~~~~~

The proof takes ``rkb_slot_valid`` alone at 4 slots and a hold of 3 cycles
(``-G Slots=4 -G Hold=3``), in place of the product's 16 slots and ``CompoundOutOffset``
of 86 cycles. The properties are written from Rankinite-BF interface specification,
Slot valid bits, and the module's port list. Line ``l`` uses slot ``(base + l) mod Slots``,
and the line vectors have one bit per slot. The rules, in order of precedence, are the
following:

* ``clear_i`` (an abort or a refused start) clears every bit,
* ``start_i`` with ``start_group_i`` clears every bit,
* ``start_i`` clears the slots of the lines in ``start_last_i``, after ``start_keep_o`` has
  been decided from the bits as they stand, and a clear in the same cycle counts as done
  before the start,
* ``drain_i`` sets the slots of the lines in ``drain_first_i``, unless ``clear_i`` is high in
  the drain cycle or was high at most Hold cycles before it.

The wrapper keeps a shadow bit for each slot, updated by these rules alone, and counts the
cycles since the last clear up to Hold + 1. A shadow bit is therefore set exactly when the
slot's latest first-role drain came after every clear, group start and last-role use of the
slot, and no clear came within Hold cycles before that drain. Every input is free apart
from the assumptions below, which the compounding buffer keeps.

==================================  ============================================================
Assumption                          Statement and source
==================================  ============================================================
``FormalSlotStartDrain``            ``start_i`` and ``drain_i`` are never high in the same
                                    cycle. A trigger is accepted only once the previous firing
                                    has drained, and its first slot comes at least 66 cycles
                                    later (Triggers).
``FormalSlotGroupRoles``            A start with ``start_group_i`` has no line of role last,
                                    because the first event of a group has no earlier events
                                    (Retrospective transmit beamforming, Roles).
``FormalSlotDrainAfterReset``       No drain comes within Hold cycles after reset, because no
                                    firing can start and drain in that time.
==================================  ============================================================

A slot is used at most once per firing, because the line vectors have one bit per slot.
``dv/common/rkb_dv_slot_valid_binds.sv`` binds ``rkb_dv_slot_valid_env`` into every
instance of ``rkb_slot_valid``, where the three assumptions run as the assertions
``SlotValidStartDrain``, ``SlotValidGroupRoles`` and ``SlotValidDrainAfterReset``. Every
test that builds the compounding buffer therefore checks them on the buffer's own
stimulus.

==================================  ============================================================
Property                            Statement
==================================  ============================================================
``FormalSlotKeepLast``              At a start, ``start_keep_o`` holds only lines of
                                    ``start_last_i``, so each last-role line has exactly one
                                    outcome: kept, or dropped and counted by the buffer.
``FormalSlotKeepOnlyIf``            At a start, a line is kept only if its slot's shadow bit is
                                    set and ``clear_i`` is low.
``FormalSlotKeepIf``                At a start without ``clear_i``, every last-role line whose
                                    slot's shadow bit is set is kept.
``FormalSlotBits``                  ``valid_o`` equals the shadow bits in every cycle out of
                                    reset.
``FormalSlotReset``                 ``valid_o`` is zero in reset.
==================================  ============================================================

PDR finds the inductive invariant itself, so the wrapper needs no lemma and no
hierarchical reference into the module. To show that the assumptions leave the cases of
interest reachable, bounded runs to depth 20 (``mode bmc``, smtbmc yices) were made on
copies of the wrapper, each with one more assertion that negates a case. Each gave a
counterexample: a kept line at a start, a bit set by a drain, and a start with a clear in
the same cycle. A kept line in the last cycle of a hold was not reached within the 20 steps, as the
rules require.

``tb_formal_slot_valid`` runs the wrapper at 16 slots and a hold of 86 cycles. It first
fires 2,500 groups of 1 to 8 events of 1 to 16 lines, with LINE_STEP 0, 1, between 1 and
the line count, equal to it or above it, a random LINE_BASE, and CTRL.rtb clear in one
group of 10, in which case every slot takes the compound role. The roles come from the
rule of Retrospective transmit beamforming. Each firing starts 1 to 40 cycles after the
previous one ends and drains 1 to 250 cycles after its start. A firing is aborted at a
random cycle with a chance of 6%, and then drains within the hold or not at all. A start is
refused (a clear in place of the start) with a chance of 3%, an event after the first is
skipped (no start and no drain, while LINE_BASE still advances) with a chance of 4%, and
one start in 100 meets a clear. The core is reset every 400 groups. Then 200,000 cycles of
free inputs follow under the same assumptions, and 200 drains at exactly Hold or
Hold + 1 cycles after a clear. With seed 1 it counted 28,554 kept and 91,475 dropped
last-role lines, 377 starts keeping a line after a clear in their group, 9,060 first-role
drains held by a clear, 98 drains at Hold and 102 at Hold + 1 cycles after a clear, 664
aborts, 343 refused starts, 367 skipped entries, 280 clears with a start and 6 resets. It
fails with fewer than 5,000 kept, 2,000 dropped, 100 kept after a clear, 300 held drains,
75 drains at either edge, 50 of each kind of event or 5 resets (``make test``,
``formal_slot_valid``).

Results
~~~~~~~

The ``make formal`` step of ``.ci/run`` at b1d8f87 gave the results below, with the
eight proofs run side by side on 8 cores and nothing else running, in 33 s for the whole
step. Every proof was decided. Wall time is the one that the runner prints, and CPU time
is the process time that sby reports.

=============  ===========  =========  ==========
Proof          Result       Wall time  CPU time
=============  ===========  =========  ==========
async_fifo     passed       33 s       32 s
axi_writer     passed       8 s        8 s
dma_fifo       passed       1 s        0 s
dma_ring       passed       2 s        2 s
int_status     passed       5 s        4 s
ring_alloc     passed       2 s        1 s
ring_lock      passed       13 s       12 s
slot_valid     passed       1 s        0 s
=============  ===========  =========  ==========

The testbenches ``tb_formal_axi_writer`` (60,000 cycles with a reset in the middle) and
``tb_formal_ring_alloc`` (80,000 cycles, a 12 KB ring changed to sizes of 4 to 28 KB
after a restart at least 10 times, records of 64 to 448 bytes) pass with every property
and lemma as a concurrent assertion (``make test``). Responses in
``tb_formal_axi_writer`` slow down for 500 of every 2,000 cycles, so that 32 bursts
become outstanding, and the test fails unless an address is held back at the limit at
least once (8,203 cycles with seed 1 in ``make test`` at 271698b, where the testbench
also drives ``track_beat_i``). The planted faults of these two proofs are listed under
Planted faults.

In the ``make test`` of ``.ci/run`` at 271698b, ``tb_formal_int_status`` counted 5,542
bits written as one in the cycle of their event, 18,407 set bits cleared and 14,793 set
bits written as zero, with 2,799 INT_STATUS reads, 35,671 cycles with ``irq_o`` high and
4 resets. ``tb_formal_dma_fifo`` counted 22,246 reads, 12,149 cycles full, 2,392 writes at
full with a read, 13,020 cycles empty, 706 tracked reads and 3 resets.

``tb_formal_ring_lock`` runs 60,000 cycles of random APB transfers, more than half of
them to the three ring registers, with the two flags changing in any cycle and four
resets. Its transfers come from the shared APB driver ``rkb_dv_apb_driver``, back to back
or after up to 3 idle cycles. At 271698b it counted 2,648 accepted ring writes (68 of
them in the cycle after STATUS.DMA busy cleared) and 3,008, 1,404 and 1,610 writes
refused while running, while busy and with both flags set, and it fails with fewer than 500 accepted, 200 of each
refusal, 10 accepted as busy clears or 3 resets, and unless every accepted write gave one
restart (``make test``, ``formal_ring_lock``). The ring_lock proof was run against six
copies of the register file at 43c9763 with a planted fault (the lock without the busy
flag, the lock without the running flag, the restart tied low, the size write not gated
by the lock, the size written at the RING_READ address, the base high bits shifted), and
PDR gave a counterexample for each, at most 5 cycles long.

``tb_formal_dma_ring`` runs the DMA ring wrapper for 120,000 cycles with the AXI writer,
the FIFO RAM and the transpose banks in place, so ``FormalDmaResponse`` is checked against
the real writer. In each round the sequencer stops, the DMA drains, and in most rounds a
restart follows, with a ring of 0 to 28 KB at one of four bases and RING_READ zero, in
the cycle after STATUS.DMA busy is first seen clear or up to 5 cycles later. Then 1 to 6 firings of 1 to 16
lines and 1 to 60 samples follow, with any compound role, slots 1 to 4 cycles apart, one
slot in 200 dropped and one firing in 12 aborted. Firmware copies RING_WRITE to RING_READ
and rearms a stopped DMA. The AXI model ``rkb_dv_axi_mem`` stalls all three channels and
answers a burst with an error now and then, and the core is reset every 40,000 cycles. At
271698b the test counted 183 restarts (71 in the first cycle after busy cleared, 135 with
RING_WRITE not zero), 275 steps of RING_WRITE, 38 stops on an AXI error, 36 rearms, 53
aborts and 2 resets. It fails with fewer than 100 restarts, 40 of them at the busy edge
and 40 with RING_WRITE set, 200 steps of RING_WRITE, 5 stops, 5 rearms, 20 aborts or 2
resets, or on any error of the AXI model (``make test``, ``formal_dma_ring``). Run on
copies of the tree with the retire fault and the busy flag without the input slot, it
failed on ``FormalDmaWindow`` and ``FormalDmaIdleEmpty``.

Planted faults
~~~~~~~~~~~~~~

``scripts/formal_faults.sh`` runs the axi_writer, ring_alloc, int_status and dma_fifo
proofs against the deliberate test bugs of ``dv/formal/faults.tsv``, which are never part
of the product. For each row the script copies ``rtl/`` and the proof's folder to
``build/formal_faults/<id>``, applies the row's sed expression to the copy, where it must
change exactly one line, and runs the proof on the copy. A counterexample or a failed
induction kills the fault. A fault that takes more than the induction depth to show makes
the induction fail, which ``make formal`` would report as undecided, so after a failed
induction the script also runs a bounded check from reset (``mode bmc``, ``BMC_DEPTH``
cycles, 24 by default) and reports the first failing step. A fault that passes survives
and fails the run, unless its row gives the reason it changes no behaviour. An undecided
or timed-out proof is not a kill. The script takes fault ids as arguments, runs ``JOBS``
proofs side by side (2 by default) with a limit of ``FORMAL_TIMEOUT`` each (600 s by
default), and is not part of ``make formal`` or ``.ci/run``.

``JOBS=3 scripts/formal_faults.sh`` at 941e929, at the product sizes (64 held bursts and
32 outstanding in the writer), killed 27 of the 28 faults, and the 28th (r03) changes no
behaviour. Every proof run was decided in 3 s or less. The faults f03 and a06 were run
again with a deeper bounded check (``BMC_DEPTH`` 70 and 40).

=====  ==========  ==============================================  ====================================
Fault  Proof       Planted bug                                     Result
=====  ==========  ==============================================  ====================================
a01    axi_writer  AW address read from the response slot          induction failed, trace of 7 steps
a02    axi_writer  response tag read from the AW slot              induction failed, trace of 7 steps
a03    axi_writer  burst queue written with one pointer bit        induction failed, no trace within 24
                   short, wrapping at 32
a04    axi_writer  burst space compare off by one                  induction failed, no trace within 24
a05    axi_writer  outstanding limit compare off by one            induction failed, no trace within 24
a06    axi_writer  outstanding limit of 8                          induction failed, trace of 35 steps
a07    axi_writer  beat space compare off by one                   induction failed, trace of 6 steps
a08    axi_writer  response step missed in an AW handshake cycle   induction failed, trace of 8 steps
a09    axi_writer  WLAST read from the write slot                  counterexample of 3 steps
a10    axi_writer  W data read with one pointer bit short,         induction failed, trace of 5 steps
                   wrapping at 2
r01    ring_alloc  fit compare off by one                          induction failed, trace of 5 steps
r02    ring_alloc  used bytes wrapped at zero as well              induction failed, trace of 4 steps
r03    ring_alloc  offset wrap decided on the wrong bit            passed, equivalent by
                                                                   ``FormalAllocWrapSign``
r04    ring_alloc  sequence step missing                           induction failed, trace of 6 steps
r05    ring_alloc  usable size without the 64-byte guard           counterexample of 3 steps
r06    ring_alloc  line limit off by one                           induction failed, trace of 6 steps
r07    ring_alloc  used bytes taken from the rearm offset          counterexample of 3 steps
r08    ring_alloc  offset wrap taken on the wrong side of the      induction failed, trace of 6 steps
                   ring end
i01    int_status  clear wins over a new event                     counterexample of 4 steps
i02    int_status  clear mask shifted by one bit                   counterexample of 4 steps
i03    int_status  DROP set by the overflow source                 counterexample of 4 steps
i04    int_status  INT_ENABLE writes clear INT_STATUS              counterexample of 4 steps
i05    int_status  ``irq_o`` a cycle late                          counterexample of 4 steps
f01    dma_fifo    read from the write slot                        induction failed, trace of 4 steps
f02    dma_fifo    read step missed in a write cycle               induction failed, trace of 4 steps
f03    dma_fifo    count wraps at 64, so a full FIFO reads as      induction failed, trace of 66 steps
                   empty
f04    dma_fifo    write address taken one bit high                induction failed, trace of 4 steps
f05    dma_fifo    entry read in every cycle, so ``rdata_o`` does  induction failed, trace of 2 steps
                   not hold
=====  ==========  ==============================================  ====================================

A trace of ``n`` steps is the bounded check's first failing step. Faults a03 to a05 need
32 bursts or more (128 beats) before they can show, far beyond the bounded check, and are
killed by the failed induction alone. The r03 edit reads bit ``SumW-2`` of the wrapped
offset sum instead of its sign bit. The offset steps only in the lines phase, and there
``FormalAllocWrapSign`` proves the two bits equal, so the edit selects the same offset in
every reachable state and changes no behaviour. The lemma is part of the ring_alloc proof
and holds on the copy with the edit as well, where the proof passes. Like the rest of that
proof, it covers rings up to 28 KB.

Not proved
~~~~~~~~~~

The DMA FIFO proof assumes its users' rules. That ``rkb_out_dma`` keeps them is checked
only in simulation, by ``DmaFifoNoOverrun`` (no entry written with 64 entries held),
``DmaFifoNoOverflow``, ``DmaFifoNoUnderflow`` and ``FillPopHasData``, and the drop of a
firing at a full FIFO by ``tb_out_dma`` and ``tb_top_errors``. The RAM macro branch of
``rkb_ram_1r1w`` is in no proof. The int_status proof takes the interrupt sources as free
inputs, so which unit raises each source, and when, is checked only in simulation. The
ring restart rule that the ring allocator proof assumes is proved in two parts (ring_lock
and dma_ring), but the DMA ring proof assumes that a stopped sequencer sends no slot
(``FormalDmaStoppedQuiet``) and that write responses match the DMA's burst counts
(``FormalDmaResponse``), neither of which a solver has shown. The timing of STATUS.DMA
busy (clear from cycle ``c + 3`` after the last response in cycle ``c``) is checked only
in simulation, by ``tb_out_dma`` and ``top_errors.ring_lock``. Liveness (every write is
eventually read, every burst is eventually answered) is not proved, because the clocks
and the slave are free.

The slot valid proof covers 4 slots and a hold of 3 cycles. At 16 slots and 86 cycles the
same properties run only in ``tb_formal_slot_valid``. Its three assumptions are checked
only in simulation, by the bound assertions. How the buffer forms ``clear_i``, the role
vectors and the drain pulse from aborts, refused starts and the event fields is checked
only by the compounding buffer and top-level tests.

Coverage
--------

``make coverage`` merges the coverage data of every simulation run of ``make test`` with
``verilator_coverage`` and writes ``build/coverage/report.txt``. The builds of
``make test`` carry line and user coverage (toggle coverage off), so no test is built for
coverage alone, and a test that has not run since its binary was built is run first. The
data of every passed run is merged, and so is the data of a run of a known failure, which
the watchdog's exit callback writes when the run ends at ``$fatal``. Points are summed
over tests and instances, and only files under ``rtl/`` are counted. The rules of the
report and its lists are given in Rankinite-BF top-level verification, Coverage.

Figures
~~~~~~~

The line and branch figures of every unit and the number of functional bins hit are
given in Rankinite-BF top-level verification (Results), from ``make coverage`` after the
full ``make test`` of ``.ci/run`` at 271698b. Every run of ``make coverage`` prints them
again. Verilator counts a block of statements as one line point, so the line figures
count blocks rather than source lines.

Cover points
~~~~~~~~~~~~

The functional cover points are the bins of the covergroups of ``rkb_dv_cover`` and the
cover properties labelled ``cov_...``. The covergroups are instanced in the top-level
harness and in each chip of the cascade testbench, and are described in Rankinite-BF
top-level verification, Functional coverage. The cover properties are of two kinds:

* the six ``cov_lane_*`` properties of ``bf_lane``, which count the cycles in which an
  input of a clamp of ``rkb_bf_lane`` lies past the stage range, high or low,
* the properties of ``rkb_dv_clamp_cover``, which ``dv/common/rkb_dv_clamp_binds.sv``
  binds into the RTL modules. Both files are listed in ``dv/dv.f``, so every testbench
  build carries them.

Verilator 5.052 gives no count to the then-branch of an ``if`` whose body is a bare
``return``, so these cover points show such a branch taken. A bind places one instance of
``rkb_dv_clamp_cover`` in the module that holds the function. The instance computes the
function's operand from the module's signals as ``(value + addend + Round) >>> Shift``,
enabled only in the cycles in which the function is called, and its ``Clamp`` parameter
selects the properties ``cov_<clamp>_high`` and ``cov_<clamp>_low``, which count the
cycles in which the operand lies above or below the clamp's range. An unknown ``Clamp``
name ends the simulation at time zero with ``$fatal``. Clamps are bound for the
demodulator lane's output, the ingress gain, the compounding sum, the apodization depth
index, the geometry, direction and offset conversions of the apodization preparation, the
summation's renormalization and the delay units. A bare return that is not a clamp has
one property, which counts the cycles in which the return is taken: the top piece of a
negative operand of the delay multiplier (``cov_delay_mult_a_negative`` and
``cov_delay_mult_b_negative``), the dec-4 frame tag of ``rkb_summation``
(``cov_sum_frame_tag_dec4``) and the PRBS check of ``rkb_pattern_check``
(``cov_pattern_prbs_checked``).

A bin that no test hits fails ``make coverage`` unless it is listed with its reason.
``dv/coverage/unreachable_bins.txt`` holds the bins that cannot be hit, namely the event
cross at 16 lines and dec 2 with 128 channels, which the capacity check rejects, and
``cov_delay_prep_slope_low``, because the focal zone slope never falls below -512.
``dv/coverage/unhit_bins.txt`` holds reachable bins that no test hits, each with the
event that would hit it, and lists no bin.

RTB bins
~~~~~~~~

``rkb_dv_cover`` mirrors the LINE_WEIGHT table and word 15 of every event entry. At each
firing it derives the role of every line from the compound field, CTRL.rtb, the line
count ``M`` and LINE_STEP ``S`` by the rule of Rankinite-BF interface specification,
Retrospective transmit beamforming. It also keeps the slot valid bits by the rules of
Slot valid bits, from the firings, the aborts that it sees (AFE reset, a frame entering
too soon, the frame gap limit and abort messages) and refused starts. A cascade error
that a chip finds in its own sums is not seen, so after one the mirrored bits can differ
from the chip's. Empty entries inside a frame are skipped at once, as preparation does,
where the mirror used to skip them only at the start of a frame.

==============================  ==============================================================
Cover point                     Bins and sampling
==============================  ==============================================================
``cov_rtb_line_cg``             ``none``, ``first``, ``accumulate`` and ``last``, the role of
                                each line of an RTB firing.
``cov_rtb_event_cg``            Sampled once per RTB firing. ``cov_rtb_step`` has the bins
                                ``zero``, ``one``, ``between`` (1 < ``S`` < ``M``), ``equal``
                                and ``above`` (``S`` > ``M``). ``cov_rtb_slot_wrap.wrap`` is a
                                firing whose slots pass slot 15,
                                ``(LINE_BASE mod 16) + M > 16``, and
                                ``cov_rtb_base_wrap.wrap`` one whose image lines pass 255,
                                ``LINE_BASE + M > 256``. ``cov_rtb_weight`` has the bins
                                ``unity`` (every line below ``M`` has weight 32768) and
                                ``non_unity``.
``cov_rtb_case_cg``             ``recovered_after_abort``, a last-role line of an RTB firing
                                whose mirrored bit is set after an abort or a refused start
                                earlier in its group, once per line. ``refused_start``, a
                                running secondary that does not fire ``CascadeStartLead``
                                (65) cycles after a start message, after which the mirror
                                prepares the firing that follows the named one.
                                ``skipped_entry``, an empty entry skipped by preparation
                                while the last event fired was an RTB event whose group has
                                later events.
==============================  ==============================================================

In ``make test`` at 6a11275 the RTB runs of ``tb_top_focused`` (``.rtb_linear``,
``.rtb_dec4_16``, ``.rtb_steps``, ``.rtb_base_wrap``, ``.rtb_mixed``, ``.rtb_abort_afe``,
``.rtb_abort_rate`` and ``.rtb_skip``) hit every RTB bin but ``refused_start``, which
``top_cascade.partner_reset`` hits once (run at a30c03d). The counts were read from the
coverage data of each run, and ``make coverage`` was not run on the branch.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` gives every excluded point with its own reason, by line
number or by a text that occurs on exactly one line of the file. The exclusions fall
into the groups below.

=========================  ===============================  ====================================
Group                      Modules                          Reason
=========================  ===============================  ====================================
Constant functions         ``rkb_ram_sp`` (macro choice),   Evaluated only as constants, under
                           ``rkb_delay_slice`` (threshold   ``SYNTHESIS`` or for a localparam
                           table)                           at elaboration, so simulation never
                                                            runs them.
Complete case default      ``rkb_tx_seq``                   Every ``prep_state_e`` value has its
                                                            own case item.
Step function              ``rkb_delay_steps``              Each case item of ``next_step`` is a
                                                            bare ``return``, which is never
                                                            counted. Every preparation passes
                                                            every step from ``StepConvert`` to
                                                            ``StepFinal``, which the function's
                                                            block count and the conditional of
                                                            the ``StepWaitRef`` item show in
                                                            ``delay_gen``. The default serves
                                                            ``StepIdle`` and ``StepDone``, which
                                                            are never passed to the function.
Taken clamps               ``rkb_bf_lane``,                 The then-branch of a bare
                           ``rkb_demod_lane`` (output),     ``return``, never counted. Each is
                           ``rkb_afe_ingress``,             taken in the test named on its line,
                           ``rkb_compound_buf``,            and its cover point counts the
                           ``rkb_sum_renorm``,              operand past range.
                           ``rkb_apod_depth``,
                           ``rkb_apod_prep``, the delay
                           clamps (taken by ``delay_gen``
                           and ``delay_gen.saturate``)
Other bare returns         ``rkb_delay_mult``,              The then-branch of a bare
                           ``rkb_summation``,               ``return``, never counted, shown
                           ``rkb_pattern_check``            taken by its cover point.
Unreachable mixer clamp    ``rkb_demod_lane`` (mixer)       The cos and sin inputs are entries
                                                            of ``RotCosQuarter`` and
                                                            ``RotSinQuarter`` (0 to 32767) or
                                                            their negations, so the rounded
                                                            product stays within -32767 to
                                                            32767.
Unreachable slope clamp    ``rkb_delay_prep`` (low slope)   The focal zone slope is never below
                                                            ``-|u|`` by more than the rounding of
                                                            its ends, far above -512.
=========================  ===============================  ====================================

The weighted-output clamp of ``rkb_bf_lane`` is reached only with a weight above the
window range of 0 to 32767, which the lane test drives at the port. Within that range
``|z w| / 8192`` is at most ``32768 x 32767 / 8192 = 131068``, below the 18-bit limit.
The clamps of the apodization preparation are taken by ``apod_gen.saturate``.

Apart from the mixer clamp and the low slope clamp, a clamp is excluded only when a test
takes it and its cover point is hit. A clamp that no test takes keeps its then-branch
counted as missed. An
excluded point that is hit fails ``make coverage``, and an exclusion that matches no
point of a measured file is reported for removal.

Not covered
~~~~~~~~~~~

Every point not hit is listed in ``build/coverage/report.txt`` after each run. The known
gaps are the following.

* ``rkb_top`` has no line or branch point, because it holds only unit instances and
  continuous assignments. It is listed in ``dv/coverage/known_shortfalls.txt``.
* Apart from the two unreachable clamps, a clamp with a bare ``return`` that has no cover point is
  neither excluded nor shown taken, and its then-branch counts as missed.

Mutants
-------

The mutant table and its runner are described in Rankinite-BF top-level verification,
Mutants. This section gives the rows that were drawn for retrospective transmit
beamforming and the row whose survivor is proven equivalent in the apodization
preparation.

Retrospective transmit beamforming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six rows of ``dv/mutants/mutants.tsv`` (m32 to m37) were drawn from the lines that
retrospective transmit beamforming added or changed in ``rtl/``, with
``scripts/draw_mutants.py --count 3 --since 66bbee9``, which keeps only the lines that
``git diff`` shows as added or changed since that revision. The draw took three rows from
control units and three from datapath units. ``make mutants`` with
``MUTANT_ARGS="m32 m33 m34 m35 m36 m37"`` kills all six.

=====  ==================================  ======================================  ============
Row    Line                                Fault                                   Result
=====  ==================================  ======================================  ============
m32    ``rkb_slot_valid``, rotation of     ``s + base`` in place of ``s - base``   killed by
       the line vectors to slots                                                   compound_buf
m33    ``rkb_line_roles``, covered         ``covered_o[l]`` set to zero            killed by
       lines                                                                       compound_buf
m34    ``rkb_dma_firing``, step shorter    ``<=`` in place of ``<``                killed by
       than the line count                                                         out_dma
m35    ``rkb_apod_depth``, rounding of     rounding term subtracted                killed by
       the weighted gain                                                           apod_gen
m36    ``rkb_apod_depth``, reset value     reset to one                            killed by
       of ``clamped_valid_q``                                                      apod_gen
m37    ``rkb_apod_depth``, reset branch    reset test inverted                     killed by
                                                                                   apod_gen
=====  ==================================  ======================================  ============

m32 is also killed by the slot_valid proof. On a copy of ``rtl/`` with the edit, PDR gave
a counterexample of 7 steps on ``FormalSlotBits`` and ``FormalSlotKeepOnlyIf``.

m36 lets one gain write through in the second cycle after reset, from tags that reset does
not set, before any firing. ``fire_i`` clears the ready flags of the gain ring, so the
gains that reach the summation do not change. The assertion ``weight_stages_follow`` of
``rkb_apod_depth`` requires each valid flag of the weighting stages to equal its source
one cycle earlier, which fails in the first cycle after reset under this edit, so every
``tb_apod_gen`` run kills it.

Busy flag of the apodization preparation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Row m28 turns the first ``||`` of the ``busy`` statement of ``rkb_apod_prep`` into
``&&``. The edit changes ``busy`` only in a cycle in which exactly one of ``issue_q`` and
``product_ctrl_q`` is valid and no later multiply-add stage or result register is, which
takes a piece issued alone. ``busy`` is read in the rotate wait and drain states of the
sequencer and, by the assertion ``done_is_quiet``, while ``prep_done_q`` is set. Each
wait or drain state is entered in the cycle after the last of 8 rotation or 16 offset
pieces issued back to back, and nothing is issued while ``prep_done_q`` is set, so the
edit changes no register and no output.

=====  ==================================  ======================================  ============
Row    Line                                Fault                                   Result
=====  ==================================  ======================================  ============
m28    ``rkb_apod_prep``, ``busy``         ``&&`` between the valid flags of the   survives
                                           first two multiply-add stages           apod_gen,
                                                                                   waived
=====  ==================================  ======================================  ============

``tb_apod_gen`` and ``.saturate`` pass with the edit, so the row is waived with this
reason in ``dv/mutants/waivers.tsv``. It counts against the limit of two waivers without
a proof, because ``dv/mutants/eqy/m28.eqy`` does not prove every partition yet.

The proof leaves the sequencer state, the piece and line counters, ``ctrl``, ``issue``,
``busy`` and the control words and valid flags of the multiply-add stages unmatched, so
every partition that reads them holds the gold and the gate copy of that loop. The two
copies are equal only in states reachable from reset, which no induction over a few
cycles shows, so these partitions are run with ``abc pdr`` from the reset state. ``sim -w`` writes that state as the initial value of every register
with a reset, after two reset cycles, and the inputs, ``rst_ni`` and ``prepare_i``
included, are free from the first cycle on. The other partitions are proven by one step
of ``sat`` induction. The partitions that are still undecided and the run time are
given in Rankinite-BF top-level verification, Equivalence proofs.
