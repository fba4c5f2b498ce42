Physical memory protection
==========================

This chapter specifies the physical memory protection (PMP) of Ibadan-CPU: its registers, how an
address is matched against an entry, which access needs which permission, the faults, and where
in the pipeline the checks are made. The rules follow the RISC-V Privileged Architecture
specification, section "Physical Memory Protection", for a machine with M and U modes and no
address translation; the choices that specification leaves open are fixed here. The machine
also implements Smepmp, as the RISC-V specification "PMP Enhancements for memory access and
execution prevention on Machine mode (Smepmp)", version 1.0, gives it (section "Smepmp" below).
The CSR encodings are those of :doc:`csr`.

Files: ``rtl/csr/ib_csr_pmp.sv`` (registers, ``mseccfg``, legalization, per-entry decode at
the CSR write),
``rtl/csr/ib_pmp_pkg.sv`` (decoded entry struct), ``rtl/csr/ib_pmp_match.sv`` (match vector of
one address), ``rtl/csr/ib_pmp_grant.sv`` (per-entry grant from registered state),
``rtl/csr/ib_pmp_sel.sv`` (lowest-numbered matching entry's grant), ``rtl/csr/ib_pmp_perm.sv``
(both in one stage).

Entries and registers
---------------------

The number of entries is ``Cfg.PmpRegions`` (16 in ftl, 4 in channel; checked at elaboration to
be 0 to 16). Entry ``i`` has the configuration byte ``pmp{i}cfg`` (byte ``i mod 4`` of
``pmpcfg{i/4}``) and the address register ``pmpaddr{i}``.

Configuration byte: R [0], W [1], X [2], A [4:3], L [7]; bits [6:5] read 0.

==========  =====  =====================================================================
A           name   region
==========  =====  =====================================================================
0           OFF    none: the entry matches no address
1           TOR    top of range: ``pmpaddr{i-1} <= w < pmpaddr{i}`` (``i = 0``: ``0 <= w``)
2           NA4    naturally aligned four bytes: ``w == pmpaddr{i}``
3           NAPOT  naturally aligned power of two, 8 bytes or more (below)
==========  =====  =====================================================================

``pmpaddr{i}`` holds bits [33:2] of an address (the full 32-bit register is writable). Physical
addresses are 32 bits wide; an access at byte address ``a`` is compared as the 32-bit value
``w = {2'b00, a[31:2]}`` (address bits 33:2, bits 33:32 zero).

NAPOT: when ``pmpaddr{i}`` ends in ``k`` one bits above a zero bit (``k >= 0``), the region is
``2**(k+3)`` bytes and ``w`` matches when it equals ``pmpaddr{i}`` in every bit above bit ``k``
(bits ``k`` down to 0 are not compared). ``k = 0`` is 8 bytes, ``k = 29``
(``pmpaddr = 0x1FFF_FFFF``) is 4 GiB at address 0. A register of all ones compares no bit and
matches every address.

Granularity
~~~~~~~~~~~

The PMP granularity is 4 bytes (G = 0 in the terms of the Privileged specification): every bit
of ``pmpaddr`` is stored, NA4 is selectable and TOR bounds are multiples of 4 bytes. Because
every data access is naturally aligned (misaligned ones trap) and at most 4 bytes wide, it lies
inside one 4-byte granule and an entry either matches all of its bytes or none; there is no
partial match.

WARL legalization and lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

* A written configuration byte stores R, X, A and L as written; W is stored only together with
  R (R = 0, W = 1 is reserved and stores W = 0) while ``mseccfg.MML`` is 0; with MML set it is
  stored as written (a shared region, below). Bits [6:5] store 0.
* Every A value is legal (NA4 included, G = 0).
* An entry with L = 1 ignores writes to its configuration byte and to its ``pmpaddr``. When entry
  ``i+1`` has L = 1 and A = TOR, ``pmpaddr{i}`` also ignores writes. The other bytes of the same
  ``pmpcfg`` register are written normally. L is cleared only by reset, or by a write while
  ``mseccfg.RLB`` is set (below), which lifts both lock rules.
* ``pmpcfg`` registers and ``pmpaddr`` registers past ``Cfg.PmpRegions`` (and ``pmpcfg4`` to
  ``pmpcfg15``, ``pmpaddr16`` to ``pmpaddr63``) read 0 and ignore writes.
* Reset: every entry OFF, unlocked, permissions and addresses zero.

Permission check
----------------

Effective privilege
~~~~~~~~~~~~~~~~~~~

* Instruction fetch: the current privilege mode.
* Loads, stores, LR, SC, AMOs, cache-block operations and device accesses: the effective
  privilege, which is ``mstatus.MPP`` when the current privilege is M, ``mstatus.MPRV`` = 1
  and ``mnstatus.NMIE`` = 1, and the current privilege otherwise (Smrnmi: while NMIE is 0 the
  hart behaves as if MPRV were 0; MPRV is cleared by MRET and MNRET returning to U-mode,
  :doc:`csr`).

The effective privilege also drives the ``user`` bit of the requests: ``ib_imem_req_t.user`` is
set for a U-mode fetch, ``ib_tcm_req_t.user`` and ``ib_dev_req_t.user`` for a data access whose
effective privilege is U. The store-buffer drain carries ``user = 0`` (its stores were checked
before they entered the buffer).

Rule
~~~~

For an access at address ``a`` with effective privilege ``p`` that needs permission ``perm``:

1. Find the lowest-numbered entry ``i`` that matches ``w``.
2. If there is one: the access is allowed when ``p`` = M and ``L{i}`` = 0; otherwise it is
   allowed exactly when entry ``i`` grants ``perm`` (so a locked entry applies to M-mode too).
   With ``mseccfg.MML`` set the entry's grant comes from the Smepmp table below instead.
3. If no entry matches: allowed in M-mode, denied in U-mode. With ``mseccfg.MMWP`` set an
   M-mode access is denied too; with ``mseccfg.MML`` set an M-mode fetch is denied (loads and
   stores stay allowed unless MMWP).

Permission needed per access:

===========================================  ===========  =====================================
access                                       permission   fault when denied
===========================================  ===========  =====================================
instruction fetch (each granule, below)      X            instruction access fault (1)
load, LR                                     R            load access fault (5)
store, SC                                    W            store/AMO access fault (7)
AMO                                          R and W      store/AMO access fault (7)
CBO.CLEAN, CBO.FLUSH, CBO.INVAL              R or W       store/AMO access fault (7)
FENCE, FENCE.I                               none         (not checked)
===========================================  ===========  =====================================

Device accesses (peripheral port, core-local registers, AXI device region) are loads and stores
and are checked the same way. The check uses the access address (``rs1 + imm``; for LR, SC,
AMO and CBO the address in ``rs1``).

Instruction fetch
~~~~~~~~~~~~~~~~~

A fetch block is 8 bytes, two granules. Each granule is checked for X; a halfword inherits the
result of its granule. An instruction is denied when any of its halfwords is denied: a 32-bit
instruction whose halfwords lie in two granules (offset 2 in the block) or in two blocks (offset
6) needs X in both. The instruction access fault is taken only when the instruction reaches
commit (a wrong-path fetch never traps); ``mtval`` is the address of the first denied halfword:
``pc`` when the first halfword is denied, ``pc + 2`` when only the second is.

Faults and their order
~~~~~~~~~~~~~~~~~~~~~~

A PMP fault is precise, in either slot: the instruction does not retire, ``mepc`` is its pc,
``mcause`` the cause above, ``mtval`` the access address (data) or the halfword address
(fetch). For a data access the order is: address misaligned (4, 6), then the access fault (5, 7)
of an unmapped address or of a PMP denial (same cause and ``mtval``). A denied access has no
effect: no TCM write, no store-buffer entry, no device access, no AXI cycle, no reservation set;
a denied load may have read a TCM word in EX (no state changes; an ECC event of that read is
reported as for any read) and its data is dropped.

State changes
~~~~~~~~~~~~~

PMP CSR writes, mstatus writes, traps and returns take effect at the end of the WB cycle and
refetch (commit redirect). Every younger instruction is flushed, so a check made in F1, EX or ME
always uses the PMP state and privilege that hold for its instruction.

Smepmp
------

``mseccfg`` (``0x747``, fields in :doc:`csr`) holds three bits, each reset to 0
(Smepmp specification, section "Smepmp software discoverability and mseccfg" and the
sections on each bit):

* MML [0], machine mode lockdown: once set it stays set until reset (writes of 0 are
  ignored). With MML set the L bit of an entry no longer means "locked, also for M": an entry
  with L = 1 is an M-mode rule and one with L = 0 a U-mode rule; an access of the other mode
  that matches it is denied. R = 0 with W = 1 is stored and, with the locked R = W = X = 1,
  marks the shared regions. M-mode fetches need a matching rule.
* MMWP [1], machine mode whitelist policy: once set it stays set until reset. An M-mode
  access that matches no entry is denied (MML or not).
* RLB [2], rule locking bypass: while set, entries with L = 1 ignore no write (their
  ``pmpcfg`` byte and ``pmpaddr``, and the ``pmpaddr`` below a locked TOR entry, are written
  as if unlocked), and under MML the refused encodings below are stored. A write sets or
  clears RLB freely except when RLB is 0 and some entry (enabled or not) has L = 1: then RLB
  keeps 0 until reset.

``mseccfgh`` (``0x757``) reads 0 and ignores writes; the Zkr seed bits (USEED, SSEED) of
``mseccfg`` read 0 (no Zkr). Both CSRs are M-mode CSRs (an access from U-mode is an illegal
instruction). A write of ``mseccfg`` refetches, as a PMP register write does. With
``Cfg.PmpRegions`` = 0, ``mseccfg`` reads 0 and ignores writes.

Truth table with MML set (Smepmp specification, section "Truth table when mseccfg.MML is
set"); the permission an entry grants to an access of each mode:

=====  ===================  ===================  ===========================================
LRWX   M-mode               U-mode               region
=====  ===================  ===================  ===========================================
0000   none                 none                 inaccessible
0001   none                 X                    U execute-only
0010   R, W                 R                    shared data
0011   R, W                 R, W                 shared data
0100   none                 R                    U read-only
0101   none                 R, X                 U read/execute
0110   none                 R, W                 U read/write
0111   none                 R, W, X              U read/write/execute
1000   none                 none                 locked inaccessible
1001   X                    none                 M execute-only
1010   X                    X                    locked shared code
1011   R, X                 X                    locked shared code
1100   R                    none                 M read-only
1101   R, X                 none                 M read/execute
1110   R, W                 none                 M read/write
1111   R                    R                    locked shared data (read-only)
=====  ===================  ===================  ===========================================

The permission each access needs (R, W, R and W, R or W, X) is that of the table in "Permission
needed per access" above.

Writes refused under MML: while MML is set and RLB is 0, a configuration byte (after the R/W
rule) with L = 1 that adds an executable M-mode rule or a locked shared-code rule (X = 1, or
R = 0 with W = 1, except R = W = X = 1) is ignored: that byte keeps its value, the other bytes
of the same ``pmpcfg`` write are stored (Smepmp specification, section on mseccfg.MML: "adding
a rule with executable privileges that either is M-mode-only or a locked Shared-Region is not
possible"). Such rules are set up while RLB is set, then RLB is cleared.

Debug mode: an abstract memory command's load or store has M-mode privilege (:doc:`debug`), so
with MML set it is checked against the M-mode rules and the shared regions of the table, and
with MMWP set it is denied where no entry matches (ERR 3, no bus access), as an M-mode load or
store would be. The commands fetch nothing, so the fetch rules do not apply to them.

Implementation: MML and MMWP are registers in ``ib_csr_pmp`` and are copied into every decoded
entry (``mml``, ``mmwp`` of ``ib_pmp_entry_t``) so the checkers need no further port. In
``ib_pmp_perm`` each entry's grant for the access (its R, W, X for the privilege from L, R, W,
X and MML, then the permission needed) is computed from those registered fields, the
privilege and the access kind, beside ``ib_pmp_match`` and not behind it; the priority pick then
selects one grant bit. So the fetch check in F1 (both granules), the I-cache's PMP gate on a
line fill and its prefetch check, and the data check (match in EX, permission in ME) keep
their stages; the path behind the match is the 16-way pick of one bit, as before.

Implementation
--------------

Decode at the CSR write
~~~~~~~~~~~~~~~~~~~~~~~

``ib_csr_pmp`` keeps, beside ``pmpcfg`` and ``pmpaddr``, a registered compare mask per entry,
``care{i}``, computed from the value written to ``pmpaddr{i}`` (or to the A field) in the WB
cycle of the write and loaded at the same clock edge:

* NAPOT: ``care[j] = |~pmpaddr[j-1:0]`` for ``j >= 1``, ``care[0] = 0`` (the bits above the
  lowest zero bit);
* NA4: all ones;
* TOR and OFF: not used.

``ib_csr_pmp`` exports one decoded entry per implemented entry (``ib_pmp_pkg::ib_pmp_entry_t``:
MML, MMWP, mode, L, R, W, X, ``pmpaddr``, ``care``). The TOR lower bound of entry ``i`` is the exported
``pmpaddr{i-1}`` (zero for entry 0).

Match and permission
~~~~~~~~~~~~~~~~~~~~

``ib_pmp_match`` (combinational) gives the match vector of one address: per entry, in parallel,
``((w ^ pmpaddr) & care) == 0`` for NA4 and NAPOT, ``lo <= w && w < pmpaddr`` for TOR, 0 for
OFF. ``ib_pmp_perm`` (combinational) takes the match vector, the entries' MML, MMWP, L, R, W,
X, the effective privilege and the permission needed, computes each entry's grant from the
registered fields, picks the grant of the lowest set match bit and gives ``allowed``.

Where the checks are made
~~~~~~~~~~~~~~~~~~~~~~~~~

* Fetch: in F1 on the requested block address (``cur_pc``, selected from registers), two
  ``ib_pmp_match`` and ``ib_pmp_perm`` for the two granules. The two results are stored with the
  request in the fetch unit's request FIFO and applied in F2 to the response's error flags per
  halfword, beside the bus and ECC error flags. The block is still read from the ITCM (no bus
  cycle). F1 budget: PC select from registers, one 32-bit comparator level, the 16-entry
  priority pick. ``make synth`` (ftl) met timing on every PMP endpoint; it failed setup at WC on
  paths from the input ``fetch_enable_i`` through the F1 PC select into the branch predictor,
  ``f1_pc_q`` and ``reserved_q`` (-132.2 ps), and a run with the fetch check moved to F2 (on
  the registered block address, no load on ``cur_pc``) failed on the same endpoints (-134.5
  ps), so that failure does not come from the PMP check (see the notes of this work).
* Data: in EX ``ib_pmp_match`` on the AGU output (one comparator level behind the 32-bit
  adder) and each entry's grant (``ib_pmp_grant``: the effective privilege and the permission
  needed, registered state only); both are registered into ME with the uop. In ME
  ``ib_pmp_sel`` picks the lowest matching entry's grant and gives the fault; a denied
  uop enters no store-buffer entry, starts no device, AMO or SC sequence and completes in ME at
  once, carrying the access fault to WB. No path runs from the AGU through the 16-way priority
  pick in one cycle.

Timing: EX adder about 1.1 ns plus a 32-bit comparison; ME priority pick over 16 match bits and
the fault gating of the store-buffer push. ``pmpcfg``/``pmpaddr`` and the privilege come from
registers.

Interaction with the caches
---------------------------

* The D-cache receives the load request in EX before the PMP result of ME exists; a read that
  ME reports denied is answered without an access in the D-cache, and a denied AMO, SC or
  cache-block operation never reaches its sequenced port (:doc:`dcache`).
* The I-cache receives the block request in F1; the result of the two granules is applied to
  the fetched block in F2. A denied fetch makes no bus read (:doc:`icache`, *PMP and
  speculation*).

What was run
------------

``make lint`` and ``make elab`` (both configurations) with the checkers wired in. Top level, both
configurations (``make test-top``): ``prog:pmp`` and ``prog:pmp_mprv`` (directed: every match
type in U and M mode, NAPOT from 8 bytes to 4 GiB, TOR with entry 0 and over two entries, empty
TOR, lowest match, no match in U-mode, data boundaries, fetches of 32-bit instructions across
granules and fetch blocks, AMO/LR/SC, MPRV with NMIE, locked entries with ignored writes and a
cache-block operation), ``rand_pmp`` (random PMP entries, U-mode, MPRV and PMP rewrites in the
random stream) and every other top-level test; the reference model predicts every fault.
``prog:pmp`` was also compared with the ISA simulator's commit trace (ftl). Smepmp, both
configurations: ``prog:smepmp``, ``prog:smepmp_mmwp``, ``axi-prog:smepmp`` (code in AXI memory
through the I-cache) and ``rand_pmp`` with its eight programs (four of them with ``mseccfg``)
passed, beside ``prog:pmp``, ``prog:pmp_mprv``, ``rand``, ``reset_traffic``, ``axi-ic_spec``,
``dbg_memacc`` and ``dbg_regacc``; the commit traces of ``smepmp``, ``smepmp_mmwp``,
``axi-smepmp`` and ``pmp`` (ftl) matched Spike run with its Smepmp ISA option (the
``test-top-spike`` commands run by hand for these four, not the whole target). A planted fault
that drops the fetch PMP flags in F2 was run against ``prog:pmp`` (ftl): the scoreboard reported
the missing instruction access fault.

