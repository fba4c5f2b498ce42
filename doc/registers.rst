Core-local registers
====================

The core-local register block is the 64 KiB device region at ``Cfg.LocalBase`` (default
0x2000_0000), split into sixteen 4 KiB pages, one per unit (``ib_local_page_e``). Every register
is 32 bits wide. Accesses answer in one cycle; an access from U-mode, an access whose address is
not word aligned, a write with no byte enabled, an access to a page with no unit or to an offset
not listed in its page's table is refused with an access fault (load or store access fault,
``mtval`` = the address) and changes nothing. Byte enables apply to writes: only the enabled
bytes of a register are written (for write-1-to-set and write-1-to-clear registers, only the
enabled bytes take effect). Reads have no side effects. The C header is
``sw/include/ib_regs.h``.

Access types: RO read-only (writes ignored), RW read-write, W1S write 1 to set, W1C write 1 to
clear, WO write-only (reads zero).


Page 0: interrupt controller (LPAGE_IRQ)
----------------------------------------

Bitmap registers hold one bit per source; source n is bit ``n mod 32`` of word ``n / 32`` at the
register's offset + 4 x (n / 32). The map reserves two words per bitmap (64 sources); a word
past ``Cfg.IrqSources`` (offset + 4 in channel, 16 sources) is unmapped (access fault), and bits
of sources past ``Cfg.IrqSources`` in a mapped word read 0 and ignore writes. All registers reset
to 0.

=======  =========  ======  =================================================================
offset   name       access  function
=======  =========  ======  =================================================================
0x000    STATUS     RO      pending sources, whatever the enable (level high, or edge/soft
                            latch set)
0x008    PENDING    RO      STATUS & ENABLE
0x010    ENABLE     RW      source enables
0x018    ACK        WO/W1C  acknowledge: clears the edge/soft latch of the sources written 1
                            (a level source stays pending while its input is high)
0x020    SET        W1S     sets ENABLE bits; reads ENABLE
0x028    CLR        W1C     clears ENABLE bits; reads ENABLE
0x030    PSET       WO/W1S  sets the software pending latch (a pending source in either mode)
0x038    PCLR       WO/W1C  clears the pending latch (as ACK)
0x040    MODE       RW      1: rising edge, 0: level
0x048    VECTOR     RO      last external interrupt taken by the core: [6:0] source number,
                            [10:8] its priority at the take; [31] set at the first take after
                            reset
0x04C    HIGHEST    RO      request now presented to the core: [31] ``meip``, [6:0] source
                            number (``ext_id``), [10:8] its priority
0x050    MER        RW      master enable: [0] ME (the controller presents requests), [1] HIE
                            (hardware inputs are seen; with HIE = 0 only PSET makes a source
                            pending)
0x054    LEVEL      RO/W1C  [2:0] running level ``L`` (RO), [11:8] stack entries in use (RO),
                            [16] OVF: a push found the stack full (W1C), [17] UNF: an MRET found
                            it empty (W1C)
0x080    PRIO0      RW      priorities of sources 0 .. 7: source 8w + k in bits [4k+2:4k] of
  ..                        word w (offset 0x080 + 4w); bit 4k+3 reads 0. Eight words for 64
0x09C    PRIO7              sources, two in channel (words past the sources are unmapped)
=======  =========  ======  =================================================================

Page 1: machine timer (LPAGE_TIMER)
-----------------------------------

=======  ===========  ======  ================================================================
offset   name         access  function
=======  ===========  ======  ================================================================
0x000    MTIME        RW      ``mtime[31:0]``, reset 0
0x004    MTIMEH       RW      ``mtime[63:32]``, reset 0
0x008    MTIMECMP     RW      ``mtimecmp[31:0]``, reset 0xFFFF_FFFF
0x00C    MTIMECMPH    RW      ``mtimecmp[63:32]``, reset 0xFFFF_FFFF
0x010    MSIP         RW      [0] software interrupt (``mip.MSIP``), reset 0
0x014    PRESCALE     RW      [15:0]: ``mtime`` increments every PRESCALE + 1 core cycles,
                              reset 0
=======  ===========  ======  ================================================================

``mip.MTIP`` = ``mtime >= mtimecmp`` (unsigned 64-bit), registered. A write to a half of
``mtime`` replaces that half in that cycle (the increment of that cycle is lost); to change
``mtimecmp`` without a spurious MTIP, write ``MTIMECMP`` = 0xFFFF_FFFF first, then ``MTIMECMPH``,
then ``MTIMECMP``.

Fault collector page (LPAGE_FAULT)
----------------------------------

Fields, reset values and the effect of each access are specified in :doc:`fault` (register map);
the C names are ``IB_FLT_*``. Software driver: ``sw/ib_fault.h`` and ``sw/ib_fault.c`` (read and
pop the log, clear causes).

======  ===================  ====  ============================================================
offset  register             acc.  function
======  ===================  ====  ============================================================
0x000   ``CTRL``             RW    LOCK: configuration read-only until reset
0x004   ``STATUS``           RO    log valid and count, overflow (W1C), lock violation (W1C),
                                   safe state, fault, reset request
0x008   ``NMI_CAUSE``        W1C   why the collector requests the NMI
0x00C   ``FAULT_CAUSE``      W1C   why ``fault_o`` is high
0x010   ``ACT_CORRECTED``    RW    action of corrected events
0x014   ``ACT_UNCORRECTED``  RW    action of uncorrected-reported events
0x018   ``ACT_FATAL``        RW    action of fatal events
0x01C   ``ACT_LATENT``       RW    action of latent events
0x020   ``ACT_TIMEOUT``      RW    additional action of timeouts
0x024   ``NMI_TAKEN``        RO    ``NMI_CAUSE`` when the last NMI was taken
0x030   ``CNT_CORRECTED``    RW    events per class, saturating; a write clears
0x034   ``CNT_UNCORRECTED``  RW
0x038   ``CNT_FATAL``        RW
0x03C   ``CNT_LATENT``       RW
0x040   ``CNT_DROP``         RW    events not logged
0x050   ``LOG_INFO``         RO    oldest record: source, kind, class, requester, syndrome
0x054   ``LOG_ADDR``         RO    oldest record: address
0x058   ``LOG_TIME``         RO    oldest record: timestamp
0x05C   ``LOG_POP``          WO    remove the oldest record
0x060   ``TIME``             RO    timestamp counter (core cycles)
0x070   ``AXI_TIMEOUT``      RW    per-ID timeout of both AXI masters
0x074   ``PERIPH_TIMEOUT``   RW    peripheral-port timeout
0x080   ``RWDT_CTRL``        RW    retire watchdog enable and second-expiry actions
0x084   ``RWDT_LIMIT``       RW    retire watchdog limit
0x090   ``WDT_CTRL``         RW    windowed watchdog enable, lock, copy busy
0x094   ``WDT_OPEN``         RW    window open (``wdt_clk`` cycles)
0x098   ``WDT_LIMIT``        RW    window end (``wdt_clk`` cycles)
0x09C   ``WDT_KICK``         WO    service with the key 0x0000_5A5A
0x0A0   ``WDT_STATUS``       RO    last expiry report, kick in flight
0x0B0   ``INJ_CTRL``         RW    error-injection arms and timeout pulses
0x0B4   ``INJ_MASK_LO``      RW    injection flip mask, code bits 31..0
0x0B8   ``INJ_MASK_HI``      RW    injection flip mask, code bits 38..32
======  ===================  ====  ============================================================

TCM configuration (page 3, LPAGE_TCM, ``LocalBase + 0x3000``)
-------------------------------------------------------------

Arbitration limit of both TCM controllers and the background scrubbers of ITCM and DTCM
(:doc:`tcm`, "Starvation counters", "ib_tcm_scrub"). The scrubber block of the DTCM is the
ITCM's at offset + 0x20.

======  =====================  ======  ========================================================
offset  name                   access  fields, reset value
======  =====================  ======  ========================================================
0x000   TCM_STARVE             RW      LIMIT [7:0]: lost cycles before the AXI slave or the
                                       drain is served (0 behaves as 1). Reset
                                       ``Cfg.TcmStarveReset`` (2)
0x004   TCM_SCRUB_STARVE       RW      LIMIT [7:0]: lost cycles before a scrub read is served
                                       (both TCMs, both scrubbers; 0 behaves as 1). Reset 16
0x010   ITCM_SCRUB_CTRL        RW      EN [0]: scrubber enabled. Reset 0 (the RAMs must be
                                       initialized before it is enabled)
0x014   ITCM_SCRUB_INTERVAL    RW      INTERVAL [23:0]: cycles between two word reads (0
                                       behaves as 1). Reset 4096
0x018   ITCM_SCRUB_POS         RO      [31:0]: index of the next 64-bit word read
0x01C   ITCM_SCRUB_WORDS       RW      [31:0]: words read by the scrubber (wraps). Reset 0
0x020   ITCM_SCRUB_CORR        RW      [31:0]: words read with a corrected half (written
                                       back). Reset 0
0x024   ITCM_SCRUB_UNCORR      RW      [31:0]: words read with an uncorrectable half. Reset 0
0x028   ITCM_SCRUB_PASSES      RW      [31:0]: complete passes over the TCM. Reset 0
0x030   DTCM_SCRUB_CTRL        RW      as ITCM_SCRUB_CTRL, for the DTCM
0x034   DTCM_SCRUB_INTERVAL    RW      as ITCM_SCRUB_INTERVAL
0x038   DTCM_SCRUB_POS         RO      as ITCM_SCRUB_POS
0x03C   DTCM_SCRUB_WORDS       RW      as ITCM_SCRUB_WORDS
0x040   DTCM_SCRUB_CORR        RW      as ITCM_SCRUB_CORR
0x044   DTCM_SCRUB_UNCORR      RW      as ITCM_SCRUB_UNCORR
0x048   DTCM_SCRUB_PASSES      RW      as ITCM_SCRUB_PASSES
======  =====================  ======  ========================================================

A counter written in the same cycle as the scrubber counts keeps the written value (that count
is lost). The scrub counters count only the scrubber's own reads; corrections of other reads are
reported as error events (:doc:`tcm`, "Error events").

Instruction trace (page 4, LPAGE_TRACE, ``LocalBase + 0x4000``)
---------------------------------------------------------------

The trace registers (``TRCTRL`` at 0x000 to ``TRR1HI`` at 0x02C), their fields and the packet
format are specified in :doc:`trace` ("Registers"); the C names are ``IB_TR_*``. The same
registers are in the APB debug map at ``0x100`` + offset. Two rules differ from the rest of
this block: a write changes a register only with all four byte enables set (a partial write
changes nothing and is not refused), and a read of ``TRRDATAI`` (0x014) increments ``TRRADDR``.

Memory attributes and exclusive accesses (page 5, LPAGE_MEM, ``LocalBase + 0x5000``)
-------------------------------------------------------------------------------------

Unit ``ib_mem_attr`` (``rtl/top/ib_mem_attr.sv``). The memory attribute regions (PMA) mark
blocks of AXI memory non-cacheable, shared with other masters: loads and stores there take the
D-cache's uncached path with the cache enabled (:doc:`dcache`, "Memory attribute regions"),
fetches read one 64-bit block at a time without a line fill (:doc:`icache`, "Uncached fetch"),
and LR, SC and AMOs there are AXI exclusive accesses (:doc:`dcache`, "Exclusive accesses").
``Cfg.PmaRegions`` regions (ftl 4, channel 2). All fields read back as written (illegal values
included, see below); reserved bits read 0 and ignore writes. Byte enables apply.

======  =====================  ======  ========================================================
offset  name                   access  fields, reset value
======  =====================  ======  ========================================================
0x000   MEM_INFO               RO      REGIONS [7:0]: ``Cfg.PmaRegions``; MONITORS [15:8]: the
                                       AXI slave's exclusive monitors (``Cfg.ExclMonitors``)
0x004   EXCL_RETRY             RW      LIMIT [7:0]: retries of an AMO to non-cacheable AXI
                                       memory after an exclusive write answered ``OKAY``; the
                                       AMO makes at most LIMIT + 1 attempts (0: one attempt,
                                       no retry). Reset 15 (16 attempts)
0x008   EXCL_FAILS             RW      [31:0]: exclusive writes of the data master answered
                                       ``OKAY`` (failed SC.W and failed AMO attempts; an SC
                                       that fails without a bus write is not counted); wraps;
                                       a write sets it (a count in the same cycle is lost).
                                       Reset 0
0x100   PMA_BASE0              RW      BASE [31:12]: base address of region 0, bits [11:0]
                                       read 0. Reset 0
0x104   PMA_CFG0               RW      EN [0]: region enabled; SIZE [12:8]: log2 of the
                                       region's size in bytes. Reset 0 (disabled)
0x108   PMA_BASE1, PMA_CFG1    RW      region 1 (0x108, 0x10C)
0x110   PMA_BASE2, PMA_CFG2    RW      region 2 (0x110, 0x114), ftl only
0x118   PMA_BASE3, PMA_CFG3    RW      region 3 (0x118, 0x11C), ftl only
======  =====================  ======  ========================================================

Region ``n`` is at ``0x100 + 8n`` (base) and ``0x104 + 8n`` (configuration); the words of
regions ``n >= Cfg.PmaRegions`` (0x110 to 0x11C in channel) and every other offset are unmapped
(access fault).

Match. Let ``s = max(SIZE, 12)``. Region ``n`` covers address ``a`` when ``EN`` is 1 and
``a[31:s] == BASE[31:s]``. An address is non-cacheable when it lies in AXI memory
(``Cfg.AxiMemBase``, 2 GiB) and at least one region covers it; regions may overlap (the union
applies). The attribute changes nothing outside AXI memory (the TCMs, the device regions and
unmapped addresses keep their rules).

Legal values: ``SIZE`` 12 to 31 (4 KiB to 2 GiB), ``BASE`` aligned to ``2**SIZE``, the block
inside AXI memory. Illegal values are stored and read back as written and act as follows (no
trap, no error event): ``SIZE`` below 12 acts as 12 (4 KiB); bits of ``BASE`` below ``2**s``
are ignored (the region is the aligned block that holds ``BASE``); a block that lies partly or
wholly outside AXI memory marks only its part inside AXI memory (nothing, when it lies outside).
``SIZE`` 31 with ``BASE`` 0x8000_0000 marks the whole AXI memory.

The match is computed from registers: a write of ``PMA_CFGn`` also loads the region's compare
mask (bits ``[31:s]``), so a lookup compares its registered address with ``BASE`` under the
mask, beside its tag compare. A written value is in effect for every D-cache and I-cache lookup
from the cycle after the write (the page's registers drive the caches directly).

Software sequence to enable, change or disable a region (machine mode):

#. ``FENCE`` (the store buffer drained, the last uncached store's B received);
#. clean and invalidate every D-cache line of the old and the new block: ``cbo.flush`` of each
   32-byte block, or the whole-cache flush (``mcachectl``) and a poll of ``DC_BUSY`` until it
   reads 0; a dirty line of a non-cacheable block would otherwise be written back later over
   uncached stores, and a clean one would hide nothing but is dropped so no stale copy remains;
#. to change an enabled region, write ``PMA_CFGn`` with ``EN`` = 0 first; then write
   ``PMA_BASEn``, then ``PMA_CFGn`` with the new ``SIZE`` and ``EN``;
#. ``FENCE.I``: invalidates the I-cache (no fetched line of the block stays) and refetches, so
   every later instruction is fetched and executed under the new attribute.

The hardware does not refetch on its own after a region write, and it does not flush the caches.
An access that does not follow the sequence is not prevented: a line left in the cache of a
block that became non-cacheable is neither hit nor allocated by loads (stores to it still write
the line as well as memory, as with the cache disabled; SCs and AMOs do not write it), and a dirty one is still
written back when it is evicted or cleaned.

Exclusive accesses of the data master (:doc:`dcache`, "Exclusive accesses"): an AMO to
non-cacheable AXI memory (cache disabled, or in a region) that has made ``LIMIT + 1`` attempts,
each an exclusive read and an exclusive write answered ``OKAY``, ends with a store/AMO access
fault (``mtval`` = the address; nothing written) and an error event: source ``ESRC_AXI_D``,
kind ``EKIND_BUS``, class ``ECLS_UNCORRECTED``, requester ``EREQ_CORE_A``, address = the AMO's
address, syndrome ``0x01`` (retry limit exhausted). An exclusive read answered ``OKAY`` (the
slave has no exclusive monitor) ends an LR with a load access fault and an AMO with a
store/AMO access fault, with the same event and syndrome ``0x02``. SLVERR, DECERR and timeouts
keep the data master's events (syndrome 0).

Lockstep (page 15, LPAGE_LS, ``LocalBase + 0xF000``)
----------------------------------------------------

Present in ``ib_top_ls`` only (:doc:`lockstep`, registers); in ``ib_top`` the page has no unit
and every access is refused.

======  =====================  ======  ========================================================
offset  name                   access  fields, reset value
======  =====================  ======  ========================================================
0x000   LS_STATUS              RO      LOCK [0] (mode sampled at reset), ERR [1], ST_BUSY [2],
                                       ST_DONE [3], ST_FAIL [4], ERR_GROUPS [15:8],
                                       SEEN_GROUPS [23:16]. Reset 0 (LOCK as sampled)
0x004   LS_CTRL                WO      ST_REQ [0]: 1 starts a comparator self-test (complex 0,
                                       lock mode, none running)
0x008   LS_INFO                RO      LsDelay [7:0], groups [15:8] (8)
======  =====================  ======  ========================================================
