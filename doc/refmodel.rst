ISA reference model
===================

The reference model is the one transaction-level model of Ibadan-CPU. It is a C++17 program
in ``dv/model/``, written from the RISC-V Unprivileged and Privileged specifications, the CMO
(Zicbom) and Smrnmi specifications, and the Ibadan-CPU architecture (memory map, load/store rules,
traps and verification architecture). It is not derived from the RTL. The testbench steps it with
every record of the core's retirement interface (``ib_pkg::ib_retire_t``) and it reports each
field that differs from its own prediction.

.. contents::
   :local:

What it models
--------------

One hart with:

* RV32I, M, A (LR/SC and all AMOs, word size), C (RV32C), Zba, Zbb, Zbs, Zbkb (``pack``,
  ``packh``, ``brev8``, ``rev8``, ``zip``, ``unzip``, ``rol``, ``ror``, ``rori``, ``andn``,
  ``orn``, ``xnor``), Zicond, Zicsr, Zifencei, Zicbom, Smrnmi (``MNRET``).
* RV32F with C.FLW, C.FSW, C.FLWSP and C.FSWSP where the configuration has the FP unit
  (``HasFpu``: ftl): 32 FP registers, ``fcsr`` with ``frm`` and ``fflags``, ``mstatus.FS`` and
  ``SD``, ``misa.F`` (see *RV32F instructions*).
* Machine and user mode.
* The CSRs of architecture section 7 (table below).
* The memory map of ``ib_pkg::ib_region()`` for the two shipped configurations, ftl (id 0) and
  channel (id 1). The fields it needs are typed in from ``IbCfgFtl`` and ``IbCfgChannel`` in
  ``dv/model/ib_ref_cfg.h``: TCM bases and sizes, region bases, ``NmiVector``, ``MtvecReset``,
  identification values, PMP regions, interrupt sources, performance counters and the 32-byte
  line (the LR/SC reservation granule).
* A sparse byte memory (0 where never written).

Instructions
~~~~~~~~~~~~

Every encoding not listed above is an illegal instruction with ``mtval`` = the instruction bits
(the 16-bit encoding, zero-extended, for a compressed one). This includes: the all-zero halfword,
``c.addi4spn`` and ``c.addi16sp`` with a zero immediate, ``c.lui`` with a zero immediate,
``c.lwsp`` with ``rd = x0``, ``c.jr`` with ``rs1 = x0``, RV32C shifts with ``shamt[5] = 1``,
the D compressed loads and stores (and the F ones without the FP unit or with ``mstatus.FS``
Off), the RV64-only and Zcb compressed encodings, 32-bit
shifts with ``imm[5] = 1``, Zbc, Zbkx, ``cbo.zero``, ``SRET``, ``SFENCE.VMA``, ``LR.W`` with
``rs2 != 0``, AMOs of another width, ``JALR`` and branches with reserved ``funct3``.
HINT encodings (``c.nop`` with an immediate, ``c.li``/``c.lui``/``c.mv``/``c.add``/``c.slli``
with ``rd = x0``, zero shifts) execute as their base instruction. ``FENCE`` in all its forms and
``FENCE.I`` retire without architectural effect (the model's memory is always coherent).

CSRs
~~~~

Accessing a CSR that does not exist, with address bits [9:8] above the current privilege,
writing an address with bits [11:10] = 3, or reading a user counter in U-mode whose
``mcounteren`` bit is clear, is an illegal instruction. A write is ``CSRRW``/``CSRRWI`` always,
``CSRRS``/``CSRRC`` with ``rs1 != x0`` and ``CSRRSI``/``CSRRCI`` with a non-zero immediate.
Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - CSR
     - Implementation
   * - ``mvendorid``, ``marchid``, ``mimpid``, ``mhartid``, ``mconfigptr``
     - Read-only: configuration values, the hart id given at reset, 0.
   * - ``mstatus``
     - MIE, MPIE, MPP, MPRV, TW; with the FP unit also FS (14:13, any of its four values, reset
       Off) and SD (31, read-only: FS = Dirty). MPP holds M (3) or U (0); any other value
       written gives U.
   * - ``mstatush``, ``menvcfgh``
     - Zero.
   * - ``menvcfg``
     - CBIE (5:4) and CBCFE (6); the reserved CBIE value 10 is written as 00; FIOM and CBZE
       read zero. Reset 0: every ``cbo.*`` is illegal in U-mode.
   * - ``misa``
     - ``ib_isa_pkg::MISA_VALUE`` (0x40101105: MXL = 1, A, C, I, M, U), with F (bit 5:
       0x40101125) where the configuration has the FP unit; writes ignored.
   * - ``fflags`` (0x001), ``frm`` (0x002), ``fcsr`` (0x003)
     - With the FP unit only (else they do not exist); illegal while ``mstatus.FS`` is Off.
       ``fcsr`` = ``frm`` << 5 | ``fflags``, bits 31:8 zero; ``frm`` holds all three bits (101
       to 111 make dynamic rounding illegal). A write makes FS Dirty.
   * - ``mie``
     - MSIE (3), MTIE (7), MEIE (11).
   * - ``mip``
     - MSIP, MTIP, MEIP from the inputs; read-only, writes ignored.
   * - ``mtvec``
     - Bit 1 is always zero (base 4-byte aligned), mode 0 direct or 1 vectored.
   * - ``mscratch``, ``mcause``, ``mtval``
     - 32 bits each.
   * - ``mepc``, ``mnepc``
     - Bit 0 always zero.
   * - ``mcounteren``
     - CY, TM, IR, HPM3..HPM10.
   * - ``mcountinhibit``
     - CY, IR, HPM3..HPM10 (TM is zero).
   * - ``mcycle(h)``, ``minstret(h)``, ``mhpmcounter3..10(h)``
     - ``minstret`` is exact (below). The others are read from the DUT (below).
   * - ``mhpmcounter11..31(h)``, ``mhpmevent11..31``
     - Read-only zero (present, as the Privileged specification recommends).
   * - ``mhpmevent3..10``
     - Bits [4:0]: selector *n* in 1 .. 14 counts event bit *n* - 1 of ``ib_pkg::ib_perf_t``;
       0 and 15 .. 31 count nothing.
   * - ``cycle``, ``time``, ``instret``, ``hpmcounter3..31`` (and high halves)
     - Read-only aliases; in U-mode gated by ``mcounteren``. There is no ``mtime`` CSR (0xB01
       does not exist).
   * - ``pmpcfg0..15``, ``pmpaddr0..63``
     - The configured number of entries (16 ftl, 4 channel); the others read zero. ``pmpcfg``
       bits 6:5 are zero, R = 0 clears W, a locked entry ignores writes and a locked TOR entry
       also locks the previous ``pmpaddr``. Granularity 4 bytes (G = 0): NA4 is selectable and
       every ``pmpaddr`` bit is writable. The checks are described under PMP below.
   * - ``mnscratch``, ``mncause``
     - 32 bits each.
   * - ``mnstatus``
     - NMIE (3) and MNPP (12:11, M or U). NMIE is 0 after reset, software can set it but not
       clear it, MNRET sets it.
   * - ``mcachectl`` (0x7C0), ``micinval`` (0x7C1)
     - M-mode only. ``mcachectl``: IC_EN (0) and DC_EN (1), reset 1; a write with OP (6:4) = 2,
       3 or 4 starts a whole D-cache clean, invalidate or flush (see *Cacheable AXI memory*);
       IC_BUSY (8) is taken from the DUT, DC_BUSY (9) too while a whole D-cache operation has
       not yet been read finished, and must read 0 otherwise. ``micinval`` reads zero.

Everything else is illegal, for example ``tselect``, ``dcsr``, ``satp``, supervisor CSRs,
``mseccfg``, ``mhpmevent3h`` and 0xB01.

Reset values: pc = boot address, M-mode, ``mtvec`` = ``MtvecReset``, all other CSRs and counters
zero (``mstatus.MPP`` = U, ``mnstatus.NMIE`` = 0), no reservation.

Exceptions
~~~~~~~~~~

* Instruction access fault (1) when the pc is not in a fetchable region, ``mtval`` = pc; for a
  32-bit instruction whose second halfword is not fetchable, ``mtval`` = pc + 2. The fetchable
  regions are those of the architecture's memory map: ITCM, the AXI device region (uncached
  fetch) and AXI memory (through the I-cache); DTCM, the core-local registers, the peripheral
  port and unmapped addresses are not (``set_regions`` can narrow the set). A bus error or a
  timeout on a fetch that reaches commit is an access fault the model accepts only under
  ``set_fault_injection`` (below).
* Illegal instruction (2), ``mtval`` = instruction bits.
* Breakpoint (3) for ``EBREAK`` and ``C.EBREAK``, ``mtval`` = pc.
* ECALL from U (8) and M (11), ``mtval`` = 0.
* Load (4) and store/AMO (6) address misaligned for every misaligned access; ``LR`` reports a
  load, ``SC`` and AMOs a store/AMO misalignment. Misalignment has priority over an access fault.
* Load (5) and store/AMO (7) access fault for an unmapped address (``ib_region`` NONE, which
  includes addresses beyond a TCM's configured size), and for ``LR`` (load) or ``SC``/AMO
  (store/AMO) outside the atomic regions (default DTCM and AXI memory), and in AXI memory while
  ``mcachectl.DC_EN`` = 0 (atomics are performed on a D-cache line).
* Cache-block operations: in U-mode ``cbo.clean`` and ``cbo.flush`` are illegal unless
  ``menvcfg.CBCFE`` = 1, and ``cbo.inval`` is illegal unless ``menvcfg.CBIE`` is 01 (performed
  as a flush) or 11 (invalidate); in M-mode each is performed as encoded. Store/AMO access fault
  with ``mtval`` = ``rs1`` when the block is unmapped; otherwise they retire with no data access
  (no architectural effect outside AXI memory). A ``cbo.*`` on the reserved block in the AXI
  memory region, and a whole D-cache operation, clear a reservation in AXI memory.
* No instruction-address-misaligned exception exists (C is always on; ``JALR`` clears bit 0).

Trap entry writes ``mepc``, ``mcause``, ``mtval``, MPIE = MIE, MIE = 0, MPP = privilege, enters
M-mode, jumps to the ``mtvec`` base (exceptions) or base + 4 x cause (vectored interrupts), and
clears the reservation. An exception while ``mnstatus.NMIE`` = 0 is handled the same way and goes
to ``mtvec``: ``mtvec`` is this implementation's RNMI exception handler address, as the Smrnmi
text allows. ``MRET`` restores MIE from MPIE, sets MPIE, sets MPP to U, clears MPRV when it
returns below M, and clears the reservation. ``MNRET`` returns to ``mnepc`` in MNPP, sets NMIE,
clears MPRV when it returns below M, and clears the reservation. ``WFI`` retires as a
no-op, except in U-mode with TW = 1, where it is illegal.

PMP
~~~

``dv/model/ib_ref_pmp.cpp``, from the PMP chapter of the Privileged specification and
architecture section 7. Each entry's byte range is computed from the ``pmpaddr`` values as read,
as 34-bit addresses (``pmpaddr`` holds address bits 33:2): TOR is ``[pmpaddr[i-1] << 2,
pmpaddr[i] << 2)`` with 0 below entry 0 and matches nothing when the lower bound is not below
the upper one, whatever mode entry i-1 has; NA4 is the 4 bytes at ``pmpaddr << 2``; NAPOT with k
trailing ones is ``2**(k+3)`` bytes (``0x1fffffff`` is 4 GiB from 0, all ones covers
everything). The lowest-numbered entry that matches any byte of an access decides: if it does not
match every byte the access is denied (with the 4-byte granularity no naturally aligned access
of at most 4 bytes is matched in part); in M-mode an unlocked entry allows everything; otherwise
R, W or X of the entry decides. Without a match M-mode is allowed and U-mode denied.

* Fetch: each halfword of an instruction is checked with the fetch privilege; a denied second
  halfword of a 32-bit instruction gives ``mtval`` = pc + 2.
* Loads and LR need R, stores and SC need W, AMOs need R and W, at the privilege of
  ``mstatus.MPRV``/``MPP``. MPRV is ignored while ``mnstatus.NMIE`` = 0, as the Smrnmi
  specification requires (the PMP chapter does not state this exception). A denied access is a
  load or store/AMO access fault with ``mtval`` = the address (misalignment is checked first).
* Cache-block operations check the 4-byte granule of the address in ``rs1`` for R or W (either
  permits it), as the PMP chapter states, and fault as store/AMO access faults with ``mtval`` =
  ``rs1``.
* Device regions are checked like memory.

If the granularity were coarser (G >= 1) the model's WARL rules would apply (NA4 written as OFF,
``pmpaddr[G-1:0]`` read as zero in OFF and TOR mode, ``pmpaddr[G-2:0]`` as ones in NAPOT mode);
``kPmpGrainLog2`` in ``ib_ref_pmp.cpp`` holds G.

Interrupts and NMI
~~~~~~~~~~~~~~~~~~

The model does not decide when an interrupt is taken: a record of kind ``RET_INTR`` says the DUT
took one before the instruction at pc. The model checks that it was allowed and then takes it:

* Maskable: NMIE = 1 (Smrnmi: NMIE = 0 disables all interrupts, so after reset no interrupt is
  taken until software sets NMIE), and MIE = 1 or U-mode, and the ``mie`` bit of the cause set,
  and the cause pending in the recent input history. Causes: 3 (MSIP), 7 (MTIP), and 16 + source
  number for the interrupt controller (MEIP with ``ext_id``, architecture section 7), in direct
  and vectored mode alike; cause 11 is not used. The source number must be below the configured
  number of sources and must have been presented with MEIP.
* NMI: NMIE = 1 and the NMI input seen; ``mncause`` is taken from the record and must have bit 31
  set. Entry writes ``mnepc``, ``mncause``, MNPP, clears NMIE, enters M-mode at ``NmiVector`` and
  clears the reservation.

Priority among simultaneous requests and the latency are not checked here (they depend on
timing); the testbench's interrupt-controller model checks which source is taken, and when
(:doc:`verification`).

Memory, devices and LR/SC
~~~~~~~~~~~~~~~~~~~~~~~~~

ITCM, DTCM and AXI memory are held in the model's memory; loads are predicted and ``mem_rdata``
is checked. The device regions (core-local registers, peripheral port, AXI device) are not:
a device load takes its value from the DUT's bus monitor (the lane-aligned 32-bit read word passed
with the check) and a device store is recorded (``dev_stores()``) but not stored.

Cacheable AXI memory
~~~~~~~~~~~~~~~~~~~~

The D-cache is not modelled: while it holds its lines, loads of AXI memory see the hart's own
stores, which is plain memory. It becomes visible where dirty data may be dropped or where loads
bypass it (``dv/model/ib_ref_dcache.cpp``). A 32-byte block is *possibly dirty* from a store,
AMO or SC into it (with the D-cache enabled) until a ``cbo.clean`` or ``cbo.flush`` of it or a
whole-cache clean or flush. A ``cbo.inval`` with invalidate semantics, a whole-cache invalidate
and a reset turn every byte of each possibly dirty block *unknown*: the DUT's read of such a byte
may return the model's value or the AXI memory model's (the testbench passes that word with
``ib_ref_set_backing32`` before checking a read of AXI memory); the value read is adopted and
the byte becomes known, as it does when written. Until ``DC_BUSY`` reads 0 after a whole-cache
invalidate, stores into AXI memory make their bytes unknown and reads do not make them known.
With ``DC_EN`` = 0, a load of a possibly dirty block may return the AXI memory model's bytes
(accepted, not adopted, since the line may hit again once the cache is enabled).

LR sets a reservation on its 32-byte granule. SC succeeds only if the reservation is held for
the granule of its address; it returns 0 on success and 1 on failure and clears the reservation
either way. The reservation is also cleared by any trap (exceptions, interrupts, NMI), ``MRET``,
``MNRET``, a DMA write into the granule (``ib_ref_dma_write8``) and a cache-block operation on
the reserved block of the AXI memory region. The hart's own stores do not clear it.

DMA writes race with the core's accesses: a load reads the TCM a few cycles before it retires,
so a DMA write reported just before the load's record may or may not be in the value it read.
The model applies a DMA write to its memory when it is reported and keeps the old value of each
byte for ``kDmaWindow`` (16) cycles, counted by ``set_irq`` calls. Within that window a load, LR
or AMO may return either value of such a byte (the DUT's read data decides), and an SC after an
LR whose granule had such a write may fail (the DUT's result is taken). Outside the window, or
for a value the byte never held, the read is checked as usual.

Counters
~~~~~~~~

``minstret`` counts retired instructions exactly: exceptions, ECALL and EBREAK do not retire,
interrupts are not instructions. A read returns the count before the reading instruction. After a
write of ``minstret`` or ``minstreth`` the next instruction reads the written value (the writing
instruction is not counted). Whether an instruction is counted depends on ``mcountinhibit.IR``
before it.

Debug mode
~~~~~~~~~~

The model has no debug mode of its own: a halt produces no record, and the test that halts the
core tells the model what the debugger changed while it was halted (``dv/model/ib_ref_debug.cpp``,
written from :doc:`debug`):

* DPC: ``dbg_set_pc`` (a resume continues at the written PC, bit 0 written as 0).
* Abstract register access to the FP registers: ``dbg_write_fpr`` and ``dbg_read_fpr`` (REGNO
  0x1020 + n, :doc:`fpu`): ERR 3 without the FP unit or with ``mstatus.FS`` Off (the command
  moves the value with FMV.W.X / FMV.X.W), and a write makes FS Dirty; ``fflags``, ``frm`` and
  ``fcsr`` through ``dbg_csr_write``/``dbg_csr_read`` are ERR 3 with FS Off too.
* Abstract register access: ``dbg_write_gpr`` (x0 ignored); ``dbg_csr_write`` with M-mode
  privilege and the effects of ``csrrw`` (``mstatus`` WARL fields, ``mtvec`` mode, ``minstret``
  read back by the next instruction, a counter write known exactly while the counter is
  stopped), CSR ``0x7B1`` as DPC; ERR 3 for a CSR that does not exist or a write to a read-only
  one (nothing changes). ``dbg_csr_read`` gives the expected value; a counter or ``mip`` read
  is checked as for a CSR instruction (not behind the last value, or a recent input).
* Abstract memory access: ``dbg_mem_write`` and ``dbg_mem_read`` of 1, 2 or 4 bytes with M-mode
  privilege (PMP entries that bind M-mode apply, ``mstatus.MPRV`` does not); ERR 3 for a
  misaligned or unmapped address or a PMP denial. A write goes to the model's memory (AXI memory
  through the D-cache view: the block becomes possibly dirty), a device region records a device
  store; a read of memory the model holds is predicted (with the AXI memory model's word passed
  by ``set_backing32`` where a dropped dirty line allows it), a device read is not. Bus errors
  (ERR 4) are not predicted: the test that injects them expects them.
* Triggers: ``dbg_trigger_write(n, tctrl, taddr)`` (the model's copy of TCTRLn and TADDRn, reset
  by ``init``, kept by ``reset`` as the debug reset domain keeps them). For every executed
  instruction the model makes the execute check (its PC, before any exception of it, a fetch
  fault included) and, for loads, stores, LR, SC and AMOs, the data check (the effective
  address, before misalignment and access faults), with the kinds of that check point, the M
  and U enables for the privilege it executes in, the four match kinds and chains (maximal runs
  of CHAIN, firing only together, the action of the last trigger). A fired chain with ACTION 0
  is the breakpoint exception (``mcause`` 3, ``mtval`` = the PC or the effective address); with
  ACTION 1 the model expects no record: a record there is a mismatch (the model then follows the
  DUT without triggers). ``dbg_trigger_predict`` says what the next instruction will do;
  ``dbg_trigger_halt(dpc)``, called by the test at a halt with cause trigger, checks that the
  model predicts that halt at its PC. HIT is set in the model when the action is taken (the
  breakpoint record checked, or the halt confirmed); a TCTRL write stores it as written. A chain
  whose last trigger has TCTRL.TRACE (bits 11:10) 1 or 2 is a trace chain (:doc:`trace`): the
  core does not act on it, so the model never fires it (no breakpoint, no halt, no HIT; the
  trace checks model its HIT); TRACE 3 acts as 0.

Values taken from the DUT
-------------------------

Some values depend on timing that a transaction-level model does not have. The model takes them
from the DUT and checks what it can:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Source and check
   * - ``mcycle``, ``time``, ``mhpmcounter3..10`` reads (and user aliases, high halves)
     - The DUT's ``rd_wdata``. Each half must not be behind the last value read or written
       (modulo 2\ :sup:`32`, forward distance below 2\ :sup:`31`). While a counter is stopped
       (inhibited, or event 0) its value is exact after one read or a write, and a later read
       must return it. A store to the core-local registers drops the bound on ``time`` (the
       machine timer may have been written).
   * - Device loads
     - ``dev_rdata`` from the bus monitor; a device load into ``rd != x0`` without it is a
       mismatch (the check cannot run).
   * - ``mip`` reads
     - Each of MSIP, MTIP, MEIP as the DUT read it, if the inputs had that value in the last
       eight ``set_irq`` calls; other bits must be zero.
   * - NMI cause
     - ``mncause`` from the record (bit 31 set).
   * - SC failure in a cacheable region
     - Accepted: an eviction of the reserved line, which the model does not see, clears the
       reservation. In DTCM an unexpected failure is a mismatch, except after an LR that raced a
       DMA write (above).
   * - Load data of bytes a recent DMA write changed
     - The DUT's byte, if it is the value from before that write (above).
   * - Access faults from injected errors
     - Only after ``set_fault_injection(true)``: an instruction access fault at pc (or pc + 2), a
       load access fault at a load's address, or a store/AMO access fault at a store's, AMO's or
       SC's address is accepted. Without it such a fault is a mismatch.

Retirement records
------------------

The check compares the fields of ``ib_retire_t`` as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Fields compared
   * - ``RET_INSN`` (1)
     - pc, insn (compressed: low 16 bits, upper zero), priv, ``rd_we`` (set only for
       ``rd != x0``), ``rd`` and ``rd_wdata`` when written, ``mem_valid``, and when valid
       ``mem_we``, ``mem_addr``, ``mem_be``, ``mem_wdata`` (enabled lanes, stores and AMOs) and
       ``mem_rdata`` (enabled lanes, loads, LR and AMOs outside device regions), ``next_pc``;
       the FP fields: ``frd_we`` and, when set, ``frd`` and ``frd_wdata`` (FLW), ``fp_late``
       (an FP-unit op with an FP destination: nothing else of its result is in the record) and
       ``fflags`` (an FP-unit op with an integer destination; zero otherwise). ``fp_tag`` is the
       DUT's number, not compared. ``cause``, ``tval`` and ``nmi`` are not compared.
   * - ``RET_EXC`` (2)
     - pc, insn (not for an instruction access fault), priv, cause, tval, ``rd_we``,
       ``frd_we``, ``fp_late`` and ``fflags`` must be 0, ``next_pc`` (the ``mtvec`` base).
       Memory fields are not compared.
   * - ``RET_INTR`` (3)
     - pc, priv, nmi, cause (validity, above), ``rd_we`` must be 0, ``next_pc``. insn is not
       compared.

Memory fields by instruction: loads and LR have ``mem_we`` = 0 and the lanes of the access;
stores have ``mem_we`` = 1 with lane-aligned data; AMOs have ``mem_we`` = 1, ``mem_be`` = 0xF,
``mem_wdata`` the value written and ``mem_rdata`` the value read; a successful SC is a word store;
a failed SC, FENCE, FENCE.I and cache-block operations have ``mem_valid`` = 0. ``mem_addr`` is
the byte address of the access.

Mismatches and resynchronization
--------------------------------

A mismatch returns the number of differing fields and one line, for example
``pc 0x00000104 insn 0x00a50533: rd_wdata expected 0x00000005 got 0x00000006``. The model then
follows the DUT where it can, so that later reports are still meaningful:

* pc or priv differ: the model continues at the DUT's pc and privilege.
* insn differs: the DUT's bits are executed.
* The DUT retired what the model traps: the DUT's register write, store and next pc are
  adopted. The DUT trapped what the model retires: the DUT's trap (cause, tval) is taken.
* Exception cause or tval differ: ``mcause``/``mtval`` take the DUT's values.
* A register write differs: the register takes the DUT's value (an FP register too); differing
  flags of an integer-destination FP op: ``fflags`` takes the DUT's.
* A store differs: the model's memory takes the DUT's write instead of its own.
* ``next_pc`` differs: the model continues at the DUT's ``next_pc``.

CSR side effects of a mismatching instruction are not undone.

DPI-C interface
---------------

``dv/model/ib_ref_dpi_pkg.sv`` (package ``ib_ref_dpi_pkg``) declares the functions; the C++
side is ``dv/model/ib_ref_dpi.cpp``, with one model instance per simulation.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Use
   * - ``ib_ref_init(cfg_id)``
     - 0 = ftl, 1 = channel; resets the model and clears its memory. An unknown id makes every
       check fail.
   * - ``ib_ref_reset(boot_pc, hart_id)``
     - Architectural reset with the DUT's boot address and hart id; memory is kept.
   * - ``ib_ref_mem_write8``, ``ib_ref_mem_read8``
     - Load the program and data; read memory back.
   * - ``ib_ref_dma_write8(addr, data)``
     - Every byte the AXI slave port writes into a TCM: memory plus reservation clear.
   * - ``ib_ref_set_irq(mip_ext, ext_id, nmi)``
     - Once per cycle, before that cycle's checks: the interrupt request as driven to the core
       (bits 3 MSIP, 7 MTIP, 11 MEIP), the presented source number and the NMI request. The
       calls are also the model's cycle count for the DMA window.
   * - ``ib_ref_set_regions(fetch_mask, atomic_mask)``
     - Fetchable and atomic regions as masks of ``1 << ib_region_e`` (defaults: fetch from ITCM,
       AXI device and AXI memory; atomics in DTCM and AXI memory).
   * - ``ib_ref_set_backing32(addr, word)``
     - Before the check of a read of AXI memory: the AXI memory model's word (see *Cacheable
       AXI memory*); valid for that check only.
   * - ``ib_ref_set_fault_injection(enable)``
     - Non-zero while errors are injected (see above).
   * - ``ib_ref_check(kind, pc, insn, ... next_pc, dev_rdata_valid, dev_rdata)``
     - One retirement record, slot 0 before slot 1; returns 0 on a match.
   * - ``ib_ref_last_error()``
     - The one-line description of the last mismatch.
   * - ``ib_ref_get_pc()``, ``ib_ref_get_reg(idx)``, ``ib_ref_retired()``
     - Model pc, register and number of retired instructions.
   * - ``ib_ref_dbg_set_pc``, ``ib_ref_dbg_write_gpr``, ``ib_ref_dbg_csr_write``,
       ``ib_ref_dbg_csr_read``, ``ib_ref_dbg_mem_write``, ``ib_ref_dbg_mem_read``
     - What an abstract command or a DPC write changed while halted; the expected ERR (0 or 3)
       and read value (see *Debug mode*).
   * - ``ib_ref_dbg_trigger_write``, ``ib_ref_dbg_trigger_tctrl``,
       ``ib_ref_dbg_trigger_predict``, ``ib_ref_dbg_trigger_halt``
     - The triggers: configuration, TCTRL as expected on a read (HIT), the prediction for the
       next instruction, the check of a trigger halt.

   * - ``ib_ref_set_fp_record(frd_we, frd, frd_wdata, fp_late, fp_tag, fflags)``
     - The FP fields of the next record passed to ``ib_ref_check`` (zero without this call);
       valid for that check only.
   * - ``ib_ref_fp_done(frd, value, flags)``
     - After the check of a record with ``fp_late``: 1 and the completion record
       (``ib_fp_done_t``) the model expects for it, computed at retirement (the architecture
       orders every access to the FP state behind the ops in flight, so the values are those
       software sees); 0 when the record owes none.
   * - ``ib_ref_last_fp_op(op, rm, a, b, c)``
     - After a check: 1 when the record was an FP-unit op, with its operation code, resolved
       rounding mode and operands (coverage).
   * - ``ib_ref_set_fpu(present)``, ``ib_ref_has_fpu()``
     - The FP unit of the configuration present (``init`` sets it from ``HasFpu``) or absent
       (F illegal, ``misa.F`` and ``mstatus.FS`` zero); the testbench calls it with 0 when the
       RTL has no FP retirement interface.
   * - ``ib_ref_get_freg(idx)``, ``ib_ref_dbg_write_fpr``, ``ib_ref_dbg_read_fpr``
     - FP register of the model; a debugger's abstract access to one (expected ERR).

``ib_ref_set_regions``, ``ib_ref_set_fault_injection``, the ``ib_ref_dbg_*`` functions and the
FP functions were added to the interface first agreed; the others are unchanged.

For the testbench build, ``dv/model/model.mk`` gives ``MODEL_DPI_SRCS`` (the C++ sources),
``MODEL_INC`` (include directory) and ``MODEL_DPI_PKG`` (the package). The sources compile with
any C++17 compiler and need no Verilator header.

C++ interface
-------------

``dv/model/ib_ref.h`` declares ``ibref::IbRef`` with the same operations (``init``, ``reset``,
``mem_write8``, ``dma_write8``, ``set_irq``, ``set_regions``, ``set_fault_injection``,
``check``), plus ``step()`` (execute the next instruction without a DUT record and return the
predicted record), ``interrupt()`` (take an interrupt or NMI), ``set_reg``, ``csr_peek`` and
``dev_stores()`` for unit tests, and ``csr_poke`` (an M-mode CSR write without an instruction,
used by the unit tests to set PMP entries). ``pmp_allows()`` is the PMP check. The debug hooks
``dbg_set_pc``, ``dbg_write_gpr``, ``dbg_csr_write``, ``dbg_csr_read``, ``dbg_mem_write``,
``dbg_mem_read``, ``dbg_trigger_write``, ``dbg_trigger_tctrl``, ``dbg_trigger_predict`` and
``dbg_trigger_halt`` are the C++ side of the ``ib_ref_dbg_*`` functions (see *Debug mode*).

RV32F arithmetic
----------------

``dv/model/ib_ref_fp.cpp`` (``ib_ref_fp.h``, namespace ``ibfp``) computes every operation of
the FP unit (:doc:`fpu`, operation and rounding-mode codes as in ``ib_fpu_pkg``) bit-exactly
from "The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA", chapter "F" Standard
Extension, version 2.2, and IEEE 754-2008 clauses 4 to 7, in integer arithmetic only (no host
floating point, no ``<cmath>``): ``fp_exec(op, rm, a, b, c)`` returns the result, the flags
{NV, DZ, OF, UF, NX} and the destination kind. Every result is formed exactly, or up to a
sticky bit below at least 40 significant bits (the FMA sum in a 128-bit frame with the smaller
term jammed when it lies more than 120 bits below, the quotient with its remainder, the square
root with its remainder), and rounded once in one routine: the five modes; overflow decided on
the rounding with unbounded exponent (infinity or the largest finite number by mode and sign,
OF and NX); tininess after rounding (the rounding to 24 bits with unbounded exponent below
2^-126), UF only when tiny and inexact, the delivered value rounded at the subnormal position.
Also: the canonical NaN 0x7fc00000 for every NaN result, NV for a signalling NaN input and for
0 x infinity (also with a quiet-NaN addend) and infinity - infinity, DZ, exact zero sums (+0,
-0 in RDN; equal signs keep theirs), FMIN/FMAX as minimumNumber/maximumNumber with -0 below
+0, FEQ quiet and FLT/FLE signalling, FCLASS, the conversions' saturation and NV per the
chapter's table (NX only when in range), FSGNJ*/FMV bit patterns. The DPI-C entry
``ib_ref_fp_exec`` (``ib_ref_fp_dpi_pkg``) serves the FP unit bench; the instruction-level
model calls ``fp_exec`` for every FP-unit instruction (below). The unit tests (group ``fp``) have the vectors worked
out by hand (rounding of ties in every mode, exact zero sums, overflow per mode and sign,
tininess after rounding on both sides of 2^-126, subnormal results, NaNs and invalid cases,
division, square root, minimum/maximum, compares, classes, conversions at their limits) and a
cross-check of 1,440,000 operations (FADD, FSUB, FMUL, FDIV, FSQRT, FMADD, FCVT.S.W; the
flags of all but FMADD, whose host routine is a library function; FCVT.W.S and FCVT.WU.S
against the host's rounding to an integral value and the chapter's range rules) against the
host's IEEE 754 arithmetic in RNE, RTZ, RDN and RUP (the host has no RMM).

RV32F instructions
------------------

``dv/model/ib_ref_fexec.cpp`` decodes and executes FMADD, FMSUB, FNMSUB, FNMADD and OP-FP;
FLW and FSW (and their compressed forms, expanded by ``rvc_expand`` with the F extension) are
loads and stores of ``ib_ref_exec.cpp`` with the FP register file as destination or source:
word size only, the same misalignment, access-fault, PMP and trigger rules as LW and SW. Written
from the unprivileged specification's "F" chapter (version 2.2), the privileged specification's
``mstatus.FS`` and the architecture's floating-point section; the rules of this implementation:

* Without the FP unit, or with ``mstatus.FS`` Off, every F instruction, the compressed FP loads
  and stores and every access to ``fflags``, ``frm`` and ``fcsr`` is an illegal instruction
  (``mtval`` = the encoding).
* A reserved rm (101, 110), or DYN (111) while ``frm`` holds 101 to 111, is illegal for the
  instructions that round (the FMA group, FDIV, FSQRT, the four conversions); ``funct3`` of
  the others selects the operation and any value not defined is illegal (``frm`` is not looked
  at). Only fmt S (00) exists; ``rs2`` of FSQRT, FCLASS, FMV.X.W and FMV.W.X must be 0, that of
  the conversions 0 or 1.
* ``mstatus.FS`` becomes Dirty when an FP register is written (FLW, every FP-unit op with an FP
  destination, a debugger's FP register write) or ``fcsr`` changes (an op that raises a flag, a
  CSR write of ``fflags``, ``frm`` or ``fcsr``); FSW, a compare without a flag, FCLASS and
  FMV.X.W leave it as it is.
* Flags accrue into ``fflags`` at retirement. An FP-unit op with an FP destination retires with
  ``fp_late`` and owes the completion record that ``ib_ref_fp_done`` returns; one with an
  integer destination writes ``rd`` (not x0) and reports its flags in the record.

Limits
------

Not modeled yet, or not predictable at this level:

* Debug: a halt, a step and abstract commands are not predicted; the test tells the model what
  the debugger wrote (see *Debug mode*). A halt request is checked by the test (DPC = the
  model's next PC).
* Interrupt priority and latency, and missed interrupts (the model has no deadline).
* The FP registers' values after reset (undefined in RV32F; zero in the model): a read of an FP
  register before its first write is a mismatch, so the programs write them first.
* When an FP completion record arrives: the model applies every FP result and flag at
  retirement and expects the record's contents, not its cycle (the scoreboard bounds its delay).
* Which dirty data a ``cbo.inval`` or an invalidate-all actually dropped (either value is
  accepted, above); a store to AXI memory with the D-cache disabled while the line is dirty in
  the cache (software must flush before disabling); code modified without ``FENCE.I``; a DMA
  write and a core
  store to the same byte close together (their order in the TCM depends on the store-buffer
  drain, which the model does not see).

Unit tests
----------

``make test-model`` (``dv/model/model.mk``) builds ``dv/model/tests`` with ``g++ -O2`` and runs
it. The vectors are worked out by hand from the specifications: RV32I, every M corner (high
products of signed and unsigned operands, division by zero, ``INT_MIN / -1``), Zba, Zbb, Zbs,
Zbkb and Zicond examples, every RV32C instruction with immediates at their extremes and the
reserved encodings, CSR fields, privilege and read-only traps, counters, PMP storage and checks
(every mode, TOR from entry 0, NAPOT from 8 bytes to 4 GiB, lowest match, lock in M-mode, fetch
per halfword, MPRV, AMO/LR/SC, cache-block operations, channel entries), Smrnmi,
trap entry and return, vectored and direct interrupts, NMIs, misaligned and access faults,
device loads and stores, AMOs, LR/SC with DMA, trap and MRET clearing, Zicbom with
``menvcfg``, cacheable AXI memory (atomics, dropped dirty data, DC_BUSY), and the
comparison itself (each mismatch kind, resynchronization, values taken from the DUT, the DPI-C
functions, DMA races), and the debug hooks (``test_debug.cpp``: GPR, CSR and DPC writes and
their effect on the next instructions, ERR 3 for missing and read-only CSRs, memory writes and
reads of every size, misaligned, unmapped and PMP-denied accesses, device regions; every trigger
kind, match kind, chains and their action, priority over misalignment, access and fetch faults
and illegal instructions, M and U enables, AMO/LR/SC kinds, HIT, a record where a halt was due).
The RVC encodings were checked against the GNU assembler. The same binary runs the unit tests
of the instruction-trace decoder, its filter model and the stream comparison on hand-made packet
sequences (``test_trace.cpp``, written from :doc:`trace`). The group ``fexec``
(``test_fexec.cpp``) has the RV32F instruction level: every computational instruction with
results worked out by hand, the completion record each FP-destination op owes and the flags in
the record of each integer-destination op, static and dynamic rounding, the illegal cases
(FS Off for F instructions, C.FLW and fcsr; reserved rm; DYN with frm 5 to 7; fmt D; FLD and
FSD; unused funct3 and rs2 values; channel), FLW, FSW and the four compressed forms, fcsr,
frm and fflags, the FS Clean/Dirty rules and SD, the debug hooks, and the checks of a DUT's
record (a missing ``fp_late``, ``rd_we`` on an ``fp_late`` record, a wrong FLW value, wrong
flags). The binary prints ``N passed, N failed`` last and exits non-zero on a failure; at the
time of writing it reports 808 passed, 0 failed (``make test-model``).
