Interrupt controller, machine timer and WFI
===========================================

This chapter specifies the interrupt controller (``rtl/irq/ib_irq_ctrl.sv``, which holds its
register page, with the selection tree ``ib_irq_tree`` and the running-level stack
``ib_irq_stack``), the machine timer (``ib_mtimer``), the wait-for-interrupt state of the core
(``ib_wfi``) and the core clock gate (``ib_core_clk_ctl``), and gives the interrupt latency budget
cycle by cycle. The register map is in :doc:`registers`; the core's side of the request
(mip, mie, mstatus, trap entry) is in :doc:`csr`.

The controller's register model starts from the interrupt controller of "VSRV1 and VSRV2 RISC-V
CPU Cores: Architecture, Design and Implementation" (VLSI Solution Oy), section 3.3.3.1 (status,
pending, enable, acknowledge, set, clear, vector and master-enable registers), and extends it
with a mode (level or rising edge) and a priority per source, software set and clear of pending
bits, and a running priority level with a nesting stack.

Terms and parameters
--------------------

=======================  ========================================================================
name                     value
=======================  ========================================================================
``N``                    ``Cfg.IrqSources``: 64 (ftl), 16 (channel); sources 0 .. N-1 on
                         ``irq_i[N-1:0]`` of ``ib_top``
priority                 3 bits per source, levels 0 .. 7 (``IrqPrioLevels`` = 8); 7 is the
                         highest; a source of priority 0 never interrupts
running level            ``L``, 3 bits, reset 0: the priority of the interrupt being handled
nesting stack            ``IrqPrioLevels`` = 8 entries of 3 bits (the running levels saved by the
                         trap entries that are still open)
=======================  ========================================================================

Cycles are counted in core clock edges. ``E0`` is the rising edge of ``clk_i`` at which the first
synchronizer flop of a source samples its input high; ``Ek`` is the k-th edge after it, and
"cycle k" is the clock period between ``Ek`` and ``Ek+1``.

Source path
-----------

Each ``irq_i[n]`` may change at any time (other clock domains). It passes through a two-flop
``ib_sync`` (``u_sync_irq`` in the shell of ``ib_top``; the controller takes the synchronized
inputs); its output ``s[n]`` follows the pin two edges later (``s[n]`` is high in cycle 1
when the pin was sampled high at E0). ``MER.HIE`` = 0 forces every ``s[n]`` low (hardware inputs
ignored; software-set pending bits still count).

Per source, ``MODE[n]`` selects:

* level (0, reset): the source is pending while ``s[n]`` is high, or while its software pending
  bit ``soft[n]`` is set;
* rising edge (1): a cycle in which ``s[n]`` is high and was low in the cycle before
  (``rise[n]``) sets the latched pending bit ``soft[n]`` at its end; the source is pending in
  that cycle already (so an edge source reaches the selection in the same cycle as a level
  source) and then while ``soft[n]`` is set. A pulse of one cycle at the pin (held across one
  sampling edge) is caught.

``soft[n]`` (the edge latch, also set by software) is:

* set at the end of a cycle by a rising edge of ``s[n]`` in edge mode, or by a write of 1 to bit n
  of ``PSET``;
* cleared at the end of a cycle by a write of 1 to bit n of ``ACK`` or ``PCLR``, or by the
  acknowledge of a taken interrupt from source n (below). A set and a clear in the same cycle:
  the set wins (an edge that arrives with the acknowledge of the previous one is not lost).

``STATUS[n]`` = pending (``soft[n] | (MODE[n] == level & s[n]) | (MODE[n] == edge & rise[n])``),
whatever the enable.
``PENDING[n]`` = ``STATUS[n] & ENABLE[n]``. Changing ``MODE[n]`` does not clear ``soft[n]``.

Selection
---------

A source is *eligible* when it is pending, enabled, its priority is not 0, and ``MER.ME`` = 1.
The controller presents to the core the eligible source of highest priority; among equal
priorities the lowest number wins. It is *presented* (``ib_irq_t.meip`` = 1, ``ext_id`` = its
number) only when its priority is strictly greater than the running level ``L``.

The selection is a registered tree (``ib_irq_tree``):

====================  ===========================================================================
edge                  registered
====================  ===========================================================================
E1                    ``s[n]`` (second synchronizer flop)
E2                    stage 1: per group of eight sources, the winner {valid, priority, number}
                      of its eligible sources (eligibility from ``s``, ``soft``, ``MODE``,
                      ``ENABLE``, ``PRIO``, ``MER`` of cycle 1)
E3                    stage 2: the winner of the group winners (the candidate)
E4                    check stage: ``meip`` = candidate valid and, in cycle 3, the candidate is
                      still eligible (pending, enabled, priority not 0, ``ME``) and its current
                      priority is above the current ``L``; ``ext_id`` = its number
====================  ===========================================================================

The check stage reads the current state of the one candidate (a 64-to-1 multiplexer of its bits
and priority), so that a source is never presented after it stopped being eligible for more than
the one cycle of the check register: a pending bit cleared, a level dropped, an enable cleared, a
priority lowered or a running level raised by an event of cycle k removes the request from
``meip`` at Ek+2 (Ek+1 is the state register, Ek+2 the check register); a synchronized level that
is low from cycle k on removes it at Ek+1. A new or higher-priority source
reaches ``meip`` at E4 of its own path; until then the previous candidate (still eligible) may be
presented.

Consequence for the model: the source the core takes in cycle t (``irq_ack_id_o`` in cycle
t+1) was presented (``meip``) in cycle t-1, so it was eligible and above ``L`` in cycle t-2. A
level source whose synchronized level is low from cycle k on is not taken in cycle k+2 or later;
a source removed by a register write in cycle k (bridge access cycle) is not taken in cycle k+3
or later. In the
channel configuration (16 sources) stage 1 has two groups; the timing is the same.

Core side
---------

``ib_csr`` shows ``meip`` in ``mip.MEIP``, enables it with ``mie.MEIE`` and requests the trap when
``mstatus.MIE`` = 1 or the hart is in U-mode (and ``mnstatus.NMIE`` = 1); the request is
registered (``intr_valid_o``, one edge after ``meip``). Priority among the core's interrupts:
NMI > external > software > timer. The commit stage takes it before the oldest instruction in WB
(:doc:`interfaces`, Commit). mcause = 0x8000_0000 + 16 + source number. With ``mtvec.MODE`` =
vectored the handler starts at ``mtvec.BASE + 4 x (16 + source)``; with direct mode at
``mtvec.BASE``, and the handler reads the source from ``mcause`` or from the ``VECTOR`` register.

Acknowledge, running level and nesting
---------------------------------------

The core reports each trap entry and return for one cycle, registered (the cycle after the WB
cycle that took it): ``irq_ack_o`` with ``irq_ack_cause_o`` (11 external, 7 timer, 3 software) and
``irq_ack_id_o`` (the source) for a maskable interrupt, ``exc_ack_o`` for a synchronous
exception, ``mret_o`` for an MRET. The controller acts at the end of that cycle:

* external interrupt from source n: ``soft[n]`` is cleared (an edge source is acknowledged; a level
  source stays pending while its level is high); ``L`` is pushed on the stack; ``L`` becomes the
  priority of source n, or stays if it is higher (a priority lowered by software meanwhile);
  ``VECTOR`` records n and that level;
* timer or software interrupt, or exception: ``L`` is pushed and stays (an MRET later pops an
  unchanged level, so the stack stays balanced);
* MRET: ``L`` is popped from the stack (0 when the stack is empty).

NMI entry and MNRET do not touch the stack. The stack holds 8 entries: the deepest nesting has
seven strictly increasing levels 1 .. 7 above level 0, plus one exception taken in the deepest
handler. A push onto a full stack drops the oldest entry and sets the sticky ``LEVEL.OVF`` flag
(write 1 to clear); a pop from an empty stack gives level 0 and sets ``LEVEL.UNF``.

Preemption: a handler that re-enables ``mstatus.MIE`` is interrupted only by a source of strictly
higher priority than its own (``L``); equal or lower priorities wait until its MRET. After the
MRET pop, a waiting source is presented from E2 after the ``mret_o`` cycle (state register, then
the check register; the candidate was already selected).

Software rules: the handler of a level source clears the device's request before MRET. A write
to the controller's page (acknowledge, clear, enable) is performed by the device store before the
store commits; the removal reaches ``meip`` two edges later, before an instruction after the
store can set ``mstatus.MIE`` and commit. An interrupt whose source stopped being eligible in the
last two or three cycles can still be taken (a spurious entry); the handler finds its ``STATUS`` bit
clear and returns.

Machine timer
-------------

``mtime`` (64 bits) counts core clock cycles divided by ``PRESCALE + 1``: a 16-bit prescale counter
counts every cycle and, when it equals ``PRESCALE``, returns to 0 and ``mtime`` increments (reset:
``PRESCALE`` = 0, ``mtime`` = 0, so ``mtime`` counts every cycle). ``mtimecmp`` resets to all ones.
``mip.MTIP`` = ``mtime >= mtimecmp``, registered (one edge after the values). Software writes
either 32-bit half of ``mtime`` and ``mtimecmp``; a write to ``mtime`` takes precedence over the
increment of that cycle. ``MSIP`` bit 0 drives ``mip.MSIP``. The ``time``/``timeh`` CSRs read
``mtime`` (``mtime_i`` of the core; sampled in ME). The timer and the controller run on the free
core clock: they keep counting while the core clock is gated.

WFI
---

WFI (in M-mode, or in U-mode with ``mstatus.TW`` = 0) commits in WB like a fence, refetches the
next instruction and puts the core into the wait state: fetch makes no request, so nothing
issues. The core leaves the wait state when ``(mip & mie) != 0`` (MSIP, MTIP, MEIP with their
enables, whatever ``mstatus.MIE``), an NMI is requested, or the debug halt request
``dbg_halt_req_i`` (tied low in ``ib_top`` until the debug unit exists) is high. With the
interrupt enabled (``mstatus.MIE`` = 1 or U-mode) the interrupt is taken before the instruction
after WFI (``mepc`` = pc of WFI + 4); otherwise execution continues after WFI. The wake
condition is registered in the same edge as the interrupt request, so waking adds no cycle to the
latency.

Core clock gating: when the core has been in the wait state for two cycles, its store buffer is
empty and no request is open (fetch, TCM data, drain, device), ``ib_core_clk_ctl`` stops the
core's clock through ``ib_clock_gate``. It enables the clock again in the cycle in which any of
``meip``, ``mtip``, ``msip``, the synchronized NMI, the debug halt request or a DMA write (the
reservation clear) is seen, so the core's edge at the end of that cycle registers it exactly as
without gating. What stays clocked: the interrupt controller and the synchronizers (in the shell
of ``ib_top``), the machine
timer, the core-local register block and device bridge, the TCMs and the AXI slave (DMA goes
on), the NMI synchronizer and the (future) debug unit. What stops: ``ib_core`` (fetch, decode,
execute, LSU, CSRs and counters: ``mcycle`` and the event counters do not count while gated; the
retirement port shows no retirement). A masked pending interrupt (enabled in the controller but
not in ``mie``) keeps the clock running; the core then checks the wake condition itself.

Latency budget
--------------

From E0 (the edge that samples the source high at ``ib_top``) to the retirement of the handler's
first instruction (the instruction at the vector, in ITCM), with WB free to take the interrupt:

=====  ==========================================================================================
edge   event
=====  ==========================================================================================
E0     first synchronizer flop samples the pin high
E1     ``s[n]`` high
E2     tree stage 1
E3     tree stage 2 (candidate)
E4     check stage: ``meip``/``ext_id`` to the core
E5     ``ib_csr`` request register ``intr_valid`` (and the wait-state wake)
c5     WB takes the interrupt (before its slot 0, or with WB empty)
E6     commit redirect to the vector; ``irq_ack_o`` (the controller acts at E7)
c6     F1: fetch of the vector block
c7     F2, c8 DE, c9 IS, c10 EX, c11 ME
c12    WB: the handler's first instruction retires
E13    retirement record on ``retire_o`` (seen in cycle 13)
=====  ==========================================================================================

Nominal latency: 12 cycles to the WB cycle of retirement, 13 edges to its record on the
retirement port. Requirement 3 is measured in this count: from E0 to the edge at which the
record of the handler's first instruction is on ``retire_o`` (E13); a monitor that samples the
retirement port at clock edges sees the record one edge later and counts one more (14). The
target is 20 cycles; the margin of seven cycles covers the cases in which WB
cannot take the interrupt at once: an instruction whose device access or AMO is already performed
is completed first (``wb_noint``), and with WB empty an access in ME that has been granted is
completed first (``me_noint``): a device access from its request, a DTCM AMO from its locked
read's grant (four cycles), a DTCM SC from its write's grant (one cycle), and an operation of the
D-cache's sequenced port from its grant to its answer (at most four cycles: the cache answers
from the lookup, performed or "again"). No request of these is presented while the interrupt is
registered (``intr_valid`` or the NMI request), so none is granted in a cycle in which commit may
take the interrupt, and a stream of them cannot hold it off for more than the one under way; one
that waits for its grant (a DTCM access refused by the bank, a sequenced operation behind held
stores or a hold of the cache) is withdrawn, flushed and run again after the handler. So an AMO on
a D-cache line that misses, a CBO of a dirty line and a FENCE.I with dirty lines add at most four
cycles: the cache answers "again" once it has started the refill, the write-back or the clean
walk, which go on while the handler runs; the operation executed again after MRET finds that work
done or still running (the port stays closed until it has ended) and is then performed
(``make test-top-ftl-irq_dc_lat``: worst 14, 16, 14 and 14 cycles behind an AMO on a missing
line, a CBO.FLUSH of a dirty line, a FENCE.I with 2 and with 16 dirty lines; channel 14 in each
case). An interrupted FENCE.I, CBO or AMO therefore completes at the first execution after which no
interrupt is requested until the work that execution starts has ended and the instruction has got
from ME to its commit (about six cycles); that work depends on what the handlers did since, not on
the cache size (:doc:`dcache`, forward progress): for a FENCE.I the walk of the sets holding a
dirty line (the lines the handlers made dirty since the last walk, about three cycles per such set
plus two per way, and the write-back of each line to its B), for a ``cbo.clean`` or ``cbo.flush``
one write-back, for an AMO nothing more once its refill or exclusive read has been answered (its
line stays in the cache, its read's answer in the uncached path, across the handler's accesses).
``make test-top-<cfg>-irq_dc_load``: 16 dirty lines, the source raised again 20 cycles after each
handler's return: each FENCE.I completes, in 241 cycles with 6 takes (ftl) and in 502 to 544 cycles
with 12 or 13 (channel); ``make test-top-<cfg>-irq_dc_fencei``: handlers that make a line dirty at
every take, the source raised again 1,500 down to 150 cycles after each handler's last store: every
round completes within its bound (in the test), 232 to 330 cycles from its last line store to its
marker in ftl (bounds 768 to 2,594), 534 to 681 in channel (bounds 708 to 2,534);
``make test-top-<cfg>-irq_amo_evict`` and ``irq_amo_nc``: an interrupt during each AMO's refill or
exclusive read, handlers that miss into the AMO's set or use the uncached path: each of the 16 AMOs
completes after one take, in both cases and configurations. On non-cacheable memory an AMO's grant
starts its exclusive read and is answered "again" (one cycle), so the read, and the read of each
retry after a failed write, runs while interrupts are taken; the exclusive write, issued by the
grant of the request asked again once the read is answered, and an SC's write are completed first
and add the time from that grant to the B, as a device access does
(``make test-top-ftl-irq_dc_xlat``: worst 33 cycles behind an amoadd.w on a memory attribute region
with B 10 cycles after the last W, channel the same; behind an LR/SC increment 31 before the data
master registered B, a window the test's sweep no longer reaches; above the target,
:doc:`known_issues`). A divide in EX, a fence waiting
for the store buffer or for posted B responses, or a device access, AMO or SC still waiting for
the store buffer (an AMO or SC also for the stores the D-cache holds) does not delay the interrupt (the interrupt is taken before them; they are
flushed and run again after the handler). A device access on the
peripheral port completes within its single-cycle response; a slower device adds its response
time to the latency. The same budget holds for a higher-priority source preempting a running
handler (its ``mstatus.MIE`` = 1), and for a source arriving while the core is in the wait state
with its clock gated.

Service cost and request rate
-----------------------------

A take of a maskable interrupt costs the core its entry (the commit redirect to the vector and
the refetch, about seven cycles before the handler's first instruction reaches WB), the handler
and its MRET (another redirect and refetch to the interrupted instruction). CSR writes of
``mscratch``, ``mepc``, ``mcause``, ``mtval``, ``mtvec``, ``mie`` and of ``mstatus.MIE``, MPIE
and TW do not refetch (:doc:`csr`, Write ordering and refetch), so a handler that saves and
restores ``mepc`` and ``mstatus`` and opens a nesting window with ``csrsi``/``csrci mstatus``
pays for the redirects of entry and MRET only.

``irq_cost`` measures the take cost of the nesting handlers of ``irq_rand`` (the cycles from the
interrupt's record on the retirement port to the interrupted program's next retirement, over
takes with no other entry in between; ``ib_irq_checker``). ``make test-top-ftl-irq_cost``, ftl,
median (minimum) over the isolated takes (``make test-top-channel-irq_cost``: 49 (45) and 50
(50) cycles):

======================================================  ================  =========================
handler                                                 take cost         every CSR write
                                                                          refetching (before)
======================================================  ================  =========================
vectored, nesting window of 8 (``irq_rand`` profile 1)  47 (45) cycles    71 (69) cycles
direct, nesting window of 12 (profile 2)                51 (50) cycles    74 (74) cycles
======================================================  ================  =========================

The figures before were measured by the same target on the source before the change (not
kept). The largest takes (about 80 cycles in both) were not analysed.

The core serves at most one take per take cost; requests that arrive faster keep it in the
handlers, and the interrupted program then retires nothing until they stop (every take is
correct; the program makes no progress). ``irq_rand`` runs its nesting profiles at one event per
40 cycles per source set: with the handler's take cost of about 75 cycles, when every CSR write
refetched, the level sources held until served accumulated (64 sources in ftl; the channel run,
16 sources, passed) and the ftl program retired nothing but handler code for over a million
cycles, each take matching the controller's model and none
taking a source again without a new request (``ib_irq_checker``'s retake check). With the cost
above the same profile leaves the program progressing; the longest run of cycles in which it
retired nothing is printed by ``irq_rand`` and checked against 20,000 (``make
test-top-ftl-irq_rand``: 1,814 cycles in ftl, 11,227 in channel; on the source before the
change the ftl run fails this check, 269 takes in 20,000 cycles, one per take cost).

Pair with a faulting older instruction: the interrupt is taken before WB slot 0; if in a WB cycle
no interrupt is taken and slot 0 faults, the trap is taken and the younger slot (a store
included) is killed and never performed (its store-buffer entry is dropped); the interrupt is then
taken at the first instruction of the exception handler (when the handler re-enables interrupts)
or after its MRET.

Verification
------------

The controller model and the random interrupt stream check, per configuration, against this
chapter: the source taken (eligible, highest priority, lowest number among equals, within the
delays above), the running level and the stack across takes and MRETs, edge pulses of one cycle,
level sources dropped before they are taken, and the latency figures counted from the pins and the
retirement port against 20 cycles.
