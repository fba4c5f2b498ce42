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

/* Core-local register block: one 4 KiB page per unit */
#define IB_LPAGE_IRQ        (IB_LOCAL_BASE + 0x0000u) /* interrupt controller */
#define IB_LPAGE_TIMER      (IB_LOCAL_BASE + 0x1000u) /* machine timer, software interrupt */

/* Interrupt controller (page IB_LPAGE_IRQ). Bitmap registers: source n is bit n % 32 of the
 * word at offset + 4 * (n / 32). */
#define IB_IRQ_STATUS       0x000u /* RO: pending, whatever the enable */
#define IB_IRQ_PENDING      0x008u /* RO: STATUS & ENABLE */
#define IB_IRQ_ENABLE       0x010u /* RW */
#define IB_IRQ_ACK          0x018u /* W1C: clears the edge/software pending latch */
#define IB_IRQ_SET          0x020u /* W1S: sets ENABLE bits */
#define IB_IRQ_CLR          0x028u /* W1C: clears ENABLE bits */
#define IB_IRQ_PSET         0x030u /* W1S: sets the software pending latch */
#define IB_IRQ_PCLR         0x038u /* W1C: clears the pending latch */
#define IB_IRQ_MODE         0x040u /* RW: 1 rising edge, 0 level */
#define IB_IRQ_VECTOR       0x048u /* RO: last external interrupt taken */
#define IB_IRQ_HIGHEST      0x04Cu /* RO: request presented to the core now */
#define IB_IRQ_MER          0x050u /* RW: master enables */
#define IB_IRQ_LEVEL        0x054u /* RO/W1C: running level, stack depth, flags */
#define IB_IRQ_PRIO         0x080u /* RW: 4-bit field per source, 8 sources per word */

#define IB_IRQ_MER_ME       (1u << 0)  /* the controller presents requests */
#define IB_IRQ_MER_HIE      (1u << 1)  /* hardware inputs are seen */
#define IB_IRQ_VEC_ID(v)    ((v) & 0x7Fu)
#define IB_IRQ_VEC_PRIO(v)  (((v) >> 8) & 0x7u)
#define IB_IRQ_VEC_VALID    (1u << 31)
#define IB_IRQ_LEVEL_L(v)   ((v) & 0x7u)
#define IB_IRQ_LEVEL_DEPTH(v) (((v) >> 8) & 0xFu)
#define IB_IRQ_LEVEL_OVF    (1u << 16)
#define IB_IRQ_LEVEL_UNF    (1u << 17)
#define IB_IRQ_PRIO_LEVELS  8u  /* priorities 0..7; 0 never interrupts */
#define IB_IRQ_CAUSE_BASE   16u /* mcause code of source n: 16 + n */

/* Machine timer (page IB_LPAGE_TIMER) */
#define IB_TMR_MTIME        0x000u /* RW: mtime[31:0] */
#define IB_TMR_MTIMEH       0x004u /* RW: mtime[63:32] */
#define IB_TMR_MTIMECMP     0x008u /* RW: mtimecmp[31:0], reset all ones */
#define IB_TMR_MTIMECMPH    0x00Cu /* RW: mtimecmp[63:32] */
#define IB_TMR_MSIP         0x010u /* RW: [0] software interrupt */
#define IB_TMR_PRESCALE     0x014u /* RW: [15:0] mtime counts every PRESCALE + 1 cycles */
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
