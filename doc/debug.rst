Run-control debug
=================

This chapter specifies the debug unit: the APB4 debug port of ``ib_top``, its crossing into the
core clock domain, the debug registers, run control (halt, resume, single step, halt-on-reset,
EBREAK into debug mode) and debug mode in the core. It also specifies the parts that later
builds add (abstract commands and triggers) so that the register map is fixed now. The section
"What this build implements" at the end says which parts exist in the RTL.

Files: ``rtl/debug/ib_dbg_apb.sv`` (APB4 slave, debug clock domain), ``ib_dbg_regs.sv`` (debug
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
``0x010``   ABSCMD      RW      no (abstract command; answers PSLVERR in this build)
``0x014``   ABSDATA0    RW      no
``0x018``   ABSADDR     RW      no
``0x01C``   ABSSTATUS   RW      no
``0x040``   TCTRL0..3   RW      no (triggers 0 to 3 up to ``0x05C``, 8 bytes each: control,
                                address)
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
  measured up to 2 (ftl) and 4 (channel) cycles.
* Resume: from the registered resume request to the first retirement record: the redirect to
  DPC in that cycle, then the fetch-to-WB latency of the pipeline. Measured by the same tests:
  8 cycles with the program in the ITCM, up to 16 (channel, ``dbg_halt-c_mix``).

Abstract commands (specified, not built)
----------------------------------------

While halted, ABSCMD starts a register access (GPR x1..x31, a CSR by number, the PC = DPC) or a
memory access through the core's data path (8, 16 or 32-bit, optional auto-increment of ABSADDR)
to the TCMs, the D-cache (coherent), AXI memory, the AXI device region and the peripheral port.
ABSSTATUS has BUSY and a sticky error field (1 command while running, 2 command while busy,
3 access fault, 4 bus error, 5 unsupported). A command while running or busy answers an error
status, never a hang.

Triggers (specified, not built)
-------------------------------

Four triggers: execute address (checked before the instruction executes) and load or store
address (checked in ME); exact, range (two chained triggers) and mask match; action halt (cause
2) or breakpoint exception; a hit in either slot of a pair takes effect precisely at that
instruction.

What this build implements
--------------------------

Built: the APB4 slave and both crossings, PSLVERR for unmapped offsets, read-only writes,
partial strobes and core reset, DCTRL, DSTATUS, DPC and DID, halt, resume, single step
(with STEPIE), halt-on-reset, EBREAK into debug mode per privilege, fetch stop, interrupt and
NMI masking while halted, counter stop (STOPCOUNT), the WFI wake and ``core_halted``.

Not built: abstract register and memory access (ABSCMD, ABSDATA0, ABSADDR, ABSSTATUS answer
PSLVERR), triggers (TCTRL answer PSLVERR). Tests: see :doc:`testplan` and the ``dbg_*``
top-level tests.
