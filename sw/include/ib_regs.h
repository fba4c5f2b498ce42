/*
 * ib_regs.h: software view of Ibadan-CPU (memory map of the default configurations and the
 * machine-mode CSRs specific to the core). Values match the configuration struct defaults in
 * rtl/pkg/ib_pkg.sv; an integrator who changes the struct changes these too.
 */
#ifndef IB_REGS_H
#define IB_REGS_H

/* Memory map (defaults of both shipped configurations) */
#define IB_ITCM_BASE        0x00000000u
#define IB_DTCM_BASE        0x10000000u
#define IB_LOCAL_BASE       0x20000000u /* core-local registers, 64 KiB */
#define IB_PERIPH_BASE      0x40000000u /* peripheral port, 512 MiB */
#define IB_AXIDEV_BASE      0x60000000u /* AXI device, uncached, 512 MiB */
#define IB_AXIMEM_BASE      0x80000000u /* AXI memory, cacheable, 2 GiB */

#define IB_FTL_TCM_BYTES     (128u * 1024u)
#define IB_CHANNEL_TCM_BYTES (8u * 1024u)

/* Trap vectors (reset defaults) */
#define IB_MTVEC_RESET      0x00000100u
#define IB_NMI_VECTOR       0x00000080u

/* Custom machine-mode CSRs */
#define IB_CSR_MCACHECTL    0x7C0 /* cache enables and whole-cache operations (reads zero) */
#define IB_CSR_MICINVAL     0x7C1 /* I-cache line invalidate by address (reads zero) */

/* Hardware performance events: mhpmevent selector n counts event n */
#define IB_EVT_NONE            0u
#define IB_EVT_CYCLE           1u
#define IB_EVT_ICACHE_MISS     2u
#define IB_EVT_DCACHE_MISS     3u
#define IB_EVT_DUAL_ISSUE      4u
#define IB_EVT_ISSUE_EMPTY     5u
#define IB_EVT_ISSUE_STALL     6u
#define IB_EVT_BRANCH          7u
#define IB_EVT_MISPREDICT      8u
#define IB_EVT_DIV_BUSY        9u
#define IB_EVT_LOAD_USE        10u
#define IB_EVT_DEV_WAIT        11u
#define IB_EVT_SB_FULL         12u
#define IB_EVT_INTERRUPT       13u
#define IB_EVT_EXCEPTION       14u

/* Core-local page 3: TCM configuration (register map chapter, "TCM configuration") */
#define IB_LPAGE_TCM_BASE      (IB_LOCAL_BASE + 0x3000u)
#define IB_TCM_STARVE          (IB_LPAGE_TCM_BASE + 0x000u) /* LIMIT [7:0], reset 2 */
#define IB_TCM_STARVE_LIMIT_MASK 0xFFu
/* Scrubber block of TCM t (IB_SCRUB_ITCM, IB_SCRUB_DTCM) */
#define IB_SCRUB_ITCM          0u
#define IB_SCRUB_DTCM          1u
#define IB_SCRUB_BLOCK(t)      (IB_LPAGE_TCM_BASE + 0x010u + 0x020u * (t))
#define IB_SCRUB_CTRL(t)       (IB_SCRUB_BLOCK(t) + 0x00u) /* EN [0], reset 0 */
#define IB_SCRUB_CTRL_EN       0x1u
#define IB_SCRUB_INTERVAL(t)   (IB_SCRUB_BLOCK(t) + 0x04u) /* [23:0] cycles per word, reset 4096 */
#define IB_SCRUB_INTERVAL_MASK 0x00FFFFFFu
#define IB_SCRUB_POS(t)        (IB_SCRUB_BLOCK(t) + 0x08u) /* RO: next 64-bit word index */
#define IB_SCRUB_WORDS(t)      (IB_SCRUB_BLOCK(t) + 0x0Cu) /* words read */
#define IB_SCRUB_CORR(t)       (IB_SCRUB_BLOCK(t) + 0x10u) /* words with a corrected half */
#define IB_SCRUB_UNCORR(t)     (IB_SCRUB_BLOCK(t) + 0x14u) /* words with an uncorrectable half */
#define IB_SCRUB_PASSES(t)     (IB_SCRUB_BLOCK(t) + 0x18u) /* completed passes */

#endif /* IB_REGS_H */
