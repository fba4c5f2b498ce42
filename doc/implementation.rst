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

RAM macros: the TCM banks are the only users of the RAM wrappers, through ``ib_ram_sp``. ftl
instances 32 ``fakeram7_2048x39`` (128 KiB ITCM and DTCM with SECDED), channel 16
``fakeram_256x64`` (8 KiB each); these are the ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` of
each configuration. The branch predictor tables, the register file and the queues are flops (each
at most 4,096 bits, the flow's limit for a memory that is not a macro). No unit instances the
clock-gate wrapper ``ib_clock_gate``, so no ICG cell is in the design.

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
``SYNTH_HIERARCHICAL``         0 (flow default)                 flat: optimization across units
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

Measured by make synth (ftl)
----------------------------

All figures in this section are from one run of ``make synth`` on ftl; rerun it after an RTL
change. Yosys took 12 minutes (one thread, peak memory 0.5 GB).

Size
~~~~

===========================  ==============================================================
cells                        126,923: 126,891 standard cells and 32 ``fakeram7_2048x39``
flip-flops                   14,705: 4,062 with asynchronous reset (``DFFASRHQNx1``), 10,643
                             without (``DFFHQx4``); no latch, no ICG cell
area (liberty, Yosys)        123,455 um2: 16,131 um2 standard cells, 107,323 um2 macros
area (LEF, OpenROAD)         standard cells 16,131 um2, macros 108,383 um2
===========================  ==============================================================

Slack
~~~~~

======  ======  ===========  =========  ================
corner  check   worst (ps)   TNS (ps)   failing endpoints
======  ======  ===========  =========  ================
WC      setup   +72.7        0          0
WC      hold    +67.2        0          0
BC      setup   +886.6       0          0
BC      hold    +27.9        0          0
======  ======  ===========  =========  ================

Worst setup slack at WC per path group: ``in2x`` (from an input port) +72.7 ps, ``core_clk``
(register or macro to register or macro) +199.7 ps, ``x2out`` (to an output port) +1309.0 ps.
The shortest core clock period over all paths is 2280.3 ps (438.5 MHz). No path misses 2353 ps
at this stage; the margins are before wire delay and clock skew (see Timing method).

Ten worst setup paths at WC
~~~~~~~~~~~~~~~~~~~~~~~~~~~

All ten start at the input ``fetch_enable_i`` (input delay 705.9 ps); depth counts the cells on
the path, buffers included.

======  =================================================  ======  ===========
slack   endpoint                                           depth   arrival
======  =================================================  ======  ===========
+72.7   ``u_core.u_fetch.reserved_q[3]``                   35      2246.1
+104.5  ``u_core.u_fetch.reserved_q[2]``                   34      2214.3
+128.1  ``u_core.u_fetch.reserved_q[1]``                   33      2190.7
+181.4  ``u_core.u_fetch.reserved_q[0]``                   31      2137.5
+188.3  ``u_core.u_fetch.f1_pc_q[28]``                     31      2156.4
+188.3  ``u_core.u_fetch.f1_pc_q[9]``                      31      2156.4
+189.3  ``u_core.u_fetch.f1_pc_q[24]``                     31      2155.1
+189.3  ``u_core.u_fetch.f1_pc_q[26]``                     31      2155.1
+189.3  ``u_core.u_fetch.f1_pc_q[21]``                     31      2155.1
+189.3  ``u_core.u_fetch.f1_pc_q[25]``                     31      2155.1
======  =================================================  ======  ===========

The path (``ib_fetch``, F1): ``fetch_enable_i`` starts the first fetch (``boot_now``), which
selects ``boot_addr_i`` as ``cur_pc`` in the next-PC select; ``cur_pc`` drives the BTB, gshare
and return-stack lookup in ``ib_bpu`` (``lk_pc_i``), whose fetch segment (``lk_seg``: predicted
end of the block) gives the segment length added to the realignment-buffer reservation
(``reserved_d``), or the predicted next PC (``lk_next_pc``) loaded into ``f1_pc_q``. Six of the
35 cells are a buffer chain on the select of ``cur_pc`` (about 60 loads). Started from a
register (``started_q``) the same logic has 663 ps of slack into ``reserved_q`` and 779 ps into
``f1_pc_q``; from the input port it carries the external 30 % of the cycle.

Ten worst register-to-register paths at WC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All ten start at ``u_core.u_me.wb_o[513]`` (the WB stage register, functional-unit field of slot
1) and end in the CSR read-data register ``u_core.u_csr.csr_rdata_o`` (``rdata_q`` of
``ib_csr``):

======  ====================  ======  ===========
slack   endpoint bit          depth   arrival
======  ====================  ======  ===========
+199.7  ``csr_rdata_o[30]``   33      2134.3
+212.2  ``csr_rdata_o[31]``   33      2131.4
+217.8  ``csr_rdata_o[29]``   33      2116.1
+252.7  ``csr_rdata_o[28]``   32      2081.3
+281.0  ``csr_rdata_o[27]``   32      2052.6
+309.2  ``csr_rdata_o[26]``   31      2024.7
+337.5  ``csr_rdata_o[25]``   31      1996.0
+372.4  ``csr_rdata_o[24]``   30      1961.2
+423.3  ``csr_rdata_o[23]``   29      1910.3
+430.2  ``csr_rdata_o[22]``   29      1903.4
======  ====================  ======  ===========

The path: the commit decision in WB (``ib_commit``: which slots retire) gives the instructions
retired this cycle (``instret``) to ``ib_counters``, whose read value is the counter plus that
increment (``rd_cnt_next``, a 64-bit add whose carry sets the slope over the bits), then the
read multiplexer of ``ib_csr`` (``cnt_rdata``, ``rdata``) in ME and ``rdata_q``. The comment in
``ib_counters`` already marks the increment as late.

Near-critical paths by cause
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 300 worst endpoints at WC of each of the groups ``in2x`` and ``core_clk``, by start and end:

============================================================  =========  ================
cause (start to end)                                          endpoints  worst slack (ps)
============================================================  =========  ================
``in2x``: ``fetch_enable_i`` through the F1 next-PC select    300        +72.7
and the BPU lookup into ``reserved_q``, ``f1_pc_q``, the
return stack (``u_ras.ent_q``), the segment FIFO
(``fifo_q``), the global history (``ghist_q``) and the ITCM
macro inputs
WB commit decision to the counter read value in               18         +199.7
``u_csr.csr_rdata_o``
ME and WB results forwarded into EX (``u_me.wb_o``,           92         +446.9
``u_ex.me_o``, ``u_lsu.u_wb``): ALU result into
``u_me.me_o``, multiplier stage 1 (``u_mul.me_*_q``)
branch-training valid (``u_bpu.tr_valid_q``) to the           38         +462.0
hardware event counters (``u_counters.hpm_q``)
WB commit decision to ``u_counters.minstret_q``               6          +509.6
ME address (``u_lsu.me_addr_q``) through the DTCM bank        112        +584.4
select and arbitration to the macro write data (``wd_in``)
ME address through the DTCM arbitration into the AXI slave    5          +607.0
write path (``beat_addr_o``, ``b_out_q``)
WB to the EX redirect and predictor update                    6          +627.3
(``u_ex.ex_redirect_o``, ``u_ex.bp_update_o``)
fetch start (``u_fetch.started_q``) to ``reserved_q``         1          +663.4
WB commit decision (``u_me.wb_o``, functional-unit field)     22         +679.3
through the ITCM arbitration to the macro write data
============================================================  =========  ================

Hold
~~~~

The worst hold slack at BC is +27.9 ps: ``u_itcm.g_bank[1].u_bank.rmw_row_q[11]`` through two
cells to ``ce_in`` of an ITCM macro (macro hold time 50 ps, ideal clocks). The reset
synchronizer ``u_rst_sync_core`` has +30.8 ps. No hold check fails at either corner; hold
repair and clock skew come with the clock tree (``make pnr``).

What was run and what was not
-----------------------------

Run: ``make synth`` on ftl, to the end, with the results above; the constraint check of
``syn/timing.tcl`` passed (every port has a delay, every register a clock, no unconstrained
endpoint) and was seen to fail on a copy of the constraints with one input and one output delay
removed.

Not run: ``make pnr`` (the channel layout), so there is no placed, clock-tree or routed timing,
no DRC result and no gate-level simulation of a netlist; no synthesis of the channel
configuration; no timing of the asynchronous reset pins (recovery and removal). Timing at
425 MHz is not signed off.
