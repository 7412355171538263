Rankinite-BF physical design
============================

Rankinite-BF is implemented on the ASAP7 predictive PDK with the OpenROAD flow scripts.
Every unit is synthesized and timed on its own, with the unit module as the design top,
from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Setup and recovery are checked at the slow corner (WC: SS, 0.63
V, 100 C), hold and removal at the fast corner (BC: FF, 0.77 V, 25 C). RAMs are the
``fakeram7`` and ``fakeregfile`` macros of the platform, reached through ``rkb_ram_sp``
and ``rkb_ram_1r1w``.

Flow
----

These targets need the flow installation (``FLOW_HOME``), Verilator and Icarus Verilog,
and are not part of CI.

========================================  ==============================================================
Target (work folder ``build/<target>``)   Runs
========================================  ==============================================================
``make synth [DESIGN_NAME=<module>]``     Synthesis with yosys and slang, and timing of the netlist
``make pnr [DESIGN_NAME=<module>]``       The flow to the routed design, timed with OpenRCX parasitics
``make gls DESIGN_NAME=<module> TB=<t>``  A top-level test replayed on the unit's netlist in Icarus
========================================  ==============================================================

``DESIGN_NAME`` defaults to ``rkb_top`` for ``synth`` and to ``rkb_bf_lane`` for ``pnr``.
``RTL_REV=<revision>`` takes the sources from a clean export of that revision, so that
every figure is tied to a commit. ``scripts/syn_flow.sh`` runs the flow and then
``syn/report.tcl``, which writes the worst paths of every check to ``paths.txt`` and one
figure per line to ``summary.txt`` (cells, macros, area, the worst slack of every check
with its path, the crossing slack, the DRC count and the revision). The script fails when
the flow fails, when a figure is missing or not a number, and on negative setup slack at
WC in the design or one of its blocks. ``pnr`` also fails on negative hold, recovery or
removal slack and on any DRC violation. Hold slack at synthesis is taken before hold
repair and is not a pass criterion. Its negative figures are inputs wired to flops or
macro pins.

Configuration
-------------

==========================  =====================================================================
Setting                     Value and reason
==========================  =====================================================================
``SYNTH_HDL_FRONTEND``      ``slang``, which reads the SystemVerilog of the RTL
``SYNTH_ARGS``              ``-noabc``, so that abc maps once, against the clock period
``SYNTH_HIERARCHICAL``      0 for a unit and for own logic, so that abc sees whole nets
``ADDER_MAP_FILE``          Empty, so that adders are mapped by abc
``SYNTH_MEMORY_MAX_BITS``   16,384, so that the lane's constant tables map to logic
``CORE_UTILIZATION``        40 %, with ``PLACE_DENSITY`` 0.55. 25 % for the designs with RAM
                            macros (``rkb_event_seq``, ``rkb_compound_buf``,
                            ``rkb_chan_buffer`` and its lane ``rkb_buffer_lane``), because
                            detailed placement of the event sequencer failed between the
                            macro halos at 40 %, and for ``rkb_bf_lane``, whose table logic
                            leaves 4,120 router violations after the first routing pass at
                            40 %
``MACRO_PLACEMENT_TCL``     ``syn/macro_rows.tcl`` for ``rkb_compound_buf``, which places its 20
                            RAMs in two rows with a channel of cell rows at their pins, because
                            the macro placer leaves channels only the halos wide
``PRE_CTS_TCL``             ``syn/cts_ports.tcl``, which counts port delays from the clock tree
``HOLD_SLACK_MARGIN``       15 ps, because the parasitics of detailed routing can take a few
                            picoseconds from a port-to-flop hold path repaired on the
                            estimates of global routing. 60 ps for ``rkb_event_seq``, whose
                            RAM clock pins sit about 100 ps later on the tree than the flop
                            that port delays are counted from, and whose port-to-RAM paths
                            lost 51 ps in detailed routing
==========================  =====================================================================

Every ``fakeram7`` size and ``fakeregfile_64x64`` is linked in every unit with a 2 um
halo. The sources are the files of ``rtl/rkb.f`` and the unit file lists, read with
``SYNTHESIS`` defined so that the RAM wrappers select their macros.

Composed designs and layout
---------------------------

A block that is instanced many times is synthesized once and its parent is composed from
the block's netlist, because the slang frontend elaborates one module per instance and
abc would otherwise map every instance on its own. ``make synth`` of a parent first
synthesizes each block that has no result of the same revision, then the parent's own
logic with the blocks as black boxes, timed with the blocks' models (``<module>_WC.lib``,
``<module>_BC.lib``). An abstract LEF of the blocks only links the netlist, because
OpenROAD refuses an instance without a LEF master. ``rkb_top`` is composed in the same
way from the twelve units and has 126 cells of its own.

The slices take their lane number as a parameter (``Lane``), used only in a compare with
the channel of a geometry write. The slice netlist is synthesized with ``Lane`` at 0, so
it times every slice but is functionally the slice of lane 0 only. The composed
generators must not be simulated or taken to layout.

A unit is laid out whole or as the block that it repeats. The AFE ingress and the DMA
have more than twice the cells of ``rkb_summation``, whose layout already takes most of
the machine's 24 GB, shared with other work, and are not laid out. Nor is the own logic
of a composed unit, because it can only be placed with its blocks around it, which makes
it a layout of the whole parent.

=====================  ==========================  ===============  =======================
Unit                   Repeated block              Own logic cells  Laid out as
=====================  ==========================  ===============  =======================
``rkb_regfile``        –                           –                whole
``rkb_event_seq``      –                           –                whole
``rkb_summation``      –                           –                whole
``rkb_compound_buf``   –                           –                whole
``rkb_chan_buffer``    ``rkb_buffer_lane``, flat   –                ``rkb_buffer_lane`` only
``rkb_tx_seq``         ``rkb_tx_element``, flat    –                ``rkb_tx_element`` only
``rkb_lane_array``     ``rkb_bf_lane``             1,214            ``rkb_bf_lane``
``rkb_iq_demod``       ``rkb_demod_lane``          28,594           ``rkb_demod_lane``
``rkb_delay_gen``      ``rkb_delay_slice``         354,804          ``rkb_delay_slice``
``rkb_apod_gen``       ``rkb_apod_slice``          162,821          ``rkb_apod_slice``
``rkb_afe_ingress``    –                           –                not laid out
``rkb_out_dma``        –                           –                not laid out
=====================  ==========================  ===============  =======================

Constraints
-----------

The core clock (``clk_i``) has a period of 2352 ps (425 MHz). The AFE clock
(``afe_clk_i``) has 21168 ps, nine core periods, the shortest frame spacing with drift.
Both carry 50 ps of setup and 20 ps of hold uncertainty. Unit ports face flops in the
neighbouring units, so every core-clock input and output has a quarter of the period (588
ps) of external delay for setup, and ``afe_valid_i`` and ``afe_data_i`` a quarter of the
AFE period. For hold, inputs change 30 ps after the edge, just below the fastest
clock-to-output delay of an ASAP7 flop at BC (34 ps), and outputs carry no minimum delay.

After clock tree synthesis the flops see the tree's insertion delay (209 to 376 ps at WC
in ``rkb_summation``), which a port delay from the ideal edge would charge whole to every
input-to-flop hold check. From the first timing repair on, ``syn/cts_ports.tcl``
therefore counts every port delay from the clock pin of the flop whose latency is nearest
the mean of its clock, and the skew to the neighbour is left to the uncertainty.

In a unit, ``rst_ni`` comes from ``rkb_reset_sync`` and is released on the core clock. It
is timed like a data input, and every flop's recovery and removal checks count
(``afe_rst_ni`` against ``afe_clk`` alike). The reset ports of ``rkb_top`` are released
through the synchronizers and are not timed.

Every path between the two clocks belongs to the ingress FIFO. Its gray pointers cross
through two synchronizer stages, and the entry registers are read on the core side. The
reset of each side reaches the other side only at the clear pins of a peer reset
synchronizer. On the AFE side its output clears the write pointer and write enable. On
the core side it clears no flop, and the read side takes it as a level after two more
stages on ``clk_i``. These paths carry a maximum delay of one core period
without clock latency (``set_max_delay -ignore_clock_latency``), so that a capture sees
at most one changing pointer bit and an entry settles a period before it is read. The
clocks are not declared asynchronous, because OpenSTA then drops the maximum delay, and
``syn/report.tcl`` fails when the worst crossing path is not held by it. Hold is not
checked across the crossing. There are no multicycle paths.

The synthesized netlist is timed with ideal clocks and no wire parasitics. Abc buffers in
chains and leaves nets into macro pins unbuffered, so ``syn/report.tcl`` removes the abc
buffers and buffers every port (``buffer_ports``) and every net by gain (``repair_design
-pre_placement``) without sizing for timing. Without the port buffers an input pin of a
unit's timing model would carry every gate behind the port (1,532.6 fF on ``fire_i`` of
``rkb_tx_seq``). Recovery and removal are checked only after routing, because the reset
nets are buffered after placement. The routed design is timed with propagated clocks, and
its DRC count is the number of violations in the detailed router's ``5_route_drc.rpt``.

Results
-------

Synthesis figures are from one pass of ``make synth DESIGN_NAME=<module>`` at 89c601b
over the twelve units, four at a time at ``NUM_CORES=2`` each, and then ``rkb_top`` at
``NUM_CORES=8``. Every unit other than the event sequencer gave exactly the cells, area
and slack of the pass at 2ab7e1a, and its row keeps that pass's revision, run time and
memory. The run time and memory of the two rows at 89c601b are the sums and the maximum
of the flow steps' own figures in their logs. Layout figures are from ``make pnr`` at the revision in the row. Slack is in
picoseconds. Run time is the elapsed time and memory the maximum resident set size of the
``make`` run (``/usr/bin/time -v``). A composed design's cells and area include every
block instance, its slack is the worse of its own logic and its block, and a block's run
time and memory are part of its parent's. A dash marks a figure that the target does not
measure.

.. csv-table::
   :header: Unit, Target, Revision, Cells, Area (um2), Setup WNS WC, Hold WNS BC, Recovery WNS WC, Removal WNS BC, DRC, Run time (m:ss), Peak memory (GB)
   :widths: auto

   ``rkb_regfile``, synth, 2ab7e1a, "8,915", "1,127.1", 567.5, 21.3, –, –, –, 1:24, 0.4
   ``rkb_event_seq``, synth, 89c601b, "7,100", "14,516.2", 379.6, 0.1, –, –, –, 0:32, 0.3
   ``rkb_afe_ingress``, synth, 2ab7e1a, "136,650", "18,694.4", 225.6, 5.5, –, –, –, 13:50, 1.0
   ``rkb_iq_demod``, synth, 2ab7e1a, "919,506", "128,042.8", 200.0, 11.0, –, –, –, 10:44, 0.6
   ``rkb_demod_lane``, synth, 2ab7e1a, "55,682", "7,760.7", 200.0, 11.0, –, –, –, in parent, in parent
   ``rkb_chan_buffer``, synth, 2ab7e1a, "94,626", "104,231.3", "1,347.3", 11.0, –, –, –, 10:18, 0.9
   ``rkb_tx_seq``, synth, 2ab7e1a, "126,992", "16,746.7", 236.6, -13.2, –, –, –, 14:23, 0.9
   ``rkb_delay_gen``, synth, 2ab7e1a, "2,172,051", "301,662.8", 216.4, -12.2, –, –, –, 35:11, 2.4
   ``rkb_delay_slice``, synth, 2ab7e1a, "28,268", "3,833.9", 302.8, 13.7, –, –, –, in parent, in parent
   ``rkb_apod_gen``, synth, 2ab7e1a, "2,121,413", "275,610.5", 137.3, 11.0, –, –, –, 20:37, 1.4
   ``rkb_apod_slice``, synth, 2ab7e1a, "30,603", "3,920.6", 137.3, 13.1, –, –, –, in parent, in parent
   ``rkb_lane_array``, synth, 2ab7e1a, "1,907,006", "237,800.0", 666.1, 11.0, –, –, –, 13:07, 0.5
   ``rkb_bf_lane``, synth, 2ab7e1a, "29,778", "3,712.8", 666.1, 13.1, –, –, –, in parent, in parent
   ``rkb_summation``, synth, 2ab7e1a, "45,402", "6,571.1", 528.6, 11.0, –, –, –, 3:09, 0.5
   ``rkb_compound_buf``, synth, 2ab7e1a, "35,006", "72,071.1", 989.1, -8.6, –, –, –, 2:41, 0.5
   ``rkb_out_dma``, synth, 2ab7e1a, "113,566", "18,736.3", 51.3, 4.3, –, –, –, 6:59, 0.8
   ``rkb_top``, synth, 89c601b, "7,688,359", "1,195,823.2", 51.3, -13.2, –, –, –, 0:05, 0.2
   ``rkb_bf_lane``, pnr, 5995c6c, "29,082", "3,713.0", 464.4, 9.6, "1,643.4", 19.7, 0, 20:31, 11.5
   ``rkb_apod_slice``, pnr, a41d83b, "31,414", "4,044.9", 107.1, 12.4, "1,534.1", 25.9, 0, 25:46, 10.3
   ``rkb_delay_slice``, pnr, 2a03372, "28,391", "3,929.6", 159.3, 13.5, "1,411.5", 37.1, 0, 21:20, 9.7
   ``rkb_demod_lane``, pnr, 0f7ef80, "61,239", "8,172.2", 79.2, 13.2, 997.1, 45.1, 0, 46:46, 18.6
   ``rkb_tx_element``, pnr, c7d7414, 539, 56.1, 878.3, 23.5, "1,648.1", 23.5, 0, 3:38, 1.5
   ``rkb_buffer_lane``, pnr, c7d7414, "1,578", "1,634.8", "1,243.8", 11.6, "1,640.3", 26.1, 0, 6:41, 4.6
   ``rkb_regfile``, pnr, 707b76f, "9,514", "1,079.4", 529.7, 14.0, "1,023.4", 22.2, 0, 80:00, 4.8
   ``rkb_event_seq``, pnr, c779d5d, "13,596", "15,012.8", 244.1, 36.2, 982.6, 70.6, 0, 45:14, 15.9
   ``rkb_summation``, pnr, b24a672, "46,913", "6,846.5", 227.5, 4.6, "1,290.3", 13.7, 0, 171:00, 17.3

Every unit meets setup at WC. The worst is ``rkb_out_dma``, from ``slot_i[40]`` to the
drop counter's adder (``drop_add[7]``), 39 cells deep. The own logic of ``rkb_delay_gen``
meets setup by 216.4 ps, worst from ``cfg_i[713]`` into a partial product of the geometry
loader's converter multiplier, 39 cells deep. Its long sums are split over pipeline
stages, because abc maps a wide add as a chain of majority gates, about 47 ps a bit at
WC, and the rebuffering after it takes a further part of the period. The own logic of
``rkb_top`` (1,971 buffers after rebuffering), timed with the twelve unit models, meets
setup by 100.3 ps, worst from ``m_axi_bvalid_i`` to ``bvalid_i`` of the DMA, 1 cell deep,
and its setup figure in the table is that of ``rkb_out_dma``. Its crossing figures are
those of ``rkb_afe_ingress`` (1,450.0 ps from ``afe_clk`` to ``core_clk``, 1,898.4 ps the
other way), and its run time is that of the composition alone.

The ``rkb_event_seq`` layout has the RTL of 89c601b, and c779d5d differs from it only in
the flow configuration. Its clock tree step inserts 4,305 hold buffers to meet the
event sequencer's hold margin of 60 ps, more than the flow's default limit of 20 % new
buffers, which ``syn/config.mk`` raises to 30 % for this unit. The layouts other than those of
``rkb_regfile``, ``rkb_summation`` and ``rkb_event_seq`` use the configuration and
constraints above, and their unit sources (the block, the modules below it and the
packages it reads) equal those of e08071d. The synthesis of their blocks at 2ab7e1a gives
the cells, area and slack of e08071d exactly. Between each layout's
revision and e08071d, ``git diff --stat`` of ``rtl`` lists only the delay preparation,
its divider, the demodulator and the event sequencer, none of them in the unit sources of
a layout that predates its change. The ``rkb_regfile`` layout counts every port delay from
the ideal clock edge and repairs hold without a margin, and its RTL differs from 707b76f
only in ``rkb_pkg`` and ``rkb_tables_pkg`` items that it does not use. The
``rkb_summation`` layout counts port delays from the clock tree, but since b24a672 its
deskew stage (``rkb_sum_deskew``) resets ``cascade_error_event_o`` and
``cascade_error_firing_o`` and loads them only with an error, which is not laid out.

Gate-level simulation
---------------------

The testbenches are written for Verilator, which has no X, and Icarus Verilog cannot
compile them. A top-level test is therefore run on the RTL in Verilator with the unit's
ports recorded, and the recording is replayed on the unit's netlist in Icarus from X.

==========================  ==================================================================
Variable of ``make gls``    Meaning
==========================  ==================================================================
``DESIGN_NAME``, ``TB``     The unit and the top-level test, with its variant if any
``PNR_DIR=<folder>``        The layout replayed (``6_final.v``), ``build/pnr/<unit>`` by default
``NETLIST=<file>``          Another netlist, for example ``1_2_yosys.v`` of ``make synth``
``INSTANCES=<a>,<b>``       Only the instances whose path holds one of the names
``EDGES=<n>``               Only the first ``n`` core clock edges of each recording
``FAST_FLOPS=1``            The behavioural flops of ``dv/gls/rkb_gls_asap7_seq.v``, three to
                            five times faster in Icarus than the platform's table models
``SOURCE_REV=<rev>``        The recording revision, where it is not the netlist's
``LOCK=<file>``             A lock file held over the Verilator build
``RECORD_ONLY=1``           Stop after the recording, which a later replay reuses
==========================  ==================================================================

``scripts/gls.py`` exports ``rtl`` and ``dv`` of the recording revision (``HEAD`` without
a netlist) and binds the probe ``dv/gls/rkb_gls_probe.sv`` into every instance of the
unit. The probe is written from the netlist's port list or, without a netlist, from the
port list of the RTL as synthesis reads it (yosys ``read_slang`` with the unit as top and
``SYNTHESIS`` defined). It writes every port but the clock before every rising edge, of
both clocks for the ingress, and edges are counted on ``clk_i``. The RTL run must pass
the test. The port list is kept with the recording (``ports.txt``). A replay fails when
the netlist's ports differ from it in a name, a direction or a width, or when a source
file of the unit, of a module below it or of a package it reads differs between the
recording revision and the netlist's.

Icarus drives the recorded inputs 4 ns before each edge of a 10 ns clock and compares the
outputs just before the edge, from the first edge with ``rst_ni`` high. Nothing is
initialized, and an X bit is a mismatch. Control outputs, and data outputs that are
reset, are compared on every edge. A data output without reset holds X in the netlist
until its first load, so it is compared only where its flag is high in the RTL run. The
netlist passes when no compared output differs. The log of each instance
(``build/gls/<unit>/gate.<instance>.log``) gives the edges compared, the X edges and the
mismatches of every output, and the flops at X per register.

Each unit is replayed on ``top_regs`` (register file), ``top_modes`` (event sequencer) or
``top_focused`` (every other unit). Second tests drive the ports that these leave quiet.
``top_cascade.point`` drives the summation's ``role_i`` and the event sequencer's cascade
ports in the primary and secondary roles, and ``top_errors`` the DMA's ``abort_i``, AXI
stalls and error responses. ``top_errors.pattern`` drives the ingress's
``test_pattern_i``, and ``top_focused.valid_alternate`` its frame gaps, raising
``afe_valid_i`` on every other edge of an AFE clock at twice the frame rate. The units
below have data outputs without reset. The channel buffer has no flag output, so its
flags are the recorded inputs that load the output register. A buffer lane reads on
``read_i`` but has neither the ``live`` nor the ``out_of_window`` bit at its ports, so the
probe also records element ``k`` of the channel buffer's ``delay_i`` in lane ``k``
(``gen_lane[k]``), taking ``k`` from the last index of the lane's instance path.

=====================  ==========================================================
Unit                   Data outputs and their flags
=====================  ==========================================================
``rkb_out_dma``        ``awaddr_o`` with ``awvalid_o``, ``wdata_o`` and ``wlast_o``
                       with ``wvalid_o``
``rkb_chan_buffer``    ``taps_o[k]`` with ``tag_i.valid``, ``delay_i[k].live`` and
                       not ``delay_i[k].out_of_window``, two edges earlier
``rkb_buffer_lane``    ``taps_o`` of lane ``k`` with ``read_i``, ``delay_i[k].live`` and
                       not ``delay_i[k].out_of_window`` of the channel buffer, two
                       edges earlier
``rkb_iq_demod``       ``iq_o`` with ``iq_valid_o``
``rkb_afe_ingress``    slot ``j`` of each lane of ``frame_o`` with ``frame_valid_o``
                       ``j`` edges earlier
=====================  ==========================================================

A block is replayed in chosen instances. In each generator this is ``gen_slice[0]``, the
one slice whose ``Lane`` is that of the netlist.

The fake RAM macros are simulated by ``syn/fakeram7_models.v``, in which every word
starts at X and the read word is X except in the cycle after a read. The behavioural
flops take D on the clock edge, X included, keep their state through an X clock or
asynchronous control only where it equals the value it could take, and apply ``SETN``
ahead of ``RESETN``, as the platform's tables do.

The replays below used ``FAST_FLOPS=1``, except the routed ``rkb_regfile``. Edges are
compared from reset release (edge 22) to the end of the test or of the cut. The tests
have 249,593 core clock edges (``top_focused``), 353,156 (``top_errors``), 163,579
(``top_cascade.point``), 60,960 (``top_focused.valid_alternate``), 318,402
(``top_modes``), 1,376,363 (``top_errors.pattern``), 307,211 (``top_reset.short_core``),
114,347 (``top_cascade.commit_restart``), 84,334 (``top_cascade.commit_resync_last``) and
79,724 (``top_cascade.commit_resync_mid``).
Mismatches count the (edge, output) pairs that differ. A row that names two instances
gives the figures of each, which were equal where one figure is given. Run time is that
of ``make gls``, with the recording where one was made, on a machine shared with other
replays or a flow run. Between 54fcf19 and e08071d, ``git diff --stat`` of ``rtl`` lists
only the event sequencer, so the other units' replays at 54fcf19 stand for e08071d. The
transmit sequencer, register file and compounding buffer, whose sources changed after
e08071d, are replayed at 7d84ca3, and their sources are the same at 2ab7e1a. The AFE
ingress is replayed at 1262811, whose ingress sources equal those of 2ab7e1a, each on
recordings of the tests at its revision. The event sequencer's netlists are of 89c601b
(synthesized) and c779d5d (routed), whose RTL is that of 487509e. Its synthesized
replays of ``top_modes``, ``top_cascade.point`` and ``top_cascade.commit_restart`` were
recorded at 89c601b, and its other replays at 487509e (``SOURCE_REV``), which holds the
two ``commit_resync`` tests.

.. csv-table::
   :header: Unit, Netlist, Revision, Test, Instance, Edges compared, Cut, Control mismatches, Data mismatches, X output edges, X flops at the end, Run time (m:ss)
   :widths: auto

   ``rkb_afe_ingress``, synthesized, 1262811, ``top_errors.pattern``, 1, "19,978", "first 20,000", 0, 0, 0, "0 of 20,111", 42:36
   ``rkb_afe_ingress``, synthesized, 1262811, ``top_focused``, 1, "19,978", "first 20,000", 0, 0, 0, "0 of 20,111", 25:50
   ``rkb_afe_ingress``, synthesized, 1262811, ``top_focused.valid_alternate``, 1, "29,978", "first 30,000", 0, 0, 0, "0 of 20,111", 20:42
   ``rkb_afe_ingress``, synthesized, 1262811, ``top_reset.short_core``, 1, "34,978", "first 35,000", 0, 0, 0, "0 of 20,111", 44:14
   ``rkb_apod_slice``, synthesized, 54fcf19, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "0 of 1,951", 8:28
   ``rkb_apod_slice``, routed, a41d83b, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "0 of 1,951", 8:43
   ``rkb_bf_lane``, synthesized, 54fcf19, ``top_focused``, ``g_lane[0]`` and ``g_lane[63]``, "249,571", none, 0, –, 0, "0 of 1,394", 10:57
   ``rkb_chan_buffer``, synthesized, 54fcf19, ``top_focused``, 1, "74,978", "first 75,000", 0, 0, 0, "0 of 16,963", 42:44
   ``rkb_compound_buf``, synthesized, 7d84ca3, ``top_focused``, 1, "249,571", none, 0, –, 0, "768 of 3,520", 12:56
   ``rkb_delay_slice``, synthesized, 54fcf19, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "1,050 of 3,241", 16:16
   ``rkb_demod_lane``, synthesized, 54fcf19, ``top_focused``, ``gen_lane[0]`` and ``gen_lane[15]``, "24,978", "first 25,000", 0, –, 0, "0 of 5,804", 18:50
   ``rkb_event_seq``, synthesized, 89c601b, ``top_cascade.commit_resync_last``, ``u_primary`` and ``u_secondary``, "84,312", none, 0, –, 0, "0 of 1,224", 13:16
   ``rkb_event_seq``, synthesized, 89c601b, ``top_cascade.commit_resync_mid``, ``u_primary`` and ``u_secondary``, "79,702", none, 0, –, 0, "0 of 1,224", 6:21
   ``rkb_event_seq``, synthesized, 89c601b, ``top_cascade.commit_restart``, ``u_primary`` and ``u_secondary``, "114,325", none, 0, –, 0, "0 of 1,224", 19:48
   ``rkb_event_seq``, synthesized, 89c601b, ``top_cascade.point``, ``u_primary`` and ``u_secondary``, "163,557", none, 0, –, 0, "33 of 1,224", 9:22
   ``rkb_event_seq``, synthesized, 89c601b, ``top_modes``, 1, "318,380", none, 0, –, 0, "0 of 1,224", 19:56
   ``rkb_out_dma``, synthesized, 54fcf19, ``top_errors``, 1, "119,978", "first 120,000", 0, 0, 0, "6,144 of 20,133", 38:23
   ``rkb_out_dma``, synthesized, 54fcf19, ``top_focused``, 1, "39,978", "first 40,000", 0, 0, 0, "6,144 of 20,133", 14:30
   ``rkb_regfile``, synthesized, 7d84ca3, ``top_regs``, 1, "103,049", none, 0, –, 0, "0 of 1,156", 9:25
   ``rkb_summation``, synthesized, 54fcf19, ``top_cascade.point``, ``u_primary``, "163,557", none, 0, –, 0, "1,440 of 7,212", 16:43
   ``rkb_summation``, synthesized, 54fcf19, ``top_cascade.point``, ``u_secondary``, "163,557", none, 0, –, 0, "3,186 of 7,212", 16:43
   ``rkb_summation``, synthesized, 54fcf19, ``top_focused``, 1, "249,571", none, 0, –, 0, "3,186 of 7,212", 18:58
   ``rkb_tx_seq``, synthesized, 7d84ca3, ``top_focused``, 1, "59,978", "first 60,000", 0, –, 0, "0 of 15,260", 20:31
   ``rkb_bf_lane``, routed, 5995c6c, ``top_focused``, ``g_lane[0]`` and ``g_lane[63]``, "249,571", none, 0, –, 0, "0 of 1,394", 10:04
   ``rkb_buffer_lane``, routed, c7d7414, ``top_focused``, ``gen_lane[0]`` and ``gen_lane[63]``, "249,571", none, 0, 0, 0, 0 of 267, 3:52
   ``rkb_demod_lane``, routed, 0f7ef80, ``top_focused``, ``gen_lane[0]`` and ``gen_lane[15]``, "24,978", "first 25,000", 0, –, 0, "0 of 5,804", 22:52
   ``rkb_delay_slice``, routed, 2a03372, ``top_focused``, ``gen_slice[0]``, "249,571", none, 0, –, 0, "1,050 of 3,241", 18:22
   ``rkb_tx_element``, routed, c7d7414, ``top_focused``, ``g_element[0]`` and ``g_element[127]``, "249,571", none, 0, –, 0, 0 of 17, 2:41
   ``rkb_event_seq``, routed, c779d5d, ``top_cascade.commit_resync_last``, ``u_primary`` and ``u_secondary``, "84,312", none, 0, –, 0, "0 of 1,224", 5:56
   ``rkb_event_seq``, routed, c779d5d, ``top_cascade.point``, ``u_primary`` and ``u_secondary``, "163,557", none, 0, –, 0, "33 of 1,224", 27:29
   ``rkb_regfile``, routed, 707b76f, ``top_regs``, 1, "102,501", none, 0, –, 0, 0 of 900, 19:00
   ``rkb_summation``, routed, b24a672, ``top_focused``, 1, "249,571", none, "499,142", –, "249,571", "3,202 of 7,212", 56:00

The routed ``rkb_summation`` of b24a672 differs only on ``cascade_error_event_o`` and
``cascade_error_firing_o``, which have no reset at that revision and stay X in the single
role.

Flops at X at the end hold state that the test never loads, such as the path sum ring of
the delay slice, the summation's partner queue and output bank lines, the transpose lines
8 to 15 of the DMA, which the cut of the test never fills, and the read word kept by the
RAM wrappers of the compounding buffer and of the event table in a cascade role.

Not run
-------

* ``make pnr`` of ``rkb_regfile`` and ``rkb_summation`` with their present sources, for
  lack of machine time.
* ``make gls`` of ``rkb_event_seq`` on ``top_cascade.commit_armed``, and of the routed
  ``rkb_event_seq`` on ``top_modes``, with its present sources, for lack of time.
* ``make gls`` of ``rkb_out_dma`` with its present sources, and of ``rkb_afe_ingress``
  on ``top_reset.afe_off_edge``, for lack of time.
* ``make gls`` of the delay generator's preparation and front on their own, whose outputs
  are loaded without a flag that the replay could compare them by.
* A finished layout of ``rkb_compound_buf``, whose detailed router needs about 21 GB and
  50 minutes a pass.
* ``make gls`` of the composed generators, whose slices are functionally those of lane 0,
  and of the whole demodulator and lane array, which would take days. Their blocks are
  replayed instead.
* ``make gls`` of ``top_focused.valid_gap`` and ``top_errors.valid_gap``, which drop
  ``afe_valid_i`` in other patterns than ``.valid_alternate``, for lack of time.
* Replays of the routed ``rkb_regfile`` and ``rkb_summation`` other than those above,
  because their routed netlists are not kept.
