Implementation
==============

This chapter describes how ``ib_top`` is synthesized and timed (``make synth``, configuration
ftl) and how it is placed and routed (``make pnr``, configuration channel), and gives the figures
that ``make synth`` measured. Both targets run the stock OpenROAD-flow-scripts flow (the
directory named by ``FLOW_HOME``) with the asap7 platform; the project adds only its settings,
its constraints and one timing-report script.

Files
-----

=====================  ==========================================================================
file                   content
=====================  ==========================================================================
``syn/config.mk``      flow settings (design configuration read by the flow through
                       ``DESIGN_CONFIG``); ``IB_CFG`` selects ftl or channel
``syn/ib_top.sdc``     clocks, clock groups, port delays, input driving cell
``syn/timing.tcl``     OpenROAD timing report at both corners, run by the flow's ``run`` target
``syn/synth.mk``       the make targets ``synth`` and ``pnr`` (included by the ``Makefile``)
=====================  ==========================================================================

All flow outputs (results, logs, reports, objects) go to ``build/syn``, the flow's
``WORK_HOME``; nothing the flow writes lands in the repository. The timing report is
``build/syn/reports/asap7/ib_top_<cfg>/base/ib_timing_<stage>.rpt``, the Yosys statistics
``.../synth_stat.txt``.

Targets
-------

``make synth``
  Configuration ftl. The flow's ``synth`` step (Yosys, slang frontend, flat), then
  ``syn/timing.tcl`` on the synthesized netlist (stage ``1_synth``). It fails when a step fails
  or when the constraint check finds an input or output without delay, an unclocked register or
  an unconstrained endpoint. It does not fail on negative slack: it measures.

``make pnr``
  Configuration channel. The whole flow (``finish``: floorplan, placement, clock tree, global and
  detailed routing, fill, final report), then ``syn/timing.tcl`` on the routed design (stage
  ``6_final``, with the extracted parasitics and propagated clocks). It fails on any router DRC
  violation (a non-empty ``5_route_drc.rpt``) and on any negative setup or hold slack at either
  corner.

Both use half of the machine's cores (``NUM_CORES``) and ``TMPDIR=/tmp`` (Yosys' ABC needs a
short temporary path).

Sources
-------

The file list is ``rtl/top.f``, expanded in ``syn/config.mk`` (nested ``-f`` lists followed,
``//`` comments and ``+incdir+`` lines dropped; the include directory ``rtl/pkg`` is passed as
``VERILOG_INCLUDE_DIRS``). The behavioral RAM models of ``rtl/common/tech`` are left out: the
macros come from their liberty views, which the flow's slang frontend turns into black boxes.
With a model left in the list the frontend passes the model's local parameters (``Words``,
``Bits``) as parameters of the black box, and elaboration stops with "does not have a parameter
named 'Bits'". The configuration is selected by the define ``IB_CFG_CHANNEL`` (channel) or none
(ftl); ``SYNTHESIS`` is defined by the flow.

RAM macros (``make elab`` prints them per configuration; ``syn/config.mk`` lists them as
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``): ftl 32 ``fakeram7_2048x39`` (ITCM and DTCM), 8
``fakeram7_256x32`` (I-cache tags) and 52 ``fakeram_256x64`` (I-cache and D-cache data, D-cache
tags); channel 20 ``fakeram7_64x28`` and 20 ``fakeram_256x64``. Arrays of at most 4,096 bits
(branch predictor tables, the register file, queues, the channel cache tags) are flops. The
core clock gate of WFI is the ASAP7 ``ICGx1_ASAP7_75t_R`` cell, through ``ib_clock_gate``.

Settings
--------

=============================  ===============================  ==================================
variable                       value                            reason
=============================  ===============================  ==================================
``PLATFORM``                   ``asap7``                        the target library
``SYNTH_HDL_FRONTEND``         ``slang``                        SystemVerilog frontend
``SYNTH_ARGS``                 ``-noabc``                       the flow maps with ABC against
                                                                the liberty files after ``synth``;
                                                                the generic ABC pass inside
                                                                ``synth`` is skipped
``ADDER_MAP_FILE``             empty                            adders keep the flow's
                                                                Kogge-Stone carry mapping instead
                                                                of chains of full-adder cells
``SYNTH_HIERARCHICAL``         0 (``make synth``);              flat: optimization across units;
                               1 (``make synth-hier``)          hierarchy kept: paths between
                                                                units as a unit-by-unit layout
                                                                sees them
``ABC_AREA``                   0 (flow default)                 ABC speed script
``CORNER``                     ``WC``                           synthesis maps against the slow
                                                                corner
``CORNERS``                    ``WC BC``                        timing at both corners
``WC_LIB_FILES``               WC cells and macro libraries
``BC_LIB_FILES``               BC cells and macro libraries
``ADDITIONAL_LEFS/LIBS``       macros of the configuration      see Sources
``MACRO_PLACE_HALO``           ``2 2``                          (pnr)
``CORE_UTILIZATION``           40                               (pnr)
``PLACE_DENSITY``              0.55                             (pnr)
=============================  ===============================  ==================================

Corners of the platform: WC is the SS library at 0.63 V and 100 C, BC the FF library at 0.77 V
and 25 C, RVT cells in both. The fakeram macros have one liberty view (clock to output 218 ps,
setup and hold 50 ps), used at both corners.

Constraints
-----------

``syn/ib_top.sdc``, in picoseconds:

* ``core_clk`` on ``clk_i``, 2353 ps (425 MHz); ``dbg_clk`` on ``dbg_pclk_i``, 10000 ps
  (100 MHz); ``wdt_clk`` on ``wdt_clk_i``, 20000 ps (50 MHz). The three are asynchronous clock
  groups: they cross only through the common-cell synchronizers.
* A delay on every port: 30 % of the period of the port's clock, input and output alike. The
  APB4 debug port and ``dbg_presetn_i`` belong to ``dbg_clk``, ``wdt_rst_ni`` to ``wdt_clk``,
  every other port (the static inputs ``hart_id_i``, ``boot_addr_i`` and ``fetch_enable_i``
  included) to ``core_clk``.
* Every input is driven by a ``BUFx2_ASAP7_75t_R``.
* No false path, multicycle path or clock uncertainty.

Timing method
-------------

At stage ``1_synth`` the netlist is timed as Yosys wrote it: ideal clocks, no wire parasitics
and no buffering beyond what ABC inserted. Asynchronous reset pins are not timed there (recovery
and removal checks off), since the reset nets are buffered only from placement on; every data
pin is timed. The figures are therefore an estimate of the logic alone: placement adds wire
delay and buffering, the clock tree adds skew. The report gives, per corner, the worst slack,
the total negative slack and the number of failing endpoints for setup and hold; the worst setup
slack per path group (``core_clk``: register or macro to register or macro; ``in2x``: from an
input port; ``x2out``: to an output port); the ten worst setup paths of each group at WC and the
ten worst hold paths at BC in full; every failing endpoint.

Measured by make synth-hier (ftl, unit hierarchy kept)
------------------------------------------------------

One run of ``make synth-hier`` on ftl with the whole design of this tree: the caches, the AXI
masters, PMP, the TCM recovery paths, the interrupt controller, the fault collector, the debug
unit with abstract commands and triggers, the double-width fetch after a restart, the LSU's EX
read request to the TCMs independent of the stall of its cycle (chapter "Load-store unit",
*Read request in EX*), the AXI slave port's beat registers (chapter "TCM controller and AXI4
slave port") and the D-cache's registered response valid. Report:
``build/syn/reports/asap7/ib_top_ftl/hier/ib_timing_1_synth.rpt``.

======  ======  ===========  ============  ================
corner  check   worst (ps)   TNS (ps)      failing endpoints
======  ======  ===========  ============  ================
WC      setup   -586.4       -361,672.6    2626
WC      hold    +67.2        0             0
BC      setup   +973.6       0             0
BC      hold    +27.9        0             0
======  ======  ===========  ============  ================

Size: 298,522 standard cells (37,361 um2) and 92 macros (147,709 um2). Worst setup slack at WC
per path group: ``core_clk`` -586.4 ps (shortest core clock period 2939.4 ps, 340.2 MHz),
``in2x`` +895.1 ps, ``x2out`` +1309.0 ps. The 425 MHz target is missed with the hierarchy kept.
No failing path starts at an input port, and none runs from the ME stall network through a TCM
bank arbiter or from the D-cache lookup into the LSU. The failing endpoints by start point:

* 2587 from the registered commit redirect (``u_core.u_commit.commit_redirect_valid_o``). The
  redirect valid qualifies the EX redirect, which qualifies the decode flush and the decode
  redirect, which the fetch unit ORs into its restart (``imem_flush``); the realignment buffer's
  room and the instruction queue then decide the F1 request, and the next-pc selection drives
  the RAM addresses. Endpoints: the I-cache data and tag macros (192, worst -586.4 ps), the
  ITCM banks through the bank arbitration (1116, worst -431.3 ps), fetch and branch predictor
  state (442, -278.6 ps), the LSU (411, -207.3 ps), the AXI slave's read beat register through
  the ITCM grant (worst -77.8 ps). On the worst path the last gate, a single AO221x1 driving the
  24 address pins of the I-cache data macros of way 0, takes 792.3 ps: the unplaced netlist of
  the kept hierarchy has no buffer tree there.
* 39 from the PMP entry registers (``u_core.u_csr.u_pmp.entry_o``) into the D-cache arrays'
  valid and pseudo-LRU read registers (worst -126.3 ps): the EX PMP match of a data access into
  the D-cache lookup enable.

What these call for: the three redirect levels decoded in parallel in fetch (any redirect from
the unqualified valids, the priority only in the PC selection) and the commit redirect valid
duplicated per destination, so that the F1 RAM addresses start from registers through a short
selection; the PMP match of EX kept out of the D-cache lookup enable. Not done.

An earlier run on the same flow (of the source before the double-width fetch, the D-cache's
registered response valid and the debug abstract commands and triggers were merged) measured
-504.7 ps (TNS -1,543,330.5 ps, 7598 failing endpoints, ``in2x`` -217.8 ps), with the D-cache
lookup into the LSU's SC reservation check and the D-cache response valid into the ME stall as
its worst chains; a run before the LSU and AXI slave changes measured -872.5 ps (TNS
-3,577,877 ps). The final run above has the larger worst slack but a quarter of the failing
endpoints and a quarter of the TNS, all but 39 endpoints on the one fetch-restart chain.

Measured by make synth (ftl, flat)
----------------------------------

One run of ``make synth`` on ftl with the same source as the ``make synth-hier`` run above.
Report: ``build/syn/reports/asap7/ib_top_ftl/base/ib_timing_1_synth.rpt``. Yosys took 36
minutes (one thread, ABC on the flat netlist most of it).

======  ======  ===========  =========  ================
corner  check   worst (ps)   TNS (ps)   failing endpoints
======  ======  ===========  =========  ================
WC      setup   +9.3         0          0
WC      hold    +67.2        0          0
BC      setup   +1268.8      0          0
BC      hold    +28.7        0          0
======  ======  ===========  =========  ================

Size: 249,356 standard cells (31,845 um2) and 92 macros (147,709 um2). Worst setup slack at WC
per path group: ``core_clk`` +9.3 ps (shortest core clock period 2343.8 ps, 426.7 MHz),
``in2x`` +859.1 ps, ``x2out`` +1309.0 ps. The worst paths run from the registered commit
redirect (``u_core.u_commit.commit_redirect_valid_o``) through the fetch restart and the F1
next-pc selection to the I-cache data and tag macros' address inputs: the same chain that
fails with the hierarchy kept. 425 MHz is met before placement with 9.3 ps to spare, before
wire delay and clock skew; an earlier run of a source without the double-width fetch and the
debug abstract commands and triggers measured -2.3 ps on the realignment buffer's path to the
same macros.

What was run and what was not
-----------------------------

Run: ``make synth-hier`` and ``make synth`` on ftl, to the end, on the source named above, with
the results above; the constraint check of ``syn/timing.tcl`` passed in both (every port has a
delay, every register a clock, no unconstrained endpoint). Both ran on the RTL of this tree; its
only later change re-wraps four source lines (a comment, a file header, an assertion and one
expression), not the logic.

Not run: ``make pnr`` (the channel layout), so there is no placed, clock-tree or routed timing,
no DRC result and no gate-level simulation of a netlist; no synthesis of the channel
configuration; no timing of the asynchronous reset pins (recovery and removal). Timing at
425 MHz is not signed off.
