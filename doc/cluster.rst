Two-core cluster
================

``ib_cluster`` (``rtl/cluster/``) is the two-core top of Ibadan-CPU: two core complexes, each
behind its own shell, a shared coherent L2 (:doc:`l2`), a cluster register block and a cluster
fault collector, on one core clock. Each complex keeps its TCMs, interrupt controller, fault
collector, debug unit and trace unit; its D-side and I-side L1 speak the coherent interface of
:doc:`coherence` directly to the L2 (no AXI bridges). ``ib_top`` and ``ib_top_ls`` keep their
ports and behaviour. The file list is ``rtl/cluster.f`` (read with ``-f`` from the repository
root); the parameter ``Cfg`` defaults to ``ib_pkg::IbCfgDefault`` (ftl, or channel with the
define ``IB_CFG_CHANNEL``), which also sets the L2's geometry (``L2Bytes``, ``L2Ways``,
``L2Mshrs``).

Status: built in RTL (``rtl/cluster/``) and checked by ``make lint`` (Verilator ``-Wall`` and
slang) and ``make elab`` (Yosys: no latch, loop, undriven or multiply driven net) as a top of its
own in both configurations, and simulated by the cluster bench (``make test-cluster``: both
cores' reference models, a coherence checker, a model of the cluster page; Verification below)
and a smoke test (``make test-cluster-smoke``). What the bench does not simulate is listed in
:doc:`known_issues` (Two-core cluster), with the cluster's other limits. Of the figures of the
architecture's cluster section the L2 hit latency is met (9 cycles, target 14), the upgrade
latency is met in ftl and missed in channel (35 and 44 cycles, target 40), streaming is missed
(10.47 and 20.59 cycles per line, targets 4 and 8), the two-core IPC is met (each core at
100.0 % of the single-core figure in ftl, 100.0 and 99.9 % in channel, target 90 %;
Verification below).

Structure
---------

Instances of core *c* are in the generate block ``g_core[c]``.

=========================  ====================================================================
instance                   function
=========================  ====================================================================
``u_shell[c]``             ``ib_shell`` of core *c*: core and debug reset synchronizers, the
                           synchronizers of ``fetch_enable_i[c]``, ``irq_i[c]``, ``nmi_i[c]``,
                           the debug APB slave of core *c* with its crossing, the windowed
                           watchdog of core *c*
``u_complex[c]``           ``ib_complex`` with ``InCluster`` set: core, TCMs, I-side and D-side
                           L1 with coherent ports, core-local block, interrupt controller, fault
                           collector, debug and trace; hart ID ``hart_id_i + c``
``u_join[c]``              ``ib_cluster_join``: the D-side and I-side L1 of core *c* onto the
                           L2's coherent port *c* (request arbitration, requester-ID bit 4,
                           response routing)
``u_l2``                   ``ib_l2``: the shared L2 and the cluster's AXI4 master
``u_regs``                 ``ib_cluster_regs``: the cluster register block (timer, MSIP, halt
                           groups, L2 control, injection, event counters, NMI routing)
``u_fault``                ``ib_fault``: the cluster fault collector (the L2's error events)
``u_rst_sync``             ``ib_rst_sync`` of the cluster's own units (L2, register block,
                           collector) on ``clk_i``; ``u_rst_sync_dbg`` of the halt-group
                           register (debug reset)
=========================  ====================================================================

Files: ``ib_cluster.sv`` (top, debug APB split, cluster page decode, fault outputs),
``ib_cluster_join.sv``, ``ib_cluster_regs.sv``, ``ib_cluster_pkg.sv`` (offsets and fields).

The complex's cluster variant
-----------------------------

``ib_complex`` takes the parameter ``InCluster`` (default 0, as ``ib_top`` and ``ib_top_ls``
use it) and the coherent payload structs as type parameters. With ``InCluster`` set:

* ``ib_cpu``, ``ib_iside`` and ``ib_dside`` get ``CohPorts``: the bridges
  ``ib_icoh_axi_bridge`` and ``ib_dcoh_axi_bridge`` are left out and the L1s' channels are the
  complex's ports ``ic_coh_*`` (request, response) and ``dc_coh_*`` (request, request data,
  response, snoop, snoop response, completion acknowledge); the ``m_axi_i_*`` and ``m_axi_d_*``
  outputs are driven inactive and their inputs are not read. No timeout is detected in the
  complex: the L2's AXI master times out and answers SLVERR, which the L1s report as today
  (the D-side L1's memory-side events, ``ESRC_AXI_D``, to the core's own collector). The
  core's ``AXI_TIMEOUT`` register and its AXI timeout injections have no effect; the I-side
  master's events (``ESRC_AXI_I``) never fire.
* ``ib_local_sub`` gets ``ExtTimer``: no ``ib_mtimer``, page ``LPAGE_TIMER`` answers an access
  fault, and ``mtime``, MTIP and MSIP are the ports ``cl_mtime_i``, ``cl_mtip_i``,
  ``cl_msip_i``.
* ``cl_halt_req_i`` is added to the debug unit's halt request (cause halt request when the unit
  requests none of its own); ``cl_halted_o`` is the core's debug-mode state.

With ``InCluster`` clear the new ports are unused (outputs constant), and ``ib_top`` and
``ib_top_ls`` tie them off.

Ports
-----

``NC`` = 2. A port with an index ``[NC-1:0]`` belongs to core *c* at index *c*. All AXI and APB
ports use their standard signal names; the peripheral port and the debug port have the timing
of :doc:`integration`.

=====================  =====  ======================================================================
group                  dir    ports
=====================  =====  ======================================================================
core clock, reset      in     ``clk_i``, ``rst_ni`` (asynchronous assert, synchronous release
                              inside: one synchronizer per shell and one for the cluster's units,
                              all on ``clk_i`` from the same input, so they release in the same
                              cycle)
static                 in     ``hart_id_i[31:0]`` (core *c* has hart ID ``hart_id_i + c``),
                              ``boot_addr_i[NC-1:0][31:0]``, ``fetch_enable_i[NC-1:0]`` (per core,
                              synchronized by two flops; ``hart_id_i`` and ``boot_addr_i`` stable
                              from reset on)
AXI4 master of the     out/   ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``,
L2                     in     ``m_axi_r*``: ID width 8, data width ``AxiDataWidth`` (64 ftl, 32
                              channel), AxLEN 8 bits, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT,
                              AxQOS (0); IDs below
AXI4 slave of core c   in/    ``s_axi_aw*[c]``, ``s_axi_w*[c]``, ``s_axi_b*[c]``,
                       out    ``s_axi_ar*[c]``, ``s_axi_r*[c]``: into ITCM and DTCM of core *c* at
                              their core addresses, DECERR elsewhere (as ``ib_top``'s ``s_axi``);
                              ID width 4, data width ``AxiDataWidth``
peripheral port of     out/   ``periph_req_o[c]``, ``periph_we_o[c]``, ``periph_addr_o[c][31:0]``,
core c                 in     ``periph_be_o[c][3:0]``, ``periph_wdata_o[c][31:0]``;
                              ``periph_rvalid_i[c]``, ``periph_rdata_i[c][31:0]``,
                              ``periph_err_i[c]``: core *c*'s accesses to the peripheral region
interrupts             in     ``irq_i[NC-1:0][IrqSources-1:0]`` (core *c*'s interrupt
                              controller), ``nmi_i[NC-1:0]`` (level, held until taken)
APB4 debug             in/    ``dbg_pclk_i``, ``dbg_presetn_i``, ``dbg_psel_i``,
                       out    ``dbg_penable_i``, ``dbg_paddr_i[12:0]``, ``dbg_pwrite_i``,
                              ``dbg_pwdata_i[31:0]``, ``dbg_pstrb_i[3:0]``, ``dbg_pprot_i[2:0]``,
                              ``dbg_pready_o``, ``dbg_prdata_o[31:0]``, ``dbg_pslverr_o``
watchdog               in     ``wdt_clk_i``, ``wdt_rst_ni`` (both cores' windowed watchdogs)
faults                 out    ``fault_o``, ``safe_state_o``, ``reset_req_o``: each the OR of
                              the same output of core 0's, core 1's and the cluster's fault
                              collector
=====================  =====  ======================================================================

Clocks and resets
-----------------

One core clock ``clk_i`` runs both complexes, the L2, the register block and the cluster
collector. The debug APB clock ``dbg_pclk_i`` and the watchdog clock ``wdt_clk_i`` are shared by
the two shells; each shell holds its own crossings (:doc:`architecture`, clocks and resets).
``rst_ni`` resets the whole core domain (both complexes, the L2, the register block, the
collector); ``dbg_presetn_i`` resets both debug units and the halt-group register, which so
survive a core reset; ``wdt_rst_ni`` the watchdog counters. After the reset is released, each
bank of the L2 writes every tag row invalid (512 cycles in ftl, 128 in channel) before it takes
a request; the cores' first misses wait for it.

Debug port
----------

``dbg_paddr_i[12]`` selects the core: 0 core 0, 1 core 1; ``dbg_paddr_i[11:0]`` is the address
in that core's 4 KiB debug window (:doc:`debug`). ``dbg_psel_i`` is passed to the selected
shell's APB slave only; ``dbg_pready_o``, ``dbg_prdata_o`` and ``dbg_pslverr_o`` are those of
the selected shell (the address is stable for the whole transfer, as APB4 requires). Each debug
unit answers PSLVERR while its core domain is in reset, as in ``ib_top``. DID and the abstract
commands of each unit are those of :doc:`debug`; the hart a unit controls is its core.

Hart IDs and memory map
-----------------------

Core *c* reads ``mhartid`` = ``hart_id_i + c``. Both cores have the memory map of
:doc:`architecture` (memory map): each sees its own ITCM and DTCM at ``ItcmBase`` and
``DtcmBase`` (the other core's TCMs are reachable only through that core's AXI slave port), its
own core-local block at ``LocalBase``, its own peripheral port; AXI memory and the AXI device
region are shared, through the L2: cacheable accesses coherent (the line states of
:doc:`coherence`, MESI in the D-caches; ReadOnce for
instruction fills), uncached and device accesses as ReadNoSnoop and WriteNoSnoop in each core's
order.

The core-local block of each core differs from ``ib_top``'s in two pages:

* ``LPAGE_TIMER`` (``LocalBase + 0x1000``) has no unit: an access answers an access fault. The
  cores' machine time (``time`` CSR), timer interrupt and software interrupt come from the
  cluster register block.
* ``LPAGE_LS`` (``LocalBase + 0xF000``, the lockstep page of ``ib_top_ls``) is the cluster page:
  both cores reach the same cluster register block (offsets 0x000 to 0x7FC) and the cluster
  fault collector (0x800 to 0xFFC) there. Accesses from U-mode and accesses that are not aligned
  words answer an access fault, as on every core-local page.

Cluster page
------------

Offsets are in bytes from ``LocalBase + 0xF000``; every register is 32 bits, byte enables apply
to writes; an offset not listed answers an access fault; writes to RO registers are ignored.
Both cores may access the register block in the same cycle; each access is answered in that
cycle. When both write one register in one cycle, core 1's bytes are written over core 0's (the
bytes only core 0 enables are written too). The collector window (0x800 to 0xFFC) answers only
the core that ``CLNMI`` names, the other core's accesses there answer an access fault: the
collector has one access port and the page has no wait state. The encodings are in
``rtl/cluster/ib_cluster_pkg.sv``.

========  ==================  =====  ==============================================================
offset    name                acc.   fields
========  ==================  =====  ==============================================================
0x000     ``CL_INFO``         RO     [3:0] cores (2); [15:8] L2 ways; [31:16] L2 size in KiB
0x004     ``CL_CORE``         RO     [0] the index of the core that reads (0 or 1)
0x010     ``MTIME``           RW     shared machine time, bits 31:0 (reset 0)
0x014     ``MTIMEH``          RW     bits 63:32
0x018     ``PRESCALE``        RW     [15:0] mtime increments every PRESCALE + 1 cycles (reset 0); a
                                     write restarts the count
0x020     ``MTIMECMP0``       RW     core 0's compare, bits 31:0 (reset all ones)
0x024     ``MTIMECMP0H``      RW     bits 63:32
0x028     ``MTIMECMP1``       RW     core 1's compare, bits 31:0 (reset all ones)
0x02C     ``MTIMECMP1H``      RW     bits 63:32
0x030     ``MSIP0``           RW     [0] core 0's machine software interrupt (reset 0)
0x034     ``MSIP1``           RW     [0] core 1's machine software interrupt (reset 0)
0x040     ``HALTGRP``         RW     [1:0] members of the halt group, a bit per core (reset 0 by
                                     the debug reset)
0x044     ``HALTSTS``         RO     [1:0] core halted (debug mode); [9:8] a group halt request to
                                     the core is pending
0x080     ``L2CTRL``          RW     [0] EN: the L2 is enabled (reset 1)
0x084     ``L2OP``            RW     write: starts a maintenance operation: [1:0] OP (0 invalidate,
                                     1 clean, 2 flush; 3 is ignored), [4] ALL (every line; else the
                                     line of ``L2OPADDR``); ignored, with ``L2STS.DROP`` set, while
                                     ``L2STS.BUSY``. Read: the last operation started
0x088     ``L2OPADDR``        RW     byte address of the line of a by-address operation
0x08C     ``L2STS``           RO,    [0] BUSY: an operation is waiting or running (clears when its
                              W1C    write-backs have their B responses, :doc:`l2`); [1] DROP
                                     (sticky, write 1 to clear): an ``L2OP`` write was ignored
0x090     ``L2INJ``           RW     write 1: [0] DATA_ARM (flip ``L2INJMASK`` over the first word
                                     of the next line written to the data array), [1] TAG_ARM (over
                                     the first way's word of the next tag row written), [2]
                                     AXI_TIMEOUT (the next AXI transaction of the L2 expires; a
                                     pulse). Read: [0], [1] still armed (cleared by the L2's done
                                     pulse)
0x094     ``L2INJMASK``       RW     flip mask, bits 31:0 of the 39-bit code word
0x098     ``L2INJMASKH``      RW     [6:0] flip mask bits 38:32 (the check bits)
0x0A0     ``CLNMI``           RW     [0] the core that takes the cluster collector's NMI (reset 0)
0x0C0     ``L2CNTCTL``        RW     [0] EN: the event counters count (reset 1); write [1] CLR: all
                                     counters to 0
0x0D0     ``L2CNT_LOOKUP``    RO     lookup passes of the cores' transactions (both banks)
0x0D4     ``L2CNT_HIT``       RO     lookups answered from the L2
0x0D8     ``L2CNT_MISS``      RO     lookups that allocated an MSHR
0x0DC     ``L2CNT_SNOOP``     RO     snoops sent (to either core)
0x0E0     ``L2CNT_BINV``      RO     back-invalidations of victims held by an L1
0x0E4     ``L2CNT_VICTWB``    RO     dirty victims into the write-back buffer
0x0E8     ``L2CNT_ECCFIX``    RO     corrected single-bit errors (tag or data)
0x0EC     ``L2CNT_AXIRD``     RO     AR handshakes of the L2's AXI master
0x0F0     ``L2CNT_AXIWR``     RO     AW handshakes of the L2's AXI master
0x800 -   cluster             ..     the cluster fault collector: the register map of :doc:`fault`
0xFFC     collector                  (``ib_fault_pkg``) at offset 0x800 + its offset
========  ==================  =====  ==============================================================

The counters are 32 bits and wrap; each adds the pulses of both banks of a cycle (0, 1 or 2).
With ``L2CTRL.EN`` low the L2 takes no coherent request: software turns both D-caches off and
flushes the L2 (``L2OP`` flush, ALL) before it clears EN; instruction fills then go to memory as
NoSnoop reads (:doc:`l2`, control).

Timer and software interrupts: core *c*'s MTIP is ``MTIME >= MTIMECMPc`` (registered, one cycle
after the registers) and its MSIP is ``MSIPc``, so either core interrupts the other by writing
the other's ``MSIP`` bit; the ``time`` CSR of both cores reads ``MTIME``.

Halt groups: when a core that is a member of ``HALTGRP`` enters debug mode (its halted state
rises), every other member that is not halted gets a halt request (cause halt request in
``DSTATUS``, :doc:`debug`), held until that core is halted; clearing its ``HALTGRP`` bit drops a
pending request. A resume is per core (no resume group).

Cluster fault collector
-----------------------

``u_fault`` is ``ib_fault`` (:doc:`fault`) with the L2's eight error-event ports; its event
sources are the codes of the existing ports, as ``ib_err_src_e`` has no L2 codes:

============================  ========================  =================================
L2 detector (``ib_l2_pkg``)   collector port            source code in the log
============================  ========================  =================================
tag/directory bank 0, 1       ``FltPortIcache`` + 0, 1  ``ESRC_ICACHE``
data bank 0, 1                ``FltPortIcache`` + 2, 3  ``ESRC_ICACHE``
AXI read bus error            ``FltPortAxiD`` + 0       ``ESRC_AXI_D``
AXI write bus error           ``FltPortAxiD`` + 1       ``ESRC_AXI_D``
AXI read timeout              ``FltPortAxiD`` + 2       ``ESRC_AXI_D``
AXI write timeout             ``FltPortAxiD`` + 3       ``ESRC_AXI_D``
============================  ========================  =================================

Its ``AXI_TIMEOUT`` register is the L2's AXI timeout limit (``timeout_limit_i``, 0 off, the
reset value of :doc:`fault`). Its NMI request goes to the core selected by ``CLNMI`` (ORed with
that core's own NMI sources; that core's NMI acknowledge is the collector's), its fault, safe
state and reset request join the cluster's outputs. Its retire watchdog sees no retirement and
fetch disabled, its windowed watchdog has no counter (no ``ib_fault_wdt``), and its injection
registers have no target (an armed target stays armed): the L2's injection is in ``L2INJ``.

L2 AXI master IDs
-----------------

=============  ===============================================================================
ID             use (:doc:`l2`, Interface)
=============  ===============================================================================
0 .. 7         line read of L2 MSHR *m* (``L2Mshrs``: 8 in ftl, 4 in channel): WRAP burst of
               one line, critical word first, write-back AxCACHE
8 .. 11        line write of write-back buffer entry *w*: INCR burst of one line
12, 13         NoSnoop accesses (uncached, device, exclusive) of core 0, core 1: one read and
               one write outstanding each; ``ARLOCK``/``AWLOCK`` for LR/SC and AMOs on
               non-cacheable memory
14, 15 .. 255  not used
=============  ===============================================================================

One transaction is outstanding per ID; reads of different IDs may be answered in any order
and R beats of different IDs may interleave. Requester IDs inside the cluster (L1 to L2) are
the L1's AXI ID (:doc:`coherence`) with bit 4 set for the I-side L1.

What the testbench drives
-------------------------

* ``clk_i`` (core), ``dbg_pclk_i`` and ``wdt_clk_i`` (any ratio), and the three resets;
  ``hart_id_i``, ``boot_addr_i[c]`` stable from reset; ``fetch_enable_i[c]``.
* An AXI4 slave on ``m_axi_*`` for AXI memory (0x8000_0000, 2 GiB) and the AXI device region
  (0x6000_0000): any ready pattern, responses per ID in order, IDs in any order, WRAP and INCR
  bursts of ``AxiDataWidth`` beats; an exclusive monitor per ID if LR/SC or AMOs on
  non-cacheable memory are tested (EXOKAY), else OKAY for an exclusive access (the core then
  sees a failed SC).
* Per core: an AXI4 master on ``s_axi_*[c]`` or its valids held low (with ``bready``,
  ``rready`` high); a peripheral responder on ``periph_*[c]`` (one answer per request);
  ``irq_i[c]``, ``nmi_i[c]``.
* An APB4 master on the debug port, or ``dbg_psel_i`` low.
* Programs: core *c* runs from ``boot_addr_i[c]`` (its ITCM or AXI memory); both cores read
  ``mhartid`` to tell themselves apart. Software programs the timer, MSIP, halt groups and the
  L2 through the cluster page.

Verification
------------

The cluster bench, ``tb_cluster`` (``dv/cluster``, ``make test-cluster``, part of ``make
test``; :doc:`verification`, cluster bench, gives its checks and programs in full), runs one
program on both cores of ``ib_cluster`` in ftl and in channel, with an AXI memory model on the
L2's master (random ready and latency, reads of different IDs reordered, an exclusive monitor
per ID), the AXI protocol checker on it and the units' assertions on. Checked: every retirement
record of each core by its own instance of the reference model (which takes the interrupt
request its core sees); every access of AXI memory by a per-byte coherence checker (the RVWMO
coherence rules and the atomicity of AMOs and LR/SC); the cluster page by a model written from
this chapter (register reads, ``MTIME`` counting one per cycle, each core's MTIP and MSIP against
``MTIMECMPc`` and ``MSIPc``, the takes, the event counters against the bench's own counts of
AXI and snoop handshakes, memory after a clean or flush by address); the attribute of every AXI
transaction against a program's non-cacheable block; external pin pulses each taken once within
the interrupt latency target; the halt groups through the debug APB port; each program's own
checks. Programs: coherent counters with AMOs and LR/SC, the litmus tests MP, SB, LB and 2+2W,
false sharing, L1 and L2 evictions, L2 flushes racing stores (``cl_amo_cnt``, ``cl_lrsc_cnt``,
``cl_mp``, ``cl_sb``, ``cl_fshare``, ``cl_evict``, ``cl_l2flush``); the timer and MSIP message
passing with handlers in ITCM (``cl_tmsip``); the L2 control registers and counters
(``cl_l2ctl``); non-cacheable, uncached and device accesses mixed with cacheable ones
(``cl_nc``); pin interrupts during coherent traffic (``cl_pinirq``); halt groups
(``cl_haltgrp``); abstract memory writes of core 0 completed once performed, read through core 1
(``cl_dbgabs``); abstract register and memory commands of core 0 halted behind its load misses,
with the refills ending at swept points of the commands (``cl_dbgabs_mod``). The cluster
targets and errors, each a program of its own, timed by the
bench's measurement monitor (``ib_cl_perf_mon``: time stamps of each core's D-side L1 miss, its
coherent request and response beats, the L2's AR handshakes and snoops) or checked by its bus
error checker (``ib_cl_err_chk``): an L1 miss that hits in the L2 (``cl_l2lat``: a chain of
dependent loads over lines cleaned out of the L1, from the miss to the critical word answered
to the core, bound 14), a store to a line Modified in the other core (``cl_upg``: one store at a
time, from its L1 miss to the last beat of the answer that makes the line unique, bound 40),
both cores loading L2-resident lines at once (``cl_stream``: cycles per line per core, bound 4
in ftl and 8 in channel, eight beats a line there, :doc:`l2`), SLVERR and DECERR answered to
line reads (``cl_buserr``: each load a precise load access fault with mtval its address, a
record in the core's collector and one per R beat in the cluster collector, uncorrected, no
NMI), SLVERR answered to a write-back of a line flushed from the L2 (``cl_wrerr``: a fatal
record, the cluster collector's NMI taken by core 0, ``fault_o`` high until the handler clears
``FAULT_CAUSE``), a single-bit and a double-bit data error injected through ``L2INJ``
(``cl_l2inj``: corrected with the right value and scrubbed, then a precise load access fault;
the records and counters of the cluster collector), a single-bit tag error injected through
``L2INJ`` (``cl_l2tag``: corrected, the row rewritten, the record of the line's set). Two
programs have a test class of their own: the two-core IPC (``cl_ipc``) and the reset under
traffic (``cl_rst_traffic``), below.

Results (``make test-cluster``, run before ``cl_ipc`` and ``cl_rst_traffic`` were added; with
them only these two and ``cl_mp`` were run, in both configurations, and pass): the twenty-one
programs pass in both configurations but
``cl_stream`` (both) and ``cl_upg`` (channel), which miss their targets and are listed known
failing (39 of 42 runs pass), with no model mismatch, coherence violation or unresolved load.
Figures of these runs (ftl,
channel): a software interrupt's handler starts 7.3 and 7.0 cycles on average (at most 12 and
9) after the record of the other core's ``MSIP`` store, 9.3 and 9.1 cycles (at most 14 and 11)
after the core's MSIP input rose; a timer handler 9.2 and 9.0 cycles (at most 11 and 9) after
the MTIP input rose, about 11 after ``MTIME`` reached the compare; a pin interrupt's handler 13.2
cycles on average after the edge that sampled the pin, at most 18 and 16 (target 20); with
``HALTGRP`` = 3, core 1 halted 2 and 6 cycles after core 0 (``make test-cluster-ftl-cl_tmsip``,
``-cl_pinirq``, ``-cl_haltgrp`` and the channel targets; the chapter states no bound for the
group halt, the bench allows 1,000 cycles).

``make test-cluster-smoke`` (``dv/cluster_smoke``, part of ``make test``; one run per
configuration, ``test-cluster-smoke-ftl`` and ``-channel``): ``tb_cluster_smoke`` instances
``ib_cluster`` with a behavioral AXI4 memory on the L2's master (``ib_smoke_axi_mem``, written
from the AXI4 specification: INCR and WRAP bursts, one burst at a time per channel) and a
responder per peripheral port. Both cores run ``dv/tests/cases/cl_smoke.S`` from AXI memory:
each stores its signature into its own line, adds 1 to a shared counter 64 times with
``AMOADD.W``, waits until the counter is 128 and the other core's signature is visible, and
writes ``CL_CORE``, the counter and the other's signature to its peripheral port; the bench
checks these and that ``fault_o`` stays low. It passes in ftl and channel (both cores done by
cycle 5,532 and 6,224 after reset).

Figures of the cluster targets (fixed seeds, ``make test-cluster-ftl-<prog>`` and
``-channel-<prog>``; each core measured, both cores alike):

=================================  ==========  ====================  ====================
target (architecture)              bound       ftl                   channel
=================================  ==========  ====================  ====================
L1 miss hitting in the L2 to its   14 cycles   9 (16 per core; 7     9 (7 from the
critical word (``cl_l2lat``)                   from the request's    handshake)
                                               handshake to the
                                               critical beat)
store to a line Modified in the    40 cycles   35 (34 from the       44, missed (31 of
other core (``cl_upg``)                        handshake)            32 stores 43, 42
                                                                     from the handshake)
streaming of L2 hits to both       4 / 8       10.47, missed         20.59, missed
cores (``cl_stream``), cycles per
line per core
two cores running dc_ftl_ipc       90 % of     1.482 and 1.482,      0.774 and 0.774,
with private data through the L2   one core    100.0 % of one core   100.0 and 99.9 % of
(``cl_ipc``), IPC per core                     (1.482; no L1 miss    one core (0.774; 267
                                               in the kernel)        L1 misses per core)
=================================  ==========  ====================  ====================

The retirement trace of ``cl_l2lat`` shows 15.80 cycles per dependent load that hits in the L2
against 2.00 per L1 hit in ftl, 21.00 against 2.33 in channel. In ``cl_stream`` each core had at
most two line requests outstanding in ftl, one every 10.68 cycles, and one in channel, one every
21.00 cycles: the L1's MSHRs, not the L2, set the rate (:doc:`known_issues`). The error tests
pass in both configurations: ``cl_buserr`` four faults (two per core), one cluster record per R
beat (16 in ftl, 32 in channel) and as many in the cores' own collectors (8 and 16 per core);
``cl_wrerr`` the NMI taken 5 cycles after the B answered SLVERR, ``fault_o`` high from 3 cycles
after it until the handler clears it; ``cl_l2inj`` the corrected and the uncorrected record;
``cl_l2tag`` one corrected record, none after the row's rewrite.

The two-core IPC (``make test-cluster-ftl-cl_ipc``, ``-channel-cl_ipc``; both pass): each core
runs its own image of ``dc_ftl_kernel``, the program of the single-core test ``dc_ftl_ipc``, with
its code copied into its ITCM and its data, stack and result words in a region of AXI memory of
its own, the memory behind the L2 at a fixed latency of 20 cycles. The single-core figure is
measured by the same bench in the same build first, core 0 alone with core 1's fetch disabled;
after a reset both cores run at once. Each figure comes from the core's retirement records
between its two ``mcycle`` reads around the kernel (the program's ``minstret`` and ``mcycle``
deltas agree: 2 instructions more, the same cycles). ftl: 54,501 instructions in 36,779 cycles
alone (IPC 1.482, as ``make test-top-ftl-dc_ftl_ipc``), 36,779 cycles for each core with both
running; the kernel's data stay in the 32 KiB D-cache, so the window has no L1 miss and the
figure does not load the L2. channel: 6,521 instructions in 8,421 cycles alone (IPC 0.774,
against 0.519 of ``make test-top-channel-dc_ftl_ipc``, whose misses go to memory), 8,422 and
8,426 cycles with both running, 267 D-side L1 misses per core in the window.

Reset under traffic (``make test-cluster-ftl-cl_rst_traffic``, ``-channel-cl_rst_traffic``; both
pass): both cores run ``cl_rst_traffic`` (AMOs, loads and stores on shared, false-shared and
private lines, L1 and L2 misses with dirty victims); ``rst_ni`` is asserted at a random cycle
and point of the clock period while bursts are outstanding on the L2's master and held, the
image is reloaded, and the second run must pass every check of the bench; from the assertion to
8 cycles after the release the valids of the cluster's AXI ports, the peripheral requests and
the fault outputs must be 0. ftl: asserted 7,964 cycles after the fetch enable plus 922 ps,
held 24 cycles, with 147 bursts accepted and 1 outstanding; channel: 6,709 cycles plus 523 ps,
held 33, 129 accepted and 2 outstanding; the second runs end at cycles 60,411 and 81,798.

Not simulated: a double-bit tag error, the L2's AXI timeouts, ``CLNMI`` naming core 1, NMIs
from the pins, DMA through the TCM slave ports, a reset of the debug or watchdog domain under
traffic and the rest listed in :doc:`known_issues`.
