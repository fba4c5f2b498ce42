Registers
=========

Memory-mapped registers of Ibadan-CPU. The core-local register block (64 KiB at
``Cfg.LocalBase``, 0x2000_0000 by default) is split into 4 KiB pages, one per unit
(``ib_local_page_e``). Every register is 32 bits wide and accessed as an aligned word from
M-mode; U-mode accesses, misaligned or narrower accesses, writes with no byte enabled and
accesses to a page with no unit answer an access fault (:doc:`interfaces`, device bridge and
core-local pages). The C view is ``sw/include/ib_regs.h``.

==========  ================  ===============  ============================================
page        base (default)    unit             chapter
==========  ================  ===============  ============================================
0           0x2000_0000       interrupt        (not built)
                              controller
1           0x2000_1000       machine timer    (not built)
2           0x2000_2000       fault collector  :doc:`fault`
3           0x2000_3000       TCM, scrubber    (not built)
==========  ================  ===============  ============================================

Page 2: fault collector (LPAGE_FAULT)
-------------------------------------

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
