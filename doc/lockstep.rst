Split-lock
==========

This chapter specifies ``ib_top_ls``, the split-lock pair: two cores that run either as two
independent cores (split mode) or as one core checked cycle by cycle by a delayed second one
(lock mode), and its lockstep unit (``rtl/lockstep``).

Structure
---------

``ib_top_ls`` holds two cores (``ib_ls_core``: a shell ``ib_shell`` and a core complex
``ib_complex``) and the lockstep unit (``ib_lockstep``). ``ib_top`` is one shell and one complex
(:doc:`architecture`, shell and complex); ``ib_top_ls`` wires two of each around the lockstep
unit. The ports of a complex, as ``ib_ls_core`` and the lockstep unit see them, are the structs
``ib_ls_in_t`` and ``ib_ls_out_t`` of ``ib_ls_pkg``, declared for the build's configuration
(``IbCfgDefault``); ``ib_top_ls`` checks at elaboration that its ``Cfg`` has the same AXI widths
and number of interrupt sources.

::

                 port set 0                                   port set 1
                     |                                            |
               +-----v-----+                                +-----v-----+
   APB4 ----+->|  shell 0  |                                |  shell 1  |<-+
   [12]=0   |  +-----+-----+                                +-----+-----+  | [12]=1
            |        | synchronized inputs                        |        |
            |        +-------------+---------------+    split     |
            |        |             |   lock        |      +-------+
            |  +-----v-----+  +----v-------+  +----v------v+
            |  | complex 0 |  | delay      |->| complex 1  |
            |  |  (main)   |  | LsDelay    |  | (checker)  |
            |  +-----+-----+  +------------+  +-----+------+
            |        | outputs                      | outputs
            |        +--> delay LsDelay --> compare <-+
            |        |                      groups    |
            |        v                        |       v  (idle in lock mode)
            |  port set 0 <-- safe state --- ls_err_o   port set 1

Ports: ``clk_i`` (both complexes), ``ls_lock_i``, ``hart_id_i``, the APB4 debug port with
``dbg_paddr_i[12:0]`` (bit 12 selects the complex), port set 0 and port set 1, and
``ls_err_o``. Each port set is the port set of ``ib_top`` with the prefix ``p0_`` or ``p1_``
without the core clock, the hart ID and the debug port: core reset, boot address, fetch enable,
the three AXI4 ports, the peripheral port, ``irq_i`` and ``nmi_i``, the watchdog clock and
reset, and the fault outputs. Both complexes run on ``clk_i``; the debug reset is shared.

Modes
-----

``ls_lock_i`` is a static strap. While the core reset of port set 0 (after its synchronizer) is
asserted the mode is ``ls_lock_i`` itself, combinationally, so it is known from the assertion
of that reset on, without a clock edge; ``ib_ls_ctrl`` registers the strap in every cycle of
that reset (the synchronized reset lasts two clock edges or more after the port's release) and
holds it afterwards (an assertion flags a change outside reset). 1 selects lock mode.

Split mode: complex k runs on shell k and port set k, with hart ID ``hart_id_i`` (k = 0) or
``hart_id_i + 1`` (k = 1); each has its own RAMs, reset, interrupts and watchdog. The debug
port reaches the debug registers of complex ``dbg_paddr_i[12]`` through that complex's shell.
Nothing is compared; ``ls_err_o`` stays low.

Lock mode: complex 0 (the main) runs on shell 0 and port set 0. Complex 1 (the checker) takes
complex 0's inputs as shell 0 and port set 0 give them delayed by ``LsDelay`` core cycles
(parameter, default 2) in the delay line ``u_delay_in``, and runs the same program from its own
RAMs: its state in cycle t + LsDelay is complex 0's in cycle t.

Reset path in lock mode: complex 1's two resets (core, debug) do not come through the delay
line. Each is complex 0's synchronized reset (shell 0) through ``ib_ls_rst_delay``: ``LsDelay``
flops reset asynchronously by the reset they delay, shifting in a 1 once it is released, the
last one ANDed with that reset. The assertion of a reset of port set 0 (``p0_rst_ni``, or the
shared ``dbg_presetn_i``) therefore reaches both complexes at once, asynchronously and without
a clock (through shell 0's reset synchronizer, which asserts asynchronously, the gate and the
delay flops' reset, whatever the flops held before); only the release reaches complex 1
``LsDelay`` cycles after complex 0. The mode's own switch (strap in reset, register after) is
likewise gated by the reset, so it holds before the mode register has seen a reset. Complex 1 loses its last ``LsDelay``
cycles before a core reset (the comparison restarts after the release, below). At power-up,
before the first clock edge, port set 0's core reset gives the mode (the strap, above), complex
1 is held in reset by the delay flops in lock mode, and port set 1's outputs are at their reset
values (0 in lock mode): no output of ``ib_top_ls`` depends on a flop that is not reset, once
the resets of port set 0 (and in split mode of port set 1) have been asserted. Port set 1's
outputs are held at 0 and its inputs are ignored; shell 1 sees an idle complex, so a debug
access with ``dbg_paddr_i[12]`` = 1 answers PSLVERR (core domain down, :doc:`debug`).
The RAMs of both complexes must start with the same contents: a program loaded through the AXI
slave port, by the core or by the debug port reaches both; RAM words read before they are
written (for example by the scrubber) must be initialized by software in both modes.

Compare groups
--------------

Complex 0's outputs are delayed by ``LsDelay`` (``u_delay_out``) and compared with complex 1's
in every cycle in eight groups (``ib_ls_pkg::ib_ls_group_e``). A payload is compared only under
its valid (zero otherwise), so a payload register that is not reset takes part only once it
has been loaded; every valid, ready and level is compared in every cycle.

=====  ==============  ==========================================================================
bit    group           compared
=====  ==============  ==========================================================================
0      ``AXI_I``       instruction master: ARVALID, AR payload under ARVALID, RREADY
1      ``AXI_D``       data master: AWVALID, WVALID, ARVALID and their payloads, BREADY, RREADY
2      ``AXI_S``       slave port: AWREADY, WREADY, ARREADY, BVALID and B, RVALID and R
3      ``PERIPH``      peripheral request with its payload; lockstep page access with its request
4      ``DEBUG``       debug crossing: request ready, response valid and response, core-up flag
5      ``IRQ``         interrupt acknowledge with source and cause, NMI and exception
                       acknowledges, MRET (to the interrupt controller)
6      ``FAULT``       fault, safe state, reset request; windowed watchdog configuration, its
                       write pulse and kick (to shell 0)
7      ``RETIRE``      retirement port, each slot under its kind (``RET_NONE`` compares as 0),
                       its fields under their qualifiers: rd and value under ``rd_we``, the
                       data access under ``mem_valid`` (write data under ``mem_we``, read data
                       without), cause under an exception or interrupt, tval under an
                       exception, nmi under an interrupt; the RV32F fields (zero without
                       ``HasFpu``), the FP destination and value under ``frd_we``; the FP
                       completion records (``fp_done_o``) are not compared
=====  ==============  ==========================================================================

A group's width is the number of bits of its fields (``ib_ls_pkg``, ``LsGroupW``); the widest,
``CmpW``, is RETIRE's (two retirement slots). Widths in bits, group 0 to 7 (elaboration of
``ib_ls_pkg``): ftl 63, 200, 82, 120, 36, 16, 70, 706; channel 63, 164, 50, 120, 36, 16, 70,
706. ``CmpW`` is 706 in both (the retirement record has the RV32F fields in both
configurations, :doc:`fpu`).

The IRQ and RETIRE groups are taps inside the complex (``irq_ack_o`` .. ``mret_o``,
``retire_o``): they leave the complex only for the lockstep unit. Every other group is an
output of the complex to its shell or port set.

Compare and error
-----------------

``ib_ls_cmp`` compares each group bit by bit and registers one flag per group (and a second
flag for the self-test, below). A flag of a group that the self-test did not force is a
mismatch: ``ib_ls_ctrl`` sets ERR (``ls_err_o``),
the group's bit in ``ERR_GROUPS`` (both sticky until the core reset of port set 0) and, for the
first one, sends one fatal event to complex 0's fault collector: source ``ESRC_LOCKSTEP``, kind
``EKIND_LOCKSTEP``, class fatal, address bits 7:0 the groups and bit 8 a self-test failure
(the event has no address), syndrome 0. The
class's action applies (reset default: NMI and fault output, :doc:`fault`), and the record is
logged. ``ib_top_ls`` forces ``p0_safe_state_o`` with ``ls_err_o``, outside both complexes.
Complex 1 receives the event too (delayed, as every input of complex 0).

Comparison starts ``LsDelay`` + 1 cycles after the release of port set 0's core reset: the
delay lines are not reset and then hold only values from after the release.

Latency: a divergent output of complex 0 in cycle t is compared in cycle t + LsDelay, flagged
(register) in t + LsDelay + 1 and raises ``ls_err_o`` in t + LsDelay + 2; a divergent output of
complex 1 in cycle t raises ``ls_err_o`` in t + 2. The event enters the fault collector's input
register in the cycle after ``ls_err_o`` rises (:doc:`fault`, latency), so the NMI request
follows two cycles later.

Self-test
---------

At the compare enable after each reset and on a write of 1 to ``LS_CTRL`` bit 0 (from complex
0, in lock mode, not while one runs), the self-test walks a forced difference across every bit
position of every group, all groups in parallel: in its cycle b (b = 0 .. ``CmpW`` - 1) bit b
of the delayed complex-0 vector of each group at least b + 1 bits wide is inverted at the
comparator's input, so that bit's XOR, the group's OR tree and its flag register must flag it.
The groups narrower than b + 1 bits are not forced in cycle b and compare for real. The flag of
a forced group in the following cycle does not count as a mismatch; a group that flags every
one of its forced cycles is recorded in ``SEEN_GROUPS``; a forced cycle that a group does not
flag fails the self-test: ``ST_FAIL`` and ERR, with the event's address bit 8. The self-test is
busy (``ST_BUSY``) for ``CmpW`` + 1 cycles (``CmpW`` forced cycles and the check of the last
one): 707 cycles in both configurations (``LS_INFO`` bits 31:16 read it); ``ST_DONE`` is set at
its end. A comparator bit stuck at "equal" in any position of any group fails it.

The real comparison goes on during the self-test: each group has a second OR tree over its
differences with the forced bit masked (``ib_ls_cmp``, ``rest_q_o``), and in a group's forced
cycle its flag for the mismatch logic is that second flag instead of the first, so a
divergence on any other bit is reported as usual (its group, within the same latency). A
divergence on the forced bit itself cancels the forced difference: the self-test fails
(``ST_FAIL`` and ERR, the event's bit 8, without the group in ``ERR_GROUPS``), the safe side.
The second tree is used only in forced cycles and is not itself self-tested.

Registers
---------

Page ``LPAGE_LS`` (page 15, ``LocalBase + 0xF000``) of the core-local block of each complex
(:doc:`registers`). In ``ib_top`` the page has no unit and answers an access fault. Offsets not
listed answer an access fault.

======  ==============  ====  ==============================================================
offset  register        acc   fields
======  ==============  ====  ==============================================================
0x000   ``LS_STATUS``   RO    0 LOCK, 1 ERR, 2 ST_BUSY, 3 ST_DONE, 4 ST_FAIL, 15:8 ERR_GROUPS,
                              23:16 SEEN_GROUPS (groups that flagged their forced difference
                              in the last self-test)
0x004   ``LS_CTRL``     WO    0 ST_REQ: write 1 to start a self-test (complex 0, lock mode);
                              reads 0
0x008   ``LS_INFO``     RO    7:0 LsDelay, 15:8 number of groups (8), 31:16 self-test
                              duration in cycles (``CmpW`` + 1)
======  ==============  ====  ==============================================================

In lock mode complex 1 reads the values complex 0 read (its inputs are complex 0's); in split
mode each complex reads the status directly.

Outside the redundant region
----------------------------

The redundant region is the two complexes: core, caches, TCMs with their RAMs, interrupt
controller, fault collector, debug registers, AXI and peripheral interfaces. Outside it, and not
duplicated:

* shell 0: the reset synchronizers, the synchronizers of ``irq_i``, ``nmi_i`` and
  ``fetch_enable_i``, the debug APB domain with its crossings and the windowed watchdog's
  crossings and counter. A fault there gives both complexes the same wrong input (the checker
  a cycle-exact delayed copy) and is not detected by the comparison. The watchdog itself is a
  detector of lost progress; the APB crossing answers with PSLVERR on a timeout.
* the input delay line: a fault there gives complex 1 a different input, so complex 1 diverges
  and the comparison detects it (it is covered by the comparison, one cycle of divergence or
  more later).
* the output delay line, the comparators and ``ib_ls_ctrl``: a fault that makes a comparator
  flag raises ERR (safe side); a fault that hides a mismatch is latent, which the self-test
  finds for the comparator paths it exercises (every bit's XOR of every group, the groups' OR
  trees and flags) at every reset and on request; the second OR trees, used only during the
  self-test, are not exercised by it. The reset delay flops of complex 1 are outside the
  redundant region too (a release that comes too early or too late makes complex 1 diverge).
* the output muxes of port set 0 and the forcing of ``p0_safe_state_o``.

Verification
------------

The ``IB_TB_LS`` build of the top-level testbench (``make test-ls``, part of ``make test-top``)
instantiates ``ib_top_ls`` behind ``ib_tb_ls_wrap``, which gives it ``ib_top``'s port list for
port set 0, port set 1's ports (``p1_``, the AXI masters, peripheral port and interrupts on the
testbench's interfaces) and the split-mode controls. Lock mode (every test but ``ls_split`` and
``ls_split_*``): port set 0 is on the environment's agents, port set 1's inputs are idle, debug
accesses go to complex 0. The backdoor writes of the TCMs reach both complexes (in split mode
one each: ``ib_tcm_bd_if``'s complex mask). The hierarchical paths of the environment
lead to complex 0 and shell 0, so every test checks complex 0 as it checks ``ib_top``
(reference model, scoreboards, protocol checkers). ``ib_ls_checker`` adds to every test:
``ls_err_o`` never rises; after every reset the self-test completes with every group seen and
no failure; every self-test is busy for ``CmpW`` + 1 cycles, with ``CmpW`` the widest group's
width computed in the testbench from the group list above (not read from the design).

``ls_inject`` injects 30 faults, one per run of a generated program: a random bit of one of 16
flop groups (fetch PC, register file, commit PC, CSRs, pipeline registers, interrupt controller,
fault collector, device bridge) of a random complex, forced for one cycle, or one or two bits of
a TCM word of one complex. ``ib_ls_inject`` compares the two complexes' outputs itself (the
groups above, written again in the testbench) to find the first divergent output and checks
``ls_err_o`` against it: raised within ``LsDelay`` + 2 cycles, ``ERR_GROUPS`` equal to the
diverging groups, ``p0_safe_state_o`` high, the ``ESRC_LOCKSTEP`` event at complex 0's fault
collector with those groups and its NMI request; a fault that reaches no output within 1500
cycles must leave ``ls_err_o`` low.

Split mode (``+LS_SPLIT``; ``ls_lock_i`` low from time 0): port set 1 has its own interfaces
(core and watchdog resets, AXI masters, slave port, peripheral port, interrupts), complex 1's
probes (the paths of complex 0 with complex 1's hierarchy, ``ib_tb_ls_p1.svh``), the protocol
checkers of ``ib_top_bind`` on its ports (``ib_tb_ls_bind``, in reset with its core reset and in
lock mode) and TCM backdoor. The debug port and the debug reset are shared.

The tests ``ls_split_*`` (``ib_test_ls_pair``) run an existing top-level test on each port set
at the same time, each under its own environment: port set 0 under the testbench's
(reference-model instance 0), port set 1 under a second ``ib_env`` on its interfaces: AXI
memory models with their own memory on both masters (latency, reordering by ID and error
injection as the test configures them), DMA master on its slave port with the DMA scoreboard,
peripheral-port agent, interrupt agent, the scoreboard on model instance 1 (hart ID
``hart_id_i + 1``), the D-cache, instruction-master and fault checkers. Each environment's
calls of the model go to its instance (``ib_env_pkg::ib_ref_enter``; instance 0 is selected
whenever simulation time passes). Each test resets only its own port set's core and watchdog
(the shared debug reset is pulsed once, before both start). Programs come from the sw flow as
for ``ib_top``:

* ``ls_split_prog:c_mix``: ``c_mix`` on port set 0, ``periph`` (peripheral-port reads and
  writes) on port set 1, code in the ITCMs; ``axi-ls_split_prog:c_mix``: ``c_mix`` and
  ``ftl_kernel`` with code in AXI memory (I-cache, instruction master); ``ls_split_prog_x:c_mix``:
  ``c_mix`` from the ITCM on port set 0, ``ftl_kernel`` from AXI memory on port set 1.
* ``ls_split_rand``: ``rand`` on both; ``ls_split_irq``: ``irq_rand`` on both (interrupt and
  NMI stimulus and the interrupt checker per port set, the checker on its model instance);
  ``ls_split_dma``: ``dma_wait`` on both (DMA bursts into each DTCM beside a program, DTCM wait
  at most four cycles); ``ls_split_dc``: ``dc_rand`` on both (D-cache, AXI data master, AXI
  memory compared with the model after the final flush).
* ``ls_split_reset0``: ``reset_traffic`` on port set 0 (core reset under DMA traffic, program
  reloaded) while port set 1 runs ``rand``; ``ls_split_reset1``: the other way round. The test
  counts the records the running port set retires while the other is in reset and requires
  some.

The test passes when both tests and both environments report no error and each port set had
more than 100 records checked; it prints each port set's checked records and its bus traffic.

``ls_split`` runs the pair in split mode without port set 1's environment (port set 1's
masters, peripheral port and interrupts idle). Complex
0 runs a generated program under the environment (reference-model instance 0 and every
checker of ``ib_top``) with 16 DMA word writes into its DTCM beside the program, read back by
DMA afterwards. Complex 1 gets a different program (hand-encoded in the test: ``mhartid``, a
load of a DMA-written word, a summing loop, two stores) and its data word by DMA through port
set 1's AXI slave port while its fetch is disabled; the reference model's second instance
(``ib_ref_select(1)``, one instance per hart) gets the same program and word and a reset with
hart ID ``hart_id_i + 1``, and every retirement record of complex 1 is checked against it. Its
result words are read back by DMA and compared with the model's memory and the program's own
arithmetic. Then the debugger halts complex 1 (``dbg_paddr_i[12]`` = 1) and complex 0 (0) in
turn over the one APB port, reads ``DID``, ``mhartid`` (``hart_id_i + 1`` and ``hart_id_i``),
``DPC`` and a register by abstract command, checks that the other complex is running
meanwhile, and resumes it. ``ib_ls_checker`` checks in split mode that ``LS_STATUS.LOCK`` is 0,
no self-test runs and ``ls_err_o`` stays low.

Measured (``make test-ls``, both configurations, on the source before the RV32F retirement
fields): the 14 tests of ``TB_LS_TESTS`` pass in ftl and channel; every self-test (after each
reset, and the two requested by ``prog:ls_selftest``) was busy 611 cycles (``CmpW`` + 1,
``CmpW`` = 610 then) with every group seen and no failure. On this source (ftl only,
``test-ls-ftl-prog-ls_selftest`` and ``test-ls-ftl-rand``): passed, every self-test busy 707
cycles (``CmpW`` = 706) with every group seen and no failure; the other lockstep tests and
channel were not run on it. On the present source (``make test-ls`` in ``.ci/run``) the 28 tests
of ``TB_LS_TESTS`` (18 in lock mode, ``dbg_absdone`` among them, and 10 in split mode) pass in
both configurations. ``ls_inject``, ftl: of 30 injections 4 reached an output and all 4 were
detected within the bound: 4 cycles (``LsDelay`` + 2) from a divergent output of complex 0, 2
from one of complex 1; 26 reached no output within the window and left ``ls_err_o`` low.
Channel: 6 of 30 reached an output, all 6 detected (3 from complex 0 in 4 cycles, 3 from
complex 1 in 2); 24 reached none. One injection in each configuration diverged during a
self-test and was detected within the bound (the second OR tree). ``ls_split``: complex 0 ran
2,737 (ftl) and 2,726 (channel) instructions under the environment; complex 1's 3,131 (ftl)
and 2,893 (channel) retirement records matched model instance 1; both debug visits and the
DMA read-backs passed.

Measured, ``dbg_absdone`` in lock mode (``make test-ls-ftl-dbg_absdone``,
``make test-ls-channel-dbg_absdone``): passed in both, no mismatch, the self-test after reset
707 cycles busy. ABSSTATUS.BUSY fell after the uncached store's B (ftl: B at cycle 988, BUSY fell
at 993; channel: 997, 1002) and after the refill's last R beat (ftl: 1603, 1612; channel: 1594,
1603).

Measured, ``ls_split_*`` (``make test-ls-<cfg>-<test>``, both configurations; records checked
by model instance 0 / 1): ftl ``ls_split_prog:c_mix`` 38,476 / 28,135 (port set 1's ``periph``:
10 peripheral reads, 6 writes), ``axi-ls_split_prog:c_mix`` 307,168 / 507,129 (55 / 46
instruction-master bursts), ``ls_split_prog_x:c_mix`` 317,004 / 507,128 (0 / 46),
``ls_split_rand`` 10,679 / 10,656, ``ls_split_irq`` 64,148 / 69,635 (2,161 / 1,763 interrupts
taken), ``ls_split_dma`` 2,138 / 1,996 (34 / 35 DMA bursts, DTCM wait at most 2 cycles on
both), ``ls_split_reset0`` 13,479 / 10,377 (port set 1 retired 6 records while port set 0 was
in reset), ``ls_split_reset1`` 9,815 / 13,908 (port set 0: 4); all passed but ``ls_split_dc``
(77,093 / 56,741 records, 1,345 / 1,713 data-master reads, 778 / 934 writes), which failed on
port set 0: a store drained after the D-cache's enable stayed in the cache (:doc:`dcache`);
since that repair it passes (``make test-ls-ftl-ls_split_dc``, ends at
cycle 131,377). Channel: all nine
passed (``ls_split_dc`` 22,912 / 24,113 records, 986 / 974 reads, 614 / 580 writes;
``ls_split_irq`` 676 / 1,962 interrupts; ``ls_split_reset0`` 5 records, ``ls_split_reset1``
6, retired by the running port set while the other was in reset). The lock-mode tests of
``TB_LS_TESTS`` and ``ls_split`` passed in both configurations on this testbench. A planted
error (port set 1's model given hart ID ``hart_id_i`` instead of ``hart_id_i + 1``, not
committed) made ``ls_split_prog:c_mix`` with ``+PROG1=csr_priv`` fail at port set 1's
``csrr mhartid`` (cycle 345, the port-set-1 scoreboard's model mismatch).

The planted stuck compare (mutant M31 of ``dv/mutants/mutants.tsv``, a directed row: bit 5 of
every group's XOR ignored by its flag, a copy of ``ib_ls_cmp``) runs with ``make mutants``
(test ``test-ls-channel-idle``). Run alone (``ib_mutants.py run M31``): killed; the self-test
after the reset failed at its forced bit 5 (``ls_err_o`` raised with ``ST_FAIL``, every group
missing from ``SEEN_GROUPS``), which ``ib_ls_checker`` reports.

Synthesis of the lockstep unit
------------------------------

The slang frontend flattens ``ib_top_ls``, so the lockstep unit is synthesized alone as the
flow's top: ``make synth-unit IB_UNIT=ib_lockstep`` (``IB_CFG=ftl``, the default, or
``IB_CFG=channel``; constraints of ``syn/ib_unit.sdc`` as they were for this run: 425 MHz, inputs arriving 30 % of
the cycle after the edge and outputs due 30 % before the next; the port budgets that now apply,
outputs due at 30 % of the cycle, were not run on this unit), synthesis and the OpenROAD timing of the netlist before
placement (:doc:`implementation`). The unit is ``ib_lockstep`` with its default parameters
(``LsDelay`` 2, the port structs of the build's configuration): the input delay line, the reset
delays, the group vectors of both complexes, the output delay line, the comparators and
``ib_ls_ctrl``.

Measured (``make synth-unit IB_UNIT=ib_lockstep``, ``IB_CFG=ftl`` and ``IB_CFG=channel``, report
``build/syn/reports/asap7/ib_lockstep_<cfg>/base/ib_timing_1_synth.rpt``; slacks in ps, ideal
clocks, no wire parasitics):

=======  ============  ==========  ===========  ==========  ============  ============
config   cells         area (um2)  WC setup     of which    WC hold       BC hold
                                   (worst)      reg to reg
=======  ============  ==========  ===========  ==========  ============  ============
ftl      12,561        2,308.9     +608.9       +1,650.7    +67.2         +30.8
channel  11,646        2,110.9     +609.1       +1,637.7    +67.2         +30.8
=======  ============  ==========  ===========  ==========  ============  ============

The worst setup path at WC is an input-to-output path of the unit (its 40 % share of the
cycle, :doc:`implementation`); the worst register-to-register path runs from the self-test's
bit-position register through the forced-bit decoder, a group's XOR and OR tree to its flag
register (BC setup +790.7 in both). No negative slack, no failing endpoint. Not run: placement and routing of the unit,
timing of the asynchronous reset pins (recovery and removal are not checked before placement).
