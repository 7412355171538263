Rankinite-BF physical design
============================

Rankinite-BF is implemented on the ASAP7 predictive PDK with the OpenROAD flow scripts.
Every unit is synthesized and timed on its own, from one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``), with the unit
module as the design top. The core clock runs at 425 MHz (2352 ps). Setup and recovery
are checked at the slow corner (WC: SS, 0.63 V, 100 C), hold and removal at the fast
corner (BC: FF, 0.77 V, 25 C). RAMs are the ``fakeram7`` and ``fakeregfile`` macros of
the platform, reached through ``rkb_ram_sp`` and ``rkb_ram_1r1w``.

Flow
----

Three make targets run the flow and the gate-level simulation. They need the flow
installation (``FLOW_HOME``), Verilator and Icarus Verilog, and take minutes to hours,
so they are not part of CI.

========================================  ===================================================  ======================
Target                                    Runs                                                 Work folder
========================================  ===================================================  ======================
``make synth [DESIGN_NAME=<module>]``     Synthesis (yosys with the slang frontend), then      ``build/syn/<module>``
                                          static timing of the netlist
``make pnr [DESIGN_NAME=<module>]``       The flow to the routed and filled design, then       ``build/pnr/<module>``
                                          static timing with parasitics from OpenRCX
``make gls DESIGN_NAME=<module> TB=<t>``  A top-level test with the unit's ports recorded,     ``build/gls/<module>``
                                          replayed on its netlist (Gate-level simulation)
========================================  ===================================================  ======================

``DESIGN_NAME`` defaults to ``rkb_top`` for ``synth`` and to ``rkb_bf_lane`` for
``pnr``. With ``RTL_REV=<revision>`` the sources are taken from a clean export of that
revision (``build/<syn|pnr>/source-<hash>``), so that every figure is tied to a commit.
Both flow targets call ``scripts/syn_flow.sh``, which runs the flow and then
``syn/report.tcl``. The report writes ``paths.txt`` (the 20 worst setup paths in full,
every setup endpoint up to 1,000 with its slack, the worst hold, crossing, recovery and
removal paths) and ``summary.txt``, one figure per line: cells, macros and area, the
worst setup slack at WC with its total, failing endpoints, start, end and depth (cells
after the launch flop), the setup slack as abc buffered it, the worst hold slack at BC,
the worst slack across the ingress FIFO each way, after routing the worst recovery and
removal slack and the DRC count, for a composed design the figures with its blocks, and
the revision.

The script fails when the flow fails, when a figure or report is missing or not a
number, and when the worst setup slack at WC is negative in the design or one of its
blocks. ``pnr`` also fails on negative hold, recovery or removal slack and on any DRC
violation. Synthesis hold slack is taken before hold repair and is not a pass criterion.

Configuration
-------------

==========================  =====================================================================
Setting                     Value and reason
==========================  =====================================================================
``SYNTH_HDL_FRONTEND``      ``slang``, which reads the SystemVerilog of the RTL
``SYNTH_ARGS``              ``-noabc``, so that abc maps once, against the clock period
``SYNTH_HIERARCHICAL``      0 for a unit and the own logic of a composed design, so that abc sees
                            whole nets
``ADDER_MAP_FILE``          Empty, so that adders are mapped by abc
``SYNTH_MEMORY_MAX_BITS``   16,384, so that the lane's constant tables map to logic. Every RAM
                            goes through the macro wrappers
``CORE_UTILIZATION``        25 % for ``rkb_event_seq``, ``rkb_compound_buf`` and
                            ``rkb_chan_buffer``, whose area is mostly macros and whose placement
                            fails between the macro halos at 40 %, and 40 % otherwise
``MACRO_PLACEMENT_TCL``     ``syn/macro_rows.tcl`` for ``rkb_compound_buf``. Its 20 RAMs are
                            placed in two rows, each with a channel of cell rows at its pins,
                            because the macro placer leaves channels only the halos wide
``PRE_CTS_TCL``             ``syn/cts_ports.tcl`` (see Constraints)
==========================  =====================================================================

Every ``fakeram7`` size and ``fakeregfile_64x64`` is linked in every unit, with a 2 um
halo, and the sources are every file of ``rtl/rkb.f`` and the unit file lists with
``SYNTHESIS`` defined, under which the RAM wrappers select their macros.

Composed designs
----------------

A block that is instanced many times is synthesized once as its own design, and its
parent is put together from the block's netlist, because the slang frontend elaborates
one module per instance and abc would otherwise map every instance on its own.

==================  ======================  =========
Parent              Block                   Instances
==================  ======================  =========
``rkb_top``         the twelve units        1 each
``rkb_lane_array``  ``rkb_bf_lane``         64
``rkb_iq_demod``    ``rkb_demod_lane``      16
``rkb_delay_gen``   ``rkb_delay_slice``     64
``rkb_apod_gen``    ``rkb_apod_slice``      64
==================  ======================  =========

``make synth`` of a parent first synthesizes each block without a result of the same
revision, then the parent's own logic with the blocks as black boxes. Each block writes
a timing model of its ports (``<module>_WC.lib``, ``<module>_BC.lib``), and the own logic
is timed in OpenROAD with the models, so every path between the own logic and a block is
covered, and paths inside a block by the block's run. An abstract LEF of the blocks
(``glue/parts.lef``) only links the netlist, because OpenROAD refuses an instance
without a LEF master. ``rkb_chan_buffer`` and ``rkb_tx_seq`` repeat a block but are
synthesized flat.

The slices take their lane number as a parameter (``Lane``), used only in a compare with
the channel of a geometry write. The slice netlist is synthesized with ``Lane`` at 0, so
it times every slice but is functionally the slice of lane 0 only, and the composed
generators must not be simulated or taken to layout.

Constraints
-----------

The core clock (``clk_i``) has a period of 2352 ps. The AFE clock (``afe_clk_i``, where
the port exists) has 21168 ps, nine core periods, the shortest frame spacing with drift.
Both clocks carry 50 ps of setup uncertainty (jitter and skew) and 20 ps of hold
uncertainty. Unit ports face flops in the neighbouring units, so every core-clock input
and output is given a quarter of the period (588 ps) of external delay for setup, and a
path from an input is held to 1,714 ps of logic. For hold, inputs change no earlier than
30 ps after the edge, just below the fastest clock-to-output delay of an ASAP7 flop at
BC (34 ps), and outputs carry no minimum delay. ``afe_valid_i`` and ``afe_data_i`` are
timed against ``afe_clk`` with a quarter of its period.

A port delay is counted from the ideal clock edge, while after clock tree synthesis the
flops see the tree's insertion delay (209 to 376 ps at WC in ``rkb_summation``). Every
input-to-flop path would then be charged the whole insertion delay in the hold check.
``syn/cts_ports.tcl`` therefore counts every port delay from the clock pin of the flop
whose latency is nearest the mean latency of its clock, before the first timing repair,
and the reference is kept in every later step. The neighbour is modelled at the mean
latency of the unit's own tree, and the skew between the two is left to the uncertainty.

In a unit, ``rst_ni`` is the output of ``rkb_reset_sync`` and is released on the core
clock, so it is timed like a data input and every flop's recovery and removal checks
count (``afe_rst_ni`` against ``afe_clk`` in the same way). The reset ports of
``rkb_top`` are released through the synchronizers and are not timed.

Every path between the two clocks belongs to the ingress FIFO, whose gray pointers cross
through two synchronizer stages. These paths carry a maximum delay of one core period
without clock latency (``set_max_delay -ignore_clock_latency``), so that a capture sees
at most one changing pointer bit and an entry settles a period before it is read. The
clocks are not declared asynchronous, because OpenSTA then drops the maximum delay, and
``syn/report.tcl`` fails when the worst crossing path is not held by it. Hold is not
checked across the crossing, and there are no multicycle paths.

Timing at synthesis and after routing
-------------------------------------

The synthesized netlist is timed with ideal clocks and no wire parasitics. Abc builds
its buffering as chains and leaves nets into macro pins unbuffered, so
``syn/report.tcl`` first removes the abc buffers, gives every port a buffer
(``buffer_ports``, as global placement does in a layout) and buffers every net again by
gain (``repair_design -pre_placement``) without sizing for timing. The port buffers
matter to a composed parent: without them an input pin of a unit's timing model carries
every gate behind the port (1,532.6 fF on ``fire_i`` of ``rkb_tx_seq``), which no unit
output can drive within the period. The slack of the netlist as
synthesized is kept in ``summary.txt``. Recovery and removal are not checked at
synthesis, because the reset nets are buffered only after placement.

``make pnr`` times the routed design with propagated clocks and OpenRCX parasitics. The
DRC count is the number of violations in the detailed router's ``5_route_drc.rpt``.

Results
-------

Synthesis figures are from ``make synth DESIGN_NAME=<module> RTL_REV=<revision>`` and
layout figures from ``make pnr``. Slack is in picoseconds at 425 MHz. Run time is the
elapsed time and memory the maximum resident set size of the ``make`` run
(``/usr/bin/time -v``). The synthesis passes at 81eb102 and b331c53 ran three and four
units at a time with ``NUM_CORES=2`` each, and the top last. A composed design's cells and area include every
block instance and its slack is the worse of its own logic and its block. A block's run
time and memory are part of its parent's. A dash marks a figure the target does not
measure.

.. csv-table::
   :header: Unit, Target, Revision, Cells, Area (um2), Setup WNS WC, Hold WNS BC, Recovery WNS WC, Removal WNS BC, DRC, Run time (m:ss), Peak memory (GB)
   :widths: auto

   ``rkb_regfile``, synth, 81eb102, "7,311", 919.9, 583.6, 20.7, –, –, –, 1:05, 0.3
   ``rkb_event_seq``, synth, 81eb102, "6,417", "14,446.6", 341.3, 0.1, –, –, –, 0:37, 0.3
   ``rkb_afe_ingress``, synth, 81eb102, "138,462", "18,898.1", 439.1, -0.1, –, –, –, 9:19, 1.0
   ``rkb_iq_demod``, synth, 81eb102, "895,844", "123,426.2", 230.5, 11.0, –, –, –, 5:45, 0.5
   ``rkb_demod_lane``, synth, 81eb102, "54,477", "7,488.7", 230.5, 11.0, –, –, –, in parent, in parent
   ``rkb_chan_buffer``, synth, 81eb102, "94,626", "104,231.3", "1,347.3", 11.0, –, –, –, 7:23, 0.9
   ``rkb_tx_seq``, synth, 81eb102, "127,242", "16,770.6", 143.5, -13.2, –, –, –, 9:12, 0.9
   ``rkb_delay_gen``, synth, 81eb102, "2,160,941", "299,379.5", 99.7, -12.2, –, –, –, 24:27, 2.2
   ``rkb_delay_slice``, synth, 81eb102, "28,268", "3,833.9", 302.8, 13.7, –, –, –, in parent, in parent
   ``rkb_apod_gen``, synth, 81eb102, "2,119,333", "275,388.0", 137.3, 11.0, –, –, –, 12:26, 1.4
   ``rkb_apod_slice``, synth, 81eb102, "30,603", "3,920.6", 137.3, 13.1, –, –, –, in parent, in parent
   ``rkb_lane_array``, synth, 81eb102, "1,907,006", "237,800.0", 666.1, 11.0, –, –, –, 9:43, 0.5
   ``rkb_bf_lane``, synth, 81eb102, "29,778", "3,712.8", 666.1, 13.1, –, –, –, in parent, in parent
   ``rkb_summation``, synth, 81eb102, "44,688", "6,488.0", 589.4, 11.0, –, –, –, 2:49, 0.5
   ``rkb_compound_buf``, synth, 81eb102, "14,277", "69,827.2", "1,139.8", -8.0, –, –, –, 1:08, 0.4
   ``rkb_out_dma``, synth, 81eb102, "111,692", "18,457.8", 110.7, 4.3, –, –, –, 5:34, 0.8
   ``rkb_top``, synth, 81eb102, "7,627,965", "1,186,046.1", 99.7, -13.2, –, –, –, 0:33, 0.8
   ``rkb_delay_gen``, synth, b331c53, "2,166,429", "300,741.7", -86.1, -12.2, –, –, –, 22:12, 2.4
   ``rkb_top``, synth, b331c53, "7,633,453", "1,187,408.3", -86.1, -13.2, –, –, –, 0:33, 0.8
   ``rkb_regfile``, pnr, 707b76f, "9,514", "1,079.4", 529.7, 14.0, "1,023.4", 22.2, 0, 80:00, 4.8
   ``rkb_event_seq``, pnr, 5b96c6b, "11,270", "14,827.2", 41.0, 5.0, 430.1, 222.1, 0, 80:00, 14.5
   ``rkb_summation``, pnr, b24a672, "46,913", "6,846.5", 227.5, 4.6, "1,290.3", 13.7, 0, 171:00, 17.3

Every unit and the composed top meet setup at WC at 81eb102, the last revision at
which they all do. The worst is
``rkb_delay_gen``, whose own logic meets by 99.7 ps on a path 39 cells deep from
``cfg_i[458]`` to a partial product register of the geometry loader's conversion
multiplier (``u_loader.u_convert.u_mult.part_q[92]``). The own logic of ``rkb_top``
(126 cells and 1,971 buffers after rebuffering), timed with the twelve unit models,
meets by 147.1 ps, worst from ``paddr_i[13]`` to ``count_i[11]`` of the register file,
5 cells deep, and holds no crossing path of its own, so it gives the crossing figures of
``rkb_afe_ingress`` (1,430.5 ps from ``afe_clk`` to ``core_clk``, 2,183.3 ps the other
way). Its run takes the unit results of the pass, so its run time is that of the
composition alone.

At b331c53 the delay generator carries its line directions in 2^-44 and its zone-end
cross products in 2^-32 spu, and the divider of its preparation takes a 90-bit
numerator. A pass at that revision gives netlists equal to those at 81eb102 for every
other unit, apart from their source-location attributes, so their rows stand. The
generator's own logic fails setup by 86.1 ps on 9 endpoints (total -356.7 ps), all in
the divider's input registers (``u_prep.u_div.in_num_q`` bits 83 to 89 and
``abs_q`` bits 85 to 89), the worst from ``u_prep.div_line_q[93]`` on a path 47 cells
deep, where the numerator is formed and negated in the cycle before the divider. Its
slice meets by 302.8 ps. The composed top's own logic meets by 147.1 ps, as at
81eb102. The negative hold figures are inputs wired to flops or macro pins
before hold repair.

The three layouts are finished. Those of ``rkb_regfile`` and ``rkb_event_seq`` count
every port delay from the ideal clock edge, made before ``syn/cts_ports.tcl``, and that
of ``rkb_summation`` from the clock tree. The RTL of the register file is unchanged since its layout, apart from ``rkb_pkg`` and
``rkb_tables_pkg`` functions, tables and constants it does not use. The event
sequencer's drain count follows ``CompoundOutOffset`` of ``rkb_pkg``, one cycle longer
since the compounding buffer's port stage, and that change has not been laid out. The summation's deskew stage (``rkb_sum_deskew``) has
since reset ``cascade_error_event_o`` and ``cascade_error_firing_o`` and loads them
only with an error (c85da2a), which has not been laid out.

Gate-level simulation
---------------------

The testbenches are written for Verilator, which has no X, and Icarus Verilog cannot
compile them. A top-level test is therefore run on the RTL in Verilator with the unit's
ports recorded, and the recording is replayed on the unit's netlist in Icarus, starting
from X.

==========================  ==================================================================
Variable of ``make gls``    Meaning
==========================  ==================================================================
``DESIGN_NAME``, ``TB``     The unit and the top-level test, with its variant if any
``PNR_DIR=<folder>``        The layout whose ``6_final.v`` is replayed, ``build/pnr/<unit>`` by
                            default
``NETLIST=<file>``          Another netlist, for example ``1_2_yosys.v`` of ``make synth``
``INSTANCES=<a>,<b>``       Only the instances whose path holds one of the names
``EDGES=<n>``               Only the first ``n`` core clock edges of each recording
``FAST_FLOPS=1``            The behavioural flops of ``dv/gls/rkb_gls_asap7_seq.v`` in place of
                            the platform's table models, which Icarus runs three to five times
                            slower
``SOURCE_REV=<rev>``        Record at a later revision whose unit RTL is unchanged
``LOCK=<file>``             A shared lock file held over the Verilator build
``RECORD_ONLY=1``           Stop after the recording, which a later replay reuses
==========================  ==================================================================

``scripts/gls.py`` reads the netlist's revision from the ``summary.txt`` of its work
folder, exports ``rtl`` and ``dv`` of that revision and builds the testbench with the
probe ``dv/gls/rkb_gls_probe.sv`` bound into every instance of the unit. The bind is
written from the netlist's port list, so a difference in port width stops the build.
Before every rising clock edge the probe writes the sampled value of every port but the
clock, one hexadecimal word per run of equal edges. A unit with a second clock
(``afe_clk_i`` of ``rkb_afe_ingress``) is recorded on the edges of both clocks in time
order, and edges are counted on ``clk_i``. The RTL run must pass the test.

Icarus drives the recorded inputs 4 ns before each edge of a 10 ns clock and compares
the outputs just before the edge, from the first edge with ``rst_ni`` high after reset
on. Nothing is initialized. An X bit counts as a mismatch, because the RTL value is
always 0 or 1. Every control output is compared on every edge. A data output is
compared only on the edges where its flag is high in the RTL run, because it has no
reset and the netlist holds X there until its first load, while the RTL starts it at a
random value. Outputs that carry data but are reset are compared as control. The
netlist passes when no compared output differs. For each output the log
(``gate.<instance>.log`` in ``build/gls/<unit>/<test>-<revision>-<recording
revision>/<routed|synthesized>[-fast-flops]``, with ``.first-<n>`` for a cut replay)
gives its class, the edges compared, its X edges and its mismatch edges, with the cut,
and the flops at X at reset release and at the end, counted per register.

=====================  ===============  ===================================================
Unit                   Test             Data outputs and their flags
=====================  ===============  ===================================================
``rkb_regfile``        ``top_regs``     none
``rkb_event_seq``      ``top_modes``    none
``rkb_summation``      ``top_focused``  none
``rkb_compound_buf``   ``top_focused``  none
``rkb_out_dma``        ``top_focused``  ``awaddr_o`` with ``awvalid_o``, ``wdata_o`` and
                                        ``wlast_o`` with ``wvalid_o``
``rkb_tx_seq``         ``top_focused``  none
``rkb_chan_buffer``    ``top_focused``  ``taps_o[k]`` with ``tag_i.valid``,
                                        ``delay_i[k].live`` and not
                                        ``delay_i[k].out_of_window``, two edges earlier
``rkb_iq_demod``       ``top_focused``  ``iq_o`` with ``iq_valid_o``
``rkb_demod_lane``     ``top_focused``  ``iq_o[j]`` with ``collect_write_i[j]`` two edges
                                        earlier
``rkb_bf_lane``        ``top_focused``  none
``rkb_afe_ingress``    ``top_focused``  slot ``j`` of each lane of ``frame_o`` with
                                        ``frame_valid_o`` ``j`` edges earlier
``rkb_delay_slice``,   ``top_focused``  none
``rkb_apod_slice``
=====================  ===============  ===================================================

The flags are kept in one table in ``scripts/gls.py``. Slot ``j`` of each AFE lane
reaches ``frame_o`` ``j`` cycles after ``frame_valid_o`` (Rankinite-BF architecture, AFE
ingress). The demodulator lane and the channel buffer have no flag output, so their
flags are the recorded inputs that load the output register, taken two edges earlier.
The blocks are replayed in chosen instances, the demodulator lanes with
``INSTANCES=gen_lane[0].,gen_lane[15].``, the beamformer lanes with
``INSTANCES=g_lane[0].,g_lane[63].`` and each slice with ``INSTANCES=gen_slice[0].``, the
one instance whose ``Lane`` is that of the netlist.

The tests of the table drive every port that the unit has in the top, except ``role_i``
of the summation and the cascade ports of the event sequencer (single role, other roles
in ``top_cascade.point``), ``abort_i`` of the compounding buffer and the DMA, the AXI
stalls and error responses of the DMA (``top_errors``), and ``test_pattern_i`` of the
ingress (``top_errors.pattern``). No top-level test drops ``afe_valid_i`` after the
first frame.

The fake RAM macros are simulated by ``syn/fakeram7_models.v``, in which every word
starts at X and the read word is X except in the cycle after a read. The behavioural
flops take D on the clock edge, X included, keep their state through an X clock or
asynchronous control only where it equals the value it could take, and apply ``SETN``
ahead of ``RESETN``, as the platform's tables do.

The replays below were run with ``make gls ... FAST_FLOPS=1`` on synthesized netlists
unless marked routed. Edges are core clock edges compared from reset release (edge 22 in
every top-level test) to the end of the test or of the cut, and a cut gives the core
clock edges replayed out of the 249,593 of ``top_focused``. Mismatches count the
(edge, output) pairs that differ, for control and data outputs apart.

.. csv-table::
   :header: Unit, Netlist, Revision, Test, Instance, Edges compared, Cut, Control mismatches, Data mismatches, X output edges, X flops at the end, Run time (m:ss)
   :widths: auto

   ``rkb_summation``, synthesized, e8b29c1, ``top_focused``, 1, "249,571", none, 0, –, 0, "3,186 of 7,212", 17:39
   ``rkb_compound_buf``, synthesized, 81eb102, ``top_focused``, 1, "249,571", none, 0, –, 0, "768 of 2,501", 3:23
   ``rkb_compound_buf``, synthesized, 81eb102, ``top_errors``, 1, "353,134", none, 0, –, 0, "768 of 2,501", 5:15
   ``rkb_event_seq``, synthesized, 81eb102, ``top_modes``, 1, "318,390", none, 0, –, 0, "0 of 1,177", 4:17
   ``rkb_regfile``, synthesized, e8b29c1, ``top_regs``, 1, "102,621", none, 0, –, 0, 0 of 900, 1:10
   ``rkb_delay_slice``, synthesized, e8b29c1, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "1,050 of 3,241", 8:46
   ``rkb_apod_slice``, synthesized, e8b29c1, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "0 of 1,951", 4:35
   ``rkb_tx_seq``, synthesized, e8b29c1, ``top_focused``, 1, "59,978", "first 60,000", 0, –, 0, "0 of 15,260", 15:32
   ``rkb_chan_buffer``, synthesized, e8b29c1, ``top_focused``, 1, "74,978", "first 75,000", 0, 0, 0, "0 of 16,963", 33:09
   ``rkb_out_dma``, synthesized, e8b29c1, ``top_focused``, 1, "39,978", "first 40,000", 0, 0, 0, "6,144 of 20,133", 10:52
   ``rkb_demod_lane``, synthesized, e8b29c1, ``top_focused``, ``gen_lane[0]``, "24,978", "first 25,000", 0, 128, 128, "0 of 5,804", 14:41
   ``rkb_demod_lane``, synthesized, e8b29c1, ``top_focused``, ``gen_lane[15]``, "24,978", "first 25,000", 0, 128, 128, "0 of 5,804", 16:36
   ``rkb_bf_lane``, synthesized, e8b29c1, ``top_focused``, ``g_lane[0]``, "249,571", none, 0, –, 0, "0 of 1,394", 7:45
   ``rkb_bf_lane``, synthesized, e8b29c1, ``top_focused``, ``g_lane[63]``, "249,571", none, 0, –, 0, "0 of 1,394", 7:45
   ``rkb_afe_ingress``, synthesized, e8b29c1, ``top_focused``, 1, "19,978", "first 20,000", 0, 0, 0, "0 of 20,113", 17:09
   ``rkb_regfile``, routed, 707b76f, ``top_regs``, 1, "102,501", none, 0, –, 0, 0 of 900, 19:00
   ``rkb_summation``, routed, b24a672, ``top_focused``, 1, "249,571", none, "499,142", –, "249,571", "3,202 of 7,212", 56:00

The netlists of the synthesis pass at 81eb102 equal those at e8b29c1 apart from their
source-location attributes (``diff`` of ``1_2_yosys.v`` without the ``src`` attribute
lines), except for ``rkb_compound_buf``, ``rkb_event_seq`` and ``rkb_top``, whose RTL
or constants changed. The replays at e8b29c1 therefore stand for the other units at
81eb102, and the compounding buffer and the event sequencer were replayed at 81eb102,
recorded at dd88812, whose unit RTL is that of 81eb102 (``SOURCE_REV``).

Every replay passed, with every compared output equal to the RTL on every
compared edge, except those of the demodulator lane. In both lanes ``iq_o`` is X in the
netlist on 128 of its flagged edges, from edge 74 to 233, and equal to the RTL from edge
234 to the cut, and no control output differs. The lane collects a sample from every
frame, also before the first receive window, and its accumulator rows have no reset.
The samples of the first frames carry that unknown state until the rows have shifted
it out. The demodulator raises ``iq_valid_o`` only for samples of a receive window
(first at edge 7,472 of ``top_focused``), but the lane has no port that tells them
apart, so its flag is wider than the samples that are used.

Flops still at X at the end hold state that the test never loaded: the path sum ring of
the delay slice (``ring_q``), the partner queue, its arrival stamps and the unwritten
output bank lines of the summation in the single role, and the read word kept by the
accumulator RAM wrapper of the compounding buffer (``hold_q``). Run time is that of the
Icarus replay, with one other replay and other simulations on the machine.

The routed ``rkb_regfile`` replay used the platform's flops. The routed
``rkb_summation`` differs only on ``cascade_error_event_o`` and
``cascade_error_firing_o``, which have no reset at its RTL and stay X in the single
role. Every other output equals the RTL on every edge.

Not run
-------

* ``make pnr`` of ``rkb_compound_buf``, after two attempts without a finished layout.
  Its best figure is -34.6 ps of setup slack after global routing, on 4 paths from
  ``sum_i`` into the band between the macro rows. Every input now enters a flop at the
  port (81eb102), which has not been laid out.
* ``make pnr`` of the other units and blocks, and of any unit at 81eb102, for lack of
  machine time. The layouts in Results are at earlier revisions.
* ``make gls`` of the composed netlists of ``rkb_delay_gen`` and ``rkb_apod_gen``, whose
  slices are functionally those of lane 0, and of ``rkb_iq_demod`` and
  ``rkb_lane_array`` whole, which at the speed of their blocks would take days. Their
  blocks are replayed instead.
* ``make gls`` of the second tests named above (``top_cascade.point`` for the summation
  and the event sequencer, ``top_errors`` for the DMA, ``top_errors.pattern`` for the
  ingress), for lack of time.
* A demodulator lane replay that passes. Its accumulator rows have no reset, so
  ``iq_o`` is X on its first flagged edges (see above), and the lane has no port that
  marks the samples of a receive window.
* ``make gls`` of the routed ``rkb_event_seq``, whose layout work folder was lost before
  a replay of ``top_modes`` had finished.
