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

Two make targets run the flow. Both need the flow installation (``FLOW_HOME``) and
take minutes to hours, so they are not part of CI.

======================================  ==============================================  ======================
Target                                  Runs                                            Work folder
======================================  ==============================================  ======================
``make synth [DESIGN_NAME=<module>]``   Synthesis (yosys with the slang frontend),      ``build/syn/<module>``
                                        then static timing of the netlist
``make pnr [DESIGN_NAME=<module>]``     The flow to the routed and filled design        ``build/pnr/<module>``
                                        (``finish``), then static timing with
                                        parasitics extracted by OpenRCX
======================================  ==============================================  ======================

``DESIGN_NAME`` defaults to ``rkb_top`` for ``synth`` and to ``rkb_bf_lane`` for
``pnr``. The full top is put together from the unit netlists. Each of the twelve units
below ``rkb_top`` is synthesized on its own (a unit without a result of the same
revision in ``build/syn/<unit>`` is synthesized first), the top's own logic (the reset
synchronizers and the wiring) is synthesized with the units as black boxes in
``build/syn/rkb_top/glue``, and the flow reads all thirteen netlists as the synthesized
top (``SYNTH_NETLIST_FILES``). The top is then timed as one flat netlist, so the paths
between units are timed as they are on the chip. With ``RTL_REV=<revision>`` the sources are taken from a clean export of that
revision (``build/<syn|pnr>/source-<hash>``) instead of the working tree, so that a
figure can be tied to a commit. Both targets call ``scripts/syn_flow.sh``, which runs
the flow and then ``syn/report.tcl`` in OpenROAD. The script prints the figures and
writes two files into the work folder:

=================  =====================================================================
File               Contents
=================  =====================================================================
``summary.txt``    One figure per line (table below), the yosys area and the revision
``paths.txt``      The 20 worst setup paths to distinct endpoints at WC in full, every
                   setup endpoint up to 1,000 with its slack, and the worst hold path
                   at BC
=================  =====================================================================

===================================  ==============================================================
Key                                  Meaning
===================================  ==============================================================
``cells``, ``macros``                Standard cells and macros of the synthesized netlist
``area_um2``                         Cell and macro area in square micrometres, from the LEF sizes
``buffers``                          Buffer cells in the timed netlist (see Timing at synthesis)
``setup_wns_synthesized_wc_ps``      Worst setup slack of the netlist as synthesized (synth only)
``setup_wns_wc_ps``                  Worst setup slack at WC
``setup_tns_wc_ps``                  Sum of the negative slacks of the failing endpoints at WC
``setup_failing_endpoints``          Endpoints with negative setup slack at WC
``setup_start``, ``setup_end``       Start and end pins of the worst setup path
``setup_depth``                      Cells on the worst setup path after the launch point,
                                     buffers included
``hold_wns_bc_ps``                   Worst hold slack at BC, with its start and end
===================================  ==============================================================

The script fails when the flow fails, when OpenROAD writes no summary, when a key
or the yosys chip area is missing, or when the worst setup slack at WC is negative.
``pnr`` also fails on negative hold slack at BC. Synthesis hold slack is not checked
because hold is repaired after clock tree synthesis.

Configuration
-------------

==============================  =================================================================
Setting                         Value and reason
==============================  =================================================================
``SYNTH_HDL_FRONTEND``          ``slang``, the frontend that reads the SystemVerilog of the RTL.
``SYNTH_ARGS``                  ``-noabc``. The generic synthesis skips its own abc pass and the
                                flow maps with abc once, against the clock period.
``SYNTH_HIERARCHICAL``          0 for a unit, so that abc sees whole nets across submodules. 1 for
                                ``rkb_lane_array``, ``rkb_iq_demod``, ``rkb_delay_gen`` and
                                ``rkb_apod_gen``, whose submodules above 1,000 gates are kept
                                and mapped one at a time. The slang frontend makes one module
                                per instance, so each lane instance is still mapped on its own.
                                Flat synthesis of ``rkb_delay_gen`` did not finish within 8 GB,
                                and flat synthesis of ``rkb_iq_demod`` took over two hours.
``ADDER_MAP_FILE``              Empty. Adders are mapped by abc rather than by the platform's
                                full-adder cells.
``SYNTH_MEMORY_MAX_BITS``       16,384. The lane's constant trigonometric tables (1,024 entries)
                                are inferred as ROMs of that size and map to logic. Every RAM
                                goes through the macro wrappers.
``CORNER``, ``CORNERS``         WC for optimization, WC and BC for analysis.
``ADDITIONAL_LEFS``, ``_LIBS``  Every ``fakeram7`` size and ``fakeregfile_64x64``, so that any
                                unit links with the same list.
``MACRO_PLACE_HALO``            2 um around each macro.
``CORE_UTILIZATION``            40 %, with a placement density of 0.55. Both can be overridden
                                on the command line.
``GDS_ALLOW_EMPTY``             ``fake.*``. The fake macros have no layout.
==============================  =================================================================

The sources are every ``.sv`` file named in ``rtl/rkb.f`` and in the unit file lists,
with ``SYNTHESIS`` defined. Under ``SYNTHESIS`` the RAM wrappers select their macros.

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

The timing exceptions are:

* ``core_clk`` and ``afe_clk`` are asynchronous clock groups. The AFE domain holds only
  the write side of the ingress FIFO, and every crossing goes through
  ``rkb_async_fifo`` or ``rkb_sync``.
* No path from ``rst_ni`` or ``afe_rst_ni`` is timed. Both resets are asserted
  asynchronously and released through ``rkb_reset_sync``.
* At synthesis, recovery and removal checks are switched off (``syn/report.tcl``). The
  reset tree is built at placement, and the routed design is checked with them on.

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

Results
-------

All figures are from ``make synth DESIGN_NAME=<module>`` with ``RTL_REV`` set to the
revision in the table. Slack is in picoseconds at 425 MHz (2352 ps), setup at WC after
the rebuffering described above and hold at BC before any hold repair. A unit's inputs
carry a quarter of the period as external delay, so a path from a unit input is held
to 1,714 ps of logic. The RTL of b9710b9 is that of this revision of the repository.

=====================  ==========  ==========  ============  ===========  ==========  ========
Module                 Revision    Cells       Area (um2)    Setup WNS    Hold WNS    Setup
=====================  ==========  ==========  ============  ===========  ==========  ========
``rkb_regfile``        2bb0d0e     7,420       934           654.1        7.6         met
``rkb_event_seq``      2bb0d0e     6,312       14,436        482.8        -12.3       met
``rkb_event_seq``      b9710b9     6,494       14,457        510.1        -12.3       met
``rkb_tx_seq``         2bb0d0e     154,581     19,492        139.7        -40.0       met
``rkb_tx_seq``         b9710b9     125,068     16,566        444.3        -40.0       met
``rkb_out_dma``        2bb0d0e     97,489      16,519        -53.3        -5.4        failed
``rkb_out_dma``        3d609ff     97,981      16,585        175.8        -3.7        met
``rkb_out_dma``        b9710b9     99,357      16,825        95.0         -5.6        met
``rkb_chan_buffer``    2bb0d0e     94,626      104,231       1,407.5      -12.0       met
``rkb_bf_lane``        2bb0d0e     27,384      3,484         724.1        2.1         met
``rkb_summation``      2bb0d0e     44,383      6,464         634.0        0.0         met
``rkb_compound_buf``   2bb0d0e     13,180      69,495        890.2        -8.0        met
=====================  ==========  ==========  ============  ===========  ==========  ========

``rkb_out_dma`` failed at 2bb0d0e on 7 endpoints, every one a bit of the pending drop
count. The path ran from the slot input through the kill decision, the count of the
killed lines and the three-input add of the pending count (41 cells). The lines found
dropped are now registered before they are added (3d609ff), which takes the add off the
path. At b9710b9, where the AXI writer holds 16 bursts, the same path is the worst
and meets with 95.0 ps.

``rkb_afe_ingress`` at 2bb0d0e synthesized to 200,220 cells and 26,474 um2 (yosys area),
against 280,973 cells at bcbb0d1, from the shared gain multipliers. Its netlist as
synthesized, timed without the rebuffering, meets setup with 555.3 ps. The same figure
for ``rkb_tx_seq`` at 2bb0d0e is 110.5 ps, against 139.7 ps after rebuffering.

In the transmit sequencer at b9710b9 each channel's firing decision is taken as its
position is read, with one element lookup instead of one per channel, the firing time
conversion runs over four registered steps, and the firing end is registered. The unit
shrank from 154,581 to 125,068 cells and its slack grew from 139.7 to 444.3 ps.

Not run
-------

Every run below was made on a machine of 8 cores and 24 GB shared with simulation
builds, with up to six flow runs at a time and ``NUM_CORES=2`` each.

* ``rkb_iq_demod`` (2bb0d0e, hierarchical) was stopped after about 2 hours 15 minutes,
  with 8 of its 16 lanes mapped by abc one at a time (about four minutes each on the
  idle machine). The rebuffering of its earlier flat netlist (877,594 cells) had not
  finished either.
* ``rkb_delay_gen`` and ``rkb_apod_gen`` (2bb0d0e, hierarchical) were stopped after 83
  minutes, still in the generic optimization before mapping, holding 7.9 GB and 6.3 GB.
  Memory had run out once with them running.
* ``rkb_lane_array`` (2bb0d0e, hierarchical) was stopped after 52 minutes in the generic
  optimization, so that the other units could finish. The slang frontend keeps each of
  its 64 lanes as its own module, so abc would have mapped the lane 64 times.
* ``rkb_afe_ingress`` (2bb0d0e) finished synthesis in about 90 minutes, and its
  rebuffering before timing was stopped after about 45 minutes. The same step took about
  an hour for ``rkb_tx_seq`` at 2bb0d0e (154,581 cells) on the loaded machine, where the
  whole run of its 125,068 cells at b9710b9 took 19 minutes on a quieter one.
* ``rkb_top`` was not put together, because it needs the netlists of every unit at one
  revision, and the demodulator, the two generators and the lane array have none.
  The top's own logic, synthesized alone with the units as black boxes, is 126 cells.
* ``make pnr`` has not been run on any unit, so there are no routed, DRC or post-route
  timing figures, and no gate-level simulation from X has been run.
* The AFE clock writes the ingress FIFO memory that the core clock reads. The two
  clocks are declared asynchronous, so that data path is not timed. It would normally
  carry a data-path-only maximum delay of one core period.
