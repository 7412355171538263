Rankinite-BF formal proofs and coverage
=======================================

Four blocks carry properties that random simulation reaches slowly or not at all, so
they are proved with SymbiYosys: the asynchronous FIFO of the AFE ingress, the AXI
writer of the output DMA, the ring allocator and the ring registers of the register
file. Code coverage of the whole RTL is measured with Verilator over the unit tests and
a selection of the top-level tests.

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
=============  ================================  ==================  ===============  ===========

Every proof is complete, and none is bounded. A k-induction proof of depth 4 checks every
state reachable within 4 cycles of reset (the base case) and shows that 4 consecutive
cycles satisfying every assertion are always followed by a fifth that does too. The AXI
writer proof also passes at depth 2. The ring allocator proof has no margin, because at
depths 2 and 3 its induction step fails on ``FormalAllocCycleCount`` (sby run directly on
copies of the two ``.sby`` files with the depth changed, at 0d9b861). The proofs cover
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
internal registers are written with hierarchical references into ``u_writer`` and
``u_alloc``, and a renamed register makes the proof fail to build.

Asynchronous FIFO
~~~~~~~~~~~~~~~~~

The proof uses a true multiclock model (``multiclock on``). Both clocks and both resets
are free inputs, so the solver chooses any interleaving of ``wclk_i`` and ``rclk_i``
edges and asserts either reset at any time. Both resets are assumed to be asserted until
the first edge of each clock. The synchronizers are modelled as ideal flops, so
metastability is outside the proof. The wrapper counts accepted writes and reads with
counters that either reset clears at once, because either reset empties both sides of
the FIFO.

=============================  ==============================================================
Property                       Statement
=============================  ==============================================================
``FormalFifoNoOverflow``       ``wready_o`` is never high with Depth entries held.
``FormalFifoNoWriteInReset``   ``wready_o`` is low while either reset is asserted.
``FormalFifoNoUnderflow``      ``rvalid_o`` is never high with no entry held.
``FormalFifoNoReadInReset``    ``rvalid_o`` is low while either reset is asserted.
``FormalFifoOrder``            When the read count reaches the tracked write's index,
                               ``rdata_o`` equals the tracked data.
=============================  ==============================================================

The proof at AddrW 1 is timed under Results. At AddrW 2 and Width 2 the other four
properties were proved, but ``FormalFifoOrder`` was still open when the run was stopped
after 10 minutes (sby run directly, recorded at ac8e8db, and the FIFO and its wrapper
have not changed since), so the table gives the proved size. The testbench runs the same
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
Without the restart (a new size in any idle cycle) the base case fails
``FormalAllocInRing`` at step 3, with the old offset outside a smaller ring (sby run
directly, recorded at 6c89ca3).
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
==================================  ============================================================

Without the lemmas on the allocator's registers, k-induction needs about 24 cycles (a
whole firing of 16 lines), and the base case at that depth had reached step 13 after 8
minutes when it was stopped (sby run directly, recorded at 34f3cca). The space lemmas
refer to the read offset of the start, which the allocator does not keep, so they can
only be stated in the wrapper.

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

The proof needs no lemma. PDR finds the invariant on its own, and k-induction with
smtbmc also goes through from depth 2 (at depth 1 the induction fails on
``FormalRingWritten``, whose previous write is free in the first step). A cover run of
the same wrapper reached a change of the ring, a second change, a refusal for each flag
alone and an accepted write in the cycle after STATUS.DMA busy cleared, each within 6
cycles of reset.

The proof does not show that ``dma_busy_i`` is right, that is, set while the DMA holds
any part of a firing and clear from cycle ``c + 3`` when the last write response is
taken in cycle ``c``. It also leaves out the counters, which only an APB read shows, and
addresses that are not word aligned.

Results
~~~~~~~

``make formal FORMAL_TIMEOUT=300`` at 0d9b861 gave the results below, with the four
proofs run side by side on a machine of 8 cores shared with other builds (load average
11 to 13). Wall time is the one that the runner prints, and CPU time is the process time
that sby reports.

=============  ===========  =========  ==========
Proof          Result       Wall time  CPU time
=============  ===========  =========  ==========
async_fifo     passed       58 s       50 s
axi_writer     passed       26 s       19 s
ring_alloc     passed       5 s        2 s
ring_lock      passed       19 s       12 s
=============  ===========  =========  ==========

The testbenches ``tb_formal_axi_writer`` (60,000 cycles with a reset in the middle) and
``tb_formal_ring_alloc`` (80,000 cycles, a 12 KB ring changed to sizes of 4 to 28 KB
after a restart at least 10 times, records of 64 to 448 bytes) pass with every property
and lemma as a concurrent assertion (``make test``). Responses in
``tb_formal_axi_writer`` slow down for 500 of every 2,000 cycles, so that 32 bursts
become outstanding, and the test fails unless an address is held back at the limit at
least once (7,613 cycles with seed 1 at 5b96c6b). The AXI writer and ring allocator
proofs were also run against copies of the RTL with a planted fault (a wrong slot or
pointer, an off-by-one space or limit compare, a wrong wrap or a missing sequence step),
and none of them passed (recorded at 34f3cca, with the writer then at 16 held bursts and
8 outstanding). No such run has been recorded since the writer went to 64 held bursts and
32 outstanding. A fault that takes more than 4 cycles to show makes the induction fail,
which ``make formal`` reports as undecided.

``tb_formal_ring_lock`` runs 60,000 cycles of random APB transfers, more than half of
them to the three ring registers, with the two flags changing in any cycle and four
resets. At 43c9763 it counted 2,651 accepted ring writes (82 of them in the cycle after
STATUS.DMA busy cleared) and 2,885, 1,403 and 1,440 writes refused while running, while
busy and with both flags set, and it fails with fewer than 500 accepted, 200 of each
refusal, 10 accepted as busy clears or 3 resets, and unless every accepted write gave one
restart (``make test``, ``formal_ring_lock``). The ring_lock proof was run against six
copies of the register file at 43c9763 with a planted fault (the lock without the busy
flag, the lock without the running flag, the restart tied low, the size write not gated
by the lock, the size written at the RING_READ address, the base high bits shifted), and
PDR gave a counterexample for each, at most 5 cycles long.

Not proved
~~~~~~~~~~

The DMA FIFO and the register file's W1C rule (a write of one in the same cycle as a new
event leaves the bit set) have no proof yet. Of the ring restart rule that the ring
allocator proof assumes, the register file's part is proved (ring_lock), but the DMA's
part is not: that STATUS.DMA busy is clear only while the DMA holds nothing, and that the
DMA turns a restart into a rearm at offset zero with the new size one cycle later. The
DMA asserts that a restart comes only while it is idle (``DmaRestartIdle``), and
``tb_out_dma`` and ``top_errors.ring_lock`` check both parts in simulation. The W1C rule
is checked by ``tb_regfile`` and ``tb_top_regs``. Liveness (every write is eventually
read, every burst is eventually answered) is not proved, because the clocks and the slave
are free.

Coverage
--------

``make coverage`` merges the coverage data that the runs of ``make test`` wrote, with
``verilator_coverage``, and writes ``build/coverage/report.txt``. The builds of
``make test`` carry line and user coverage (toggle coverage off), so no test is built
for coverage alone. The data of every passed run is merged, and so is the data of a run
of a known failure, which the watchdog's exit callback writes when the run ends at
``$fatal``. Points are summed over tests and instances, and only files under ``rtl/``
are counted. The rules of the report and its lists are given in the top-level
verification document, section Coverage.

Figures
~~~~~~~

The figures below were measured with ``make coverage`` on the data of ``bf_lane``,
``lane_array``, ``delay_gen``, ``top_focused``, ``top_focused.edge`` (a known failure),
``top_cascade.cross_dec4`` and ``top_cascade.cross_dec2``. Units whose tests were not
in that run fall short here.

==========  ==================  ==================
Unit        Lines               Branches
==========  ==================  ==================
apod        143/143 (100.0 %)   165/174 (94.8 %)
buffer      8/8 (100.0 %)       15/16 (93.8 %)
common      49/49 (100.0 %)     28/28 (100.0 %)
compound    11/12 (91.7 %)      22/26 (84.6 %)
control     127/146 (87.0 %)    223/256 (87.1 %)
delay       287/289 (99.3 %)    284/306 (92.8 %)
demod       33/33 (100.0 %)     65/70 (92.9 %)
dma         66/72 (91.7 %)      136/152 (89.5 %)
ingress     24/25 (96.0 %)      39/46 (84.8 %)
lane        39/39 (100.0 %)     16/16 (100.0 %)
summation   45/45 (100.0 %)     59/62 (95.2 %)
transmit    59/59 (100.0 %)     90/94 (95.7 %)
==========  ==================  ==================

Verilator counts a block of statements as one line point, so the line figures count
blocks rather than source lines.

Cover points
~~~~~~~~~~~~

The functional cover points are the bins of the covergroups of ``rkb_dv_cover`` and the
cover properties labelled ``cov_...``. The lane test ``bf_lane`` holds six of these,
``cov_lane_interp_high`` to ``cov_lane_weight_low``, which count the cycles in which an
input of a clamp of ``rkb_bf_lane`` lies past the stage range, high or low.

Exclusions
~~~~~~~~~~

=======================================  ===========  ==============================================
Location                                 Kind         Reason
=======================================  ===========  ==============================================
``rkb_ram_sp.sv`` lines 26 to 50         line,        Constant functions for the macro choice,
                                         branch       called only under ``SYNTHESIS``.
``rkb_tx_seq.sv`` line 445               line         Default of a complete case on the reset
                                                      ``prep_state_e`` state.
``rkb_delay_slice.sv`` lines 182 to 189  line,        Constant function of the threshold table
                                         branch       localparam.
``rkb_bf_lane.sv`` lines 55, 56, 61,     branch:if    Then-branches of the clamps, each a bare
62, 68, 69                                            ``return``, which Verilator never counts.
                                                      The else counts and the ``cov_lane_*``
                                                      cover points show every clamp saturating
                                                      both ways.
``rkb_delay_steps.sv`` lines 83 to 112   line         Case items of ``next_step``, each a bare
                                                      ``return``. Every preparation passes lines
                                                      83 to 111, and line 112 is the default for
                                                      the idle and done steps, which are never
                                                      passed to the function.
=======================================  ===========  ==============================================

The weighted-output clamp of ``rkb_bf_lane`` is reached only with a weight above the
window range of 0 to 32767, which the lane test drives at the port. Within that range
``|z w| / 8192`` is at most ``32768 x 32767 / 8192 = 131068``, below the 18-bit limit.

Not covered
~~~~~~~~~~~

In that run the compounding, control, DMA and ingress units stay below 90 %, because
their error, register and mode tests (``top_errors``, ``top_regs``, ``top_modes`` and
the unit tests of these units) were not part of it. Besides those, the points not hit
are the following.

* Then-branches of clamp functions that are a bare ``return`` in ``rkb_delay_front``,
  ``rkb_delay_mult``, ``rkb_delay_params``, ``rkb_delay_prep``, ``rkb_delay_products``,
  ``rkb_delay_slice``, ``rkb_delay_zone``, ``rkb_demod_lane``, ``rkb_apod_prep`` and
  ``rkb_apod_depth``. Verilator never counts these, and no test shows them taken, so
  they are neither excluded nor known to be reached.
* Branches of the event sequencer, the cascade link, the register file and the output
  DMA that need the error and cascade variants.

Every point not hit is listed in ``build/coverage/report.txt`` after each run.
