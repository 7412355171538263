Rankinite-BF physical design
============================

Rankinite-BF is implemented on the ASAP7 predictive PDK with the OpenROAD flow scripts.
Every unit is synthesized and timed on its own, from one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``), with the unit
module as the design top. The core clock runs at 425 MHz (2352 ps). Setup is checked
at the slow corner (WC: SS, 0.63 V, 100 C) and hold at the fast corner (BC: FF,
0.77 V, 25 C). RAMs are the ``fakeram7`` and ``fakeregfile`` macros of the platform,
reached through ``rkb_ram_sp`` and ``rkb_ram_1r1w``.

Flow
----

Three make targets run the flow and the gate-level simulation. They need the flow
installation (``FLOW_HOME``), Verilator and Icarus Verilog, and take minutes to hours,
so they are not part of CI.

=================================================  ==============================================  ======================
Target                                             Runs                                            Work folder
=================================================  ==============================================  ======================
``make synth [DESIGN_NAME=<module>]``              Synthesis (yosys with the slang frontend),      ``build/syn/<module>``
                                                   then static timing of the netlist
``make pnr [DESIGN_NAME=<module>]``                The flow to the routed and filled design        ``build/pnr/<module>``
                                                   (``finish``), then static timing with
                                                   parasitics extracted by OpenRCX
``make gls DESIGN_NAME=<module> TB=<name>``        The top-level test ``tb_<name>`` with the       ``build/gls/<module>``
                                                   unit's ports recorded, replayed on its routed
                                                   netlist (see Gate-level simulation)
=================================================  ==============================================  ======================

``DESIGN_NAME`` defaults to ``rkb_top`` for ``synth`` and to ``rkb_bf_lane`` for
``pnr``. With ``RTL_REV=<revision>`` the sources are taken from a clean export of that
revision (``build/<syn|pnr>/source-<hash>``) instead of the working tree, so that a
figure can be tied to a commit. Both flow targets call ``scripts/syn_flow.sh``, which
runs the flow and then ``syn/report.tcl``. The script prints the figures and writes two
files into the work folder:

=================  =====================================================================
File               Contents
=================  =====================================================================
``summary.txt``    One figure per line (table below), the yosys area and the revision
``paths.txt``      The 20 worst setup paths to distinct endpoints at WC in full, every
                   setup endpoint up to 1,000 with its slack, the worst hold path at BC,
                   the worst path each way across the ingress FIFO, and after routing the
                   worst recovery and removal paths
=================  =====================================================================

====================================  ==============================================================
Key                                   Meaning
====================================  ==============================================================
``cells``, ``macros``                 Standard cells and macros of the netlist (of the own logic
                                      for a composed design)
``area_um2``                          Cell and macro area in square micrometres, from the LEF sizes
``buffers``                           Buffer cells in the timed netlist (see Timing at synthesis)
``setup_wns_synthesized_wc_ps``       Worst setup slack of the netlist as synthesized (synth only)
``setup_wns_wc_ps``                   Worst setup slack at WC
``setup_tns_wc_ps``                   Sum of the negative slacks of the failing endpoints at WC
``setup_failing_endpoints``           Endpoints with negative setup slack at WC
``setup_start``, ``setup_end``        Start and end pins of the worst setup path
``setup_depth``                       Cells on the worst setup path after the launch point,
                                      buffers included
``hold_wns_bc_ps``                    Worst hold slack at BC, with its start and end
``crossing_<from>_<to>_wc_ps``        Worst slack across the ingress FIFO in each direction
                                      (``rkb_afe_ingress`` and ``rkb_top`` only). The
                                      composed top takes the figures of
                                      ``rkb_afe_ingress`` when its own logic, timed
                                      with the parts' models, holds no crossing path
``recovery_wns_wc_ps``                Worst recovery slack at WC (pnr only)
``removal_wns_bc_ps``                 Worst removal slack at BC (pnr only)
``drc_violations``                    Violations left by the detailed router (pnr only)
``total_cells``, ``total_macros``,    Figures of a composed design with its parts
``total_area_um2``
``parts_setup_wns_wc_ps``,            Worst setup and hold slack of the parts of a composed design,
``parts_hold_wns_bc_ps``              each timed on its own
====================================  ==============================================================

The script fails when the flow fails, when no summary is written, when a key, a
report file or the yosys chip area is missing or not a number, and when the worst setup
slack at WC is negative, in the design or in one of its parts. ``pnr`` also fails on
negative hold, recovery or removal slack and on any routing DRC violation. Synthesis
hold slack is not checked because hold is repaired after clock tree synthesis.
A crossing path of the ingress FIFO that is not held by its maximum delay is an error.

Configuration
-------------

==============================  =================================================================
Setting                         Value and reason
==============================  =================================================================
``SYNTH_HDL_FRONTEND``          ``slang``, the frontend that reads the SystemVerilog of the RTL.
``SYNTH_ARGS``                  ``-noabc``. The generic synthesis skips its own abc pass and the
                                flow maps with abc once, against the clock period.
``SYNTH_HIERARCHICAL``          0 for a unit, so that abc sees whole nets across submodules, and
                                for the own logic of a composed design. 1 for a composed design
                                run on its own without its parts.
``ADDER_MAP_FILE``              Empty. Adders are mapped by abc rather than by the platform's
                                full-adder cells.
``SYNTH_MEMORY_MAX_BITS``       16,384. The lane's constant trigonometric tables (1,024 entries)
                                are inferred as ROMs of that size and map to logic. Every RAM
                                goes through the macro wrappers.
``CORNER``, ``CORNERS``         WC for optimization, WC and BC for analysis.
``ADDITIONAL_LEFS``, ``_LIBS``  Every ``fakeram7`` size and ``fakeregfile_64x64``, so that any
                                unit links with the same list.
``MACRO_PLACE_HALO``            2 um around each macro.
``MACRO_PLACEMENT_TCL``         ``syn/macro_rows.tcl`` for ``rkb_compound_buf`` only, which
                                places its 20 RAMs in two rows along the bottom and the top
                                of the core, each with a channel of cell rows at its pins.
                                The macro placer packed them with channels only the halos
                                wide (see Not run).
``CORE_UTILIZATION``            25 % for ``rkb_event_seq``, ``rkb_compound_buf`` and
                                ``rkb_chan_buffer``, whose area is mostly macros, and 40 % for
                                every other unit. At 40 % the detailed placement of
                                ``rkb_event_seq`` failed on 14 cells between the macro halos.
``PLACE_DENSITY``               0.55. Both settings can be overridden on the command line.
``GDS_ALLOW_EMPTY``             ``fake.*``. The fake macros have no layout.
==============================  =================================================================

The sources are every ``.sv`` file named in ``rtl/rkb.f`` and in the unit file lists,
with ``SYNTHESIS`` defined. Under ``SYNTHESIS`` the RAM wrappers select their macros.

Composed designs
----------------

A block that is instanced many times is synthesized once, as its own design, and its
parent is put together from the block's netlist. The slang frontend elaborates one
module per instance, so without this every instance is mapped by abc on its own.

==================  ======================  =========
Parent              Block                   Instances
==================  ======================  =========
``rkb_top``         the twelve units        1 each
``rkb_lane_array``  ``rkb_bf_lane``         64
``rkb_iq_demod``    ``rkb_demod_lane``      16
``rkb_delay_gen``   ``rkb_delay_slice``     64
``rkb_apod_gen``    ``rkb_apod_slice``      64
==================  ======================  =========

``make synth`` of a parent first synthesizes each block that has no result of the same
revision. The parent's own logic is then synthesized with the blocks as black boxes
(``SYNTH_BLACKBOXES``), and the parent's netlist is the block netlists followed by the
own logic. The slang frontend names a black-boxed instance after the module as written
in the source, so all 64 lanes are instances of ``rkb_bf_lane`` and bind to its one
netlist. A parameterized black box keeps its parameter values on the instance, which
OpenSTA does not read, so they are removed from the own netlist.

``rkb_delay_slice`` and ``rkb_apod_slice`` take their lane number as a parameter
(``Lane``), used only in a compare with the channel of a geometry write. The one slice
netlist is synthesized with ``Lane`` at 0, so it times every slice correctly but is
not functionally the slice of any other lane. The composed netlist of the two
generators must therefore not be simulated or taken to layout. A lane number taken
from an input port tied in the generator would remove this limit.

``rkb_chan_buffer`` (64 ``rkb_buffer_lane``) and ``rkb_tx_seq`` (128
``rkb_tx_element``) also repeat a block, but are synthesized flat. At ebf530e the
channel buffer took 17 minutes and the transmit sequencer 19.

A composed design is not loaded whole. Each block is timed on its own against the port
budgets below, and its synthesis writes a timing model of its ports
(``write_timing_model``, ``<module>_WC.lib`` and ``<module>_BC.lib`` in its results).
The parent's own logic is then timed in OpenROAD with every block replaced by its model,
which covers every path from a parent port or flop to a block input and from a block
output to a parent flop, port or another block. Paths inside a block are covered by the
block's own run. The own logic is rebuffered before timing in the same way as a unit
(see Timing at synthesis), so a net into all 64 slices is timed with the buffering and
driver sizes of ``repair_design`` rather than with the single gate or buffer chain of
abc. The parent's run writes a timing model of its own in the same way, for ``rkb_top``.

OpenROAD links only instances whose cell has a LEF master. An instance of a liberty cell
without one is refused (``ORD-2013``), and the block models have no layout. Before the
own netlist is read, ``syn/report.tcl`` therefore writes an abstract LEF of the blocks
(``glue/parts.lef`` in the parent's work folder, not part of the repository). Each block
is a square macro of the area in its model, with every port as a pin of one point on M4.
This LEF only links the netlist. Nothing is placed and no wire is estimated before
placement, so the pin positions and the size do not enter the timing. The block
instances are left out of the own logic's cell count and area.

Constraints
-----------

==========  ===============  ===========  ================================================
Clock       Port             Period (ps)  Notes
==========  ===============  ===========  ================================================
core_clk    ``clk_i``        2352         425 MHz
afe_clk     ``afe_clk_i``    21168        Nine core periods, the shortest frame spacing
                                          with drift. Created only where the port exists.
==========  ===============  ===========  ================================================

Both clocks carry 50 ps of setup uncertainty (jitter and the skew of an ideal clock)
and 20 ps of hold uncertainty (skew only). Unit ports face flops in the neighbouring
units, so every core-clock input and output is given a quarter of the period (588 ps)
of external delay for setup. For hold, inputs change no earlier than 30 ps after the
edge, just below the fastest clock-to-output delay of an ASAP7 flop at BC (34 ps), and
outputs carry no minimum delay. ``afe_valid_i`` and ``afe_data_i`` are timed against
``afe_clk`` with a quarter of its period.

In a layout the clock reaches the flops through the tree built by clock tree synthesis,
while a port delay is counted from the ideal edge at the clock port. Every path from an
input to a flop would then be charged the whole insertion delay in the hold check, and
every path from a flop to an output in the setup check. In ``rkb_summation`` the
insertion delay is 209 to 376 ps at WC, and its first layout stopped in the hold repair
after clock tree synthesis with 4,350 failing endpoints (see Not run). A unit port faces
a flop of a neighbouring unit on the same tree, so ``syn/cts_ports.tcl``, which the flow
sources before clock tree synthesis (``PRE_CTS_TCL``), counts every port delay from the
clock pin of one flop of the port's clock before the first timing repair. That flop is
the one whose latency at WC is nearest the mean latency of all flops of the clock. The
delay values stay as given above, and the reference pin is kept in the constraints of
every later step, so the routed design is timed in the same way. The neighbour is thus
modelled at the mean latency of the unit's own tree in every corner, and the skew
between the two is left to the clock uncertainty. The layouts of ``rkb_regfile`` at
707b76f and of ``rkb_event_seq`` at 5b96c6b were made before this change, with every
port delay counted from the ideal edge.

The reset ports of ``rkb_top`` are asserted asynchronously and released through
``rkb_reset_sync``, so no path from them is timed. In a unit, ``rst_ni`` is the
output of that synchronizer and is released on the core clock, so it is timed like a
data input. This makes the recovery and removal checks of every flop in the unit
count. ``afe_rst_ni`` of ``rkb_afe_ingress`` is timed against ``afe_clk`` in the
same way. Each side of the ingress FIFO also takes the other side's reset, through its
own synchronizer, and that path is not timed.

Ingress FIFO crossing
~~~~~~~~~~~~~~~~~~~~~

The AFE clock writes the entries of the ingress FIFO (``rkb_async_fifo``), which the
core clock reads, and each side synchronizes the other side's gray-coded pointer in two
stages. Every path between the two clocks belongs to this FIFO, so every path from
``afe_clk`` to ``core_clk`` and from ``core_clk`` to ``afe_clk`` carries a maximum delay
of one core period (2352 ps) without clock latency
(``set_max_delay -ignore_clock_latency``). Hold is not checked across the crossing.

The limit has two reasons. The bits of a gray pointer must reach the first
synchronizer stage within one period of the capturing clock of each other, so that a
capture sees at most one changing bit. An entry is read no earlier than two core edges
after the edge that wrote it, because its pointer passes two synchronizer stages, so a
data path shorter than one core period settles before the read with a margin of a period.

The clocks are not declared as asynchronous clock groups, because OpenSTA then drops
the maximum delay on the same paths. With ``set_clock_groups -asynchronous`` and the
maximum delay both set, ``report_checks -from [get_clocks afe_clk] -to [get_clocks
core_clk]`` finds no path, and with the maximum delay alone it reports the entry register
to the read-side flop as a ``max_delay`` check of 2352 ps. This was run in OpenSTA on a
netlist of ``rkb_async_fifo`` (8 bits, 4 entries) behind one core-clock register,
synthesized on its own. ``syn/report.tcl`` checks on every design with ``afe_clk`` that
the worst path each way is held by the maximum delay and fails otherwise.

There are no multicycle paths. ``syn/constraint.sdc`` names its period ``clk_period``
because the flow reads the abc target period from that variable.

Timing at synthesis
-------------------

The netlist is timed with ideal clocks and without wire parasitics, so every delay is
a cell delay into pin loads. Abc builds its buffering as chains, and it leaves nets
into macro pins unbuffered. The flow rebuilds the buffering only after global
placement. In ``rkb_chan_buffer``, for example, the netlist as synthesized has one
inverter driving the write enable of all 256 macros, which alone sets the slack to
-8 ns. Before timing, ``syn/report.tcl`` therefore removes the abc buffers
(``remove_buffers``) and buffers every net again by gain (``repair_design
-pre_placement``). Neither step sizes gates for timing. The slack of the netlist as
synthesized is kept in ``summary.txt`` for comparison. Logic depth counts every cell
output on the path after the launch flop, the buffers included.

Hold figures at synthesis are taken before any hold repair. They show where an input
or a flop feeds a macro or a flop directly, and they are not a pass criterion.
Recovery and removal are not checked at synthesis, because the reset nets are buffered
only after placement.

Timing after routing
--------------------

``make pnr`` times the routed design with propagated clocks and the parasitics of
OpenRCX, setup, recovery and the FIFO crossing at WC, hold and removal at BC. The DRC
count is the number of violations in the detailed router's report
(``5_route_drc.rpt``).

Gate-level simulation
---------------------

A unit's netlist is simulated with the stimulus its neighbours give it in a top-level
test, so that it passes the same test as the RTL. The testbenches are written for
Verilator, and Icarus Verilog 13 cannot compile them (it refuses unpacked structs, the
unpacked array parameters of ``rkb_tables_pkg``, ``automatic`` declarations inside
loops and further statements of the unit testbenches), while Verilator has no X and
cannot start a netlist from an unknown state. The test is therefore run on the RTL
in Verilator, the unit's ports are recorded, and the recording is replayed on the
netlist in Icarus.

=====================================================  =================================================
Command                                                Netlist
=====================================================  =================================================
``make gls DESIGN_NAME=<unit> TB=<test>``              Routed, ``6_final.v`` of ``build/pnr/<unit>``
``make gls ... PNR_DIR=<folder>``                      Routed, from another layout work folder
``make gls ... NETLIST=<file>``                        The given file, reported as synthesized unless it
                                                       is a ``6_final.v`` (for development with
                                                       ``1_synth.v`` or ``1_2_yosys.v`` of ``make synth``)
=====================================================  =================================================

``TB`` names a top-level test, with its variant if any (``top_regs``,
``top_cascade.point``). The revision is read from the ``summary.txt`` of the layout
folder or, for ``NETLIST``, of the synthesis or layout work folder that holds the
file, and it must be a clean commit. The test to use for each unit drives every port
that the unit has in the top:

=====================  ==============================================================
Unit                   Top-level test
=====================  ==============================================================
``rkb_regfile``        ``top_regs`` (or ``top_focused``)
``rkb_event_seq``      ``top_modes``, and ``top_cascade.point`` for the primary and
                       secondary roles, whose cascade ports are quiet in ``top_modes``
``rkb_summation``      ``top_focused``, and ``top_cascade.point`` for the primary and
                       secondary roles (``role_i`` keeps the single role in
                       ``top_focused``)
``rkb_compound_buf``   ``top_focused``, and ``top_errors`` for ``abort_i``, which stays
                       low in ``top_focused``
``rkb_out_dma``        ``top_focused``, and ``top_errors`` for ``abort_i``, the AXI
                       stalls and the error responses (``awready_i``, ``wready_i``,
                       ``bid_i`` and ``bresp_i`` stay constant in ``top_focused``)
``rkb_tx_seq``         ``top_focused``
``rkb_chan_buffer``    ``top_focused``
``rkb_iq_demod``       ``top_focused``
``rkb_demod_lane``     ``top_focused`` with ``INSTANCES=gen_lane[0].,gen_lane[15].``
``rkb_bf_lane``        ``top_focused`` with ``INSTANCES=g_lane[0].,g_lane[63].``
``rkb_afe_ingress``    ``top_focused``, and ``top_errors.pattern`` for
                       ``test_pattern_i``, which stays constant in ``top_focused``.
                       ``afe_valid_i`` stays high from the first frame in every
                       top-level test, because none sets the frame model's valid gap
``rkb_delay_slice``,   ``top_focused`` with ``INSTANCES=gen_slice[0].`` only, the one
``rkb_apod_slice``     instance whose ``Lane`` is that of the netlist (see Composed
                       designs)
=====================  ==============================================================

The inputs that the table names as constant in ``top_focused`` are those the script
listed for its recordings at d0878ec. The second tests of the table were not recorded,
so that they drive those inputs is read from the tests, not measured. The transmit
sequencer, channel buffer, demodulator and lanes were not recorded, so their quiet
inputs in ``top_focused`` are not known.

``scripts/gls.py`` exports ``rtl`` and ``dv`` of that revision to
``build/gls/source-<revision>`` and builds the top-level testbench with Verilator in
``build/gls/<unit>/tb_<test>-<revision>``, with the same options as ``make test`` but
without coverage. The probe ``dv/gls/rkb_gls_probe.sv`` is bound into every instance
of the unit by a bind statement that the script writes from the netlist's port list,
so a difference in the total width of the ports stops the build. The bind takes the
ports in one streaming concatenation, because a port that is an unpacked array in the
RTL (the element outputs of ``rkb_delay_slice``) cannot be concatenated. The stream
puts element 0 first, which is where yosys places it in the flattened port, and the
element outputs of the delay slice replay agree with it. Before every rising clock
edge the probe writes the sampled value of every port but the clock to
``vectors.<instance path>.txt``, as one hexadecimal word per run of equal edges. The
test must pass in that run. ``INSTANCES=<name>,<name>`` records only the instances
whose path contains one of the names (for example ``g_lane[0].,g_lane[63].`` of the
64 lanes in ``top_focused``), and every recorded instance is replayed. A build and a
recording are kept and used again while the bind statement, the probe and the command
are unchanged. After the recording the script prints, for each instance, the inputs
that keep one value from reset release to the end and the inputs with bits that never
change, so that a port the test leaves quiet is seen.

A unit with a second clock input (``afe_clk_i`` of ``rkb_afe_ingress``) is recorded
on the rising edges of both clocks in the order of simulation time, and each word
carries the clocks that rise on it in two bits above the ports. Edges of both clocks
at the same time make one word. The replay raises the same clocks in the same order,
so every edge of one clock falls between the same two edges of the other as in the
RTL run, and it compares the outputs on the core clock edges only. Time between edges
is not kept, which is enough for the synthesized netlist, whose flops have no delay.
Edges are still counted on ``clk_i`` alone.

Icarus drives the recorded inputs of each instance into the netlist 4 ns before each
edge of a 10 ns clock and compares every output bit just before the edge, from the
first edge with ``rst_ni`` high after reset on. Nothing is initialized, so every flop
starts at X and leaves it only through its reset or its data. An X bit on an output
counts as a mismatch, because the RTL value is always 0 or 1. The netlist passes when
no output differs from the RTL on any compared edge. Because the test's checks are
functions of these outputs under the same inputs, equal outputs pass the same checks.
For each output the log (``gate.<instance>.log`` in
``build/gls/<unit>/<test>-<revision>-<revision of the recording>/<routed|synthesized>``,
with ``-fast-flops`` for the behavioural flops) gives the edges on which it was X and
on which it differed, the count of flops at X at reset release and at the end, the
first 200 flops at X at the end and their count per register. ``xflops.<instance>.txt``
names every flop at X at the end. While the replay runs, the log gives the first 20 differences, every edge on
which an output starts or stops to differ (up to 100 per output) and a line every
10,000 edges, so that a replay stopped early shows how far it got. A flop still at X
at the end holds a value that the test never loaded, which is allowed for data but
not for control state. In a composed netlist the flops of the block instances are
counted with those of the own logic.

The cells are the platform's RVT models and ``empty.v``. The platform models its flops
with user-defined primitive tables, which Icarus simulates three to five times slower
than behavioural code (``rkb_regfile`` synthesized, the first 3,245 edges of
``top_regs``: 25.7 s against 8.7 s of processor time). ``make gls ... FAST_FLOPS=1``
(``scripts/gls.py --fast-flops``) replays with the behavioural flops of
``dv/gls/rkb_gls_asap7_seq.v`` instead, for quick runs while a replay is developed.
They take D on the clock edge, X included, keep their state through an X clock or an X asynchronous control only where the state equals the
value it could take, and apply ``SETN`` ahead of ``RESETN``, as the tables do. On the
synthesized ``rkb_regfile`` both passed the whole of ``top_regs`` with no X on any
output and no flop at X at the end. The fake
RAM macros are simulated by ``syn/fakeram7_models.v``, in which every word starts at X
and the read word is X except in the cycle after a read. A cycle that may write under
an unknown enable makes the addressed word X, or every word if the address is unknown.

The replays below were run with ``make gls``. Edges are counted from reset release,
which the top-level tests give at edge 22, to the end of the test. Every output was
compared on every one of these edges, except in the replays marked as stopped.

=====================  ===========  ========  ======================  =========  =======  ==========  ========  ==============
Unit                   Netlist      Revision  Test                    Instances  Edges    Mismatches  X output  X flops at the
                                                                                                      edges     end
=====================  ===========  ========  ======================  =========  =======  ==========  ========  ==============
``rkb_regfile``        routed       707b76f   ``top_regs``            1          102,501  0           0         0 of 900
``rkb_regfile``        synthesized  ebf530e   ``top_regs``            1          102,501  0           0         0 of 900
``rkb_event_seq``      synthesized  ebf530e   ``top_modes``           1          318,390  0           0         0 of 1,177
``rkb_event_seq``      synthesized  ebf530e   ``top_cascade.point``   2          163,556  0           0         33 of 1,177
                                                                                                                in each
``rkb_apod_slice``     synthesized  d0878ec   ``top_focused``         1          249,571  0           0         0 of 1,951
``rkb_delay_slice``    synthesized  d0878ec   ``top_focused``         1          249,571  13,176      4,392     1,050 of 3,241
``rkb_summation``      synthesized  d0878ec   ``top_focused``         1          249,571  499,142     249,571   3,202 of 7,212
``rkb_summation``      synthesized  d0878ec   ``top_cascade.point``   primary    163,556  31,332      15,666    1,440 of 7,212
``rkb_summation``      synthesized  d0878ec   ``top_cascade.point``   secondary  72,500   unknown     unknown   stopped
``rkb_summation``      routed       b24a672   ``top_focused``         1          249,571  499,142     249,571   3,202 of 7,212
``rkb_summation``      routed       b24a672   ``top_cascade.point``   primary    163,556  31,332      15,666    1,440 of 7,212
``rkb_summation``      routed       b24a672   ``top_cascade.point``   secondary  163,556  327,112     163,556   3,202 of 7,212
``rkb_afe_ingress``    synthesized  d0878ec   ``top_focused``         1          8,300    52          52        stopped
=====================  ===========  ========  ======================  =========  =======  ==========  ========  ==============

The routed ``rkb_regfile`` is the ``6_final.v`` of a finished ``make pnr`` at 707b76f,
whose RTL is that of ebf530e. Its replay used the platform's flops and took 19 minutes
(0.13 GB). The replays of the synthesized netlists used the behavioural flops
(``--fast-flops``). In ``top_modes`` the chip keeps the single role of reset
and the cascade partner model is quiet, so ``top_cascade.point`` is run for the
cascade ports. In
``top_cascade.point`` the two instances are the sequencers of the primary and the
secondary chip. The flops left at X are the 32 bits of the read word kept by
``rkb_ram_sp`` (``hold_q``) and its bank select (``read_bank_q``) in bank 0 of the
event table, which the test never reads. Neither has a reset, neither reaches an
output before the first read loads it, and no output was X.

The replays at d0878ec used the behavioural flops (``FAST_FLOPS=1``). The slices of
the apodization and delay generators were replayed as ``gen_slice[0]`` against the
slice netlist of the generator's ``make synth`` run. The synthesized ``rkb_summation``
is the ``1_2_yosys.v`` of the ``make pnr`` run at d0878ec, which synthesizes with the
same configuration as ``make synth``. It was copied into ``build/gls`` with a
``summary.txt`` naming the revision, because the layout folder writes its summary only
when the layout is finished, and the ``make synth`` run of the summation at d0878ec
had not finished. The apodization slice replay took 23 minutes and the summation
replay of ``top_focused`` 80 minutes, with one or two other replays and the flow runs
beside them (load average about 20 on 8 cores).

``rkb_summation`` differs from the RTL only on ``cascade_error_event_o`` and
``cascade_error_firing_o``. In ``top_focused``, where the chip keeps the single role,
both are X on every compared edge, and every other output equals the RTL on every
edge. The deskew stage (``rkb_sum_deskew``) loads the two registers on every edge,
from the tag of the due own sum when a partner sum is due and otherwise from the head of
the partner queue (``partner_q``). Neither the registers nor the queue have a reset,
and the queue is written only in the primary role, so in the single role the two
outputs stay X in the netlist. In Verilator they keep the random value they start
with. The event sequencer uses them only together with ``cascade_error_o``, which is
reset and stayed low, but the netlist does not leave reset with these two outputs
known. The log names only the first 200 flops at X, which are of the partner queue,
its arrival stamps (``arrival_q``) and the two error registers. The count of 3,202
equals the flops of these (1,638, 108 and 16) and of the 15 lines of both output
banks of ``rkb_sum_renorm`` (``bank_q``, 1,440) that the test never writes, but the
other names were not listed. ``out_o`` of the banks is masked by the reset written
flags, and ``sum_o`` was never X.

In ``top_cascade.point`` the primary's two error outputs are X on 15,666 edges, from
reset release on and all before edge 100,000, and equal to the RTL on every other
edge. Every other output equals the RTL on every edge. This replay and the one of
the delay slice were compiled before the script logged where an output stops to
differ, so their logs give only the first 20 differences and the counts. The 1,440
flops still at X at the end are as many as the unused lines of ``bank_q``, and the
first 200 named are of it. The secondary was stopped after 21 minutes at about edge
72,500 of 163,556, read from its position in the recording. Its log gives the first 20
differences only, ``cascade_error_event_o`` and ``cascade_error_firing_o`` at X on
edges 22 to 31, as in the single role, whose partner queue is not written either.

The routed ``rkb_summation`` is the ``6_final.v`` of the finished ``make pnr`` at
b24a672, whose RTL and testbenches are those of d0878ec, and its ports were recorded at
b24a672. Its replays used the behavioural flops. Every output but
``cascade_error_event_o`` and ``cascade_error_firing_o`` equals the RTL on every
compared edge of the three replays. In ``top_focused`` and in the primary of
``top_cascade.point`` the counts are those of the synthesized netlist. In
``top_focused`` and in the secondary the two error outputs are X on every compared edge.
In the primary they are X from reset release to edge 15,160, then on 31 of every 40
edges up to edge 15,840, and equal to the RTL from edge 15,841 to the end. This fits the
deskew stage, which loads the tag of the due own sum on a partner deadline and the head
of the partner queue otherwise, because the entry at the read pointer stays unwritten
until the pointers have gone once round the 18 entries of the queue.
``xflops.<instance>.txt`` names every flop at X at the end. In ``top_focused`` and in
the secondary they are those of the partner queue (1,638), its arrival stamps (108), the
two error registers (16) and the lines of ``bank_q`` that the test never writes (1,440),
and in the primary only the 1,440 of ``bank_q``.

The replay of ``top_focused`` took 56 minutes (51 minutes of processor time), and those
of the primary and the secondary 43 and 46 minutes, one after the other. ``vvp`` held at
most 0.21 GB, and the largest process of each ``make gls`` run 0.56 GB. They ran beside
a layout, synthesis runs and simulation builds, at a load average of 9 to 23 where it
was read.

Before these replays, each behavioural flop cell was given its own ``always`` block on
``CLK`` in place of an instance of one shared flop module behind a clock wire. The
``replay.vvp`` of ``make gls`` for the routed summation in ``top_focused``, run with
``vvp`` on the first 15,012 edges of the recording, took 283 s of processor time with
the shared module and 188 s with the new cells, and the log and the flops at X at the
end were the same.

``rkb_delay_slice`` differs only on ``element_o``, ``element_x_o`` and ``element_z_o``,
which are X on 4,392 edges from reset release on, all before edge 100,000, and equal
to the RTL on every other edge. They become known when the geometry beats of channels
0 and 64 load them. ``delay_o`` is never X. The three element registers (``elem_q``,
``elem_x_q``, ``elem_z_q``) have no reset, and in Verilator they start at random
values. The 1,050 flops still at X at the end were not
all named. The first 200 are entries of the path sum ring (``ring_q``, 1,120 flops),
of which the test uses only the store cycles it reaches.

``rkb_afe_ingress`` is the first replay with a second clock. It was stopped at about
core edge 8,300 of 249,593 (9,182 of the 274,553 recorded edges of both clocks) after
23 minutes, because it ran at about 350 core edges a minute (138,462 cells). Up to
there the only output that differed was ``frame_o``, which was X from reset release
to edge 73, before the first frame reached it (``frame_valid_o`` first high at edge
67), and equal to the RTL from edge 74 on.

Not replayed at d0878ec:

* ``rkb_compound_buf``, ``rkb_out_dma``, ``rkb_event_seq``, ``rkb_regfile``,
  ``rkb_iq_demod`` and ``rkb_lane_array`` (with its ``rkb_bf_lane``), because their
  ``make synth`` runs at d0878ec had not finished. The ports of the first two in
  ``top_focused`` were recorded from the RTL's port list (see the unit table).
* ``rkb_tx_seq`` and ``rkb_chan_buffer``. Their ``make synth`` runs at d0878ec wrote
  the netlist but ended in a failed timing report without a ``summary.txt``, so
  ``make gls`` has no revision for them and stops.
* The composed netlists of ``rkb_delay_gen`` and ``rkb_apod_gen`` (see Composed
  designs).
* ``rkb_iq_demod`` and ``rkb_lane_array`` whole. At the speeds above, a composed
  netlist of about 900,000 or 1,900,000 cells would take days, so their lanes are to be
  replayed against the block netlist with ``INSTANCES``, as in the unit table.

Results
-------

All synthesis figures are from ``make synth DESIGN_NAME=<module>`` and all layout
figures from ``make pnr DESIGN_NAME=<module>``, with ``RTL_REV`` set to the revision
in the table. Slack is in picoseconds at 425 MHz (2352 ps). At synthesis, setup is at
WC after the rebuffering described above and hold at BC before any hold repair. A
unit's inputs carry a quarter of the period as external delay, so a path from a unit
input is held to 1,714 ps of logic. Run time is wall-clock time on the shared machine
described under Not run, and memory is the largest resident size of any one process of
the run (``/usr/bin/time -v``).

====================  ======  =========  ==========  ============  ===========  =========  ===========  ========
Unit                  Target  Cells      Area (um2)  Setup WNS WC  Hold WNS BC  Run time   Peak memory  Revision
====================  ======  =========  ==========  ============  ===========  =========  ===========  ========
``rkb_regfile``       synth   7,311      919.9       698.1         7.0          2 min      0.3 GB       838b853
``rkb_afe_ingress``   synth   138,462    18,898.1    439.1         -14.7        28 min     1.0 GB       838b853
``rkb_iq_demod``      synth   902,952    123,326.6   -2,852.1      0.0          15 min     0.5 GB       838b853
``rkb_demod_lane``    synth   55,030     7,492.9     195.3         0.0          in parent  in parent    838b853
``rkb_iq_demod``      synth   893,936    123,249.4   302.6         0.0          15 min     0.5 GB       12bff4e
``rkb_demod_lane``    synth   54,477     7,488.7     302.6         0.0          in parent  in parent    12bff4e
``rkb_event_seq``     synth   6,452      14,451.8    526.0         -12.3        1 min      0.3 GB       838b853
``rkb_delay_gen``     synth   2,161,071  297,422.5   -216,526.6    -40.0        64 min     1.7 GB       838b853
``rkb_delay_slice``   synth   28,201     3,832.2     374.3         0.0          in parent  in parent    838b853
``rkb_delay_gen``     synth   2,155,866  297,704.1   -467.4        -40.0        58 min     2.3 GB       c48885c
``rkb_delay_slice``   synth   28,201     3,832.2     374.3         0.0          in parent  in parent    c48885c
``rkb_lane_array``    synth   1,928,831  240,802.1   720.4         0.0          12 min     0.4 GB       838b853
``rkb_bf_lane``       synth   30,119     3,759.7     720.4         2.1          in parent  in parent    838b853
``rkb_summation``     synth   44,383     6,463.8     634.0         0.0          6 min      0.5 GB       838b853
``rkb_compound_buf``  synth   13,180     69,495.0    890.2         -8.0         3 min      0.4 GB       838b853
``rkb_out_dma``       synth   111,692    18,457.8    172.9         0.0          13 min     0.8 GB       7f78467
``rkb_apod_gen``      synth   2,105,837  271,329.0   100.2         0.0          22+13 min  1.3 GB       ebf530e
``rkb_apod_slice``    synth   30,603     3,920.6     205.6         2.1          in parent  in parent    ebf530e
``rkb_chan_buffer``   synth   94,626     104,231.3   1,407.5       -12.0        17 min     0.9 GB       ebf530e
``rkb_tx_seq``        synth   125,068    16,566.0    444.3         -40.0        19 min     0.9 GB       ebf530e
``rkb_iq_demod``      synth   893,936    123,249.4   302.6         0.0          13 min     0.5 GB       ebf530e
``rkb_demod_lane``    synth   54,477     7,488.7     302.6         0.0          in parent  in parent    ebf530e
``rkb_iq_demod``      synth   895,857    123,431.9   302.6         0.0          20 min     not taken    54ceef7
``rkb_demod_lane``    synth   54,477     7,488.7     302.6         0.0          in parent  in parent    54ceef7
``rkb_regfile``       pnr     9,514      1,079.4     529.7         14.0         80 min     4.8 GB       707b76f
``rkb_regfile``       pnr     9,514                  526.2         9.5          87 min     3.0 GB       838b853
``rkb_bf_lane``       pnr     31,362                 563.6         46.7         143 min    6.9 GB       838b853
``rkb_event_seq``     pnr     11,270     14,827.2    41.0          5.0          80 min     14.5 GB      5b96c6b
``rkb_afe_ingress``   synth   138,462    18,898.1    439.1         -14.7        83 min     1.0 GB       d0878ec
``rkb_delay_gen``     synth   2,139,492  296,688.8   -279.6        -40.0        60 min     2.2 GB       d0878ec
``rkb_delay_slice``   synth   28,201     3,832.2     374.3         0.0          in parent  in parent    d0878ec
``rkb_apod_gen``      synth   2,119,333  275,388.0   205.6         0.0          23 min     1.4 GB       d0878ec
``rkb_apod_slice``    synth   30,603     3,920.6     205.6         2.1          in parent  in parent    d0878ec
``rkb_summation``     pnr     46,913     6,846.5     227.5         4.6          171 min    17.3 GB      b24a672
====================  ======  =========  ==========  ============  ===========  =========  ===========  ========

For a composed design (``rkb_iq_demod``, ``rkb_delay_gen``, ``rkb_apod_gen``,
``rkb_lane_array``, ``rkb_top``) the cells and area include every instance of its
block, and the slack is the worse of its own logic and its block. The block's row
follows, and its run time and memory are part of the parent's run. Hold at synthesis is
taken before hold repair and is not a pass criterion.

``rkb_afe_ingress`` with its 16 time-multiplexed gain multipliers is 138,462 cells
(yosys count) against 200,220 cells for the version with 64 multipliers (2bb0d0e). Its
crossing paths are held by their maximum delay with 1,430.5 ps of slack from
``afe_clk`` to ``core_clk`` and 2,183.3 ps the other way.

At 838b853 the own logic of ``rkb_iq_demod`` failed setup by 2,852.1 ps on 305
endpoints. Every one is a select or coefficient input of a lane, or the select
counter itself. At that revision the own logic was timed in OpenSTA as abc buffered it,
before the rebuffering described under Composed designs was added to it. A
single inverter drove the select inputs of all 16 lanes (41 fF each in the lane
model), and the coefficient registers drove the tap multipliers of every lane. From
12bff4e each lane takes the next select and the coefficients a cycle early and
registers them. At 12bff4e the demodulator meets setup with 302.6 ps in its lane and
367.0 ps in its own logic. The unit test ``iq_demod`` passes at 12bff4e and its
mutants (m20, m26) are still killed.

The ``rkb_regfile`` layout at 707b76f is finished. Every net is routed with no
violation left by the detailed router (1,922 after the first pass, 228, 149, then 4 and
0), and the routed design meets setup and recovery at WC (recovery 1,023.4 ps) and hold
and removal at BC (removal 22.2 ps), with parasitics from OpenRCX. Its worst setup path
runs from ``paddr_i[5]`` to ``pslverr_o``, 10 cells deep. The register file's RTL is the
same at 707b76f and at 838b853. The rows of ``rkb_regfile`` at 838b853 and of
``rkb_bf_lane`` are not finished layouts.
Their cells are the placed instances and their slack is from global routing with
estimated parasitics, after clock tree synthesis and hold repair, because neither
design finished detailed routing (see Not run).

The ``rkb_event_seq`` layout at 5b96c6b is finished, on the second attempt, with
``NUM_CORES=8`` and no other layout beside it. Simulation builds and one synthesis run
shared the machine (load average up to 19), and at least 6.8 GB stayed free. Detailed routing left 1,696, 163, 74 and then 0
violations. The routed design meets setup at WC with 41.0 ps (worst path from
``cfg_i[563]`` to ``count_o[0]``, 30 cells deep) and recovery with 430.1 ps, and hold
at BC with 5.0 ps and removal with 222.1 ps. Its four macros are counted in the area.
The detailed router held the largest process, 14.5 GB. The RTL of ``rkb_event_seq``
and of the files it reads is the same at 5b96c6b and at every later revision in the
tables, except that ``rkb_pkg`` gained the quadrant fold function, which the unit does
not call.

The ``rkb_summation`` layout at b24a672 is finished, on the second attempt, the first with
the port delays counted from the clock tree. Its RTL is that of d0878ec. The hold
repair after clock tree synthesis found 41 failing endpoints and inserted 38 buffers,
and detailed routing ended with 0 violations after 1 hour 48 minutes. The routed
design meets setup at WC with 227.5 ps (worst path from ``u_deskew.line_o[0]`` to
``u_renorm.high_i_q[27]``, 32 cells deep) and recovery with 1,290.3 ps, and hold at BC
with 4.6 ps (``tag_i[9]`` to ``tree_tag_q[25]``) and removal with 13.7 ps. It ran with
``NUM_CORES=8`` beside a CI run, synthesis runs and gate-level replays, at a load
average of 12 to 30, and the detailed router held the largest process, 17.3 GB.

``rkb_iq_demod`` at 54ceef7 takes its mixer cosine and sine from the 4096-step
quarter-wave table. Its own logic (24,225 cells) meets setup by 367.1 ps, and the new
table registers have about 1,140 ps of slack.

``rkb_out_dma`` was synthesized at 7f78467, where the AXI writer holds 32 bursts
outstanding (64 held) instead of 8, so its row is at a later revision than the units
synthesized at 838b853. Its worst path runs from a beam slot input to the drop counter,
36 cells deep.

At 838b853 ``rkb_delay_gen`` failed setup by 216.5 ns on 1,016 endpoints of its own
logic (356,207 cells). Almost every failing endpoint was a slice input, driven by a
single gate for all 64 slices, and the own logic was timed as abc buffered it. From
fff9ad7 every slice input comes from one of eight register copies, each feeding eight
slices, and from b506485 the own logic is rebuffered before timing. At c48885c no slice
input is among the failing endpoints. The own logic (351,002 cells, 29,282 buffers
after rebuffering) fails setup by 467.4 ps on 52 endpoints, with a total of
-9,956.4 ps, and by 25,296.5 ps as synthesized. The slice meets setup with 374.3 ps,
as at 838b853. The failing endpoints fall into four groups.

=========  ===========  ============================  ======================================  =====
Endpoints  Worst slack  Start of the worst path       End of the worst path                   Depth
=========  ===========  ============================  ======================================  =====
19         -467.4       ``group_ctl_q[619]``          ``word_ctl_q[9]``                       10
23         -282.7       ``u_prep.u_steps.step_o[4]``  ``u_prep.u_div.num_q[69]``              56
9          -40.5        not printed in full           ``u_prep.u_products.u_dot.a1_q[46]``
1          -0.4         not printed in full           ``u_prep.u_convert.u_mult.part_q[29]``
=========  ===========  ============================  ======================================  =====

``group_ctl_q[619]`` is bit 0 of the read cycle copy of slices 56 to 63. A read cycle
copy is loaded exactly like the word cycle counter (``word_cycle_q``), and only the
copies carry the keep attribute, so synthesis merged the counter into this copy. The
netlist has no ``word_cycle_q``. The one flop drives ``read_cycle_i[0]`` of eight
slices, at 428.6 fF each in the slice model, as well as the live compare and lane tag
of the word control and the increment of the other seven copies. After rebuffering
one ``INVx13`` drives that net and takes 1,766 ps. The other endpoints of the group are
stage 0 of ``word_ctl_q`` and bit 0 of the other seven read cycle copies (-236.4 ps).
A copy that drives only its eight slices is not among the 1,000 worst endpoints.

The divider paths end in bits 48 to 71 of the first register of the preparation's
signed divider (``rkb_delay_sdiv``). In one cycle the step state selects the numerator
from the line registers, the numerator is formed by a 72-bit add (for example the
area shifted left plus half the cross product), and the divider negates it when the
denominator is negative. The worst of these paths is 56 cells deep, 22 of them buffers
of the rebuffered step decode. The operand register ``a1_q`` of the preparation's
multiply-add (``rkb_delay_dot2``) is loaded from the operand select of
``rkb_delay_products``, and ``part_q`` is the first partial product register of the
conversion multiplier, whose operand is selected by the word index in the same cycle.
The preparation logic is the same at 838b853 and c48885c.

From 1674674 the word cycle counter is kept apart from its copies and the operands of
the divider, the multiply-add and the conversion are registered, and from d916e94 the
step and line selects of the preparation are registered one-hot copies. At d0878ec the
own logic (334,628 cells, 26,991 buffers after rebuffering) fails setup by 279.6 ps on
15 endpoints, with a total of -1,213.1 ps, and the slice meets with 374.3 ps. Two groups
fail. Bits 78 to 87 of the result register of the preparation's multiply-add
(``rkb_delay_dot2``) fail by up to 279.6 ps, on a path 56 cells deep from the product
register of its second multiplier, because the negation of that product ran in series
with the three-operand add. Bit 0 of each of the eight read cycle copies fails by
51.5 ps. ASAP7 has no flop with an enable, so each copy held its value through a
multiplexer from its own output, and that output drives the eight slices of the copy
through one ``INVx13`` (1,792 ps). From fbe663b the second operand is negated before
its multiplier, and from 61b1f3a the counter and its copies load the counter's next
value in every cycle. Synthesized on its own with the parameters of
``rkb_delay_products``, ``rkb_delay_dot2`` meets setup by 673.3 ps before the change
and by 438.0 ps after it, its worst result bit at 717.3 ps. The block on its own does
not show the failure seen inside the generator, and the generator has not been
synthesized with either change.

``rkb_apod_gen`` at d0878ec is its first finished run with the register copies. Its own
logic (160,741 cells) meets setup by 336.4 ps, on a path 33 cells deep from
``event_i[455]`` to a register of the preparation, and the slice by 205.6 ps.

``rkb_apod_gen`` is the first composed design whose own logic was rebuffered before
timing. It was run in two steps on the same netlists. The synthesis of the slice and of
the own logic, with the earlier OpenSTA timing, took 22 minutes (1.0 GB), and the
OpenROAD timing of the own logic 13 minutes (1.3 GB). The own logic (147,245 cells)
meets setup by 100.2 ps. Its worst path runs from the register ``params_q[104]``
through one inverter (``INVx13``, 577 ps) into ``cut_squared_i[0]`` of all 64 slices,
where the slice model asks for 1,495.3 ps of setup. The slice's own run finds
1,508.4 ps from that input to the capturing flop, setup included, on its worst path
(36 cells to ``rhs_low_q[31]``), so the model and the block agree to 13 ps. Timed in
OpenSTA as abc buffered it, the same own logic failed setup by 17,437.3 ps on 2,143
endpoints, the worst being one ``INVx1`` that drives ``geo_i[97]`` of all 64 slices
(19.5 ns).

``rkb_iq_demod`` was run again at ebf530e with the rebuffering of its own logic. Its own
logic (22,304 cells) meets setup by 367.0 ps before and after the rebuffering, the
figure it had at 12bff4e as abc buffered it. The worst path is a sine register
(``sin_q[0]``) that drives the 16 lanes without a buffer, and the lane model asks for
1,300.9 ps of setup at that input.

``rkb_chan_buffer`` was synthesized flat. It holds 256 ``fakeram7_256x32`` macros,
which the cell count leaves out. As synthesized its worst setup slack is -7,966.3 ps,
and after rebuffering its worst path runs from a delay input to a macro address pin,
7 cells deep. The negative hold slack is a delay input that reaches a macro address
pin through one gate and one buffer, against the 50 ps hold time of the macro.

``rkb_tx_seq`` was synthesized flat, with its one ``fakeram7_128x64`` macro. Its worst
setup path runs from a configuration input (``cfg_i``) to a register of the scaler
(``u_scale``), 30 cells deep. Its hold figure is a geometry input (``geo_i``) wired
straight to a write data pin of the position RAM.

Not run
-------

Every run was made on a machine of 8 cores and 24 GB shared with simulation builds and
the ``rkb_bf_lane`` layout, with at most two other flow runs at a time and
``NUM_CORES=2`` each (3 for the ``rkb_bf_lane`` layout). The runs at ebf530e were
made one at a time with ``NUM_CORES=2``, beside the ``rkb_regfile`` layout and other
synthesis runs, at a load average of 31 to 49. The runs at c48885c were made one at a
time with ``NUM_CORES=2``, beside the ``rkb_event_seq`` layout, simulation builds and a
gate-level simulation, at a load average of 4 to 17.

* ``rkb_tx_seq`` was stopped at 838b853 after 12 minutes in abc mapping, so that the
  demodulator fix could be synthesized. It was synthesized at ebf530e, as were
  ``rkb_apod_gen`` and ``rkb_chan_buffer``, and ``rkb_out_dma`` only at 7f78467, so
  none of the four has a figure at 838b853.
* ``rkb_top`` has not been put together at any revision, because it needs the netlists
  of every unit at one revision and no revision has all twelve. The full top has
  therefore not been timed. The synthesis of the twelve units at d0878ec was run two at
  a time beside the ``rkb_summation`` layout, a CI run and simulation builds, at a load
  average of 12 to 30 and with as little as 0.5 GB of the 24 GB free. The delay and
  apodization generators and the AFE ingress finished. The transmit sequencer and the
  channel buffer were stopped during their timing, after 80 and 35 minutes, to leave
  memory and cores to the layout and the CI run, and the other seven units were not
  started.
* Of the top-level tests only ``top_focused`` without variants was run on the
  demodulator fix (12bff4e), and it passes. The other top-level tests and variants
  have not been run on it.
* ``make pnr DESIGN_NAME=rkb_regfile`` at 838b853 was stopped after 87 minutes in
  detailed routing. The layout at 707b76f was run to its end with ``NUM_CORES=8``
  beside simulation builds at a load average of 15 to 45.
* The ``rkb_bf_lane`` layout finished the first detailed routing pass with 4,120
  violations and was stopped after 143 minutes in the second pass, at 4,162 violations
  and 30 % of the pass, holding 6.9 GB, so that the machine was free for the CI run.
* The first attempt at ``make pnr DESIGN_NAME=rkb_event_seq``, at 2a375e1 (a 242 um
  square die for the macros at 25 % utilization), was ended by the kernel's
  out-of-memory handler at 14.1 GB in the second pass of detailed routing, while a CI
  run built testbenches beside it on the same 24 GB machine. The second attempt, at
  5b96c6b with the same settings, was run with simulation builds but no other layout
  beside it and finished (see Results).
* The first attempt at ``make pnr DESIGN_NAME=rkb_summation``, at d0878ec, stopped in
  the timing repair after clock tree synthesis (``RSZ-0060``, the limit on inserted
  buffers) after 15 minutes (1.0 GB). With every port delay counted from the ideal edge,
  4,350 endpoints failed hold, all of them paths from an input port, worst -343.1 ps at
  WC (removal from ``rst_ni``), against a clock insertion delay of 209 to 376 ps at
  WC. The repair had inserted 9,803 hold buffers and left -290.4 ps. The second
  attempt counts the port delays from the clock tree (see Constraints), and the same
  placement then has 41 endpoints failing hold by at most 18.8 ps. The second
  attempt finished (see Results).
* The first attempt at ``make pnr DESIGN_NAME=rkb_compound_buf``, at a6a4fa5, stopped
  after 20 minutes (1.9 GB) in the detailed placement after clock tree synthesis
  (``DPL-0036``). The macro placer had packed the 20 ``fakeram7_2048x39`` macros
  (20.3 by 166.6 um) into three rows whose channels were only the two 2 um halos wide, so
  no channel held a free row. Clock tree synthesis treats the macros, not their halos, as
  obstructions and put one buffer of the register tree (``clkbuf_2_2_1_clk_i_regs``)
  into such a channel, more than the legalizer's reach (500 sites across, 100 rows up or
  down) from any free row.
* The second attempt, at bdb3de4 with the RTL of a6a4fa5, places the macros with
  ``syn/macro_rows.tcl`` (``MACRO_PLACEMENT_TCL``, for ``rkb_compound_buf`` only): two rows
  of ten along the bottom and the top of the 529 um core, each macro with a channel of
  cell rows about 30 um wide at its pins, on its left edge, and the cells between the
  rows. Clock tree synthesis and its detailed placement passed. The hold repair after
  clock tree synthesis inserted 2,503 buffers on 744 endpoints, and the repair after
  global routing 362 more, both ending with no hold violation. Setup failed after both
  repairs: after global routing by 34.6 ps on 4 endpoints, the worst from
  ``sum_i[384]`` to ``result_q[384]``, an input port on the die edge reaching a flop in
  the band between the macro rows. The first pass of detailed routing took 52 minutes
  and left 2,400 violations, with the router at 20.7 GB of the 24 GB. The run was
  stopped 7 minutes into the second pass (2,215 violations at 10 %), because at about 50
  minutes a pass it could not have finished before the end of the working session, and
  the machine was needed for the CI run and the synthesis of all units. There is no routed figure. Its best figure is the setup slack
  after global routing, -34.6 ps, and after two attempts it is a known issue.
* ``make pnr`` of ``rkb_demod_lane`` and ``rkb_delay_slice`` was not started for lack of
  time, and the second attempt at ``rkb_bf_lane`` has not been run.
* ``make gls`` has been run on the routed ``rkb_regfile`` and ``rkb_summation`` only
  (see Gate-level simulation). The routed netlist of ``rkb_bf_lane`` does not exist yet. A replay of ``top_modes`` on the routed
  ``rkb_event_seq`` had compared 200,000 of its 318,390 edges with no mismatch when it
  was lost with the machine it ran on, together with the layout's work folder.
* ``rkb_delay_gen`` has not been synthesized with the changes of fbe663b and 61b1f3a,
  so it has no synthesis that meets setup. Its best figure is -279.6 ps at d0878ec.
* The synthesis of all twelve units at bedee59, which holds every RTL change named
  above, was started beside the second ``rkb_compound_buf`` layout at the lowest
  priority and later beside a CI run, and did not finish within the working session.
  Only the two slices finished: ``rkb_delay_slice`` with 28,268 cells, 3,833.9 um2 and
  351.1 ps of setup slack (worst path from ``store_dtx_i[1]`` to ``ring_q[10][33]``, 30
  cells deep), and ``rkb_apod_slice`` with 30,603 cells, 3,920.6 um2 and 205.6 ps. The
  delay slice had 374.3 ps at d0878ec, and the cause of the difference was not traced.
  The own logic of
  both generators, the AFE ingress and the transmit sequencer were still in synthesis or
  timing when the runs ended, and the other units were not started.
* ``make synth DESIGN_NAME=rkb_apod_gen`` at c48885c, the first run of the
  apodization generator with its register copies, was ended during the timing of the
  own logic. The run at d0878ec finished (see Results).
