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

``make synth-hier``
  The same with the unit hierarchy kept (``SYNTH_HIERARCHICAL=1``, flow variant ``hier``,
  reports under ``.../ib_top_<cfg>/hier/``): paths between the kept units are not optimized
  across them, as a unit-by-unit layout sees them.

``IB_CFG=channel``
  Selects the channel configuration for ``make synth`` and ``make synth-hier`` (for example
  ``make synth-hier IB_CFG=channel``); ftl is the default.

``make pnr``
  Configuration channel, unit by unit: channel has about 220,000 cells (``make synth-hier``
  of the source before the shell split, read from the flow's ``synth_stat.txt``), past the
  40,000 that one layout may have, so each unit of ``IB_PNR_UNITS`` (``syn/synth.mk``) is the
  flow's top alone (``IB_UNIT``: ``DESIGN_NAME``, and the constraints of ``syn/ib_unit.sdc``).
  Per unit: the whole flow (``finish``: floorplan, macro placement, placement, clock tree,
  global and detailed routing, fill, final report), ``syn/timing.tcl`` on the routed design
  (stage ``6_final``), and ``syn/pnr_report.py``, which writes one summary line from the flow's
  metrics (``5_1_grt.json``, ``5_2_route.json``, ``6_report.json``) and the timing report. The
  script fails on a missing file, metric or summary line; the target fails on any router DRC
  violation, unrouted net or negative setup (WC) or hold (BC) slack. ``make pnr-<unit>`` runs
  one unit.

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

Timing changes after the last measured runs
-------------------------------------------

The source was changed against the failing paths of the ftl run below; ``make synth-hier`` on
ftl was started on it (with every change but the split of ``ib_core``) and stopped unfinished
(Yosys' per-module mapping had reached 20 of about 130 modules after an hour on the loaded
machine), and ``make synth`` (flat) on the same source had not finished either (see *What was
run and what was not*). So the changes are not measured yet; what each is for:

* D-cache eviction into the interrupt decision (2585 endpoints, -276.1 ps): the LSU registers
  the eviction pulse before the reservation checks (``ib_lsu_resv``), and the D-cache
  sequencer's no-interrupt flag counts an SC's start whether or not it passes the check
  (:doc:`lsu`, *D-cache evictions*). No path from the D-cache lookup reaches the SC request,
  the no-interrupt flag or commit.
* Fetch restart into the ITCM arbitration and the return stack (242 endpoints, -214.3 ps): the
  room check of the request is made a cycle ahead on the next-cycle state and registered, so
  the request valid is a few gates from registers (``fetch_enable_i``, the redirect valids,
  ``room_q``); the check is formed per grant outcome and the grant selects it. The return
  stack applies the push or pop of a grant in the next cycle from a pending register
  (:doc:`fetch`). The write-data multiplexer and encoder of the ITCM are the TCM's side.
* PMP into the ME stall and the D-cache lookup enable (39 endpoints, -19.9 ps): a device
  access, AMO, SC or cache-block operation that PMP or a trigger stops completes from a
  registered flag in its second ME cycle, so the PMP permission is not in front of the ME
  stall (:doc:`lsu`). The D-cache read of EX stays tied to the EX advance.
* Debug halted flag into fetch's ``reserved_q`` (2 endpoints, -3.4 ps): the path ran through the
  request valid and the grant; the request valid no longer waits for the room check.
* EX to ME boundary (layout, -476.7 ps after global routing of ``ib_ex_stage``): the ME
  register and the multiplier's WB register are in ``ib_ex_stage`` (:doc:`pipeline`), so its
  outputs towards ME are registers.
* ``ib_core``'s WB side (``ib_commit``, ``ib_csr``, ``ib_dbg_abs``) is the new ``ib_core_wb``
  (wiring only; not in the synthesized source).

Measured by make synth-hier (ftl, unit hierarchy kept), before the timing changes
---------------------------------------------------------------------------------

One run of ``make synth-hier`` on ftl with the redirect structure of the pipeline chapter
(*Redirect distribution*): the raw registered valids of commit, EX, decode and repair, one
flop copy per destination, decoded in parallel in fetch; the next-pc selection and the ITCM
region bit from registers through one priority multiplexer; the I-cache and the ITCM
arbitration each flushed by the OR of their own copies; and the D-cache lookup's hit actions
(pseudo-LRU, scrub, ECC event and invalidation) independent of the PMP result. Report:
``build/syn/reports/asap7/ib_top_ftl/hier/ib_timing_1_synth.rpt``. Yosys took 62 minutes on a
loaded machine (24 minutes of CPU).

======  ======  ===========  ============  ================
corner  check   worst (ps)   TNS (ps)      failing endpoints
======  ======  ===========  ============  ================
WC      setup   -276.1       -252,893.6    2868
WC      hold    +67.2        0             0
BC      setup   +1013.3      0             0
BC      hold    +30.8        0             0
======  ======  ===========  ============  ================

Size: 305,601 standard cells (38,260 um2) and 92 macros (147,709 um2). Worst setup slack at WC
per path group: ``core_clk`` -276.1 ps (shortest core clock period 2629.1 ps, 380.4 MHz),
``in2x`` +911.9 ps, ``x2out`` +1309.0 ps. The 425 MHz target is missed with the hierarchy kept.
The duplicated redirect flops are kept as separate cells in the netlist (six copies of the
commit redirect in ``ib_commit``).

The ten worst paths all start at the D-cache arrays' registered read index
(``u_dcache.u_arrays.rd_index_q``) and end in the CSR file:

=========  ==================================================================
slack      endpoint
=========  ==================================================================
-276.1     ``u_core.u_csr.u_counters.minstret_q[61]``
-261.9     ``u_core.u_csr.u_counters.minstret_q[55]``
-251.5     ``u_core.u_csr.u_counters.minstret_q[63]``
-247.3     ``u_core.u_csr.u_counters.minstret_q[51]``
-239.2     ``u_core.u_csr.u_counters.minstret_q[59]``
-224.5     ``u_core.u_csr.u_counters.minstret_q[53]``
-222.1     ``u_core.u_csr.u_counters.minstret_q[60]``
-220.3     ``u_core.u_csr.csr_rdata_o[8]``
-218.9     ``u_core.u_csr.csr_rdata_o[10]``
-218.7     ``u_core.u_csr.u_counters.minstret_q[57]``
=========  ==================================================================

The chain of these paths: the pseudo-LRU read state -> victim way -> the lookup's eviction
address (``dc_evict_addr``, combinational from L1) -> the LSU's reservation compare
(``resv_sc_ok``) -> the D-cache sequencer's request (``dcs_valid``) -> its no-interrupt flag
(``dq_noint``, ``lsu_me_noint``) -> the interrupt decision of ``ib_commit`` -> ``instret`` and
the CSR write -> the counters. The failing endpoints by start point:

* 2585 from ``u_dcache.u_arrays.rd_index_q`` (worst -276.1 ps): the chain above, into the
  counters, the CSR file, the PMP registers and the interrupt state.
* 242 from fetch's copy of the commit redirect (``commit_redirect_dst_o[0]``, worst -214.3
  ps): fetch's restart -> the request valid -> the ITCM bank arbitration -> the write-data
  multiplexer of the ITCM macros (116 endpoints), and the return-stack restore (entries and
  pointer, -188.8 ps).
* 39 from the PMP entry registers (worst -19.9 ps, was -126.3 ps): the data PMP permission in
  ME -> the ME stall -> the EX advance -> the D-cache read request of EX -> the lookup enable
  (``l0_tag_rd``).
* 2 from the debug unit's halted flag into fetch's ``reserved_q`` (-3.4 ps, -0.3 ps).

The chain of the previous run (commit redirect qualifying the EX redirect, the decode flush
and the decode redirect in series, into the I-cache RAM addresses, -586.4 ps, 2587 endpoints)
is gone: no path from a redirect into the I-cache arrays fails. The worst path of the second
group runs from the redirect copy through fetch's restart into the realignment buffer's
extraction (stopped in a flush cycle), the queue's next-cycle room, the request's room check,
the request valid, the ITCM bank arbitration and its write-data multiplexer into the ECC
encoder in front of the macros. After this run the room check was changed to count the
extraction without the flush (the restart passes the check by itself; outside a restart the
decisions are the same), which takes the restart off the start of that path; not synthesized
since. What the other paths call for: the eviction address registered before the reservation
compare (or the no-interrupt flag from the sequencer's registered state), the ITCM
arbitration's write-data multiplexer and ECC encoder not behind the fetch request's grant, the
D-cache read request of EX made whether or not EX advances (as the TCM read is). Not done.

Earlier runs of this target: -586.4 ps (TNS -361,672.6 ps, 2626 failing endpoints) on the
source before the redirect rework, -504.7 ps and -872.5 ps on older sources.

Measured by make synth (ftl, flat)
----------------------------------

One run of ``make synth`` on ftl with the source before the redirect rework (the source of
the earlier -586.4 ps ``make synth-hier`` run); not run again on the current source.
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

Measured by make synth-hier IB_CFG=channel
------------------------------------------

One run of ``make synth-hier IB_CFG=channel`` on the source before the timing changes of the
ftl sections above (registered eviction, registered room check, pending return-stack
operation, ME register in the EX stage, split of ``ib_core``): the source of the -276.1 ps ftl
run with the room-check change that run's section describes (the extraction counted without
the flush). Report: ``build/syn/reports/asap7/ib_top_channel/hier/ib_timing_1_synth.rpt``.
Yosys took about 70 minutes on the loaded machine.

======  ======  ===========  ============  ================
corner  check   worst (ps)   TNS (ps)      failing endpoints
======  ======  ===========  ============  ================
WC      setup   -316.6       -106,525.5    976
WC      hold    +67.2        0             0
BC      setup   +996.7       0             0
BC      hold    +30.8        0             0
======  ======  ===========  ============  ================

Size: 284,404 standard cells (36,966 um2) and 41 macros (16,152 um2). Worst setup slack at WC per
path group: ``core_clk`` -316.6 ps (shortest period 2669.6 ps, 374.6 MHz), ``in2x`` +1109.8 ps,
``x2out`` +1317.9 ps. Every failing endpoint starts at the D-cache arrays' read index
(``u_dcache.u_arrays.rd_index_q``): the eviction chain of the ftl run (pseudo-LRU and tag read
-> victim -> ``dc_evict_addr`` -> the LSU's reservation compare -> the sequencer's request and
no-interrupt flag -> the interrupt decision of ``ib_commit``; the lookup's output reaches the LSU
at 971 ps, the commit decision at 1611 ps) into the counters (512 ``hpm_q``, 64 ``minstret_q``,
64 ``mcycle_q``), the EX register (60, through the flush of the interrupt) and the CSR read
register (32). No fetch path fails in channel (the room check without the flush, its ITCM is
one bank pair of 64 x 28 macros); the ten worst paths:

=========  ==================================================================
slack      endpoint
=========  ==================================================================
-316.6     ``u_core.u_csr.u_counters.minstret_q[62]``
-280.6     ``u_core.u_csr.csr_rdata_o[5]``
-276.5     ``u_core.u_csr.csr_rdata_o[22]``
-276.4     ``u_core.u_csr.csr_rdata_o[15]``
-274.0     ``u_core.u_csr.u_counters.minstret_q[60]``
-264.3     ``u_core.u_csr.csr_rdata_o[19]``
-259.1     ``u_core.u_csr.u_counters.minstret_q[61]``
-256.4     ``u_core.u_csr.csr_rdata_o[9]``
-250.7     ``u_core.u_csr.csr_rdata_o[8]``
-249.9     ``u_core.u_csr.u_counters.minstret_q[63]``
=========  ==================================================================

Cells per unit (channel, this run; standard cells of the unit and everything below it, from the
design hierarchy of ``synth_stat.txt``; the flow keeps a module as a unit only above its size
threshold, so ``ib_dcache`` and ``ib_fault`` appear as their parts):

==================================  =========  ====================================================
unit                                cells      parts
==================================  =========  ====================================================
``ib_core``                         117,371    ``ib_fetch`` 36,690, ``ib_ex_stage`` 23,344,
                                               ``ib_idu`` 20,291, ``ib_csr`` 11,077, ``ib_lsu``
                                               7,174, trigger compares 6,996, ``ib_me_stage``
                                               4,770, ``ib_commit`` 4,667, glue 2,362
``ib_icache``                       47,331     tag arrays as flops 29,804 (two ways, two
                                               copies), line-fill buffer 9,694
D-cache (``ib_dcache``'s parts)     36,034     arrays 17,671, controller and lookup 5,963, AXI
                                               data master 4,500, MSHR 4,233, write-back buffer
                                               1,989, maintenance engine 1,678; its own glue is
                                               in ``ib_complex``
``ib_trace``                        23,868
fault collector (parts)             22,640     log 20,190, registers 2,450
``ib_tcm_ctrl`` DTCM / ITCM         7,663 /
                                    7,643
``ib_axi_slave``                    5,044
``ib_axi_imaster``                  3,443
``ib_tcm_regs``                     2,684
``ib_irq_ctrl``                     1,700
``ib_mtimer``                       1,237
``ib_fault_wdt`` (shell)            1,167
``ib_dbg_abs_regs``                 955
``ib_dev_bridge``                   844
``ib_complex`` glue                 3,956      with the D-cache's and fault collector's tops
==================================  =========  ====================================================

What was run and what was not
-----------------------------

Run to the end: ``make synth-hier IB_CFG=channel`` on the source before the timing changes
(its section above; the constraint check of ``syn/timing.tcl`` passed). Earlier: ``make
synth-hier`` on ftl on the source before the timing changes and before the room-check change
(-276.1 ps), ``make synth`` on ftl on the source before the redirect rework (+9.3 ps).

Started and not finished: ``make synth-hier`` on ftl on the source with the timing changes
(stopped in Yosys' mapping, see *Timing changes after the last measured runs*): there is no
hierarchical ftl figure of that source. ``make synth`` on ftl on the same source: started at the
same time, still in ABC's mapping of the flat netlist (over an hour on the loaded machine) when
this chapter was written; no figure.

Not run: ``make synth-hier`` and ``make synth`` with ``IB_CFG=channel`` on the source with the
timing changes, and anything on the source after the split of ``ib_core`` (``ib_core_wb``,
wiring only); no timing of the asynchronous reset pins (recovery and removal) before
placement. The paths of the CSR writes that no longer refetch (a term from WB registers into the
commit redirect's refetch decision, one from the IS and EX registers into issue) are in the
synthesized source of the channel run and in none of its failing endpoints; they are not
measured in ftl. Timing at 425 MHz is not signed off.

Layout of channel, unit by unit
-------------------------------

Units. The modules below ``ib_complex`` and ``ib_top`` with their ``make synth-hier`` cell
counts (channel, source before the shell split): ``ib_core`` 108,720 (split at its stage
boundaries: ``ib_fetch`` 31,000, ``ib_ex_stage`` 22,972, ``ib_idu`` 19,575, ``ib_csr`` 10,952,
``ib_lsu`` 7,102, ``ib_dbg_trig`` 6,228, ``ib_commit`` 4,448, ``ib_me_stage`` 4,293, and the
2,150 cells of ``ib_core`` itself), ``ib_dcache`` 37,287, ``ib_icache`` 28,315, ``ib_fault``
13,275, the ITCM and DTCM controllers 8,212 and 6,970 (one module, laid out once with its
default DTCM parameters), ``ib_axi_slave`` 5,110, ``ib_axi_imaster`` 3,072, ``ib_tcm_regs``
2,641, ``ib_irq_ctrl`` 1,794, ``ib_mtimer`` 1,263, ``ib_dbg_regs`` 944, ``ib_dev_bridge`` 810.
Not laid out alone: the glue of ``ib_core``, ``ib_complex`` and ``ib_top``.

Port budget (``syn/ib_unit.sdc``, one rule for every unit): every data input arrives 30 % of
its clock's period after the edge and every data output is due 30 % of the period before the
next edge; a path from an input straight to an output gets the 40 % between. The reason: units
meet register to register or through a short selection, and the sending side's clock-to-output
and wire take at most 30 % of the cycle.

Results (``make pnr-<unit>``, each on the source of its run; a run takes 30 to 40 minutes for
2,000 cells on the shared machine):

====================  ======  =========  ======  ==========  =========  ========  ===  =======
unit                  cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
====================  ======  =========  ======  ==========  =========  ========  ===  =======
ib_irq_ctrl           2,075   235.8      44.5    +399.9      +28.4      0         0    PASS (source before the shell split)
ib_mtimer             1,761   201.4      46.0    +479.5      +51.3      0         0    PASS
ib_dev_bridge         1,364   155.6      51.5    +520.5      +35.0      0         0    PASS
ib_tcm_regs           3,263   368.2      44.6    +363.5      +41.0      0         0    PASS
ib_fault_wdt          1,533   203.4      45.4    +1302.6     +30.4      0         0    PASS
====================  ======  =========  ======  ==========  =========  ========  ===  =======

Slacks in ps. Failing or not run, with the reason:

* ``ib_ex_stage`` (22,972 cells before placement, 25,131 placed): detailed routing ended with
  0 violations (its route log); the run was stopped before the final report, so its routed
  timing is not measured. After global routing the flow's metrics give -476.7 ps worst setup
  slack, on ``me_o`` (the EX results and addresses, combinational from the ALUs and the address
  adder, registered in ``ib_me_stage``), and +51.9 ps hold: the EX to ME boundary is past the
  30 % budget and needs its register on the EX side.
* ``ib_axi_imaster`` and ``ib_dcache`` do not elaborate as the flow's top: their AXI channel
  type parameters default to ``logic`` (``ib_complex`` sets them), so the unit alone has no
  channel fields. Needs meaningful defaults of those type parameters.
* ``ib_dbg_apb``: the first run's constraint check failed (its APB ports and ``pclk_i`` do not
  carry the ``dbg_`` prefix, so they were unclocked); ``syn/ib_unit.sdc`` now knows those names;
  not run again.
* ``ib_local_regs``: stopped at pin placement (715 pins on a die of 71 um perimeter at 40 %
  utilization, PPL-0024): a unit with many ports and little logic needs a larger die than the
  utilization rule gives; not run again.
* Not run (time): ``ib_dbg_regs``, ``ib_axi_slave``, ``ib_tcm_ctrl``, ``ib_fault``,
  ``ib_me_stage``, ``ib_commit``, ``ib_dbg_trig``, ``ib_lsu``, ``ib_csr``, ``ib_idu``,
  ``ib_fetch``, ``ib_icache``, and ``ib_irq_ctrl`` again on the source after the shell split; the
  new units of this source (``rtl/trace``, ``rtl/lockstep``) are not in the list.
* The channel netlist tests (Icarus from X, a program on the synthesized netlist) are not built.
