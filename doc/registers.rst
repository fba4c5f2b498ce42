Register map
============

Software-visible registers outside the CSR space (the CSRs are in :doc:`csr`). The core-local
register block is 64 KiB at ``Cfg.LocalBase`` (default ``0x2000_0000``), split into sixteen
4 KiB pages (``ib_pkg::ib_local_page_e``), one per unit, each a section below. Every register is
32 bits; accesses must be naturally aligned words from M-mode (other accesses, and offsets not
listed, answer an access fault; :doc:`interfaces`, "ib_dev_bridge and ib_local_regs"). Byte
enables apply to writes. The C definitions are in ``sw/include/ib_regs.h``.

Access: RW read-write, RO read-only (writes ignored).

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
