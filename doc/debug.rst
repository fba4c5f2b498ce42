Run-control debug
=================

This chapter specifies the debug unit: the APB4 debug port of ``ib_top``, its crossing into the
core clock domain, the debug registers, run control (halt, resume, single step, halt-on-reset,
EBREAK into debug mode) and debug mode in the core. It also specifies the parts that later
builds add (abstract commands and triggers) so that the register map is fixed now. The section
"What this build implements" at the end says which parts exist in the RTL.

Files: ``rtl/debug/ib_dbg_apb.sv`` (APB4 slave, debug clock domain, and both crossings; in the
shell of ``ib_top``), ``ib_dbg_regs.sv`` (debug
registers, core clock domain, debug reset), ``ib_dbg_core.sv`` (debug-mode state inside
``ib_core``, core reset); hooks in ``ib_commit`` (halt, step and EBREAK entry at WB) and in
``ib_core`` (fetch stop, interrupt mask, counter stop, single issue).

Clocks and resets
-----------------

* Debug clock domain (``dbg_pclk_i``, ``dbg_presetn_i``): the APB4 slave state machine, the
  source of the request crossing, the destination of the response crossing and the
  synchronized core-up flag.
* Core clock with the debug reset (``clk_i``, ``dbg_presetn_i`` synchronized to ``clk_i``): the
  debug registers (``ib_dbg_regs``) and the other ends of both crossings. ``clk_i`` is the
  free-running core clock (not the WFI-gated one), so the registers answer while the core
  sleeps.
* Core clock with the core reset: the debug-mode state (halted, cause, resume PC, step in
  progress) in ``ib_dbg_core`` inside ``ib_core``.

The debug reset is released synchronously in each domain by ``ib_rst_sync``. The core reset does
not reset the debug registers: halt-on-reset, the EBREAK enables and the step control survive a
core reset, and the have-reset flag records it.

APB4 port and clock crossing
----------------------------

Every APB4 transfer is decided in the debug domain as follows.

* The core-reset flag is the core reset (``rst_core_n``) passed through a two-flop ``ib_sync``
  into the debug domain. If it shows the core domain in reset in the first access-phase cycle,
  the transfer completes in the next cycle with ``PSLVERR`` = 1 and ``PRDATA`` = 0, without
  crossing. The flag follows the core reset (and the debug reset) with the synchronizer delay:
  a debugger waits about 5 debug cycles after releasing either reset.
* Otherwise the slave sends {write, word offset, write data, strobes} through an
  ``ib_cdc_handshake`` (request, debug to core) and waits for the answer {read data, error}
  through a second ``ib_cdc_handshake`` (response, core to debug). The register block answers
  a request in the cycle it arrives. ``PREADY`` rises in the cycle after the response arrives.
* Both ends of both crossings are reset by the debug reset only, and the register block runs on
  the free-running core clock, so a transfer that has started crossing always completes, also
  when the core domain enters reset meanwhile: no access hangs while ``clk_i`` runs.
* ``PPROT`` is not checked. A write with ``PSTRB`` other than ``4'b1111`` answers ``PSLVERR`` and
  changes nothing.

Latency of a transfer with the core out of reset (debug clock 100 MHz, core 425 MHz): the
request crosses in 2 to 3 core cycles, the answer in 2 to 3 debug cycles; the access phase lasts
about 4 to 5 debug cycles (``PREADY`` low for 3 to 4 of them). These transfer figures follow from
the crossing cells; they were not measured.

Register map
------------

Offsets are byte offsets in the 4 KiB APB window (``PADDR[11:0]``); registers are 32-bit and
word aligned. An access to any offset not listed as built answers ``PSLVERR`` (read data 0,
nothing written). A write to a read-only register answers ``PSLVERR``.

==========  ==========  ======  ==========================================================
offset      name        access  built
==========  ==========  ======  ==========================================================
``0x000``   DCTRL       RW      yes
``0x004``   DSTATUS     RO      yes
``0x008``   DPC         RW      yes
``0x00C``   DID         RO      yes
``0x010``   ABSCMD      RW      see the end of the chapter
``0x014``   ABSDATA0    RW      see the end of the chapter
``0x018``   ABSADDR     RW      see the end of the chapter
``0x01C``   ABSSTATUS   RW      see the end of the chapter
``0x040``   TCTRL0      RW      see the end of the chapter (trigger n: TCTRLn at ``0x040`` +
                                8n, TADDRn at ``0x044`` + 8n, up to ``0x05C``)
``0x100``   TRCTRL      RW      trace registers ``0x100``-``0x12C``: :doc:`trace`, "Registers"
                                (answered by the trace unit; ``0x130``-``0x13C`` unmapped)
==========  ==========  ======  ==========================================================

DCTRL (reset 0 by the debug reset; the core reset does not change it)

=====  =============  =====================================================================
bit    field          meaning
=====  =============  =====================================================================
0      HALTREQ        write 1: request a halt. Reads 1 while the request is pending; it
                      clears when the core is halted. Writing 0 does not withdraw it.
1      RESUMEREQ      write 1: resume (ignored unless halted). Reads 0.
2      STEP           1: a resume executes one instruction and halts again (cause step)
3      STEPIE         1: interrupts and NMI may be taken while stepping; 0: held off
4      HALTRESET      1: the core halts before its first instruction after every core reset
5      ACKHAVERESET   write 1: clear DSTATUS.HAVERESET. Reads 0.
6      STOPCOUNT      1: the performance counters (mcycle, minstret, mhpmcounters) do not
                      count while the core is halted
8      EBREAKM        1: EBREAK in M-mode enters debug mode instead of the breakpoint exception
9      EBREAKU        1: the same in U-mode
=====  =============  =====================================================================

Other bits are reserved: written as 0, read 0.

DSTATUS (read-only)

=======  ==========  ===================================================================
bits     field       meaning
=======  ==========  ===================================================================
0        HALTED      the core is in debug mode
1        RUNNING     the core is out of reset and not halted
2        HAVERESET   the core domain has been in reset since the last ACKHAVERESET (1 after
                     the debug reset)
3        RESUMEACK   a resume has been taken since the last RESUMEREQ write
10:8     CAUSE       why the core last halted: 1 EBREAK, 2 trigger, 3 halt request, 4 step,
                     5 halt-on-reset (0: never halted since the core reset)
13:12    PRV         privilege at the halt: 0 U-mode, 3 M-mode
=======  ==========  ===================================================================

DPC: the resume PC. Written by the core at every halt (the PC of the next instruction to
execute). A write is accepted only while halted (otherwise ``PSLVERR``); bit 0 is written as 0.
Resume continues at DPC.

DID: ``0x4942_0001`` (identification and version of this register map).

Run control
-----------

Halt. The registered halt request (HALTREQ pending or halt-on-reset pending) reaches ``ib_commit``
as a level and is taken at WB exactly where an interrupt would be taken: before WB slot 0, unless
the memory uop in WB has performed its device access or AMO (then after it), and with WB empty
unless the memory uop in ME has issued a device access, AMO or SC. While the request is high no
new device access, AMO or SC starts (as for a pending interrupt), so a stream of them cannot keep
the halt out. The halt has priority over NMI and interrupts. Taking it flushes the pipeline with
a commit redirect to the halted instruction, writes DPC (that instruction's PC, or the
architectural next PC with WB empty) and the cause, and sets HALTED at the next edge. No
instruction retires in the halt cycle: the retirement port shows nothing, and the instruction at
DPC executes after the resume. A halt request also ends the WFI wait state and wakes the core
clock.

In debug mode (HALTED = 1): fetch makes no request; interrupts and NMI are not taken (they stay
pending); the store buffer drains; with STOPCOUNT the counters stop; the retire watchdog of the
fault collector is paused through ``core_halted`` of ``ib_top``.

Resume. RESUMEREQ while halted makes ``ib_commit`` issue a commit redirect to DPC in the cycle the
request is seen; HALTED clears at the next edge and fetch restarts with that redirect. RESUMEACK
is set.

Single step. A resume with STEP = 1 starts a step: the decoder issues one instruction per cycle
(``single_issue_i`` of ``ib_idu``) and ``ib_commit`` lets only WB slot 0 retire. The first
retirement record (an instruction, an exception or, with STEPIE, an interrupt) ends the step: in
the same WB cycle the pipeline is flushed with a redirect to that record's next PC (the trap
vector after an exception or interrupt), DPC takes it and the core halts with cause step. So
exactly one record appears on the retirement port per step. WFI during a step retires as a no-op
(the wait state is not entered). With STEPIE = 0 interrupts and NMI are held off while stepping.

Halt-on-reset. While the core domain is in reset and HALTRESET = 1, a reset halt becomes pending
in the register block (debug reset domain). After the reset it is taken before the first
instruction reaches WB (WB and ME are empty), with DPC = the boot address and cause 5.

EBREAK. With EBREAKM (M-mode) or EBREAKU (U-mode) set, an EBREAK or C.EBREAK in WB slot 0 enters
debug mode instead of raising the breakpoint exception: no retirement record, DPC = the EBREAK's
PC, cause 1. Resuming at that DPC with the enable still set halts again; a debugger either moves
DPC past it or clears the enable (the EBREAK then raises its exception).

Core reset while halted: the core leaves reset running (unless HALTRESET), HAVERESET is set.

Latencies (core cycles)
-----------------------

* Halt: from the registered halt request of the register block to HALTED: the WB decision is
  made in the cycle the request is high unless WB holds a performed device access or ME one
  that has issued (then when that access has retired), and HALTED rises at the next edge: 1
  cycle without a device access in flight. Measured by ``make test-top-ftl-dbg_halt-c_mix``
  (and ``-channel-``): 1 cycle at every halt; ``dbg_halt-periph`` and ``dbg_halt-irq_nest``
  measured up to 5 (ftl) and 4 (channel) cycles in the last run of both.
* Resume: from the registered resume request to the first retirement record: the redirect to
  DPC in that cycle, then the fetch-to-WB latency of the pipeline. Measured by the same tests:
  8 cycles with the program in the ITCM, up to 17 (ftl, ``dbg_halt-c_mix``) in the last run.

Abstract commands
-----------------

Four registers drive abstract commands. They live in the register block (debug reset) and are
accessible while the core domain is out of reset.

==========  =========  ===================================================================
offset      register   meaning
==========  =========  ===================================================================
``0x010``   ABSCMD     write: start a command (fields below); read: the last value written
                       (also when the command was refused or ignored)
``0x014``   ABSDATA0   data: the value a register or memory read returns, the value a write
                       stores (bytes and halfwords in its low bits)
``0x018``   ABSADDR    memory address of the next memory command
``0x01C``   ABSSTATUS  bit 0 BUSY (read-only): a command is running; bits 10:8 ERR (sticky):
                       the first error since ERR was last cleared; writing 1 to any ERR bit
                       clears the field; other bits read 0
==========  =========  ===================================================================

ABSCMD fields

=======  ========  =========================================================================
bits     field     meaning
=======  ========  =========================================================================
31:28    TYPE      0 register access, 1 memory access; other values: ERR 5, nothing runs
19       POSTINC   memory access: after a command without error, ABSADDR += the access size
18:17    SIZE      memory access: 0 byte, 1 halfword, 2 word; 3 is ERR 5
16       WRITE     1: write (ABSDATA0 into the register or memory); 0: read (into ABSDATA0)
15:0     REGNO     register access: ``0x0000``-``0x0FFF`` the CSR of that number,
                   ``0x1000``-``0x101F`` GPR x0 to x31 (x0 reads 0, a write to it is ignored);
                   with ``HasFpu`` (ftl) ``0x1020``-``0x103F`` FP register f0 to f31 (needs
                   ``mstatus.FS`` not Off, else ERR 3); other values ERR 5. Memory access:
                   ignored.
=======  ========  =========================================================================

Other ABSCMD bits (27:20) are written as 0; a command with any of them set is ERR 5, and so is
a register access with SIZE or POSTINC not 0.

ERR codes: 0 none, 1 command while the core is not halted, 2 access while busy, 3 exception
(misaligned, unmapped, PMP denial, CSR that does not exist or is read-only), 4 bus error,
5 unsupported command.

Rules.

* A command starts only while HALTED = 1, BUSY = 0 and ERR = 0. Written while the core is not
  halted: ERR = 1, nothing runs. Written while BUSY: ERR = 2, the running command goes on.
  Written while ERR is not 0: ignored (ERR unchanged). A write to ABSDATA0 or ABSADDR while BUSY
  is ignored and sets ERR = 2; reads while BUSY return the current contents. None of these
  answers PSLVERR: the status is in ERR.
* BUSY rises at the edge after the ABSCMD write and falls when the command has completed: its
  register write or memory access has been performed, ABSDATA0 holds a read's value, and ABSADDR
  has been incremented. A store is performed once it is written into a TCM or into a unique line
  of the D-cache (a store that waits for a refill or an upgrade counts until its MSHR has written
  the line), or answered on B (a posted store to non-cacheable AXI memory) or on the peripheral
  port; the command waits for every store of the core, as FENCE does.
* A resume request while BUSY waits until the command has completed. No command can leave the
  core running or hang: every access ends with data, an error or the fault collector's timeout
  of its port.
* Register access. CSR ``0x7B1`` (dpc) is the resume PC (DPC, bit 0 written as 0). A CSR access
  runs with M-mode privilege and the effects of a CSR instruction (a write to ``mstatus``
  changes the machine state as ``csrrw`` would; a read of a counter reads its current value).
  A CSR number that does not exist, or a write to a read-only CSR, is ERR 3 and changes nothing;
  so is any CSR number from ``0x7B0`` to ``0x7BF`` other than dpc (debug-only CSRs of the
  command engine). The dpc command completes at the edge after the ABSCMD write: BUSY does not
  read 1.
* Memory access through the core's load-store unit, with M-mode privilege (``mstatus.MPRV`` is
  not applied; PMP entries that bind M-mode are, and with ``mseccfg.MML`` or ``MMWP`` set the
  Smepmp rules for M-mode accesses of :doc:`pmp`), as a load (zero-extended into ABSDATA0) or a
  store of SIZE at ABSADDR. It reaches every region a load or store reaches: the TCMs, the
  D-cache (coherent: a hit is served and written in the cache, a miss refills or, with the
  D-cache disabled, goes uncached), AXI memory, the AXI device region, the peripheral port and
  the core-local page. Errors: a misaligned address, an unmapped address or a PMP denial is
  ERR 3 (no bus access); a bus error (SLVERR or DECERR, a peripheral-port error, a timeout, an
  uncorrectable ECC or parity error) is ERR 4. ABSADDR is not incremented after an error.
  A store that enters the store buffer (TCMs, AXI memory) reports no error to the command: an
  error found when it drains or is performed (an uncorrectable read-modify-write word, a failed
  write-allocate refill, an error answer on B) goes to the fault collector as for any store and
  is not reported in ERR.
* A core reset ends a running command: BUSY falls, ERR is unchanged, and what the command has
  done is undefined.
* A command produces no retirement record, takes no trap, and does not change ``mepc``,
  ``mcause``, ``mtval``, ``mstatus`` or the privilege (apart from a CSR write to them). Error
  events of a memory access go to the fault collector as for any access.

How commands run
~~~~~~~~~~~~~~~~

Files: ``rtl/debug/ib_dbg_abs_regs.sv`` (the four registers and the command checks, inside
``ib_dbg_regs``: debug reset), ``rtl/debug/ib_dbg_abs.sv`` (the command engine, inside
``ib_core``: core reset), definitions in ``rtl/debug/ib_dbg_abs_pkg.sv``.

The register block checks an ABSCMD write against the rules above. The dpc command (REGNO
``0x07B1``) is served at once: a read loads DPC into ABSDATA0, a write drives ABSDATA0 through
the DPC write port of the debug-mode state, both at the edge after the ABSCMD write (BUSY never
reads 1). Any other command is decoded into one of six kinds (GPR read or write, CSR read or
write, memory read or write); the kind, REGNO and SIZE are registered, and BUSY and a
one-cycle start pulse to the engine rise at the edge after the write.

The engine runs every kind as a short sequence of real instructions that the pipeline executes.
While the core is halted the input of the decoder's slot 0 is the engine's instruction instead
of the instruction queue (fetch makes no request while halted), and issue is single (as while
stepping). The instructions are CSR instructions and at most one load or store, so a memory
command takes the load-store unit's own paths and rules: the TCMs, the D-cache (a hit is served
from and written into the cache, a miss refills, uncached with the cache disabled), AXI memory,
the AXI device region and the peripheral port (strongly ordered, issued when oldest), the
core-local page, the PMP check, alignment, and the error events to the fault collector. A CSR
command is a ``csrrs`` (read, no write) or a ``csrrw`` with ``rd`` = x0 (write, no read side
effect), so it has exactly the effect of that instruction. In debug mode the CSR file checks
CSR accesses as in M-mode and gives loads and stores M-mode privilege without ``mstatus.MPRV``
(PMP entries with L set still bind them).

Data moves through four debug-only CSRs of the engine. They exist only in debug mode: outside it
an access to them is an illegal instruction, and an abstract command to any CSR in
``0x7B0``-``0x7BF`` other than dpc is ERR 3.

=========  =================================================================================
CSR        function
=========  =================================================================================
``0x7B2``  data: a read returns ABSDATA0; a write sets the command's result
``0x7B3``  save: holds x1 while a sequence borrows it
``0x7B4``  address: a read returns ABSADDR; writes are ignored
``0x7B5``  save: holds x2 while a memory write borrows it
=========  =================================================================================

================  ===================================================================  =====
kind              sequence                                                             insns
================  ===================================================================  =====
GPR read          ``csrrw x0, 0x7B2, xn``                                              1
GPR write         ``csrrs xn, 0x7B2, x0``                                              1
CSR read          save x1; ``csrrs x1, csr, x0``; ``csrrw x0, 0x7B2, x1``; restore x1  4
CSR write         save x1; ``csrrs x1, 0x7B2, x0``; ``csrrw x0, csr, x1``; restore x1  4
FPR read          save x1; ``fmv.x.w x1, fn``; ``csrrw x0, 0x7B2, x1``; restore x1     4
FPR write         save x1; ``csrrs x1, 0x7B2, x0``; ``fmv.w.x fn, x1``; restore x1     4
memory read       save x1; x1 = ABSADDR; ``lbu``, ``lhu`` or ``lw x1, 0(x1)``;         5
                  data = x1; restore x1
memory write      save x1 and x2; x1 = ABSADDR; x2 = ABSDATA0; ``sb``, ``sh`` or       7
                  ``sw x2, 0(x1)``; restore x1 and x2
================  ===================================================================  =====

(save x1 is ``csrrw x0, 0x7B3, x1``, restore x1 ``csrrs x1, 0x7B3, x0``; x2 likewise with
``0x7B5``.)

The FPR kinds (FP registers) exist with ``HasFpu`` only (REGNO ``0x1020``-``0x103F``). ``fmv.w.x``
writes its FP register after its commit (:doc:`fpu`, *Core integration*), possibly after the
command is done; every later reader of that register (an FP instruction, another abstract
command) waits for the write in the FP scoreboard. ``fcsr``, ``frm`` and ``fflags`` are CSRs
(REGNO ``0x001``-``0x003``). With ``mstatus.FS`` Off the FP instruction or CSR access of the
sequence is illegal: ERR 3.

Commit in debug mode retires these instructions without a retirement record, without counting
``minstret``, without a commit redirect and without moving the architectural next PC. A CSR
write therefore does not refetch: each sequence reads a CSR it wrote only three or more
instructions later, so no read in ME meets a write of the same CSR still in WB, and a command
starts only after the previous one has left the pipeline. An exception of a sequence instruction
takes no trap (``mepc``, ``mcause``, ``mtval``, ``mstatus`` and the privilege stay unchanged);
commit reports it to the engine, and the first one is the command's error: ERR 4 when the
load-store unit marks it a bus error (a load's SLVERR or DECERR, a peripheral-port error, a
timeout, an uncorrectable ECC or parity error; ``wb_bus_err_o`` of ``ib_lsu``), ERR 3 for any
other (misaligned, unmapped, PMP denial, a CSR access refused). The instruction that faults
writes no register; the sequence goes on, so the borrowed GPRs are always restored, but after
the error the data CSR ignores writes and ABSDATA0 keeps its value.

The command is done when every instruction of its sequence has left WB and the stores are
performed (as the rules above define): the store buffer is empty and the D-cache reports every
store drained to it performed (its ``wr_idle_o``, the condition FENCE waits for, :doc:`lsu`). The
engine then answers with a one-cycle done and its outcome. The register block loads a read's
value into ABSDATA0 and increments ABSADDR (POSTINC) if there was no error, records the error
otherwise, and clears BUSY at the same edge. DCTRL.RESUMEREQ reaches the core only while BUSY is
0, so a resume waits for the command. A core reset resets the engine and clears BUSY; the outcome
of a command cut off by it is undefined and ERR is left as it was.

Latencies, in core cycles from the edge after the ABSCMD write (BUSY rises) to the edge where
BUSY falls, measured by ``make test-top-ftl-dbg_abs_lat-c_mix`` and
``make test-top-channel-dbg_abs_lat-c_mix`` at three halts of the program (the same in both
configurations, and the same for every command of a kind, unless said otherwise): GPR read or
write 8; CSR read or write 14 (also a CSR refused, ERR 3); memory read from the DTCM or the ITCM
16 (also a misaligned or unmapped one, ERR 3); memory write into the DTCM 17 (the store written);
memory read from AXI memory 16 for a D-cache hit and, for the first read (a miss; the memory
model's latency is random), 32 in ftl and 33 in channel; peripheral port, with the model
answering in the next cycle, read 19, write 20, a read answered with an error (ERR 4) 19; a
peripheral read answered 240 cycles late 258. Each is two cycles more than while every CSR write
refetched: the issue stage holds a CSR instruction of a sequence behind a writing one
(:doc:`csr`). A memory write into AXI memory (not measured) ends when its store is performed: a
posted store (D-cache disabled, or a non-cacheable address) after its B, a store that misses or
finds its line Shared after its MSHR has written the line unique, a hit on a unique line two
cycles after the store buffer empties (as for FENCE, :doc:`dcache`). The dpc command and a
refused command never set BUSY. One APB transfer takes about 20 core cycles (from the crossing
cells, not measured), so a debugger polling ABSSTATUS after a command into a TCM finds BUSY
already 0.

Why this mechanism: it reuses the data path instead of building a second one. A debug port on
the register file and a private memory port into every memory would need their own arbitration,
D-cache coherence, device ordering, PMP check and error handling, all of which the load-store
unit already has; the cost here is a multiplexer at the decoder's slot-0 input, the four CSRs,
a small sequencer and a few gates in commit. Commands are rare and short (the APB round trip of
one access is longer than any command into a TCM), so running them through the pipeline costs
nothing that matters.

Other effects: the sequence's events reach the performance counters (issue, D-cache misses) and
``mcycle`` counts unless DCTRL.STOPCOUNT is set.

Triggers
--------

Four triggers, each a control register TCTRLn (offset ``0x040`` + 8n) and an address register
TADDRn (``0x044`` + 8n), reset to 0 by the debug reset (they survive a core reset). They are
written over APB at any time; a write takes effect at the next edge for instructions that have
not reached their check point.

TCTRLn fields

=======  ========  =========================================================================
bits     field     meaning
=======  ========  =========================================================================
0        EXEC      match the PC of an instruction (its first byte)
1        LOAD      match the effective address of a load, LR or AMO
2        STORE     match the effective address of a store, SC or AMO
3        M         enabled in M-mode
4        U         enabled in U-mode
6:5      MATCH     0 exact (equal to TADDR); 1 mask: TADDR's trailing ones and the zero
                   above them are don't-care bits (``M = TADDR ^ (TADDR + 1)``, a match when
                   ``(a & ~M) == (TADDR & ~M)``); 2 ``a >= TADDR``; 3 ``a < TADDR`` (unsigned)
7        CHAIN     trigger n fires only when trigger n + 1 matches the same instruction or
                   access too (a range: n with MATCH 2 chained to n + 1 with MATCH 3); CHAIN in
                   trigger 3 is ignored. The action of a chain is that of its last trigger.
8        ACTION    0 breakpoint exception; 1 enter debug mode (DSTATUS.CAUSE = 2)
9        HIT       set when the trigger fires (alone or in a chain); a TCTRL write stores the
                   bit as written (0 clears it); a trigger that fires in the cycle of the write
                   sets it
11:10    TRACE     0 the ACTION above; 1 trace start, 2 trace stop (3 reserved, as 0): a chain
                   whose last trigger has TRACE 1 or 2 is checked by the trace unit on the
                   retired instructions instead of by the core, and never stops an
                   instruction (:doc:`trace`, "Filters and trace triggers")
=======  ========  =========================================================================

Other bits read 0. A trigger with none of EXEC, LOAD, STORE set, or none of M, U, never
matches. The kinds, privilege enables and MATCH of chained triggers are each their own: a
chain fires when each of its triggers matches on its own terms.

Chains and check points, precisely:

* A chain is a maximal run of triggers n .. k in which triggers n .. k - 1 have CHAIN set and
  trigger k has CHAIN clear (or is trigger 3). A trigger without CHAIN whose predecessor has
  none is a chain of one. The triggers of a chain fire together, and only together: the last
  trigger of a chain (the upper bound of a range) never fires alone.
* There are two check points per instruction: the execute check (the instruction's PC, before
  it executes) and, for a load, store, LR, SC or AMO, the data check (its effective address, in
  ME). A trigger matches at a check point only with a kind of that point (EXEC at the execute
  check; LOAD or STORE at the data check, LOAD for loads, LR and AMOs, STORE for stores, SC and
  AMOs). A chain fires when all its triggers match at the same check point, so a chain that
  mixes EXEC with LOAD or STORE triggers never fires. Cache-block operations are not checked.
* An execute-check hit keeps the instruction from executing, so its data check is not made.
  The execute check comes before every exception of the instruction, an instruction access
  fault included (the breakpoint record then carries no instruction bits).
* M and U select the privilege the instruction executes in (``mstatus.MPRV`` does not change
  it for the data check).

Rules.

* Execute triggers are checked before the instruction executes: a hit keeps the instruction from
  executing (no register write, no memory access, no CSR effect). Load and store triggers are
  checked in ME on the access's effective address (the lowest byte address) before the access
  is performed: no store enters the store buffer, no device or peripheral access is made, no
  AMO or SC writes. An address trigger has priority over every other exception of the same
  instruction (misaligned, access fault, illegal instruction).
* The action is precise at the matching instruction, in either slot of a pair: the older slot of
  a pair retires normally when the younger one hits; nothing younger than the hit executes.
  ACTION 0 raises the breakpoint exception (``mcause`` 3, ``mepc`` = the instruction's PC,
  ``mtval`` = the matching address: the PC for an execute trigger, the effective address for a
  load or store trigger). ACTION 1 halts without a retirement record, with DPC = the
  instruction's PC and cause 2; a resume executes that instruction only if the trigger no longer
  matches.
* Triggers are not checked in debug mode (abstract commands never hit). A trigger with ACTION 0
  and M set also fires inside M-mode trap handlers; software that uses it there clears it first.
* When several triggers hit one instruction the action is halt if any of them has ACTION 1; all
  that fire set HIT.
* A trigger fires when its action is taken: the matching instruction reaches WB as the oldest
  instruction and takes the breakpoint exception or the halt. A matching instruction on a wrong
  path, or one that an older exception, an interrupt, NMI or a halt request overtakes, does not
  fire (HIT stays as it was; the instruction is checked again when it executes again).
* A step of an instruction that fires a trigger ends like any other step: with ACTION 0 its
  record is the breakpoint exception and the core halts at the handler (cause step); with
  ACTION 1 the core halts at the instruction with cause trigger and no record.

How triggers are checked
~~~~~~~~~~~~~~~~~~~~~~~~

Files: ``rtl/debug/ib_dbg_trig_regs.sv`` (TCTRLn, TADDRn, HIT; inside ``ib_dbg_regs``, debug
reset), ``ib_dbg_trig.sv`` (the check points, inside ``ib_core``), ``ib_dbg_trig_cmp.sv`` (one
address comparator), ``ib_dbg_trig_pkg.sv`` (fields, the configuration struct, chain and
action functions). The register block drives every trigger's fields to the core as levels
(``dbg_trig_cfg_i`` of ``ib_core``, same clock); the core reports the triggers that fired
(``dbg_trig_fire_o``, a registered one-cycle pulse from ``ib_commit``), which set HIT.

* Execute check, in DE, for both slots: each PC is compared with the four TADDRs. The fired
  triggers mark the decoded uop before it enters the IS register: ``exc`` set with cause
  breakpoint and ``exc_tval`` = the PC, ``trig_hit`` (which triggers fired) and ``trig_halt``
  (the action is a halt). The mark replaces any exception that decode or fetch found (the
  trigger has priority): the decoder sees the instruction as one with a fetch error, so the uop
  has no function unit, operands, destination, memory, CSR or system operation. From IS on the
  instruction is an excepting uop: it issues alone when it is in slot 0 (so no memory uop is
  paired behind it and treated as oldest in ME), makes no memory access, no CSR access and no
  register write, and holds no scoreboard entry.
* Load/store check, in EX, for the memory uop of the pair (the slot with the load-store unit),
  unless it carries an exception already: its base register (after forwarding) and offset are
  compared with the four TADDRs. The fired triggers mark the uop as it enters the ME register
  (``exc_tval`` = the effective address): the fired set, the action and the address are
  registered beside the ME register in the same edge, and the mark is applied to the memory
  slot at that register's output, so ME and everything after it see the marked uop from the
  cycle it enters ME. In ME the registered mark goes to the LSU
  (``me_trig_i``), which treats the uop as it treats a PMP denial: no store-buffer entry, no
  device or peripheral request, no AMO or SC sequence on the DTCM or in the D-cache, and a
  D-cache read of the uop is denied (no refill). A load's TCM or D-cache read that started in
  EX may complete; its data is dropped.
* WB (``ib_commit``): a marked uop with the exception action is taken as the exception it
  carries (cause 3; ``mepc``, ``mtval`` as above), with priority over the LSU's exception of
  the same uop. One with the halt action enters debug mode as an EBREAK does with EBREAKM: no
  retirement record, a commit redirect to its PC, DPC = its PC, cause 2. In slot 1 it is taken
  after slot 0 retires. Interrupts, NMI and a halt request are taken before it (it then
  executes, and is checked, again). The triggers of the uop whose exception or halt is taken
  are reported to HIT in the next cycle.
* Not while halted: both check points are disabled while the core is in debug mode.
* Privilege: the current privilege of the CSR file. It changes only at the commit of a trap or
  a return, which flushes every younger instruction, so every instruction that reaches WB was
  checked with the privilege it executes in.
* A TCTRL or TADDR write takes effect at the edge after the access; an instruction that passed
  its check point before keeps its result.

Timing. Every compare ends in a register (the IS register for the execute check, for the
load/store check a register of the fired triggers beside the ME register, loaded straight from
the compare); what acts later (pairing, the LSU's ME action, commit) reads a registered flag.
The equality and mask tests work on the sum base + offset (one 32-bit adder shared by the four
comparators; offset 0 for the PC); the magnitude tests do not wait for the sum: a carry-save
step folds base + offset - TADDR into one 34-bit addition in parallel with the sum, and the
sum's carry out corrects for the wrap of the address. Each path is thus one adder delay plus a
few gate levels in front of the register, beside the AGU and the decoders; the issue decision
and the TCM request see nothing new, and the ME stall only a registered flag (``me_trig_i``,
beside the PMP denial). After synthesis (``make synth-unit IB_UNIT=ib_dbg_trig
IB_CFG=channel``, WC) the load/store check takes 815 ps from the forwarded base register to the
fired set and action; in ``ib_ex_stage`` they reach their register 70 ps after the port,
without the mark's multiplexers (which follow the register, in the 20 % of the ME register's
outputs): the port budget of :doc:`implementation` gives the check 55 % to 95 % of the cycle.
The comparator is proved equal to the definitions of the four match kinds for all base, offset
and TADDR values by ``dv/formal/ib_dbg_trig_cmp.sby`` (SymbiYosys, ``make formal``, run by CI).

Cost: 12 address comparators (4 per check point), about 40 flops of configuration per
trigger, 5 uop bits, and 37 flops in ``ib_ex_stage`` for the fired set, the action and the
address beside the ME register.

APB timeout
-----------

An access that has started crossing and has no answer within 256 debug-clock cycles (the core
clock stopped) completes with ``PSLVERR`` = 1 and ``PRDATA`` = 0. Until the late answer has
arrived (and is dropped) every further access answers ``PSLVERR`` in its second access-phase
cycle (``PREADY`` low for one cycle, as for an access during a core reset) without crossing;
then accesses cross again. A write that timed out may have been performed.

What this build implements
--------------------------

Built: the APB4 slave and both crossings, PSLVERR for unmapped offsets, read-only writes,
partial strobes and core reset, DCTRL, DSTATUS, DPC and DID, halt, resume, single step
(with STEPIE), halt-on-reset, EBREAK into debug mode per privilege, fetch stop, interrupt and
NMI masking while halted, counter stop (STOPCOUNT), the WFI wake and ``core_halted``.

Built: abstract commands (ABSCMD, ABSDATA0, ABSADDR, ABSSTATUS with every rule above; GPR, CSR,
dpc and memory access through the pipeline as described in "How commands run").

Built: the APB timeout (``ib_dbg_apb``): a counter of the debug cycles a crossed transfer has
waited in the access phase; PREADY with PSLVERR comes in the 258th access-phase cycle (the
counter reaches 256 two cycles after the first). A transfer whose request never entered the
crossing (the request cell still busy with the previous transfer's handshake when the core
clock stopped) times out the same way but leaves no late answer behind.

Built: the four triggers (TCTRLn, TADDRn with every field above; execute, load and store
kinds, the four match kinds, chains, privilege enables, both actions, HIT), checked as
described in "How triggers are checked".

Tests: see :doc:`testplan` and the ``dbg_*`` top-level tests (``dbg_timeout`` stops the core
clock for the APB timeout).
