Split-lock
==========

This chapter specifies ``ib_top_ls``, the split-lock pair: two cores that run either as two
independent cores (split mode) or as one core checked cycle by cycle by a delayed second one
(lock mode), and its lockstep unit (``rtl/lockstep``).

Structure
---------

``ib_top_ls`` holds two shells (``ib_shell``), two core complexes (``ib_complex``) and the
lockstep unit (``ib_lockstep``). ``ib_top`` is one shell and one complex (:doc:`architecture`,
shell and complex); ``ib_top_ls`` wires two of each around the lockstep unit.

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

``ls_lock_i`` is a static strap: ``ib_ls_ctrl`` loads it in every cycle in which the core reset
of port set 0 (after its synchronizer) is asserted and in the first cycle after its release, and
holds it afterwards (an assertion flags a change outside reset). 1 selects lock mode.

Split mode: complex k runs on shell k and port set k, with hart ID ``hart_id_i`` (k = 0) or
``hart_id_i + 1`` (k = 1); each has its own RAMs, reset, interrupts and watchdog. The debug
port reaches the debug registers of complex ``dbg_paddr_i[12]`` through that complex's shell.
Nothing is compared; ``ls_err_o`` stays low.

Lock mode: complex 0 (the main) runs on shell 0 and port set 0. Complex 1 (the checker) takes
complex 0's inputs as shell 0 and port set 0 give them delayed by ``LsDelay`` core cycles
(parameter, default 2) in the delay line ``u_delay_in``, and runs the same program from its own
RAMs: its state in cycle t + LsDelay is complex 0's in cycle t. Its two resets (core, debug) are
the delayed ones; the delay line is not reset, so until it has been filled after complex 0's
core reset (``LsDelay`` + 1 cycles after the release) complex 1's resets are also asserted with
complex 0's. A core reset therefore asserts in both complexes at once (complex 1 loses its last
``LsDelay`` cycles before it; the comparison restarts after the release, below) and releases in
complex 1 ``LsDelay`` cycles after complex 0; a debug reset alone reaches complex 1 delayed. Port
set 1's outputs are held at 0 and its inputs are ignored; shell 1 sees an idle complex, so a
debug access with ``dbg_paddr_i[12]`` = 1 answers PSLVERR (core domain down, :doc:`debug`).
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
                       exception, nmi under an interrupt
=====  ==============  ==========================================================================

The IRQ and RETIRE groups are taps inside the complex (``irq_ack_o`` .. ``mret_o``,
``retire_o``): they leave the complex only for the lockstep unit. Every other group is an
output of the complex to its shell or port set.

Compare and error
-----------------

``ib_ls_cmp`` compares each group bit by bit and registers one flag per group. A flag of a
group that the self-test did not force is a mismatch: ``ib_ls_ctrl`` sets ERR (``ls_err_o``),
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
0, in lock mode, not while one runs), the self-test forces a difference in each group in turn,
one group per cycle: bit 0 of the delayed complex-0 vector of that group is inverted at the
comparator's input, so the group's XOR and OR tree and its flag register must flag it. The flag
of the forced group in the following cycle is recorded in ``SEEN_GROUPS`` and does not count as
a mismatch; a forced group that does not flag fails the self-test: ``ST_FAIL`` and ERR, with the
event's address bit 8. The self-test takes LsGroups + 1 = 9 cycles; ``ST_DONE`` is set at its
end.

While its forced cycle lasts, a group's real comparison of that cycle is masked by the forced
difference: a divergence in that group that shows in that one cycle only, on another bit, is
not seen (one on bit 0 cancels the forced difference and fails the self-test, which raises
ERR). A divergence of the state shows in later cycles as well.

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
0x008   ``LS_INFO``     RO    7:0 LsDelay, 15:8 number of groups (8)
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
  finds for the comparator paths it exercises (each group's bit 0, XOR/OR tree and flag) at
  every reset and on request.
* the output muxes of port set 0 and the forcing of ``p0_safe_state_o``.

Verification
------------

The ``IB_TB_LS`` build of the top-level testbench (``make test-ls``, part of ``make test-top``)
instantiates ``ib_top_ls`` in lock mode behind ``ib_tb_ls_wrap``, which gives it ``ib_top``'s
port list: port set 0 is on the environment's agents, port set 1 is tied off, debug accesses
go to complex 0. The backdoor writes of the TCMs reach both complexes. The hierarchical paths of
the environment lead to complex 0 and shell 0, so every test checks complex 0 as it checks
``ib_top`` (reference model, scoreboards, protocol checkers). ``ib_ls_checker`` adds to every
test: ``ls_err_o`` never rises, and after every reset the self-test completes with every group
seen and no failure.

``ls_inject`` injects 30 faults, one per run of a generated program: a random bit of one of 16
flop groups (fetch PC, register file, commit PC, CSRs, pipeline registers, interrupt controller,
fault collector, device bridge) of a random complex, forced for one cycle, or one or two bits of
a TCM word of one complex. ``ib_ls_inject`` compares the two complexes' outputs itself (the
groups above, written again in the testbench) to find the first divergent output and checks
``ls_err_o`` against it: raised within ``LsDelay`` + 2 cycles, ``ERR_GROUPS`` equal to the
diverging groups, ``p0_safe_state_o`` high, the ``ESRC_LOCKSTEP`` event at complex 0's fault
collector with those groups and its NMI request; a fault that reaches no output within 1500
cycles must leave ``ls_err_o`` low.

Measured (ftl, ``make test-ls``, ``ls_inject``): of 30 injections 7 reached an output and all 7
were detected, each within the bound: 4 cycles (``LsDelay`` + 2) from a divergent output of
complex 0, 2 cycles from one of complex 1; 23 reached no output within the window and left
``ls_err_o`` low. Channel: 6 of 30 reached an output, all 6 detected within 4 cycles; 24
reached none. The lock-mode tests (``TB_LS_TESTS``) pass in both configurations with no
mismatch and the self-test passing after every reset. Not built: split-mode tests and a planted
stuck comparator (:doc:`known_issues`).
