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
``syn/ib_unit.sdc``    constraints of one unit laid out alone (``make pnr``): its clocks and the
                       port budget
``syn/timing.tcl``     OpenROAD timing report at both corners, run by the flow's ``run`` target
``syn/pnr_report.py``  summary line of one unit's layout from the flow's metrics and the timing
                       report
``syn/synth.mk``       the make targets ``synth`` and ``pnr`` (included by the ``Makefile``)
``dv/netlist``         netlist tests (``make netlist-xcheck``, ``make netlist-test``)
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

``make netlist-xcheck``, ``make netlist-test``
  Icarus on channel's synthesized netlist (*Netlist tests* below, and :doc:`verification`); not
  in ``make test`` and not in CI.

Both flow targets use half of the machine's cores (``NUM_CORES``) and ``TMPDIR=/tmp`` (Yosys'
ABC needs a short temporary path).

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
``HOLD_SLACK_MARGIN``          5 (ps)                           (pnr) hold repair aims at 5 ps:
                                                                detailed routing after it moved a
                                                                repaired path below 0
=============================  ===============================  ==================================

Corners of the platform: WC is the SS library at 0.63 V and 100 C, BC the FF library at 0.77 V
and 25 C, RVT cells in both. The fakeram macros have one liberty view (clock to output 218 ps,
setup and hold 50 ps), used at both corners.

Constraints
-----------

``syn/ib_top.sdc``, in picoseconds:

* ``core_clk`` on ``clk_i``, 2353 ps (425 MHz); ``dbg_clk`` on ``dbg_pclk_i``, 10000 ps
  (100 MHz); ``wdt_clk`` on ``wdt_clk_i``, 20000 ps (50 MHz).
* A setup (maximum) delay on every port: 30 % of the period of the port's clock, input and
  output alike (the logic outside ``ib_top`` uses 30 %). The APB4 debug port and
  ``dbg_presetn_i`` belong to ``dbg_clk``, ``wdt_rst_ni`` to ``wdt_clk``, every other port (the
  static inputs ``hart_id_i``, ``boot_addr_i`` and ``fetch_enable_i`` included) to
  ``core_clk``.
* Hold on ports: a minimum input delay of 30 ps (the fast-corner clock-to-output of the
  library's smallest flop, ``DFFHQNx1_ASAP7_75t_R``, 32 ps, rounded down) and a minimum output
  delay of 0 on every port, so that port paths are checked for hold at BC; every output drives
  1.5 fF (about two ``BUFx2_ASAP7_75t_R`` inputs, 0.58 fF each, and a short wire).
* Every input is driven by a ``BUFx2_ASAP7_75t_R``.
* Clock-domain crossings: the three clocks are asynchronous and meet only in the common cells
  (the data register of ``ib_cdc_handshake``: the debug request, 47 bits into the core domain,
  its answer, 33 bits back, the watchdog configuration, 65 bits into the watchdog domain, the
  expiry, 3 bits back; the first flop of ``ib_sync``, ``sync_q``, and of ``ib_rst_sync``). Every
  path from one clock to another has a maximum delay of one period of the destination clock,
  data path only, so that crossing data settles before the synchronized request lets the
  destination capture it and a synchronizer keeps its resolution time. OpenSTA has no
  ``-datapath_only``; the constraint is ``set_max_delay -ignore_clock_latency`` (clock trees
  left out) from clock to clock. Hold is not checked between the clocks (``set_false_path
  -hold``). There are no asynchronous clock groups: they would make the crossings false paths
  and override the bound.
* No multicycle path or clock uncertainty; the only false paths are the hold checks between
  clocks.

``syn/ib_unit.sdc`` (one unit laid out alone, *Layout of channel, unit by unit*) has the same
clocks (a unit without a clock port, such as ``ib_dbg_trig``, gets a virtual ``core_clk``), the
same hold delays, load, driving cell and crossing bounds, and the unit port budget below. Its
port delays are taken from the clock at one of the unit's own registers, not from the ideal
clock at the port (clock reference, below). ``syn/ib_top.sdc`` keeps the ideal clock: its ports
face logic outside ``ib_top``, and ``ib_top`` is timed only with ideal clocks (``make synth``,
``make synth-hier``).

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

Measured on the source of the second attempt, and a third set of changes
-------------------------------------------------------------------------

``make synth-hier`` (ftl) and ``make synth-hier IB_CFG=channel`` ran to the end on the source
with the second attempt's changes (described in the next section; the RTL of the core without
the FP unit, the memory attribute regions and the coherent D-side). Reports:
``build/syn/reports/asap7/ib_top_<cfg>/hier/ib_timing_1_synth.rpt``; Yosys took 84 minutes for
ftl and 40 for channel on the loaded machine.

========  ======  ===========  ============  =================  ==============
config    check   worst (ps)   TNS (ps)      failing endpoints  cells
========  ======  ===========  ============  =================  ==============
ftl       setup   -568.4       -113,230.3    1044               363,699
channel   setup   -616.9       -821,489.3    3254               285,467
========  ======  ===========  ============  =================  ==============

Hold met at both corners (+67.2 ps WC, +27.4 / +30.8 ps BC). The failing endpoints by start
and end unit (from the report's list of every failing endpoint): ftl 659 and channel 2,874 from
the debug halted flag (``u_dbg_core.halted_o``) into the D-cache, the LSU, the DTCM and fetch,
and 385 (ftl) and 380 (channel) inside the instruction trace. The worst path in both: the
halted flag through the effective data privilege and the ME-stage PMP permission (ten levels
after a 300 ps buffer tree) into the D-cache's PMP-deny input, the lookup's answer, the LSU's ME
stall, the EX advance, issue's take and the instruction queue into fetch's registered room check
(``room_q``, a register of the second attempt): the chain from the ME stall to ``room_q`` alone
is about 1,650 ps. The trace paths run from the input FIFO's read pointer through the packet
encoder's item walk (a 16-bit periodic-sync compare on the running packet count in each of
its seven items) into the FIFO count and the packet queue (-296.2 ps ftl).

The third set of changes (this source):

* ME-stage PMP check: the per-entry grants (entry fields, effective privilege, access type:
  registered state and the uop only) are formed in EX and registered with the match vector
  (``ib_pmp_grant`` in EX, ``ib_pmp_sel`` in ME; :doc:`lsu`); ME only picks the lowest matching
  entry. Every change of what the grants read refetches (PMP registers, ``mseccfg``,
  ``mstatus.MPP``/``MPRV``, ``mnstatus``, traps, returns, debug entry and exit), so a uop sees
  in EX the values it would see in ME. The fetch and I-cache checks keep the combined
  ``ib_pmp_perm`` (now ``ib_pmp_grant`` and ``ib_pmp_sel`` in one stage).
* Fetch's room check: the instruction queue gives its next-cycle room for each number of
  instructions decode takes in this cycle (0, 1, 2), the check is formed for each, and decode's
  late take selects one at the end (as the grant already did) (:doc:`fetch`).
* Trace encoder: the periodic-sync condition of every item is one of three values known before
  the walk (the count unchanged, counted once, or restarted by a SYNC), selected in the walk
  instead of compared on the running count (:doc:`trace`).

``make synth-hier`` and ``make synth-hier IB_CFG=channel`` on this source with those changes
(before the merge of the FP unit, the attribute regions and the coherent D-side; reports as
above, of the work tree of the changes):

========  ======  ===========  ============  =================  ==============
config    check   worst (ps)   TNS (ps)      failing endpoints  cells
========  ======  ===========  ============  =================  ==============
ftl       setup   -397.6       -1,166.3      32                 364,025
channel   setup   -472.9       -472.9        1                  287,315
========  ======  ===========  ============  =================  ==============

Hold met (+67.2 ps WC, +27.4 / +30.8 ps BC). Channel: every endpoint but one met (the next
worst +1.7 ps). Ftl: the same endpoint (-397.6 ps, from the I-cache's allocation register),
eleven read registers of the D-cache's valid, dirty and pseudo-LRU arrays from the registered
read index (-55.7 to -24.3 ps, inside ``ib_dcache_arrays``) and twenty I-cache RAM address pins
from commit's redirect register (-22.2 ps). The one channel path: the I-cache enable (``u_csr.u_cache.ic_en_q``) through the I-cache's
line-fill buffer and lookup into its response valid (1,457 ps), the realignment buffer's
next-cycle fill and instruction lengths, and the queue into ``room_q``: the room check depends
on this cycle's I-cache response through the realignment buffer. Not fixed in this work (a late
select on the response valid, as for the take, would cut it); not synthesized again after the
merge.

Measured on the merged source (FP integration, attribute regions, coherent D-side and I-side)
---------------------------------------------------------------------------------------------

``make synth-hier`` (ftl) on the merged source (the RTL of this chapter; Yosys 77 minutes on
the loaded machine): worst setup slack -742.8 ps at WC (from inputs; -507.6 ps register to
register), TNS -516,611.6 ps, 3006 failing endpoints, hold met (+67.2 ps WC, +27.4 ps BC);
418,110 cells (54,085 more than without the FP unit and the coherent sides) and 109 macros.
The failing endpoints by start point: 1,778 from the data master's ``bid`` input and 988 from
the uncached path's state (``u_dside.u_l1.u_uc.state_q``): an AXI response runs through the
D-side bridge, the coherent memory port and the uncached path's exclusive and device
completion into the LSU, the EX advance and the D-cache's read enable and array read registers
(the bridge's response merging and the memory port's routing now stand between the AXI
response and the uncached path, in the same cycle); 176 from the LSU; 21 from the debug halted flag into the
I-cache RAM addresses; one from the FP unit's divide/square-root completion
(``u_fpu.u_divsqrt.done_valid_o``) through the FP completion into commit, the EX advance, the
LSU's ITCM request and the ITCM arbitration into fetch's ``room_q`` (-507.6 ps, the worst
register-to-register path). Not fixed in this work; ``make synth-hier IB_CFG=channel`` was not
run on the merged source.

Timing changes on the merged source
-----------------------------------

The source was changed against the two kinds of failing path of the previous section. ``make
synth-hier`` was not run again on it (over an hour on the loaded machine): the effect on the
whole core, and whether 425 MHz is met, is not measured. Each changed unit was synthesized alone
before and after the change (``make synth-unit IB_UNIT=<unit>``, ftl, the unit constraints of
``syn/ib_unit.sdc``: inputs arrive and outputs are due at 30 % of the cycle, so a path from an
input to an output has no budget and fails by its own delay; the paths named below were read
from the same netlists with OpenSTA queries of the worst setup path at WC between the named
ports or registers, which the repository does not keep).

* Coherent D-side response path (:doc:`dcache`, *Memory-side response path*): the data master
  registers B as it registers R (a B reaches its requester one cycle after its handshake); the
  bridge registers the completion of a CleanUnique or Evict at its request, so its response
  channel is a selection among registers; the uncached path answers the read port, the device
  port and an SC's or AMO's write from answer registers, one cycle after the R or B reaches
  it. No AXI input and no response of the coherent interface reaches the LSU's ME stall, the EX
  advance or the D-cache's RAM enables in its cycle. Cost: one cycle on an uncached or device
  read, two on a device write and on an SC's or AMO's write (B), one on freeing a write-back
  line or the uncached path after B and on an Evict; refills are unchanged.
* FP unit (:doc:`fpu`, *Handshakes and acceptance*): the check of eight outstanding operations
  is a register formed in the cycle before from the next state of the datapaths' valid bits and
  the queue count (exact: asserted equal to the count), ``idle_o`` is an OR of the valid bits,
  the completion output the core takes integer results from is the misc datapath's completion
  register (the only datapath with integer destinations), and the commit state of the completing
  operation is formed per datapath beside the completion multiplexer. The divider's completion
  register no longer selects the integer result at WB, the request's acceptance (the EX
  advance) or the response valid through the multiplexer. The unit's cycle behaviour is the
  same (``make test-fpu`` checks the acceptance rule; ``fp_tput`` ends in the same cycle, 6,603,
  on the source before and after).

======================  ===========================================  ===============  ===============
unit                    path or figure                               before           after
======================  ===========================================  ===============  ===============
``ib_dcache_uc``        R or B input to an answer output             -313.8 ps        no such path
                        (``b_valid_i`` to ``ex_err_o``)
``ib_dcache_uc``        answers (``rd_done_o``, ``dev_rsp_*``,       (from inputs)    174.1 ps
                        ``ex_*``) from registers, arrival                             (+531.8)
``ib_dcache_uc``        worst slack, failing endpoints               -313.8 ps, 156   -213.3 ps, 12
``ib_dcoh_axi_bridge``  request or B input to the response           -522.8 ps        no such path
                        (``req_i``, ``b_i`` to ``rsp_*``)            (-418.6 from B)
``ib_dcoh_axi_bridge``  response from registers, arrival             (from inputs)    495.4 ps
                                                                                      (+210.5)
``ib_dcoh_axi_bridge``  worst slack, failing endpoints               -522.8 ps, 20    -263.2 ps, 2
``ib_fpu``              divider completion register to any output    591.9 ps         375.4 ps
``ib_fpu``              arrival from registers: ``req_ready_o``,     693.6, 591.9,    214.2, 523.5,
                        ``rsp_valid_o``, ``nxt_valid_o``, ``cpl_o``  546.3, 507.4 ps  415.4, 132.9 ps
``ib_fpu``              worst slack (``req_i`` to ``req_ready_o``),  -492.5 ps, 16    -475.3 ps, 16
                        failing endpoints
======================  ===========================================  ===============  ===============

What still fails in these unit runs are paths from an input to an output, which the unit budget
leaves no time for and which need a stated budget (``ib_port_budget``) or a register: in
``ib_dcache_uc`` the error events of a response (``err_o``, ``xerr_o``, formed in the
response's cycle for the memory port's event ports) and the exclusive grant ``ex_gnt_o`` from
the lookup's uncached read and write of the same cycle (it goes into the sequencer's state
register, not into the ME stall); in the bridge the request-data ready ``wdat_ready_o`` from
``wdat_valid_i``; in ``ib_fpu`` the acceptance from the request's operation (``req_i.op``, by
design). ``ib_dside`` (the D-side as ``ib_cpu`` instances it, 54,756 cells before and 55,429
after): before, the worst path from an AXI input ran from the B input through the master, the
bridge, the memory port and the uncached path to the sequenced port's answer (``b_i`` to
``dcs_rsp_o``, -853.7 ps; to ``dcs_done_o`` -746.4 ps), and 454 endpoints failed, 316 of them
from ``b_i`` (the unit's worst, -855.5 ps, from the attribute regions to the eviction address);
after, no path leads from an AXI input to an output (the AXI inputs reach registers only, worst
+849.1 ps), so none to the answers of the read, sequenced and device ports; 253 endpoints fail
(worst -832.2 ps, the attribute regions to the eviction pulse), all of the lookup stage or of
the memory-side error events: the attribute regions (``pma_i``, registers of ``ib_mem_attr``
that the unit budget gives 30 % of the cycle) and the RAM outputs into the lookup's answer and
error event (``rd_rsp_o``, ``err_o``), and the master's B register into the memory-side error
events (``axi_err_o``, -127.3 ps against the 30 % output budget).

Timing changes of decode's take and fetch's room check
------------------------------------------------------

Two chains across the front end ran into registers late in the cycle: the EX advance (at 73 %
of the cycle, behind ME's stall) through issue's take decision into fetch, and the I-cache's
response valid (at 62 %) through the realignment buffer's next-cycle fill into fetch's
registered room check (``room_q``). Both are cut by late selects, with the same behaviour in
every cycle: each changed unit was proved equivalent to the source before the change with Yosys
(``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``, ``equiv_status -assert``; each
version read alone with ``read_slang`` and flattened), ``ib_idu`` and ``ib_fetch`` in both
configurations.

* Issue (``ib_issue``, :doc:`decode`): the take is formed for both values of ``ex_ready_i``
  (the offered slots leave IS, or every valid slot stays), and ``ex_ready_i`` selects one at
  the end; the issue events ``perf_dual_issue_o`` and ``perf_issue_stall_o`` take
  ``ex_ready_i`` last. The decode redirect's target is chosen from the JAL bits alone, not
  behind the take (``ib_idu``: it is loaded only when a redirecting JAL is taken, and slot 0
  is then taken).
* Fetch (``ib_fetch``, ``ib_realign``, ``ib_iq``, :doc:`fetch`): the buffer gives its
  next-cycle view for each response case (none, one segment, the two segments of a double
  response), fetch forms the reserved halfwords and taken segments kept and the room check for
  each, and the response valid selects the case before the grant and the take; the queue gives
  the credit's condition for each number of instructions extracted next cycle.

Port budget entries (``syn/ib_unit.sdc``) from the synthesized units: ``ib_idu``'s take
``de_take_o`` due at 83 % and ``ib_fetch``'s ``de_take_i`` at 83 %; ``is_valid_o`` at 52 %
(``ib_ex_stage``'s ``is_valid_i`` at 52 %); the issue events at 82, 50 and 40 % (``ib_csr``'s
``perf_i`` at 82 %: the events go straight into its event register); ``de_redirect_valid_o``
at 40 % (to ``ib_core``'s glue); the registered decode redirect copies ``de_redirect_dst_o`` at
15 % (``ib_fetch``'s ``de_redirect_dst_i`` at 15 %).

``make synth-unit IB_UNIT=<unit> IB_CFG=channel`` before and after (WC, the unit constraints;
paths read with OpenSTA queries on the netlists, as in the previous section; the "before" of
``ib_idu`` is the figure of the known-issues list, on the source before this change; ftl
below the table):

==============  ==============================================  ================  ================
unit            path or figure                                  before            after
==============  ==============================================  ================  ================
``ib_idu``      ``ex_ready_i`` to ``de_take_o``                 243 ps            192 ps
``ib_idu``      ``de_take_o`` arrival (due at 30 %, now 83 %)   1,961 ps          1,909 ps (+43.7)
``ib_idu``      ``is_valid_o`` (due at 30 %, now 52 %)          -450.1 ps         +52.6 ps
``ib_idu``      worst slack, failing endpoints                  -1,254.8 ps       +25.4 ps, 0
``ib_fetch``    ``imem_rsp_valid_i`` to ``room_q``              1,134 ps          357 ps
``ib_fetch``    ``imem_hi_valid_i`` to ``room_q``               956 ps            436 ps
``ib_fetch``    ``imem_rsp_i`` (data) to ``room_q``             1,270 ps          1,305 ps
``ib_fetch``    ``de_take_i`` (at 30 %, now 83 %), worst slack  +1,318.8 ps       +64.7 ps
``ib_fetch``    cells                                           35,514            36,435
``ib_fetch``    worst slack, failing endpoints                  -1,130.5 ps, 493  -1,226.6 ps, 493
==============  ==============================================  ================  ================

``ib_fetch``'s failing endpoints are the same paths before and after, none of them through the
changed logic: the request outputs and ``fe_valid_o``, combinational through the PC select from
the commit and EX redirect valids (the worst, ``commit_redirect_dst_i`` to ``imem_deny_o``, the
PMP check of the selected pc), and the TCM grant inputs (``imem_dbl_gnt_i`` at 99 %, ``imem_gnt_i``
at 97 %) into the request FIFO, the return stack's pending push and ``room_q``. The response
data still reaches ``room_q`` through the length bits of the buffer's next contents (the ITCM's
answer at 42 % plus 1,305 ps meets the cycle, +330.5 ps). ``ib_ex_stage`` with
``is_valid_i`` at 52 % (``make synth-unit IB_UNIT=ib_ex_stage IB_CFG=channel``): worst slack
+47.8 ps as before, +787.0 ps from ``is_valid_i``. In ftl (``make synth-unit IB_UNIT=ib_idu``):
``ib_idu`` meets every budget, +58.2 ps worst, no failing endpoint, 20,478 cells; ``ib_fetch``
(``make synth-unit IB_UNIT=ib_fetch``, 80,227 cells): ``imem_rsp_valid_i`` to ``room_q``
482 ps, ``imem_hi_valid_i`` 462 ps, ``de_take_i`` at 83 % +82.6 ps (into ``room_q``); 512
failing endpoints, worst -1,711.0 ps, of the same two kinds as in channel (the TCM grant
inputs, the F1 request outputs from the redirect valids); ftl was not synthesized before the
change.

Timing changes of the second attempt
------------------------------------

The source was changed against the failing paths of the ftl run below; their first measurement
is the previous section's (the changes removed those paths; the registered room check made the
stall chain into ``room_q``). What each is for:

* D-cache eviction into the interrupt decision (2585 endpoints, -276.1 ps): the LSU registers
  the eviction pulse before the reservation checks (``ib_lsu_resv``), and the sequencers'
  no-interrupt flags come from their registered state only (:doc:`lsu`, *D-cache evictions*
  and *No-interrupt flag*). No path from the D-cache lookup reaches the SC request,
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
  stall (:doc:`lsu`). The D-cache lookup of EX stays tied to the EX advance; its array read
  is made ahead of it (*Layout of channel, unit by unit*, the D-cache's EX request).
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
D-cache read request of EX made whether or not EX advances (as the TCM read is). The first two
were not done; of the third, the D-cache's array read is now made on the request without the
EX advance, its lookup still with it (*Layout of channel, unit by unit*).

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

One unit alone (make synth-unit)
--------------------------------

``make synth-unit IB_UNIT=<module>`` (``IB_CFG`` ftl, the default, or channel) synthesizes one
module as the flow's top with the unit constraints of ``syn/ib_unit.sdc``, then runs
``syn/timing.tcl`` on its netlist (stage ``1_synth``); it measures and does not fail on
negative slack. It serves a unit inside a top that the slang frontend flattens: the lockstep
unit ``ib_lockstep`` of ``ib_top_ls`` (:doc:`lockstep`, synthesis), 12,561 cells and +608.9 ps
worst setup slack at WC in ftl, 11,646 cells and +609.1 ps in channel (no failing endpoint).

Layout of channel, unit by unit
-------------------------------

Units. ``make synth-hier IB_CFG=channel`` of the source this work started from (cells per unit
summed over the unit's modules in the flow's ``synth_stat.txt``; 284,445 cells in all, 283,580
below ``ib_top``): ``ib_icache`` 47,331, ``ib_core`` 117,371 (split at its stage boundaries:
``ib_fetch`` 36,690, ``ib_ex_stage`` 23,344, ``ib_idu`` 20,291, ``ib_csr`` 11,077, ``ib_lsu``
7,174, ``ib_dbg_trig`` 6,996, ``ib_me_stage`` 4,770, ``ib_commit`` 4,667, and the 2,362 cells of
``ib_core`` itself), ``ib_dcache`` 36,034, ``ib_trace`` 23,868, ``ib_fault`` 22,640, the DTCM
and ITCM controllers 7,663 and 7,643 (one module, laid out once with its default DTCM
parameters), ``ib_axi_slave`` 5,044, ``ib_axi_imaster`` 3,443, ``ib_tcm_regs`` 2,684,
``ib_irq_ctrl`` 1,700, ``ib_mtimer`` 1,237, ``ib_fault_wdt`` 1,167, ``ib_dev_bridge`` 844 (the
smallest modules, ``ib_local_regs`` and ``ib_dbg_apb`` among them, are merged into their parent
by the flow below its keep size of 1,000 cells; of ``ib_dbg_regs`` only its abstract-command
registers, 955, are kept). ``ib_icache`` is past 40,000 cells with its flop tags (the four tag
RAMs, 7,451 cells each) and is split at its arrays, whose outputs are the RAM wrappers' read
registers: ``ib_icache_arrays`` (29,828 in its RAM wrappers), ``ib_icache_lfb`` 9,694,
``ib_icache_lookup`` (1,381, two instances, laid out once), ``ib_icache_plru``,
``ib_icache_maint``, ``ib_icache_prefetch`` (575; the plru and maint units are below the keep
size). Not laid out alone: the glue of ``ib_core`` (2,362), ``ib_icache`` (3,322),
``ib_complex`` (3,956) and ``ib_top`` (865). ``ib_lockstep`` is part of ``ib_top_ls`` only, not
of channel's ``ib_top``, and laid out alone it takes the default one-bit input type (``in_t``)
instead of the complex's inputs: it is not in the list.

Port budget (``syn/ib_unit.sdc``): on every boundary between two units the sender's share and
the receiver's share add up to one cycle. An ordinary output is due at 30 % of the cycle
(output delay 70 % of the period) and an ordinary input arrives at 30 % (input delay 30 %):
units meet register to register or through a short selection, the sender's clock-to-output,
its logic behind the last register and the wire take at most 30 % and the receiver has the
other 70 %. A port that runs combinationally through a unit, or an output that is not valid at
30 %, has a stated budget in the table ``ib_port_budget`` of ``syn/ib_unit.sdc``: unit, port,
the fraction of the cycle at which it is valid, and the unit at the other end, whose port of
the same net has the same fraction as its input arrival. The entries were found from the
synthesized units (``make synth-unit IB_UNIT=<unit> IB_CFG=channel``, then the arrival of each
output and its worst path from an input in OpenSTA), not guessed. Measured so far:
``ib_mtimer``, ``ib_irq_ctrl``, ``ib_dev_bridge``, ``ib_local_regs``, ``ib_tcm_regs``,
``ib_dbg_regs``, ``ib_dbg_apb``, ``ib_axi_slave``, ``ib_fault_wdt``, ``ib_axi_imaster``,
``ib_fault`` (``ib_fault_wdt``, ``ib_axi_imaster`` and ``ib_dbg_apb`` have no such port), the
ports of ``ib_me_stage``, ``ib_commit`` and ``ib_dbg_trig`` with the ports at their other ends
in ``ib_ex_stage``, ``ib_lsu``, ``ib_csr`` and ``ib_idu``, every port of ``ib_ex_stage`` and
``ib_csr``, and the ports of ``ib_tcm_ctrl`` and ``ib_lsu``'s feed-through outputs with the
ports at their other ends in ``ib_lsu``, ``ib_axi_slave``, ``ib_fetch``, ``ib_dcache`` and
``ib_dev_bridge``, and every port of ``ib_dcache`` with the ports at its other ends in ``ib_lsu``
and ``ib_fault``. The ports of the I-cache's units are measured with the ports at their other
ends in ``ib_axi_imaster``, ``ib_csr`` (its cache control registers) and ``ib_fetch`` (the
I-cache's response); the units meet their budgets after synthesis (results below). Each of
the units of the first list, and ``ib_me_stage``, ``ib_commit``,
``ib_dbg_trig``, ``ib_ex_stage`` and ``ib_csr``, meets its budgets in OpenSTA on its
synthesized netlist; ``ib_tcm_ctrl``, ``ib_lsu`` and ``ib_axi_slave`` do not (the TCM
arbitration, below), nor ``ib_dcache`` (the LSU's EX request into its arrays, below). An output
due before 30 % is a register (its clock-to-output after synthesis is given) and gives the
unit behind it the time of a path through that unit; the other receivers of the same net keep their
ordinary arrival at 30 %, later than the output, which stays within the cycle. An output due after
30 % has its arrival entered at every receiving unit that is laid out.

Clock reference of the port delays (``syn/ib_unit.sdc``): on a chip with balanced clock trees
every register gets the same clock insertion delay, so the register that sends a unit's input,
and the one that receives its output, is clocked when the unit's own registers are. Every port
delay of a clocked unit is therefore taken from the clock at one of its own registers
(``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``: the clock pin of the first
rising-edge flop of the port's clock by name, macros left out). Before clock tree synthesis that
pin has the ideal clock, so the figures of ``make synth-unit`` do not change; from the clock tree
on it has its propagated latency at each corner (``make pnr-ib_irq_ctrl``: 49 to 122 ps over the
unit's registers at BC and WC). Taken from the ideal clock instead, the minimum input delay
would come a whole clock tree before the unit's registers, as if the sending register had an
ideal clock: the hold repair then delays every register loaded from a port, a hold problem the
chip does not have (77 to 236 hold buffers per small unit, and more than the repair may insert
in ``ib_me_stage`` and ``ib_commit``, results below), and the setup budgets, measured on the
synthesized units with ideal clocks, would lose the tree's delay at the sender and gain it at the
receiver. Hold stays checked on every port path: an input changes 30 ps (``io_min_in``) after
the reference register's clock, and a register loaded from it is checked against its own clock
(the skew inside the unit is in the propagated clocks; the skew between the reference register
and the register at the other end of the boundary is not modelled). A combinational unit
(``ib_dbg_trig``) has no register: its ports keep the ideal virtual clock.

The entries:

* the core-local register bus, answered in the access cycle: ``ib_dev_bridge``'s request
  registers are due at 20 % (``local_valid_o``, ``local_req_o``, 185 ps and 126 ps after
  synthesis), ``ib_local_regs`` passes the request to its pages at 36 % (``page_req_o``,
  ``page_valid_o``; ``page_present_i`` is static, 10 %), the pages (``ib_irq_ctrl``,
  ``ib_mtimer``, ``ib_tcm_regs``, ``ib_fault``, ``ib_trace``) answer at 66 % (``reg_rsp_o``,
  ``loc_rsp_o``; ``ib_fault``'s answer takes 557 ps from its request), ``ib_local_regs`` selects
  the answer by 80 % (``rsp_o``), and ``ib_dev_bridge`` registers it with the remaining 20 %
  (``local_rsp_i``); ``ib_fault``'s watchdog kick and configuration write pulses, decoded from
  the same request, are due at 75 % (``wdt_kick_o``, ``wdt_cfg_write_o``) and taken by
  ``ib_fault_wdt`` at 75 % (``kick_i``, ``cfg_write_i``);
* the debug register access: ``ib_dbg_regs`` passes the trace registers' request at 36 %
  (``trc_req_o``), ``ib_trace`` answers (its offset decode) at 60 % (``dbg_rsp_o``), and
  ``ib_dbg_regs``' answer into the crossing (``rsp_o``, ``rsp_valid_o``, 80 %), its trace access
  valid (``trc_valid_o``, 75 %, gated by the trace unit's error of the same access, a round
  trip through ``ib_trace``) and its DPC write to the core (``ctrl_o``, 75 %) follow;
  ``req_ready_o`` (from ``rsp_ready_i``) is due at 45 %;
* ``ib_dev_bridge``'s ``timeout_o`` (a compare with the limit register of ``ib_fault``), due at
  55 % and taken by ``ib_fault``'s ``err_valid_i`` at 55 %;
* ``ib_axi_slave``'s TCM requests (``itcm_*_o``, ``dtcm_*_o``), held off in the cycle by a core
  drain to the same granule (``drain_gran_i``), due at 55 % and taken by ``ib_tcm_ctrl``'s
  ``axi_valid_i``, ``axi_req_i`` at 55 %;
* the TCM ports (``ib_tcm_ctrl``, laid out once with its DTCM parameters, so that its core ports
  carry the later of the two instances' requesters): ``ib_lsu``'s EX requests to the DTCM and
  the ITCM's data port (``dtcm_*_o``, ``itcm_*_o``: the address add and region decode of the
  forwarded base register, 591 to 607 ps after ``ex_rs1_i`` for the request, 428 to 437 ps for
  its valid) are due at 81 % (valid 74 %) and taken at the same fractions by
  ``ib_tcm_ctrl``'s ``core_a_*_i`` (DTCM) and ``core_b_*_i`` (ITCM). The grants are
  combinational from every
  requester's valid and bank bit (``addr[3]``), the core requests entering last:
  ``core_a_gnt_o`` 302 ps after ``core_b_req_i`` (94 %), ``core_b_gnt_o`` 89 %, the fetch's
  double-read grant 96 %, ``drain_gnt_o`` 94 %, ``axi_gnt_o`` 93 %, ``scrub_gnt_o`` 94 %
  (``make synth-unit IB_UNIT=ib_tcm_ctrl IB_CFG=channel``); they are taken at those fractions
  by ``ib_lsu``
  (``dtcm_gnt_i``, ``itcm_gnt_i``, ``drain_gnt_i``), ``ib_axi_slave`` (``itcm_gnt_i``,
  ``dtcm_gnt_i``) and ``ib_fetch`` (``imem_gnt_i``, ``imem_dbl_gnt_i``, through ``ib_cpu``'s
  glue); the scrubber ``ib_tcm_scrub`` is part of ``ib_tcm_sub``'s glue. The read answers leave
  the RAM macros (218 ps) through the SECDED correction, 973 ps after the clock: due at 42 %
  (``axi_wr_err_o``, 989 ps, 43 %) and taken at 42 % by ``ib_lsu``, ``ib_axi_slave`` and
  ``ib_fetch``;
* the D-cache read request of EX (``ib_lsu`` to ``ib_dcache``): the request ``dc_req_o`` at 81 %
  (606 ps after ``ex_rs1_i``), taken by ``rd_req_i`` for the lookup's address register only;
  its valid with the EX advance ``dc_valid_o`` at 79 % (111 ps after ``ex_adv_i``), taken by
  ``rd_valid_i`` for the L1 registers only; the same request without the advance
  ``dc_spec_o`` at 75 % (the base register's region decode, 443 ps after ``ex_rs1_i``) and its
  set and row from the narrow add ``dc_row_addr_o`` at 74 % (422 ps after ``ex_rs1_i``),
  taken by ``rd_spec_i`` and ``rd_row_addr_i`` for the array reads (:doc:`dcache`,
  *Pipeline*);
* ``ib_lsu``'s other feed-through outputs: the ME read's PMP denial, live and oldest flags to
  the D-cache (``dc_deny_o``, ``dc_live_o``, ``dc_oldest_o``, 36 to 38 %), the D-cache sequence
  request (``dcs_valid_o``, held by a DMA write to its word, 418 ps after ``dma_wr_i``, 48 %;
  ``dcs_req_o`` 34 %), both into ``ib_dcache``; the device request masked by the flush
  (``dev_valid_o``, 291 ps after ``flush_i``, 43 %; ``dev_req_o`` 34 %) into ``ib_dev_bridge``;
  two performance events (38 and 35 %), into ``ib_csr``'s ``perf_i`` (70 %);
* the D-cache (``ib_dcache``, the lookup, engine and arrays of ``ib_dcache_l1``; its MSHRs,
  write-back buffer, uncached path and snoop port are ``ib_dcache_l1``'s glue, not laid out
  alone): the MSHRs' and write-back lines' registers arrive at 20 % (``ms_line_i``,
  ``wb_line_i``, their ways and sets; 22 % through a state compare: ``ms_active_i``,
  ``ms_upg_i``, ``wb_busy_i``), the memory attribute registers of ``ib_mem_attr`` at 15 %
  (``pma_i``). Its outputs: the sequence grant and the drained store's grant behind the read
  request's priority (``dcs_gnt_o`` 259 ps after ``rd_spec_i``, due at 91 %, taken by
  ``ib_lsu``'s ``dcs_gnt_i`` at 91 %; ``st_gnt_o`` 249 ps after it, 90 %, into ``ib_lsu``'s
  ``drain_gnt_i`` at 96 % through ``ib_cpu``'s glue); the read grant (``rd_gnt_o``, the read's
  line against the write-back lines, 52 %); the ME answer (``rd_rsp_valid_o``, a flat OR of
  the tag terms, the cacheability of the ME address and the LSU's flags, 985 ps, 138 ps after
  ``rd_deny_i``, 45 %; ``rd_rsp_o`` after
  the data RAMs' SECDED correction, 1,083 ps after their clock, 52 %); the eviction
  (``evict_valid_o``, ``evict_addr_o`` 64 %, ``evict_set_o`` 52 %), all taken by ``ib_lsu`` at
  the same fractions; the miss event (58 %, into ``ib_csr``'s ``perf_i`` at 70 %); the error
  events (``err_o``, ``err_valid_o``, 996 and 1,095 ps after the RAMs' clock, 55 %, taken by
  ``ib_fault``'s ``err_i`` and ``err_valid_i`` at 55 %); and to ``ib_dcache_l1``'s glue the
  ME miss's victim line, MSHR allocation and store merge (``wb_load_*_o`` 66 to 68 %,
  ``ms_alloc_o`` 61 %, ``ms_store_o`` and ``ms_alloc_op_o`` 58 %, ``ms_alloc_way_o`` 53 %: the
  ME miss against the MSHRs' lines, 1,029 ps after ``ms_line_i`` for the victim line), the
  uncached read and write (48 and 51 %), the snoop answer and grant (42 to 47 %), the fill end
  and the MSHR line matches (37 to 41 %);
* the ME stage (``ib_me_stage``, wires and the flush mask around the WB register):
  ``ib_ex_stage``'s ME register, ME valid bits and multiplier result are due at 20 % (325, 114
  and 103 ps after synthesis; the ME register's memory slot carries the registered trigger
  mark, applied at its output) and ``ib_commit``'s redirect copies at 15 % (158 ps), so that
  ``ib_me_stage`` passes the ME register on by 27 % (``me_o``, to ``ib_ex_stage``'s
  ``me_fwd_i`` at 27 %: the ME forwarding), its WB register by 20 % (135 ps), the WB valid
  bits masked by the flush by 26 % and the multiplier result by 26 % (all to ``ib_commit``);
  the LSU's ME stall (``me_stall_o``, both outcomes of the D-cache answer from registers, the
  answer valid selecting one 74 ps before the output) is due at 50 % and taken by ``ib_me_stage`` and ``ib_ex_stage`` at 50 %; the ME
  advance, its inverse (``me_adv_o``, 128 ps), at 60 % by ``ib_lsu`` and, through one gate of
  ``ib_core_be``'s glue (the CSR read in ME), by ``ib_csr``'s ``rd_valid_i`` at 62 %;
* commit (``ib_commit``, the WB decision of both slots): its WB decisions, up to 586 ps after
  its inputs (register-file write enable, the LSU's WB valid and commit, the CSR commit, trap,
  NMI, MRET, MNRET, instret, FENCE.I, the interrupt and exception events, WFI, the debug entry
  and the abstract-command ends), are due at 70 % and taken at 70 % by ``ib_csr``, ``ib_lsu``
  and ``ib_idu``; the glue receivers ``ib_wfi``, ``ib_dbg_core`` and ``ib_dbg_abs`` and, in ftl,
  ``ib_core_fp`` are not laid out alone. They are this late because of a round trip in WB:
  commit's CSR write valid (``csr_valid_o``, 218 ps after ``wb_v_i``, due at 40 %) gates
  ``ib_csr``'s registered illegal flag (``csr_illegal_o``, 39 ps, due at 45 %), which commit
  needs for every decision (473 ps after it). Its register-file write data (``rf_wdata_o``,
  340 ps after ``wb_i``, 144 ps after the LSU's load result) is due at 40 % and taken by
  ``ib_idu`` and by ``ib_ex_stage``'s WB forwarding (``wb_fwd_i``) at 40 %; the LSU's load
  result (``ib_lsu`` ``wb_result_o``: its WB register through the alignment and extension,
  481 ps after synthesis) is due at 21 % and taken by ``ib_commit``'s ``lsu_wb_result_i`` at
  21 % (at the ordinary 30 % the select failed in layout, results below); ``ib_csr``'s read
  data is due at 20 % (108 ps) and its refetch decision (``csr_flush_o``, 478 ps after
  ``csr_op_i``) at 55 %, both into ``ib_commit``. ``ib_idu``'s issued operands (``is_o``,
  through the bypass of the register-file write, 337 ps after ``rf_we_i``) are due at 88 % and
  taken by ``ib_ex_stage``'s ``is_i`` at 88 %;
* the debug triggers (``ib_dbg_trig``, combinational, timed against the virtual core clock):
  ``ib_ex_stage``'s forwarded base register (``lsu_rs1_o``, 236 ps after ``wb_fwd_i``; with it
  the forwarded store data ``lsu_rs2_o`` and, for ftl's FP unit, ``fpu_rs1_o``) is due at 55 %
  and taken by ``ib_dbg_trig`` and ``ib_lsu`` at 55 %; the load/store check (address add and
  compare, 815 ps after ``ex_rs1_i``) is due at 95 % and taken by ``ib_ex_stage`` at 95 % into
  a register of its own beside the ME register (70 ps after the port; the mark's multiplexers
  follow that register); the memory operation (``ex_mem_op_i``, ``ib_ex_stage``'s
  ``lsu_valid_o`` through one gate of glue) arrives at 40 %; the execute check of the DE pcs
  (681 ps after ``de_pc_i``, 796 ps after ``cfg_i``) is due at 70 % and taken by ``ib_idu`` at
  70 %. Its other inputs (configuration,
  privilege, halted, the DE pcs from ``ib_fetch``) keep the ordinary 30 %;
* the EX stage's flush and advance (``ib_ex_stage``): the commit flush (``flush_i``, from
  ``ib_commit``'s redirect copies) arrives at 20 %; the EX advance (``ex_ready_o``,
  ``ex_adv_o``: the LSU's ME stall at 50 % and the divide and FP waits, 477 ps after
  ``me_stall_i`` through the buffer tree of the EX and ME register enables, 1,653.9 ps after
  synthesis) is due at 73 % and taken at 73 % by ``ib_idu`` (``ex_ready_i``) and ``ib_lsu``
  (``ex_adv_i``); the FP request (``fpu_req_o``, to ``ib_core_fp``, none in channel) at 60 %;
  the memory uop's valid (``lsu_valid_o``, 298 ps after ``flush_i``: the EX kill) at 40 %,
  taken by ``ib_lsu`` (``ex_valid_i``) at 40 %; the EX destinations (``ex_dst_o``) at 35 %,
  taken by ``ib_idu`` (``ex_dst_i``) at 35 %; the divide-wait event (``perf_div_busy_o``) at
  40 %, into ``ib_csr``'s events at 70 %; ``ib_csr``'s debug-mode input (``dbg_mode_i``, the
  register ``halted_q`` of ``ib_dbg_core`` in ``ib_core``'s glue) at 20 %, so that its data
  privilege (``data_priv_o``, to ``ib_lsu``) is valid by the ordinary 30 %.
* the I-cache (``ib_icache``'s units; its glue, the RAM port's priority, the victim choice,
  the lookup stage's hit and miss decisions and the response, is not laid out alone and is
  counted at 25 ps a gate; each output is due at its arrival in ``make synth-unit``, its inputs
  at their entries, plus about 70 ps): the arrays' read registers and RAM macro outputs
  (``ib_icache_arrays``, 103, 104 and 218 ps) are due at 15 % and taken at 15 % by
  ``ib_icache_lookup``; the lookup's compared tag (``cmp_tag_i``) arrives at 49 %, behind the
  line of the fill buffer under allocation (``ib_icache_lfb`` ``alloc_rd_line_o``, 255 ps after
  its buffer index ``alloc_rd_idx_i`` at 33 %, due at 47 %; that index is ``alloc_idx_o``, 301
  ps after the cache enable, due at 31 %, through one multiplexer of the glue; the enable comes
  from ``ib_csr``'s cache control registers, ``cache_ctl_o`` due at 15 %). The lookup's hit, hit
  way, match and block (349 to 412 ps after ``cmp_tag_i``) are due at 67 to 70 %, its tag
  parity and valid bits at 31 %; they are taken by ``ib_icache_maint`` (``linv_match_i``,
  69 %), ``ib_icache_prefetch`` (``hit_i``, 67 %), ``ib_icache_plru`` (its update at 73 %,
  behind the victim choice; ``victim_o``, 317 ps after ``vic_index_i`` at 47 %, due at 64 %)
  and, through the victim choice, the arrays' write enables at 74 % (their RAM index at 52 %,
  read controls at 40 %, write data at 49 %). The demand miss behind the lookup's hit (71 %)
  and the prefetch's buffer request (``create_o``, 93 ps after it, 78 %) take a fill buffer at
  81 %, whose read request leaves in the same cycle (``fill_valid_o``, 78 ps after
  ``create_valid_i``, 88 %; ``fill_req_o`` 84 %) into ``ib_axi_imaster``'s AR FIFO at 88 and
  84 %; the master's beat, expiry and quarantine registers (102 to 147 ps) are due at 15 % and
  taken by the fill buffers at 15 %. The fill buffers' line matches are due at 31 to 32 %, their
  block view (``rd_data_o``, 438 ps after ``rd_idx_i`` at 33 %) at 53 to 55 %. The I-cache's
  response (its valid behind the lookup's hit and block parity) reaches ``ib_fetch`` through
  ``ib_cpu``'s glue, which selects it by that valid, at 76 % (``imem_rsp_i``,
  ``imem_rsp_hi_i``, ``imem_rsp_valid_i``; ``imem_hi_valid_i`` 77 %), in place of the ITCM's
  42 %. The chain from the cache enable to the response is the one of the channel
  synthesis's failing endpoint (above: 1,457 ps into the response valid without wires); with
  the margins of three unit boundaries it takes 76 % of the cycle.

No register output is due before 15 % (the redirect copies; the others at 20 %): a register's
clock-to-output after synthesis is 100 to 160 ps, and layout adds wires and buffers. A first set of these entries with register outputs
due at 10 and 12 % failed in the layouts of ``ib_me_stage`` and ``ib_commit`` at clock tree
synthesis (``wb_o`` -117.0 ps, ``commit_redirect_dst_o`` -91.2 ps at WC), when the port delays
were still taken from the ideal clock, so that the sender's clock tree (100 to 125 ps at WC)
counted against its outputs (results below).

Check of these entries (``syn/ib_unit.sdc`` on the netlists of ``make synth-unit IB_UNIT=<unit>
IB_CFG=channel``, OpenSTA at WC before placement, worst setup slack of the paths from or to each
entry's port): ``ib_me_stage`` +54.3 ps worst (``me_valid_i`` to ``me_dst_o``), ``ib_commit``
+111.2 ps (``wb_v_i`` to ``csr_valid_o``, with ``lsu_wb_result_i`` at 21 %; ``ib_lsu``'s
``wb_result_o`` +13.3 ps, ``make synth-unit IB_UNIT=ib_lsu IB_CFG=channel`` of the source of
the channel layout of ``ib_commit``, results below), ``ib_dbg_trig`` +126.4 ps (``ex_rs1_i`` to
``ex_halt_o``), ``ib_ex_stage`` +47.8 ps (``trig_fire_i`` into its register; ``ex_ready_o``
+63.8 ps, every port and register path positive), ``ib_csr`` +6.4 ps (``instret_i`` into
``minstret``, on the source of 56735df; ``data_priv_o`` +191.7 ps on an earlier one). On the
receiving sides ``ib_idu``'s registers take
``ex_ready_i`` with +182.6 ps and ``rf_we_i`` gives ``is_o`` +87.1 ps, ``ib_lsu``'s registers
take ``ex_adv_i`` with +43.7 ps. Three chains behind the WB stage's late values are built to
fit the cycle in the RTL:

* the WB result forwarded into the multiplier: stage 1 of ``ib_mul`` is a Booth selection and
  a carry-save tree without carry propagation (:doc:`exec_units`), +423.1 ps from ``wb_fwd_i``
  into its ME register;
* the load/store trigger compare on the forwarded base register: the fired triggers go
  straight into a register beside the ME register and the mark follows that register
  (:doc:`debug`, *Triggers*), so the check's results are due at 95 %;
* the WB round trip (commit, the CSR file's illegal flag, commit) before ``minstret``'s
  increment: the counter's increment is formed from the register and the late retirement
  count only selects it (:doc:`csr`, *Counters and performance events*).

Not met, feed-through paths of the units at the other ends (before any wire): ``ib_lsu``
``ex_rs1_i`` to its TCM and D-cache requests (``dtcm_req_o`` 1,901.4 ps, 607 ps after the base
register at 55 %: -1195.5 ps against the ordinary 30 %, before their entries at 73 to 81 %,
below), ``ex_adv_i`` to ``dc_valid_o`` (-1129.7
ps) and ``ex_valid_i`` to ``dtcm_valid_o`` (-453.2 ps); ``ib_idu`` ``ex_ready_i`` to
``de_take_o`` (-1254.8 ps) and ``ex_dst_i`` to ``is_valid_o`` (-450.1 ps), besides its
``fe_instr_i`` to ``de_take_o`` (-560.9 ps). These are chains through several units whose
budgets add up to more than the cycle: the ME stall (50 %) through EX's advance (70 %) to the IS
take and the DE take to fetch, and the WB result (40 %) through the forwarding and the address
add to the TCM request and its grant; entries cannot make them meet, so they stay listed as
misses (:doc:`known_issues`).

``ib_tcm_ctrl`` (its default DTCM parameters, ``make synth-unit
IB_UNIT=ib_tcm_ctrl IB_CFG=channel``: 9,116 cells and 8 macros) was restructured so that the
late core requests reach the grants and the RAMs last (chapter "TCM controller and AXI4 slave
port", *Arbitration*, *RAM address and enables*, *Deferred writes*): the other requesters are
arbitrated among themselves from early signals and a core request takes the bank over them in
two gates; in front of each bank's RAM pins the early access (the other requesters' AND-OR
under their grant) and the read-modify-write's second cycle are selected among themselves, and
the late requesters (core B, core A, the double read; one-hot selects from the bank bits) select
their row over them in the last AND-OR, the early row passing only when none of them takes the
bank (their OR formed in parallel with the takes); the early terms, the takes and the double
read's select are kept as nets of their own (``keep``), since synthesis maps as if every input
arrived at the clock and otherwise folds the late bank bits deep into the early logic; the core
ports' writes are deferred into the bank's merge registers, so
no core request reaches the RAMs' write data; the merge, event-address and write-back registers
load in every cycle in which the bank may grant (their enables do not wait for the grant); the
write-back cancels and the stale flag compare each requester's row in parallel with the
arbitration. The receivers take the grants into one flop or a few: the store buffer and the AXI
slave's beat registers remove a granted entry in the next cycle (*Store buffer* in chapter
"Load-store unit"; *Write path pipeline*), the LSU's kept-read word and port load with every EX
read. Results before placement (WC, ideal clocks, with the entries below):

* ``ib_tcm_ctrl``: the grants leave 163 ps (``core_b_gnt_o``, 89 %) to 289 ps
  (``core_a_gnt_o``, 94 %) after the core requests (``core_a_dbl_gnt_o`` 253 ps,
  ``drain_gnt_o`` 225 ps, ``axi_gnt_o`` 247 ps, ``scrub_gnt_o`` 227 ps); every output meets
  its entry (the grants +16.6 ps and more, the read answers 946 ps after the clock, +42.4 ps).
  Worst -24.5 ps, TNS -749.0 ps, 60 failing endpoints, all RAM macro address pins (before this
  change -147.9 ps, TNS -8,900.6 ps, 100): core B's bank bit through its take (four gates,
  247 ps with the input and select buffers) into the last AND-OR, whose unsized x1 gate drives
  the four macro pins of the bank's row bit in 175 ps (56 endpoints), and core A's row bit 0
  through the double read's increment (-19.6 ps, 4). The RAM enables, write enables, all
  registers and all outputs meet. No core port reaches the write data.
* ``ib_tcm_ctrl`` in ftl (``make synth-unit IB_UNIT=ib_tcm_ctrl IB_CFG=ftl``: 9,907 cells, 16
  macros, four ``fakeram7_2048x39`` per half): worst -215.5 ps, TNS -22,441.3 ps, 210 failing
  endpoints (before this change -330.7 ps, TNS -55,145.8 ps, 278): the same core request paths
  into the macro pins, where the last x1 gate drives eight macro pins (a row bit of both halves
  in four macro rows) in 276 to 300 ps: core A's row through the double read's increment (-215.5
  ps; synthesis builds the prefix AND as a chain), core A's bank bit through its take (-187.6
  ps), core B's (-47.3 ps), the macro enables (-166.6 ps) and write enables (-30.8 ps), the read
  multiplexer's row register (-80.3 ps), ``core_a_dbl_gnt_o`` -38.9 ps, ``core_a_gnt_o`` -17.5 ps
  and the read answers -32.5 ps against the channel figure of 42 % (the four-macro read
  multiplexer); the entries are channel's, whose layout ``make pnr`` runs. The double read exists
  only in the ITCM, whose core A is the fetch port (ordinary budget, earlier than 81 %); the unit
  is synthesized with ``core_a_dbl_i`` as a port, so its double read is timed at the LSU's 81 %.
  The gates before placement are unsized (the flow sizes and buffers after placement); ``make
  pnr`` was not run on this change.
* ``ib_axi_slave`` (``make synth-unit IB_UNIT=ib_axi_slave IB_CFG=channel``, 6,453 cells):
  meets every entry, worst +6.9 ps (the grants at 93 %; -258.7 ps before).
* ``ib_lsu`` (``make synth-unit IB_UNIT=ib_lsu IB_CFG=channel``, 7,355 cells): ``drain_gnt_i``
  and ``dtcm_gnt_i`` meet their entries: each reaches one flop only (the store buffer's leave
  flop; the registered DTCM grant of ``ib_lsu_port`` and of ``ib_lsu_seq``, which select the
  response and kept-read flags and the sequencer's step in the next cycle; ``dtcm_gnt_i`` was
  -242.8 ps into the sequencer's state and -113.7 ps into the kept-read flags). Not rerun in
  ftl.
* ``ib_fetch`` (``make synth-unit IB_UNIT=ib_fetch IB_CFG=channel``, its RTL unchanged):
  ``imem_gnt_i`` at 94 % -107.6 ps into ``dbl_pend_q`` (-331.7 ps before), ``imem_dbl_gnt_i``
  at 96 % -624.5 ps into ``f1_pc_q`` (-695.1 ps before): fetch uses its grants in the next-pc
  logic of the same cycle, so it meets them only when it takes them into a flop and advances on
  the registered grant (as the store buffer and the AXI slave now do), a change in ``ib_fetch``
  not made here. Its other misses (the redirect inputs, worst ``ex_redirect_dst_i`` -1130.5 ps)
  are not TCM paths.

Measured with the D-cache entries (same method). The D-cache's EX read request, before the
change of its request path: ``ib_dcache`` (``make synth-unit IB_UNIT=ib_dcache
IB_CFG=channel``: 26,209 cells and 4 ``fakeram_256x64``) met every output entry (+30.7 ps
worst) and every register-to-register path (+1017.5 ps) and failed only on the LSU's EX
request into its arrays: -339.5 ps, 2,883 endpoints, all from ``rd_req_i`` (81 %) or
``rd_valid_i`` (73 %), the request's address selected behind the L0 priority chain (five gates
from ``rd_req_i``, the read's take deciding the grants below it), then the set decode and the
64-entry read multiplexer of the flop tags, the write decode of every tag flop (the one-port
address of ``ib_ram_sp``), the line state read registers, the data RAMs' address pins and the
lookup's address register; ``ib_lsu`` failed ``ex_adv_i`` to ``dc_valid_o`` (-164.5 ps,
entry 73 %). The request path now (:doc:`dcache`, *Pipeline*; :doc:`lsu`, *Address
generation* and *Read request in EX*): the arrays read the read's set on its speculative valid
(``rd_spec_i``, without the EX advance) and its set and row from the LSU's narrow add
(``rd_row_addr_i``), selected last in one multiplexer behind the other requesters' arbitration
and the write address multiplexers; the full valid (``rd_valid_i``, at 79 %) reaches only the L1
registers and the full address (``rd_req_i``) only the lookup's address register. Figures of
the same target on this source: ``ib_dcache`` 26,564 cells, worst -80.2 ps, TNS -16,645.8 ps,
1,477 failing endpoints (before: -339.5 ps, -482,371.1 ps, 2,883); ``rd_row_addr_i`` +47.0 ps,
``rd_valid_i`` +245.3 ps, ``rd_req_i`` +260.5 ps, the data RAMs' address pins +162.0 ps,
``st_gnt_o`` +103.6 ps and ``dcs_gnt_o`` +117.1 ps, register to register +969.2 ps, hold met
(+30.7 ps WC, +19.0 ps BC). Still failing: ``rd_spec_i`` (75 %) into the line state read
registers (-80.2 ps), the flop tags' read registers and the write decode of every tag flop
(1,473 endpoints: the grant's AND, the index multiplexer, the 64-set decode and read
multiplexer of ``ib_ram_sp``'s flop array behind it); ``rd_gnt_o`` from ``rd_oldest_i``
(-18.3 ps, due at 52 %; +30.7 ps before, logic not changed, the mapping of the grant's
terms) and ``perf_miss_o`` from ``ms_line_i`` (-7.9 ps, logic not changed). ``ib_lsu`` (``make
synth-unit IB_UNIT=ib_lsu IB_CFG=channel``, 7,385 cells) meets its D-cache request ports:
``dc_valid_o`` +30.4 ps, ``dc_spec_o`` +27.3 ps, ``dc_row_addr_o`` +25.2 ps, ``dc_req_o``
+23.4 ps; its worst is -296.3 ps on 26 endpoints, none of them a D-cache request port (the
D-cache's answer into the ME stall, the TCM grants, ``flush_i`` into its device and sequence
outputs). The L0 arbitration of the change was proved equivalent to the one before it with
Yosys (``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``, ``equiv_status -assert``, ftl
and channel) with the speculative valid tied to the valid, the early set to the request's
address and the engine's copy read to its busy, the set compared where a read is made; so were
the arrays with the core read's select (the data RAM macros replaced by a model that registers
their inputs). The speculative read itself changes behaviour (a read not taken leaves L1
empty), only while EX is held by the divider or the FPU; it was run in ``make test-dcache``
(``tb_dcache`` and ``tb_dcache_coh``, both configurations, every mode, seeds 1 and 2; the read
agent holds a random request for a cycle with the speculative valid alone), in ``make
test-top-channel-<t>`` for ``dc_perf``, ``dc_ftl_ipc``, ``ftl_ipc``, ``pipe_perf``, ``dc_rand``,
``dc_maint``, ``rand``, ``dc_evict``, ``dc_err``, ``dc_resv``, ``dc_reset``, ``dc_ecc``,
``dc_wbb``, ``dc_fill``, ``dc_clean_dma``, ``dc_fence_wr``, ``dc_envcfg``, ``dc_ecc_ops``,
``dc_err_resp``, ``irq_dc_lat``, ``irq_dc_load``, ``fault_inj_dc``, ``rand_sys`` and
``dc_wb_stream``, in ``make test-top-ftl-<t>`` for the first eight and ``dc_err``,
``dc_resv``, ``dc_reset``, ``dc_ecc``, ``dc_wbb``, ``dc_fill``, ``irq_dc_lat``,
``fault_inj_dc``, ``rand_sys`` and ``dc_wb_stream``, and in ``make
test-cluster-ftl-<t>`` for ``cl_mp``, ``cl_evict``, ``cl_fshare`` and ``cl_amo_cnt``: all
pass, and the figures of ``dc_perf``, ``dc_ftl_ipc``, ``ftl_ipc`` and ``pipe_perf`` are those
of the README (those programs have no divide, so the speculative valid equals the valid there
and the proofs above cover them). The other top-level tests were not run.
Against the ordinary budget the D-cache had failed by -1383.5 ps (``rd_valid_i`` to
``dcs_gnt_o``), every feed-through and every late output. ``ib_fault``
(``make synth-unit IB_UNIT=ib_fault IB_CFG=channel``, 22,200 cells) meets every path with
``err_i`` at 55 % (+138.8 ps worst; ``err_i`` into its log +989.0 ps). ``ib_lsu`` takes the
D-cache's outputs into its registers, and its ``dc_live_o`` and ``dc_oldest_o`` meet their
entries at 36 and 38 %. The ME answer valid (``rd_rsp_valid_o``) is a
flat OR of parallel terms in ``ib_dcache_lookup`` and leaves ``ib_dcache`` at 985 ps, 42 %
(worst from ``rd_deny_i``, 138 ps after it; 1,112 ps before, from ``cache_ctl_i``), due at
45 %; ``ib_lsu`` forms its ME stall for both outcomes of the answer from registers and selects
one by ``dc_rsp_valid_i`` in an ``ib_late_mux`` (74 ps): ``me_stall_o`` meets its 50 % entry
with +43.6 ps (-288.3 ps before, with the answer at 51 % and 227 ps behind it). ``ib_dcache``
(``make synth-unit IB_UNIT=ib_dcache IB_CFG=channel``, 26,058 cells): ``rd_rsp_valid_o`` meets
its 45 % entry with +74.0 ps, every output entry is met (+12.4 ps worst), and it fails only
from ``rd_req_i`` and ``rd_valid_i`` (-296.5 ps, 3,038 endpoints, above). Misses of the ``ib_lsu`` run left: ``ex_adv_i`` to
``dc_valid_o`` -110.5 ps and to the PMP match register in ``ib_lsu_ex`` -11.8 ps (the advance
chain of the EX request to the D-cache); ``ex_rs1_i`` to ``dtcm_valid_o`` and
``itcm_valid_o`` -55.5 and -48.0 ps (the EX address decode before the valid's last gate;
-34.6 ps and +7.9 ps before) and to bit 106 of the TCM and D-cache requests -32.2 ps;
``dma_wr_i`` to ``dcs_valid_o`` -20.6 ps; ``flush_i`` to ``perf_dev_wait_o`` -19.1 ps; ``wb_result_o``
-1.1 ps (its WB register, unchanged RTL). 27 failing endpoints, worst -110.5 ps (19 and
-288.3 ps before).

The other units keep the ordinary budget on every port except where they are the receiving
end of an entry, until their own feed-through ports are measured in the same way; a
feed-through port without an entry cannot meet 30 % in and 30 % out, so it shows as a failing
path of its layout rather than passing unchecked.

A port that the parent ties to a constant in a configuration is held at that value in the unit
constraints (table ``ib_port_const`` of ``syn/ib_unit.sdc``, ``set_case_analysis``, applied when
the configuration's define is set): the chip has no path from it, and laid out alone the unit
would otherwise time one. The one entry: ``ib_commit``'s ``wb_fpu_i`` (the FP unit's integer
result), tied to 0 by ``ib_core_be`` in channel, which has no FP unit; its path into the WB
result select (``rf_wdata_o``) failed the first channel layout of ``ib_commit`` with the
clock reference at -53.9 ps after clock tree synthesis (64 endpoints, results below). In ftl
the port is timed.

Die size (``syn/config.mk``): the core is sized by ``CORE_UTILIZATION`` (40 %); a unit with many
ports and little logic gets a larger margin between core and die, so that the die perimeter
holds 0.192 um per pin (twice the closest pin pitch of the pin placer, two 48 nm tracks of M4 or
M5): margin = max(1 um, (pins x 0.192 / 4 - s) / 2), s the side of the square core, pins and
area from Yosys' statistics of the unit. ``ib_local_regs`` (715 pins, 100 um2) gets a 34.3 um
die (9.24 um margin) instead of the 18 um die of 71 um perimeter that stopped its pin
placement; the pin placer then found 1,368 slots for its 715 pins (floorplan and pin placement
run to ``3_2_place_iop``, not further). ``ib_dbg_regs`` (725 pins) gets 3.7 um; the other units
laid out so far keep 1 um.

Budget check against ``make synth-hier IB_CFG=channel`` (the run that gave the unit counts
above, report ``build/syn/reports/asap7/ib_top_channel/hier/ib_timing_1_synth.rpt``: worst setup
slack -316.6 ps at WC, 976 failing endpoints). The failing endpoints by start and end unit: all
976 start at the D-cache arrays' registered read index (``u_dcache.u_arrays.rd_index_q``) and
end in ``ib_csr`` (776, worst -316.6 ps), ``ib_lsu`` (140, -209.9 ps) and ``ib_ex_stage`` (60,
-30.4 ps). The ten worst paths in full cross the units as follows (arrival at the WC corner):
``ib_dcache`` 0 to 926 ps (the lookup's eviction address ``dc_evict_addr`` leaves the D-cache at
39 % of the cycle, past its 30 % budget as the LSU's input), through ``ib_lsu`` to 1567 ps (the
reservation compare and the sequencer's request, combinational through the unit), the
``ib_core`` glue, through ``ib_commit`` to 2039 ps (87 %, the interrupt decision) and into
``ib_csr`` to 2634 ps. Exceeded: the D-cache to LSU boundary (input at 39 % instead of 30 %),
the LSU to commit and commit to CSR boundaries (the path passes through both units, not register
to register). The RTL fix registers the D-cache's eviction pulse and address in the LSU before
its reservation compare (:doc:`lsu`); it came after the source laid out here, and ``make
synth-hier`` was not run on it in this work. The report lists ten paths per group in full, so
other boundaries were checked only as far as their failing endpoints go: no failing endpoint
starts or ends in another pair of units. The EX to ME boundary that failed in the
``ib_ex_stage`` layout (``me_o`` at -476.7 ps after global routing, the EX results and addresses
combinational from the ALUs and the address adder) is fixed in the RTL by the ME register moved
to the EX side (:doc:`pipeline`), also after the source laid out here.

Results with the constraints of this chapter (the port budgets and ``ib_port_budget``, the
port hold delays and output load, the crossing bounds), but with the port delays still taken
from the ideal clock (before the clock reference above; the results with it follow the notes of
the table): ``make pnr-<unit>`` on the RTL of the source before the repairs of the interrupt,
LSU, fetch, trace, TCM and L2 defects that land with it (the units below are not changed by
those repairs, except where noted), one unit at a time with four cores:

====================  ======  =========  ======  ==========  =========  ========  ===  =======
unit                  cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
====================  ======  =========  ======  ==========  =========  ========  ===  =======
ib_mtimer             1,900   211.0      48.2    +67.9 (1)   +16.2      0         0    PASS
ib_irq_ctrl           2,150   238.1      46.0    +129.9      +12.0      0         0    PASS
ib_dev_bridge         1,608   173.3      57.3    +163.8      +20.0      0         0    PASS
ib_local_regs         1,732   138.4      57.0    +35.9       +32.4      0         0    PASS
ib_tcm_regs           3,486   390.1      45.6    +134.4      +10.7      0         0    PASS
ib_dbg_regs           3,484   365.8      50.6    +44.1       +11.5      0         0    PASS
ib_dbg_apb            1,423   180.5      50.4    +258.7      +14.4      0         0    PASS
ib_fault_wdt          1,611   208.1      46.4    +356.9      +21.3      0         0    PASS
ib_axi_imaster        4,501   552.7      46.9    +126.6      +13.5      0         0    PASS
ib_axi_slave          8,421   1,041.7    47.5    +49.7 (5)   +21.4      0         0    PASS
ib_me_stage           4,906   595.1      48.5    -117.0 (6)  -58.8      --        --   FAIL
ib_commit             6,573   752.4      48.0    -91.2 (6)   -32.5      --        --   FAIL
ib_dbg_trig           4,854   483.9      42.2    +21.1 (7)   +65.9      0         0    PASS
====================  ======  =========  ======  ==========  =========  ========  ===  =======

Slacks in ps: worst setup slack at WC, worst hold slack at BC (``syn/timing.tcl`` at
``6_final``: routed design, extracted parasitics, propagated clocks); the run also fails on a
negative hold slack at WC. Cells: standard cells after the flow (``syn/pnr_report.py``). The
worst setup path of each unit is a stated budget of the register bus, from an input to an
output: ``ib_irq_ctrl`` ``reg_req_i[47]`` to ``reg_rsp_o[9]`` (576 ps between the request at
36 % and the answer due at 66 %), ``ib_dev_bridge`` ``timeout_i[29]`` to ``timeout_o``,
``ib_local_regs`` ``req_i[50]`` to ``page_valid_o[12]`` (341 ps from 20 % to 36 %),
``ib_tcm_regs`` ``reg_req_i[39]`` to ``reg_rsp_o[18]``, ``ib_dbg_regs`` ``req_i[19]`` to
``trc_req_o[19]`` (97 ps from 30 % to 36 %); in ``ib_dbg_apb`` and ``ib_fault_wdt`` from an input
to a register. Every register-to-register path has more than 1,500 ps. Crossings (OpenSTA on
the routed designs, WC): ``ib_dbg_apb`` debug to core at most 162.5 ps (``u_cdc_req`` data, bound
2353 ps), core to debug 732.7 ps (``core_up_i``, an input at 30 %, into ``u_sync_core_rst``,
bound 10000 ps); ``ib_fault_wdt`` core to watchdog 166.0 ps (``u_cdc_cfg`` data, bound 20000 ps),
watchdog to core 158.7 ps (``u_cdc_exp`` data); no hold check between the clocks. (1) ``ib_mtimer`` was laid out with the
first version of the table (pages' requests at 45 %, answers due at 68 %); its routed design
timed with the committed constraints (``syn/timing.tcl`` with ``syn/ib_unit.sdc``, by hand):
+232.6 ps WC setup, +16.2 ps BC hold. Hold: the minimum input delay of 30 ps lies before the
units' own clock trees (about 100 to 125 ps of insertion delay at WC), so the flow inserts hold
buffers on the input paths (130 in ``ib_mtimer`` and ``ib_irq_ctrl``, 236 in
``ib_dev_bridge``). ``ib_dev_bridge`` failed its first run at WC hold (reset removal from
``rst_ni``, -1.9 ps after detailed routing, repaired to 0 before it); with the hold repair's
margin of 5 ps (``HOLD_SLACK_MARGIN``, *Settings*) it passed. ``ib_mtimer``, ``ib_irq_ctrl``
and ``ib_local_regs`` ran before that margin was set. Run times 5 to 17 minutes each. (5)
``make pnr-ib_axi_slave`` on the RTL of commit b853c88 (the morning's main, not changed by the
repairs landing beside this work in the LSU, D-cache, fetch, FP unit and commit), 51 minutes
with four cores: worst setup path ``drain_req_i[1]`` to ``itcm_req_o[90]`` (the request held
off by a core drain to its granule, from the input at 30 % to the output due at 55 %); every
register-to-register path +1337.3 ps or more; hold +37.5 ps at WC. (6) ``make pnr-ib_me_stage``
and ``make pnr-ib_commit`` on the RTL of b853c88 with the first set of the ME and commit
entries (register outputs due at 10 and 12 %), 4 and 7 minutes: both stopped in clock tree
synthesis (``4_1_cts``, ``[ERROR RSZ-0060] Max buffer count reached``), not routed. Figures of
that stage (cells, area and utilization after detailed placement; setup and hold slack of the
repair after the clock tree, placement parasitics): the setup repair left the register outputs
due at 10 % (``ib_me_stage`` ``wb_o``, 742 endpoints) and 12 % (``ib_commit``
``commit_redirect_dst_o``) failing, which the present entries (``wb_o`` 20 %, the redirect
15 %) and the clock reference correct; the hold repair
then found 742 and 652 endpoints failing (the WB register of ``ib_me_stage`` and the
retirement register of ``ib_commit``, loaded straight from input ports, and the reset removal
from ``rst_ni``) and reached the repair's buffer limit after 1,003 and 1,338 hold buffers
(-58.8 and -32.5 ps left). The cause was the minimum input delay (30 ps) taken from the ideal
clock, before the unit's own clock tree (75 ps at BC in ``ib_axi_slave``): a unit with hundreds
of register bits fed from its ports needed more hold buffers than the flow may insert. Both
were run again with the clock reference of the port delays (results below).
(7) ``make pnr-ib_dbg_trig`` on this chapter's source (the load/store check due at 95 %, taken
by a register of ``ib_ex_stage`` beside the ME register: port budget, above), 30 minutes with
four cores: routed, 0 unrouted nets, 0 DRC violations, hold +105.6 ps at WC; worst setup path
``ex_rs1_i[1]`` to ``ex_halt_o`` (+21.1 ps: the load/store check from the forwarded base
register at 55 % to its results due at 95 %). Its run on the RTL of b853c88 with the check due
at 90 % (28 minutes) failed setup at 5 endpoints, worst ``ex_rs1_i[15]`` to ``ex_halt_o``
(-67.7 ps; 5,179 cells, 510.5 um2, 44.5 %).

Results with the clock reference of the port delays (``syn/ib_unit.sdc`` as it is now):
``make pnr-<unit>`` on the RTL of 4c34a3c (``ib_commit`` on that of 56735df, note (2)), one unit
at a time with two to four cores (``SYN_CORES``) beside another layout of the machine:

====================  ======  =========  ======  ==========  =========  ========  ===  =======
unit                  cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
====================  ======  =========  ======  ==========  =========  ========  ===  =======
ib_irq_ctrl           2,020   228.5      44.1    +132.9      +30.6      0         0    PASS
ib_me_stage           5,029   616.9      50.2    +1.0        +32.4      0         0    PASS (1)
ib_commit             6,611   768.8      49.0    +5.6 (2)    +32.4      0         0    PASS
ib_fault              25,041  3,666.8    43.4    +38.1 (3)   +15.0      0         0    PASS
====================  ======  =========  ======  ==========  =========  ========  ===  =======

``ib_irq_ctrl`` (27 minutes with two cores): the hold repair found no violation after the clock
tree or after global routing and inserted no hold buffer (130 in its layout with the ideal
reference, table above: 2,150 cells); hold +29.6 ps at WC; worst hold from a data input
+35.8 ps at BC (``irq_i[7]`` to ``s_prev_q[7]``: the input changes 30 ps after the reference
register's clock, 52.0 ps, and is captured by a register clocked at 60.8 ps with 12.1 ps of
hold time), so hold on the ports is checked, against the unit's own clock tree (49.4 ps at BC to
121.9 ps at WC over its registers). Its worst setup path is unchanged (``reg_req_i[47]`` to
``reg_rsp_o[9]``, an input to an output, which the reference does not move). The other nine
units of the table above were not run again with the clock reference.
(1) ``make pnr-ib_me_stage SYN_CORES=3`` (43 minutes, 27 of them detailed routing; its die is
sized by its 2,323 port bits, 12,434 um2 for 1,228 um2 of core): no hold violation after the
clock tree or global routing, no hold buffer (its layout with the ideal reference stopped at
the repair's limit, 1,003 hold buffers, 742 endpoints); hold +34.9 ps at WC; worst setup path
``me_i[622]`` (ME register of ``ib_ex_stage``, due at 20 %) to ``me_dst_o[7]`` (ordinary 30 %),
+1.0 ps; 0 DRC violations after five router iterations; 0 unrouted nets of 5,452 signal nets,
counted on the routed design by ``syn/timing.tcl``. The summary line of this run said
"unrouted 1 ... FAIL": ``syn/pnr_report.py`` then compared the global router's net count
(5,453) with the detailed router's (5,452), and the repair after global routing had removed one
buffer and its net; it now reads the count of the routed design. A first run with the redirect
and ``flush_i`` at 20 % (instead of 15 %) had -12.5 ps of setup after global routing (7
endpoints: ``flush_i`` to ``wb_v_o``, ``me_v_o``, ``me_dst_o``, the flush mask), also no hold
violation and no hold buffer; it was stopped in detailed routing for the run above.
(2) ``make pnr-ib_commit SYN_CORES=2`` on the RTL of 56735df (ib_commit unchanged since
4c34a3c), with the LSU's load result due at 21 % (``wb_result_o``, ``lsu_wb_result_i``, port
budget above): 91 minutes on the loaded machine, 69 of them detailed routing (five router
iterations to 0 violations); 0 unrouted nets of 7,233 signal nets; no hold violation after the
clock tree or global routing, no hold buffer; hold +35.0 ps at WC; worst setup path ``wb_i[299]``
(the WB register of ``ib_me_stage``, at 20 %) to ``csr_write_o`` (ordinary output at 30 %),
+5.6 ps (-18.5 ps after global routing before the repair, +0.2 ps after it); the WB result
select (``wb_mul_i`` to ``rf_wdata_o``) +20.6 ps. The run before it, on the RTL of 4c34a3c with
the load result at the ordinary 30 %:
``make pnr-ib_commit SYN_CORES=4`` (36 minutes): routed, 0 DRC violations, 0 unrouted nets
of 7,255; no hold violation after the clock tree or global routing and no hold buffer (its
layout with the ideal reference stopped at the repair's limit, 1,338 hold buffers, 652
endpoints); hold +35.0 ps at WC; setup -22.8 ps at WC (30 endpoints; -26.6 ps after global
routing), from the LSU's load result (``lsu_wb_result_i``, an
ordinary input at 30 %, 481 ps after synthesis in ``ib_lsu``, 20 %) through the WB result
select into ``rf_wdata_o`` (due at 40 %): 235 ps for 144 ps of logic after synthesis, which the
pins and wires of the layout exceed (6,633 cells, 776.8 um2, 49.5 %; hold +23.6 ps at BC). A
first run (-53.9 ps after the clock tree, 64
endpoints, no hold violation) failed on ``wb_fpu_i`` into the same select, a port that channel
ties to 0 (``ib_port_const``, above); it was stopped at global routing.

Not finished: ``ib_tcm_ctrl`` (``make pnr-ib_tcm_ctrl``, RTL of b853c88, without its port
budget entries and with the ideal reference, stopped in detailed routing): 11,846 standard
cells and 8 macros after detailed placement (1,282.5 um2 of standard cells, 41.5 % with the
macros); after global routing setup -1033.3 ps at WC (``drain_gnt_o``, the grants behind the
AXI request at 55 %, 819 failing endpoints) and hold +5.4 ps after the repair (73 hold
buffers). With its entries it was not laid out (time): its best figure is -442.3 ps before
placement (``make synth-unit IB_UNIT=ib_tcm_ctrl IB_CFG=channel``, ``core_a_req_i`` into the
RAM macros' write data), a miss of the TCM arbitration chain (port budget, above). ``ib_lsu``
(``make synth-unit IB_UNIT=ib_lsu IB_CFG=channel``, 7,295 cells) meets every output entry and
fails only on the TCM grants (-282.3 ps); not laid out.
(3) ``make pnr-ib_fault SYN_CORES=3`` (2 hours 36 minutes on the loaded machine, 1 hour 56
minutes of it detailed routing, four router iterations to 0 violations; the SDC differed from the
present one only in the redirect entries of ``ib_commit`` and ``ib_me_stage`` and the constant
port table, none of them ports of ``ib_fault``): no hold violation after the clock tree, no hold
buffer (its run with the ideal reference stopped at the repair's limit: 5,010 hold buffers,
2,058 endpoints); 0 DRC violations, 0 unrouted nets (counted as the earlier runs did, from the
router's net counts: this run predates the count on the routed design).
The I-cache's units with their entries (the I-cache in the port budget, above; ``syn/ib_unit.sdc``
as it is now): ``make synth-unit IB_UNIT=<unit> IB_CFG=channel`` then ``make pnr-<unit>
SYN_CORES=2``, on the RTL of 56735df, one unit at a time beside other layouts of the machine
(load 15 to 20 on its eight cores):

====================  ======  =========  ======  ==========  =========  ========  ===  =======
unit                  cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
====================  ======  =========  ======  ==========  =========  ========  ===  =======
ib_icache_maint       291     31.4       53.4    +433.2      +22.1      0         0    PASS
ib_icache_plru        581     65.8       42.5    +48.0       +51.6      0         0    PASS
ib_icache_prefetch    1,394   144.7      50.8    +22.6       +19.8      0         0    PASS
ib_icache_lookup      2,113   216.7      52.6    +9.7        +77.9      0         0    PASS
ib_icache_lfb         10,279  1,277.0    42.8    +8.8        +41.1      0         0    PASS
====================  ======  =========  ======  ==========  =========  ========  ===  =======

Before placement (``make synth-unit``, setup at WC, no failing endpoint): ``ib_icache_maint``
+525.0 ps, ``ib_icache_plru`` +82.6 ps, ``ib_icache_prefetch`` +72.0 ps, ``ib_icache_lookup``
+74.4 ps, ``ib_icache_lfb`` +73.2 ps. ``ib_icache_arrays`` (``make synth-unit`` with the
ordinary budget, before its entries: 29,292 cells and 20 ``fakeram7_64x28``, +487.9 ps) with
these constraints on the same netlist (OpenSTA): +12.2 ps, ``data_we_i`` at 74 % into the data
RAM macros' chip enables through one unsized gate driving ten macros (386 ps); and -5.7 ps of
hold at BC on 512 endpoints, the macros' write data straight from ``wr_line_i`` (an input
changes 30 ps after the clock, the macros' hold time is 50 ps), left to the layout's hold
repair. ``ib_axi_imaster``'s entries, the same check on its netlist of ``make synth-unit``:
+80.2 ps (``fill_valid_i`` at 88 % into its AR FIFO); its layout is older than the entries.
Layout: no hold violation after the clock tree or global routing and no hold buffer in any of
the four; hold at WC +16.7, +105.3, +14.8 and +131.2 ps; detailed routing to 0 violations in
three to six router iterations; 6, 8, 11 and 13 minutes. Worst setup paths: ``ib_icache_maint``
a register to ``linv_probe_req_o`` (the ordinary 30 %), ``ib_icache_plru`` ``vic_index_i``
(47 %) to ``victim_o`` (64 %), ``ib_icache_prefetch`` ``l_create_i`` (71 %) to ``create_o``
(78 %; ``drop_i`` to ``probe_req_o`` +24.0 ps), ``ib_icache_lookup`` ``cmp_tag_i`` (49 %) to
``blk_data_o`` (70 %), which was -7.1 ps after global routing (41 endpoints of ``blk_data_o``)
and +9.7 ps on the routed design.
``make pnr-ib_icache_lfb SYN_CORES=2``: 9,411 cells after synthesis, 10,279 routed; with its
allocation data (``alloc_rd_data_o``) due at 51 % and its block view (``rd_data_o``) at 57 %
(at 49 and 55 % an earlier run of the same unit had -8.3 ps after global routing on those
outputs, the margin over their arrival after synthesis short by that much) it passes. Not laid out: ``ib_icache_arrays``
(time; a unit of 29,292 cells).

``ib_csr`` with these constraints (``make pnr-ib_csr SYN_CORES=2``, RTL of 4586c08, its
``perf_i`` at 82 % and ``cache_ctl_o`` due at 15 %): 12,809 cells, 1,484.1 um2, 44.8 %
utilization, +15.2 ps setup at WC, +26.4 ps hold at BC, 0 unrouted nets, 0 DRC: PASS.

Not laid out with these constraints: the other units of ``IB_PNR_UNITS`` not in the table; the figures of the earlier table below are of the weaker constraints.
``ib_lsu``, ``ib_tcm_ctrl`` and ``ib_dcache`` with these constraints, after the changes of the
EX read request, the ME stall, the DTCM grant and the TCM RAM address multiplexer (``make
pnr-<unit> SYN_CORES=2``, side by side on the loaded machine; ``ib_lsu`` twice, the first run
on the RTL of bf08686, the second on that of 7f3265f with the request valids' window hit as the
last gate; ``ib_tcm_ctrl`` and ``ib_dcache`` on the RTL of e7bbc85). The present RTL of each
is equivalent to the RTL laid out (Yosys, ftl and channel: the split of ``ib_lsu_me_seq`` out
of ``ib_lsu``, of ``ib_tcm_err_events`` out of ``ib_tcm_ctrl``, of ``ib_dcache_cacheable`` out
of ``ib_dcache_ctrl``):

===============  ======  =========  ======  ==========  =========  ========  ===  ============
unit             cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
===============  ======  =========  ======  ==========  =========  ========  ===  ============
ib_lsu           9,602   1,107.0    43.2    -33.6       +27.6      0         0    FAIL (setup)
ib_lsu, first    9,143   1,049.3    45.1    -88.8       +27.1      0         0    FAIL (setup)
ib_tcm_ctrl      12,511  1,443.0    41.6    -121.3      +10.2      0         0    FAIL (setup)
ib_dcache        30,456  4,088.0    42.4    -264.2      +28.0      0         0    FAIL (setup)
===============  ======  =========  ======  ==========  =========  ========  ===  ============

``ib_lsu``, first run: -80.4 ps after the floorplan, -90.5 ps after clock tree synthesis,
-96.5 ps after global routing, -88.8 ps routed (32 endpoints; hold +37.3 ps at WC; setup
+35.2 ps at BC); every failing path ran from ``ex_rs1_i`` (55 %) through the base register's
region decode (five OR levels over the upper address bits) into the TCM request valids
``dtcm_valid_o`` and ``itcm_valid_o`` (due at 74 %). The second run's source takes those
valids, ``dc_spec_o``, ``dc_valid_o`` and ``dcs_valid_o`` through a late last gate behind
balanced window hits and kept carry trees (:doc:`lsu`, *Timing*): 0.0 ps after the floorplan,
-65.8 ps after detailed placement, -53.1 ps after clock tree synthesis and after global
routing, -33.6 ps routed on 19 endpoints (-197.2 ps in all; hold +31.7 ps at WC, setup
+45.1 ps at BC). The region decode meets; the failing paths are the ITCM grant (``itcm_gnt_i``
at 89 %) into the kept-read flags of ``ib_lsu_port`` (-33.6 ps), the ME valid (``me_valid_i``)
into ``perf_sb_full_o`` (-32.3 ps), ``dc_live_o`` (-24.1 ps) and ``perf_dev_wait_o``
(-18.8 ps), the D-cache answer valid into ``me_stall_o`` (-25.9 ps), the sequenced-port grant
into the reservation's valid (-12.4 ps), ``me_trig_i`` into ``dc_deny_o`` (-7.9 ps) and
``data_priv_i`` into ``dcs_req_o`` and ``dev_req_o`` (-5.8 ps).
``make synth-unit IB_UNIT=ib_lsu IB_CFG=channel SYN_CORES=2`` on the laid-out RTL: worst
+2.0 ps, no failing endpoint, 9,286 cells (-184.7 ps on 46 endpoints on the source before the
change, the same target and machine): ``itcm_valid_o`` +157.4 ps, ``dtcm_valid_o`` +161.5 ps,
``dc_spec_o`` +179.8 ps, ``dtcm_req_o`` +125.7 ps, ``dcs_valid_o`` +128.0 ps,
``dc_row_addr_o`` +64.7 ps, ``dc_valid_o`` +87.9 ps (its entry leaves 141 ps after
``ex_adv_i``). On the present RTL (the sequences in ``ib_lsu_me_seq``, proved equivalent; the
mapping differs): worst -68.9 ps, one endpoint, ``perf_dev_wait_o`` from ``flush_i`` through
the sequencer's done flag; ``itcm_valid_o`` +170.2 ps, ``dtcm_valid_o`` +156.0 ps,
``dcs_valid_o`` +81.1 ps; below +120 ps besides: ``wb_result_o`` +13.3 ps, ``dcs_req_o`` and
``dev_req_o`` +13.4 ps (``data_priv_i``) and other ME-stage outputs and flags. In ftl (``make
synth-unit IB_UNIT=ib_lsu SYN_CORES=2``, 11,784 cells): worst -75.7 ps on 3 endpoints
(-138.9 ps on 97 on the source before the change): ``dcs_req_o`` and ``dev_req_o`` from
``data_priv_i`` (-75.7 ps), ``perf_dev_wait_o`` (-12.7 ps); the TCM valids +189.2 ps,
``dc_spec_o`` +211.1 ps, the request addresses +124.0 ps, ``dcs_valid_o`` +63.4 ps,
``dc_row_addr_o`` +77.4 ps, ``dc_valid_o`` +98.6 ps.
``ib_tcm_ctrl``: 8 macros (``fakeram_256x64``); -7.8 ps after the floorplan, -99.1 ps after
detailed placement, -153.4 ps after clock tree synthesis, -135.1 ps after global routing,
-121.3 ps routed on 256 endpoints (-10,757 ps in all; hold +20.8 ps at WC, setup +67.6 ps at
BC). The failing paths start at the core request inputs (``core_b_req_i`` and ``core_a_req_i``
at 81 %) and end at the macros' address and enable pins (75 endpoints), at registers (157) and,
through the arbitration, at the grant outputs (24, worst ``core_b_gnt_o`` -59.5 ps); registers
and macros among themselves have +938.9 ps. The clock tree reaches the macros' clock pins about
90 ps before the register the port delays are taken from (177.5 against 271.7 ps at WC after
global routing), a skew that every input-to-macro path loses; the standalone layout also
carries core port A's double read, whose row increment the DTCM instance ties off (its
``core_a_dbl_i`` is 0 in ``ib_tcm_sub``). The detailed routing's first run was stopped by the
machine's memory (no result) and run again from its global routing.
``ib_dcache``: 4 macros; -87.1 ps after the floorplan, -330.4 ps after detailed placement,
-252.6 ps after clock tree synthesis, -270.7 ps after global routing, -264.2 ps routed on 3,334
endpoints (-409,891 ps in all; hold +31.6 ps at WC, setup +20.2 ps at BC): 3,122 of them from
the read's speculative valid ``rd_spec_i`` (75 %) through the grant and the index multiplexer
into the flop tags' read registers and the tag flops' write decode, 118 from the MSHR's active
flags (``ms_active_i``) into outputs (``core_idle_o`` -172.5 ps, ``ms_snp_take_o``,
``ms_store_o``, ``evict_addr_o``), 74 from ``cache_ctl_i``; registers and macros among
themselves have +639.6 ps. The first attempt (this section's earlier source) stopped after
clock tree synthesis at -520.8 ps on 3,247 endpoints, all in the arrays, with its netlist at
-339.5 ps before placement.

Earlier results, under the constraints before this chapter's budget rule (outputs due at 70 % of
the cycle, inputs at 30 %, port delays without minimum, no output load, the crossings not
bounded: not comparable with the table above; ``make pnr-<unit>``, each on the source named; a
run takes 30 to 90 minutes for 1,000 to 5,000 cells on the shared machine, most of it pin access
and detailed routing). "This source": the source of this chapter without the AXI type-parameter
defaults and the die size rule, neither of which changes these units (their margin is 1 um under
the rule too):

====================  ======  =========  ======  ==========  =========  ========  ===  =======
unit                  cells   area um2   util %  WC setup    BC hold    unrouted  DRC  result
====================  ======  =========  ======  ==========  =========  ========  ===  =======
ib_irq_ctrl           2,022   228.9      44.2    +349.9      +32.2      0         0    PASS (3)
ib_mtimer             1,761   201.4      46.0    +479.5      +51.3      0         0    PASS (2)
ib_dev_bridge         1,364   155.6      51.5    +520.5      +35.0      0         0    PASS (2)
ib_tcm_regs           3,263   368.2      44.6    +363.5      +41.0      0         0    PASS (2)
ib_fault_wdt          1,533   203.4      45.4    +1302.6     +30.4      0         0    PASS (2)
ib_dbg_apb            1,226   165.1      46.1    +1309.5     +27.6      0         0    PASS (3)
ib_dbg_regs           3,315   353.3      47.4    +305.4      +37.6      0         0    PASS (4)
ib_local_regs         1,733   138.3      57.0    +350.7      +1411.8    0         0    PASS (4)
ib_axi_imaster        4,050   519.9      44.1    +890.8      +35.8      0         0    PASS (4)
ib_icache_prefetch    1,394   146.0      50.1    +733.8      +46.5      0         0    PASS (4)
ib_icache_plru        578     65.4       42.2    +514.8      +51.5      0         0    PASS (4)
ib_icache_maint       292     31.5       53.6    +1303.9     +51.1      0         0    PASS (4)
ib_commit             6,469   757.7      48.5    +81.5       +50.6      0         0    PASS (4)
====================  ======  =========  ======  ==========  =========  ========  ===  =======

Slacks in ps (worst setup slack at WC, worst hold slack at BC, routed design with its extracted
parasitics and propagated clocks, ``syn/timing.tcl`` at stage ``6_final``). Sources: (2) the
earlier runs of the layout as listed
before this work (their source is not recorded in more detail); (3) the source of the work
before; (4) the source at the start of this work, before its RTL changes (the unit files of
the first six are unchanged since, the shared packages changed; ``ib_commit`` has gained the
FP commit since), run one unit at a time with four cores (``ib_dbg_regs`` 13 minutes,
``ib_local_regs`` 20, ``ib_axi_imaster`` 59, the I-cache's three units 9 to 33 each,
``ib_commit`` 43, beside the other work of the machine). ``ib_icache_lookup`` stopped
at synthesis: it has no clock port, which the unit constraints refuse.
``ib_dbg_apb`` at WC by path group: ``core_clk`` +1945.2 ps, ``in2x`` +1489.4 ps, ``x2out``
+1309.5 ps; hold +62.4 ps at WC.

Under those earlier constraints, failing, unfinished or not run, with the reason:

* ``ib_fault`` (this source, 25,108 routed nets after global routing, no setup or hold
  violation after the resizer): in detailed routing at the end of this work (its pin access
  alone took 40 minutes); then ``ib_dbg_trig`` in the same queue. ``ib_irq_ctrl`` was run
  again on this source (the table: 2,075 cells, +399.9 ps, +28.4 ps before the shell split);
  ``ib_axi_slave`` followed it in that queue, not finished.
* ``ib_axi_imaster`` and ``ib_dcache``: with their AXI channel type parameters now defaulting to
  the AXI4 structs at the configuration's widths, both elaborate and synthesize as the flow's
  top (3,272 cells; 31,251 cells and 4 ``fakeram_256x64``); ``ib_axi_imaster`` is laid out
  (the table), ``ib_dcache`` not run.
* ``ib_trace``: synthesizes as the flow's top (17,479 cells, one ``fakeram7_256x32``); queued,
  not run.
* ``ib_ex_stage``: its layout on the source before this one failed the EX to ME budget
  (-476.7 ps after global routing, see above); not run again on the source with the ME register
  on the EX side.
* Started and not finished at the end of this work: ``ib_me_stage``; ``ib_ex_stage`` (now
  with the ME register on the EX side) was started and stopped to free the machine for CI. Not run (time):
  ``ib_tcm_ctrl``, ``ib_me_stage``, ``ib_lsu``, ``ib_csr``, ``ib_idu``, ``ib_fetch``,
  ``ib_dcache`` and the I-cache's arrays and line-fill buffer; ``ib_mtimer``,
  ``ib_dev_bridge``, ``ib_tcm_regs`` and ``ib_fault_wdt`` not again on this source.
* ``make pnr`` as a whole (every unit to the end) has not been run: channel's layout is not
  signed off. No unit has needed a second attempt at its timing or routing in this work, so no
  unit is closed on its best figure.

Netlist tests
-------------

``make netlist-xcheck`` and ``make netlist-test`` (:doc:`verification`, *Netlist tests*) ran on
channel's netlist of ``make synth IB_CFG=channel`` of this source: 230,322 standard cells and
41 macros (20 ``fakeram_256x64``, 20 ``fakeram7_64x28``, one ``fakeram7_256x32``), worst setup
slack at WC before placement -39.9 ps (4 failing endpoints), hold +66.9 ps at WC and +20.5 ps
at BC (``ib_timing_1_synth.rpt``; Yosys took about 40 minutes on the loaded machine). Icarus
builds the netlist in 4.5 minutes (2.4 GB); a simulated cycle takes about 0.15 s of CPU with
fetch disabled, more with traffic.

* ``make netlist-xcheck`` (ib_top): PASS. From the unknown start, every control output and
  every RAM macro's controls are known in each of the 2,000 core cycles after ``rst_ni`` rises.
  Its own test, the same run with ``+NO_RESET`` (no reset ever asserted), fails as it must: 14 of
  the 17 control outputs unknown from the first checked cycle (``m_axi_i_rready_o``,
  ``m_axi_d_bready_o`` and ``m_axi_d_rready_o`` are constant), and the RAM controls unknown.
* ``make netlist-test`` (``isa_alu``), from the unknown start (now ``NL_INIT=x``): FAIL. While the AXI slave port writes the ITCM, the chip
  enable and write enable of the ITCM macros are known but one bit of their address is unknown
  (``addr_in`` bit 2 of bank 0, both halves, from the first burst's first beats on), so the RAM
  model makes the macro's words unknown; after fetch is enabled the core fetches unknown words
  and ``fault_o`` (cycle 4211, six cycles after both TCMs were written at cycle 4205), the AXI
  master valids, ``periph_req_o``, ``safe_state_o``, ``reset_req_o`` and later
  ``s_axi_rvalid_o`` become unknown. Open: whether the unknown address bit is the zero-delay
  gate-level simulation's pessimism (a multiplexer mapped to gates that pass an unknown from an
  input not selected) or a register without reset whose value reaches the address. Traced in the
  netlist simulation (values of the gates at the first write, cycle 32): only bit 2 of the
  bank's row is unknown; the read-modify-write and ECC-recovery rows (``rmw_row_q``,
  ``fix_row_q``, registers without reset) are deselected with known selects, and the unknown
  comes through the granted request's row from gates that also take the core's commit-redirect
  address (``u_core.commit_redirect``, unknown then: not reset, fetch disabled), which
  points to a multiplexer that passes an unknown from an input not selected. Not traced to the
  end. The RTL tests that write the TCMs through the same port (``dma_tput``, ``dma_wait``, from
  a random initial state) are in ``make test`` and not listed as failing (not run in this work).
  Two runs (``make netlist-test``, and the same netlist and plusargs by hand) gave the same
  unknowns to cycle 4466 and were stopped there: the hand run waited for an R beat whose valid
  stayed unknown (the response waits have a time-out since), the other for lack of memory.
* Design or simulation? Read from the RTL: a bank's address (``acc_addr`` in ``ib_tcm_ctrl``)
  is an AND-OR of the requesters' addresses under the one-hot grant (``bank_gnt``) and the
  double-read enable (``a2_on``). While fetch is disabled ``ib_fetch``'s request valid
  (``fetch_enable_i && ...``, the enable from the reset synchronizer) is 0, so the ITCM's core
  port A valid (``imem_valid && fetch_itcm && itcm_f_ok`` in ``ib_complex``) is 0: core A has
  no bank request (``ib_tcm_arb``: ``req_valid_i && ...``), is never granted, and the
  double read needs ``core_a_valid_i``. The fetch address (``cur_pc`` from ``f1_pc_q`` and the
  redirect registers, none of them reset) and its next row therefore cannot reach the address
  of the slave's write, whatever their values: no design fault, and no register needs a reset
  for it. The same scenario on the RTL from random initial values (Verilator
  ``--x-initial unique``, ``+TEST=axi_load +PROG=isa_alu`` in channel, seeds 1, 2 and 3):
  passed (3,717, 3,730 and 3,738 cycles).
* Shown on a netlist: the netlist of ``ib_top_ls`` (below), complex 0 in lock mode, with the
  program test's load through port set 0 (a copy of ``ib_nl_tb`` with port set 0's names, run
  by hand for this analysis; not a make target) and the unknown start: the same failure,
  complex 0's ITCM bank 0 macros written with chip and write enable known and address bits
  unknown from cycle 32. Snapshot at cycle 40 (``+DUMP_CYCLE=40``; bank 0, half 0 writing,
  ``ram_addr`` = ``xxxxxx10``), ``ib_nl_xtrace.py`` from ``ram_addr[2]``: 30 unknown nets in its
  cone and 6 unknown sources, ``u_fetch.f1_pc_q[5:2]`` (fetch's next pc, no reset, fetch
  disabled), the bank's ``rmw_row_q[2]`` and the controller's ``fix_row_q[2]``; the bit is 0 in
  all 4,096 random assignments of the sources, and Yosys' ``sat -prove`` on the cone proves it
  0 for every assignment (the AXI write's row bit). The same for ``ram_addr[7:3]`` (7 to 10
  unknown sources each, ``f1_pc_q[10:2]`` and the two row registers): each proved 0, so the
  written row is ``00000010`` whatever those registers hold. The sources match the bits of
  fetch's double-read address (the row of ``f1_pc_q`` plus its bank bit, ``a2_addr``), whose
  term is deselected by ``a2_on`` = 0 in the RTL. The first cell whose simulated output is
  unknown while its function is constant is an ``AO21x1`` (``A1``, ``A2`` unknown, ``B`` = 0):
  its ``A1`` and ``A2`` are reconvergent functions of ``f1_pc_q`` whose product is 0 for every
  value, a reconvergence that the RTL's AND-OR under a known grant does not have. So the unknown
  is the zero-delay gate simulation's pessimism.
* The same on channel's netlist of ``ib_top`` (``make synth IB_CFG=channel`` of this source:
  231,837 cells, 41 macros, 4,951 flip-flops with reset and 27,489 without; Yosys 1 h 45 min on
  the loaded machine), ``NL_INIT=x``: bank 0's macros written with unknown address bits from
  cycle 32; snapshot at cycle 40 (bank 0, half 0 writing, ``ram_addr`` = ``0000001x``): the
  unknown ``ram_addr[0]`` has 31 unknown nets in its cone and 2 unknown sources,
  ``u_fetch.f1_pc_q[3]`` and ``rmw_row_q[0]``; 0 in all 4,096 assignments, proved 0 for every
  assignment by ``sat -prove``; the first cell that loses the known value is an ``AO221x1``
  (``B1``, ``B2`` unknown, their product 0 for every value, the other terms 0).
* ``make netlist-test NL_INIT=1`` (``isa_alu``) on channel's netlist: PASS. 27,489
  registers without reset started from seed 1; both TCMs written by cycle 4205 with every RAM
  control known, ``tohost`` = 1 (exit code 0) within 786 cycles of fetch enable, every control
  output known throughout, no request on the masters or the peripheral port.
* The fix of the check: ``make netlist-test`` starts the registers without reset from the
  values of a seed (``NL_INIT``, default 1; :doc:`verification`, *Netlist tests*), as silicon
  powers up with some value in each, while the reset check ``make netlist-xcheck`` keeps the
  unknown start of every register. Resetting ``f1_pc_q`` and the redirect registers was not
  chosen: it puts the platform's reset flip-flop (``DFFASRHQNx1``, drive x1, in place of the
  ``DFFHQx4`` that synthesis uses there) on fetch's next-pc path, one of the 425 MHz paths
  (not measured), and would remove the unknown from this cone only.
* ``make netlist-xcheck NL_TOP=ib_top_ls`` (``make netlist-synth NL_TOP=ib_top_ls`` of this
  source, the flow's synthesis with ``IB_UNIT=ib_top_ls``: 479,143 standard cells and 82 macros
  (40 ``fakeram_256x64``, 40 ``fakeram7_64x28``, two ``fakeram7_256x32``), 9,980 flip-flops with
  reset and 58,440 without; Yosys 1 h 13 min, 2.8 GB, ABC's mapping 52 minutes of it, on the
  loaded machine). Lock mode (``NL_LS_LOCK=1``): PASS; split mode (``NL_LS_LOCK=0``): PASS.
  In each, from the unknown start every control output of both port sets, ``dbg_pready_o``,
  ``ls_err_o`` and every RAM macro's controls are known in each of the 2,000 core cycles after
  the resets rise (both port sets' resets together, the strap fixed from time 0). The check's
  own test (``+NO_RESET``, lock mode) fails as it must: 31 of the 34 control outputs unknown
  from the first checked cycle. Icarus builds the netlist in about 2 minutes; a run takes
  about 11 minutes.

