CSRs, privilege and traps
=========================

``ib_csr`` (``rtl/csr``) holds the control and status registers of the machine (M) and user (U)
modes, the privilege mode, the trap-entry and return state changes and the interrupt request.
It sits beside ME and WB: CSR instructions are issued alone, read their CSR and are checked in
ME (value and illegal flag registered into WB) and write it in WB (:doc:`pipeline`).
``ib_counters`` holds the counters and event selectors, ``ib_csr_pmp`` the PMP registers,
``ib_csr_trap`` the trap CSRs (mepc, mcause, mtval, mnepc, mncause), mtvec, mcounteren and the
scratch registers, ``ib_csr_intr`` the registered interrupt and NMI request.

Access rules
------------

A CSR instruction *writes* unless it is CSRRS, CSRRC, CSRRSI or CSRRCI with ``rs1`` (or the
5-bit immediate) equal to zero; CSRRW and CSRRWI always write. Read value: the CSR before the
instruction. Written value: CSRRW ``src``; CSRRS ``old | src``; CSRRC ``old & ~src`` (``src`` =
rs1 or the zero-extended immediate), then legalized per field below (WARL). The write takes
effect at the end of the WB cycle; the core refetches the next instruction only after the writes
listed in *Write ordering and refetch* below.

The read and the access check are made while the instruction is in ME and registered into WB.
Nothing changes the read CSR in between: a trap, an interrupt, an NMI, MRET and MNRET raise the
commit redirect and flush the reading instruction; a CSR instruction is never in ME while a
writing CSR instruction is in WB (the issue rule below); counters are read with their increment
of the ME cycle added (below). ``mip`` and ``time`` are sampled in ME.

Write ordering and refetch
~~~~~~~~~~~~~~~~~~~~~~~~~~

A CSR write refetches the next instruction (commit redirect to pc + 4, ``csr_flush_o`` of
``ib_csr``) only when it changes what the instructions behind it in the pipeline were fetched,
checked or run with:

* ``mstatus`` when the written MPP or MPRV differs from the current one (the privilege of loads
  and stores, used in EX and ME); a write that changes only MIE, MPIE or TW does not refetch;
* ``mnstatus`` (NMIE gates MPRV; MNPP);
* ``menvcfg`` (the cache-block operations allowed in U-mode);
* the PMP registers ``0x3A0``-``0x3EF`` and ``mseccfg`` (fetch is checked in F1, data in EX
  and ME);
* ``mcachectl`` and ``micinval`` (cache enables and operations);
* with ``HasFpu``: ``frm`` and ``fcsr`` (the DYN rounding mode is resolved at decode), and
  ``mstatus`` when the written FS differs from the current one (FS Off makes F instructions
  illegal at decode).

Every other write takes effect in order without a flush: ``mscratch``, ``mepc``, ``mcause``,
``mtval``, ``mtvec``, ``mie``, ``mip`` (writes ignored), ``mcounteren``, ``mcountinhibit``, the
counters and event selectors, ``mnscratch``, ``mnepc``, ``mncause`` and the registers whose writes
are ignored. Their readers see the write in order:

* a CSR instruction behind a writing CSR instruction is held in IS while the writer is in EX
  (``ib_issue``): it reads in ME in the cycle after the writer's WB cycle, one cycle later than
  without the writer; a CSR instruction that only reads holds nothing back;
* ``mtvec``, ``mepc`` and ``mnepc`` are read by WB itself (trap entry, MRET, MNRET), in the
  cycle after the write at the earliest;
* the interrupt request is registered from the next values of ``mie``, ``mstatus.MIE`` and
  ``mnstatus.NMIE`` (below), so a write that enables an interrupt has it taken before the next
  instruction in WB (``mepc`` = that instruction), and a write that disables it leaves no request
  in the cycle after; an interrupt registered before the write is taken before the write (which
  then does not commit);
* a counter written in WB is read by a CSR instruction in ME one cycle later at the earliest,
  with the increment of that cycle (the writing cycle does not count).

The directed test ``prog:csr_b2b`` (both configurations) runs these sequences back to back, with
every retirement checked by the reference model.

FP state (``HasFpu``): a CSR instruction on ``fflags``, ``frm``, ``fcsr`` or ``mstatus`` waits in
IS until no FP-unit operation or FLW is in flight and the FP unit is idle (:doc:`fpu`, *Core
integration*), so its read sees every older FP result, accrued flag and Dirty update, and its
write never meets one.

An access raises an illegal-instruction exception (cause 2, ``mtval`` = the instruction
encoding) and changes nothing when:

* the address is not in the map below;
* it writes a read-only address (address bits [11:10] = 11: 0xC00-0xCFF, 0xF11-0xF15);
* it comes from U-mode and address bits [9:8] are not 00 (every M-mode CSR);
* it comes from U-mode, reads a user counter (0xC00-0xC1F, 0xC80-0xC9F) and the
  ``mcounteren`` bit of that counter (address bits [4:0]) is 0.

Writes to fields not listed, and to registers marked "writes ignored", are legal and have no
effect.

CSR map
-------

Access: RO read-only (write is illegal), RW read-write, RWI read-write with writes ignored,
URO user read-only.

=============  ================  ======  ============================================================
address        name              access  fields, reset value
=============  ================  ======  ============================================================
0xF11          mvendorid         RO      ``Cfg.MvendorId``
0xF12          marchid           RO      ``Cfg.MarchId``
0xF13          mimpid            RO      ``Cfg.MimpId``
0xF14          mhartid           RO      ``hart_id_i``
0xF15          mconfigptr        RO      0
0x300          mstatus           RW      MIE [3], MPIE [7], MPP [12:11], MPRV [17], TW [21]; with
                                         ``HasFpu`` FS [14:13] (all four values; Off at reset;
                                         Dirty when an FP register or fcsr is written) and SD
                                         [31] (read-only: FS = Dirty); all others 0. Reset 0
                                         (MPP = U)
0x301          misa              RWI     ``ib_isa_pkg::MISA_VALUE`` (RV32, A C I M U), with F [5]
                                         when ``HasFpu``
0x001          fflags            RW      ``HasFpu`` only: NV [4], DZ [3], OF [2], UF [1], NX [0];
                                         FP-unit flags accrue into it. Reset 0
0x002          frm               RW      ``HasFpu`` only: rounding mode [2:0] (any value; a
                                         reserved one makes DYN instructions illegal). Reset 0
0x003          fcsr              RW      ``HasFpu`` only: frm [7:5], fflags [4:0]. Reset 0.
                                         ``fflags``, ``frm`` and ``fcsr`` are illegal while FS is
                                         Off
0x304          mie               RW      MSIE [3], MTIE [7], MEIE [11]; others 0. Reset 0
0x305          mtvec             RW      MODE [0] (bit 1 reads 0), BASE [31:2]. Reset
                                         ``Cfg.MtvecReset``
0x306          mcounteren        RW      CY [0], TM [1], IR [2], HPM3..HPM10 [10:3]; others 0.
                                         Reset 0
0x30A          menvcfg           RW      CBIE [5:4] (the reserved value 10 reads 00), CBCFE [6];
                                         others 0. Reset 0
0x310          mstatush          RWI     0 (MBE = 0: little-endian)
0x31A          menvcfgh          RWI     0
0x320          mcountinhibit     RW      CY [0], IR [2], HPM3..HPM10 [10:3]; TM [1] and others 0.
                                         Reset 0
0x323-0x32A    mhpmevent3..10    RW      event selector [4:0]; others 0. Reset 0
0x32B-0x33F    mhpmevent11..31   RWI     0
0x340          mscratch          RW      [31:0]. Reset 0
0x341          mepc              RW      [31:1]; bit 0 reads 0. Reset 0
0x342          mcause            RW      [31:0]. Reset 0
0x343          mtval             RW      [31:0]. Reset 0
0x344          mip               RWI     MSIP [3] = ``irq_i.msip``, MTIP [7] = ``irq_i.mtip``,
                                         MEIP [11] = ``irq_i.meip`` (read-only bits); others 0
0x3A0-0x3A3    pmpcfg0..3        RW      four 8-bit entries each: R [0], W [1], X [2], A [4:3],
                                         L [7]; bits 6:5 read 0. Entries from ``Cfg.PmpRegions``
                                         on read 0. Reset 0
0x3A4-0x3AF    pmpcfg4..15       RWI     0
0x3B0-0x3BF    pmpaddr0..15      RW      address bits [33:2]; entries from ``Cfg.PmpRegions`` on
                                         read 0. Reset 0
0x3C0-0x3EF    pmpaddr16..63     RWI     0
0x740          mnscratch         RW      [31:0]. Reset 0
0x741          mnepc             RW      [31:1]; bit 0 reads 0. Reset 0
0x742          mncause           RW      [31:0]. Reset 0
0x744          mnstatus          RW      NMIE [3] (set only), MNPP [12:11]; MNPV [7] and others 0.
                                         Reset 0 (NMIE = 0, MNPP = U)
0x747          mseccfg           RW      Smepmp: MML [0] (set only), MMWP [1] (set only), RLB
                                         [2]; others 0 (:doc:`pmp`). Reset 0
0x757          mseccfgh          RWI     0
0x7C0          mcachectl         RW      IC_EN [0], DC_EN [1] (reset 1 each); OP [6:4] (write
                                         only, reads 0): 1 I-cache invalidate-all, 2 D-cache
                                         clean-all, 3 D-cache invalidate-all, 4 D-cache
                                         flush-all, others ignored; IC_BUSY [8], DC_BUSY [9]
                                         (read only): the cache's walk is running
0x7C1          micinval          W       write: invalidate the I-cache line holding the written
                                         address; reads 0
0xB00          mcycle            RW      cycle count [31:0]. Reset 0
0xB02          minstret          RW      retired-instruction count [31:0]. Reset 0
0xB03-0xB0A    mhpmcounter3..    RW      event count [31:0]. Reset 0
               10
0xB0B-0xB1F    mhpmcounter11..   RWI     0
               31
0xB80          mcycleh           RW      cycle count [63:32]
0xB82          minstreth         RW      retired-instruction count [63:32]
0xB83-0xB8A    mhpmcounter3h..   RW      event count [63:32]
               10h
0xB8B-0xB9F    mhpmcounter11h    RWI     0
               ..31h
0xC00          cycle             URO     mcycle [31:0]; U-mode needs ``mcounteren.CY``
0xC01          time              URO     ``mtime_i`` [31:0]; U-mode needs ``mcounteren.TM``
0xC02          instret           URO     minstret [31:0]; U-mode needs ``mcounteren.IR``
0xC03-0xC1F    hpmcounter3..     URO     mhpmcounterN [31:0] (0 from 11 on); U-mode needs
               31                        ``mcounteren`` bit N
0xC80-0xC9F    cycleh ..         URO     upper halves of the above, same ``mcounteren`` bits
               hpmcounter31h
=============  ================  ======  ============================================================

The number of event counters is ``Cfg.HpmCounters`` (8 in both shipped configurations,
checked at elaboration to be 0..29); counters and selectors past it read 0 with writes ignored,
and their ``mcounteren`` and ``mcountinhibit`` bits read 0.

Debug-only CSRs
~~~~~~~~~~~~~~~

Four CSRs exist only while the core is halted (debug mode); outside it an access to them, as to
any number from ``0x7B0`` to ``0x7BF``, is an illegal instruction. They belong to the
abstract-command engine (``ib_dbg_abs``), which feeds the pipeline the instructions that use
them; the CSR file returns their read value and the engine takes their writes from commit.
``dpc`` (``0x7B1``) is not one of them: an abstract command serves it from the debug-mode state
directly (:doc:`debug`, How commands run).

=============  ================  ======  ============================================================
address        name              access  fields, reset value
=============  ================  ======  ============================================================
0x7B2          dscratch0         RW      read: ABSDATA0; write: the command's result (not reset)
0x7B3          dscratch1         RW      x1 saved by a command sequence (not reset)
0x7B4          dbgaddr           RWI     read: ABSADDR
0x7B5          dscratch2         RW      x2 saved by a command sequence (not reset)
=============  ================  ======  ============================================================

In debug mode the access check treats the core as M-mode whatever its privilege (so the
sequences reach every machine CSR), and loads and stores run with M-mode privilege without
``mstatus.MPRV``.

WARL legalization
~~~~~~~~~~~~~~~~~

* ``mstatus.MPP``, ``mnstatus.MNPP``: a written 11 stores M, any other value stores U.
* ``mtvec``: MODE stores bit 0 of the written mode (2 becomes direct, 3 vectored).
* ``mepc``, ``mnepc``: bit 0 is always 0.
* ``mnstatus.NMIE``: writing 1 sets it; writing 0 has no effect (Smrnmi).
* ``mhpmevent``: bits [4:0] are stored; selectors 1 to 15 count an event, all other values
  count nothing.
* ``pmpcfg``: W is stored only together with R (R = 0, W = 1 is reserved) unless
  ``mseccfg.MML`` is set; an entry with L = 1 ignores writes to its configuration byte and its
  ``pmpaddr``; ``pmpaddr[i]`` also ignores writes when entry i+1 has L = 1 and A = TOR; while
  ``mseccfg.RLB`` is set neither lock applies. With MML set and RLB clear a byte with L = 1 and
  X = 1, or with L = 1, R = 0 and W = 1, is ignored unless R, W and X are all 1.
* ``mseccfg``: MML and MMWP are set by writing 1 and cleared only by reset; RLB is written
  as given unless it is 0 while some entry has L = 1 (then it stays 0 until reset).

PMP: the checks, the granularity (4 bytes, NA4 selectable) and the effect of ``mstatus.MPRV``
on loads and stores are specified in :doc:`pmp`.

Counters and performance events
-------------------------------

``mcycle`` counts every cycle; ``minstret`` counts the instructions retired (``RET_INSN``) per
cycle, 0, 1 or 2; ``mhpmcounterN`` counts the cycles in which the event bit chosen by
``mhpmeventN`` is set. Each counter stops while its ``mcountinhibit`` bit is 1. A CSR write to a
counter half replaces that half at the end of the WB cycle, and the counter does not also count
in that cycle (the other half keeps its value): ``csrw minstret`` does not count itself. A
CSR read of ``minstret`` returns the instructions retired before the reading instruction.
The read is made in ME, a cycle before WB: ``ib_counters`` returns the counter plus its
increment of that cycle (``mcycle`` 1, ``minstret`` the instructions WB retires in it, an
event counter its registered event), so the value is the one the counter holds in the WB
cycle, as if it were read there.

Timing: the retirement count (``instret_i``, commit's WB decision) arrives late in the cycle,
behind the WB round trip through commit and the CSR file (port budget 70 %,
:doc:`implementation`). An increment of 0, 1 or 2 changes bit 0 by its low bit and adds one to
bits [63:1] when it carries into bit 1; ``minstret[63:1]`` + 1 (and the same of the counter a
read returns) is formed from the register alone, as a bitwise incrementer, and the late count
gives only bit 0 and the carry that selects it. After synthesis (``make synth-unit
IB_UNIT=ib_csr IB_CFG=channel``, WC): +6.4 ps of slack from ``instret_i`` into ``minstret`` (+61.8 ps on the source before the counters shared one function for the late increment; the netlists differ, the logic is proved equivalent).

The event vector (``ib_pkg::ib_perf_t``) is registered before it is counted, so a counter
counts an event one cycle after it happens.

========  ========  ======================================================================
selector  bit       event (one per cycle)
========  ========  ======================================================================
1         0         cycle
2         1         I-cache miss (0: fetch reports no miss)
3         2         D-cache miss: one per MSHR allocation (``perf_miss_o``)
4         3         dual issue: EX took two instructions
5         4         issue empty: IS had nothing to issue
6         5         issue stall: IS held an instruction (scoreboard or back end)
7         6         branch resolved: a control transfer was resolved in EX
8         7         mispredict: the direction or target of the control transfer (or BTB
                    alias) resolved in EX was wrong; the redirect of a pair with two
                    candidates whose slot 0 was predicted right is not counted
9         8         divider busy: EX waited for the divider
10        9         load-use stall: IS held a consumer of a late producer in EX
11        10        device wait: ME waited for a device access
12        11        store-buffer full: a store waited for a store-buffer entry
13        12        interrupt or NMI taken
14        13        exception taken
========  ========  ======================================================================

Privilege, traps and returns
----------------------------

The privilege mode resets to M. State changes, at the end of the WB cycle:

==================  ========================================================================
event               effect
==================  ========================================================================
exception           mepc = pc of the instruction, mcause = cause, mtval = tval,
                    MPIE = MIE, MIE = 0, MPP = privilege, privilege = M; pc = mtvec base
interrupt           as an exception with mcause = 0x8000_0000 + code and mtval = 0; pc =
                    base, or base + 4 x code in vectored mode
NMI                 mnepc = pc, mncause = 0x8000_0000, MNPP = privilege, NMIE = 0,
                    privilege = M; pc = ``Cfg.NmiVector``. mstatus, mepc, mcause unchanged
MRET (M-mode)       MIE = MPIE, MPIE = 1, privilege = MPP, MPP = U, MPRV = 0 when the new
                    privilege is U; pc = mepc
MNRET (M-mode)      NMIE = 1, privilege = MNPP, MPRV = 0 when the new privilege is U; pc =
                    mnepc
==================  ========================================================================

Exception causes: 1 instruction access fault, 2 illegal instruction, 3 breakpoint (EBREAK,
``mtval`` = pc), 4/6 load/store address misaligned, 5/7 load/store access fault (``mtval`` = the
address), 8 ECALL from U-mode, 11 ECALL from M-mode. There is no instruction-address-misaligned
exception (compressed instructions make every target legal).

Interrupt codes: 3 machine software (``mip.MSIP``), 7 machine timer (``mip.MTIP``), 16 + n
external source n of the interrupt controller (``irq_i.ext_id``, shown as ``mip.MEIP`` and
enabled by ``mie.MEIE``). Priority NMI > external > software > timer. A maskable interrupt is
enabled when ``mnstatus.NMIE`` = 1 and (U-mode or ``mstatus.MIE`` = 1) and its ``mie`` bit is
set; an NMI when ``mnstatus.NMIE`` = 1. Because NMIE resets to 0 (Smrnmi), start-up code
must set it (``csrsi mnstatus, 8``) before any interrupt or NMI is taken. An exception taken
while NMIE = 0 traps through ``mtvec`` like any other (the RNMI exception-trap handler address
of this design is the ``mtvec`` target): ``mepc``, ``mcause``, ``mtval`` and ``mstatus`` are
written, NMIE stays 0 and ``mnepc``, ``mncause`` are kept, so MRET returns into the NMI
handler.

MRET, MNRET in U-mode and WFI in U-mode with ``mstatus.TW`` = 1 are illegal instructions.
WFI otherwise commits, refetches the next instruction and holds fetch until ``(mip & mie) != 0``,
an NMI or a debug halt request (``wfi_wake_o``, registered; :doc:`irq`).

Ports of ``ib_csr``
-------------------

===============================  ===  ============================================================
port                             dir  function
===============================  ===  ============================================================
``hart_id_i``, ``mtime_i``       in   mhartid, time
``irq_i``                        in   ``ib_irq_t``
``rd_valid_i``                   in   a valid CSR instruction is in ME slot 0 and moves to WB:
                                      load the read value and the check
``rd_addr_i``                    in   its address (read and check in ME)
``rd_write_i``                   in   it writes (rule above; for the read-only check)
``csr_valid_i``                  in   a CSR instruction is in WB slot 0 (valid, no earlier
                                      exception): qualifies ``csr_illegal_o``
``csr_addr_i``, ``csr_op_i``     in   address (write), ``ib_csr_op_e``
``csr_write_i``                  in   the instruction writes (rule above)
``csr_src_i``                    in   source operand
``csr_commit_i``                 in   it commits this cycle: perform the write
``csr_rdata_o``                  out  old value (read in ME, registered)
``csr_illegal_o``                out  access refused (checked in ME, registered)
``trap_valid_i``                 in   exception or interrupt taken (not NMI)
``trap_cause_i``, ``_epc_i``,    in   mcause, mepc, mtval values
``trap_tval_i``
``nmi_valid_i``, ``nmi_epc_i``   in   NMI taken, mnepc value
``mret_i``, ``mnret_i``          in   MRET / MNRET committed
``instret_i[1:0]``               in   instructions retired this cycle
``perf_i``                       in   ``ib_perf_t``
``priv_o``                       out  privilege mode
``tw_o``                         out  ``mstatus.TW``
``mtvec_o``, ``mepc_o``,         out  for the commit redirect
``mnepc_o``
``intr_valid_o``                 out  registered maskable interrupt request
``intr_code_o[7:0]``             out  its code (3, 7 or 16 + n)
``intr_cause_o[4:0]``            out  its ``mip`` bit (3, 7 or 11), registered with it
``intr_ext_id_o[6:0]``           out  n for the external one, else 0, registered with it
``nmi_req_o``                    out  registered NMI request
``pmp_entry_o``                  out  decoded PMP entries for the checkers (:doc:`pmp`)
``data_priv_o``                  out  effective privilege of loads and stores: ``mstatus.MPP``
                                      when in M-mode with MPRV = 1 and NMIE = 1, else the
                                      privilege
===============================  ===  ============================================================
