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

/* Smepmp: mseccfg (machine security configuration) and its fields */
#define IB_CSR_MSECCFG      0x747
#define IB_CSR_MSECCFGH     0x757 /* reads zero */
#define IB_MSECCFG_MML      (1u << 0) /* machine mode lockdown (set only, until reset) */
#define IB_MSECCFG_MMWP     (1u << 1) /* machine mode whitelist policy (set only) */
#define IB_MSECCFG_RLB      (1u << 2) /* rule locking bypass (stays 0 once 0 with a rule locked) */

/* Floating point (RV32F, ftl only: the configuration field HasFpu). misa.F is set with the FP
 * unit; mstatus.FS resets to Off, which makes every F instruction and fcsr access illegal:
 * software sets FS (Initial) before the first one. FS becomes Dirty when an FP register or fcsr
 * is written; SD reads FS == Dirty. */
#define IB_MISA_F           (1u << 5)
#define IB_MSTATUS_FS_SHIFT 13
#define IB_MSTATUS_FS_MASK  (3u << IB_MSTATUS_FS_SHIFT)
#define IB_MSTATUS_FS_OFF     (0u << IB_MSTATUS_FS_SHIFT)
#define IB_MSTATUS_FS_INITIAL (1u << IB_MSTATUS_FS_SHIFT)
#define IB_MSTATUS_FS_CLEAN   (2u << IB_MSTATUS_FS_SHIFT)
#define IB_MSTATUS_FS_DIRTY   (3u << IB_MSTATUS_FS_SHIFT)
#define IB_MSTATUS_SD       (1u << 31)
#define IB_CSR_FFLAGS       0x001
#define IB_CSR_FRM          0x002
#define IB_CSR_FCSR         0x003 /* frm [7:5], fflags [4:0] */
#define IB_FCSR_FRM_SHIFT   5
/* fflags bits */
#define IB_FFLAG_NX         (1u << 0) /* inexact */
#define IB_FFLAG_UF         (1u << 1) /* underflow */
#define IB_FFLAG_OF         (1u << 2) /* overflow */
#define IB_FFLAG_DZ         (1u << 3) /* division by zero */
#define IB_FFLAG_NV         (1u << 4) /* invalid operation */
/* frm rounding modes (101 and 110 reserved; 111 in an instruction means frm) */
#define IB_FRM_RNE          0u
#define IB_FRM_RTZ          1u
#define IB_FRM_RDN          2u
#define IB_FRM_RUP          3u
#define IB_FRM_RMM          4u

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
#define IB_TCM_SCRUB_STARVE    (IB_LPAGE_TCM_BASE + 0x004u) /* LIMIT [7:0], reset 16 */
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
/* Core-local register pages (4 KiB each) */
#define IB_LPAGE_BYTES      0x1000u
#define IB_LPAGE_FAULT_BASE (IB_LOCAL_BASE + 2u * IB_LPAGE_BYTES)

/* Fault collector (page 2): register offsets */
#define IB_FLT_CTRL            0x000u
#define IB_FLT_STATUS          0x004u
#define IB_FLT_NMI_CAUSE       0x008u
#define IB_FLT_FAULT_CAUSE     0x00Cu
#define IB_FLT_ACT_CORRECTED   0x010u
#define IB_FLT_ACT_UNCORRECTED 0x014u
#define IB_FLT_ACT_FATAL       0x018u
#define IB_FLT_ACT_LATENT      0x01Cu
#define IB_FLT_ACT_TIMEOUT     0x020u
#define IB_FLT_NMI_TAKEN       0x024u
#define IB_FLT_CNT_CORRECTED   0x030u
#define IB_FLT_CNT_UNCORRECTED 0x034u
#define IB_FLT_CNT_FATAL       0x038u
#define IB_FLT_CNT_LATENT      0x03Cu
#define IB_FLT_CNT_DROP        0x040u
#define IB_FLT_LOG_INFO        0x050u
#define IB_FLT_LOG_ADDR        0x054u
#define IB_FLT_LOG_TIME        0x058u
#define IB_FLT_LOG_POP         0x05Cu
#define IB_FLT_TIME            0x060u
#define IB_FLT_AXI_TIMEOUT     0x070u
#define IB_FLT_PERIPH_TIMEOUT  0x074u
#define IB_FLT_RWDT_CTRL       0x080u
#define IB_FLT_RWDT_LIMIT      0x084u
#define IB_FLT_WDT_CTRL        0x090u
#define IB_FLT_WDT_OPEN        0x094u
#define IB_FLT_WDT_LIMIT       0x098u
#define IB_FLT_WDT_KICK        0x09Cu
#define IB_FLT_WDT_STATUS      0x0A0u
#define IB_FLT_INJ_CTRL        0x0B0u
#define IB_FLT_INJ_MASK_LO     0x0B4u
#define IB_FLT_INJ_MASK_HI     0x0B8u

/* Fault collector fields */
#define IB_FLT_CTRL_LOCK            (1u << 0)
#define IB_FLT_STATUS_LOG_VALID     (1u << 0)
#define IB_FLT_STATUS_OVERFLOW      (1u << 1) /* W1C */
#define IB_FLT_STATUS_LOCK_VIOL     (1u << 2) /* W1C */
#define IB_FLT_STATUS_SAFE          (1u << 3)
#define IB_FLT_STATUS_FAULT         (1u << 4)
#define IB_FLT_STATUS_RESET_REQ     (1u << 5)
#define IB_FLT_STATUS_LOG_COUNT(v)  (((v) >> 8) & 0xFu)
/* NMI_CAUSE, FAULT_CAUSE, NMI_TAKEN: bits 0..3 are the classes */
#define IB_FLT_CAUSE_CLASS(c)       (1u << (c))
#define IB_FLT_CAUSE_TIMEOUT        (1u << 4)
#define IB_FLT_CAUSE_RETIRE_WDT     (1u << 5)
#define IB_FLT_CAUSE_WDT            (1u << 6)
/* ACT_*: actions */
#define IB_FLT_ACT_NMI              (1u << 0)
#define IB_FLT_ACT_FAULT            (1u << 1)
#define IB_FLT_ACT_SAFE             (1u << 2)
#define IB_FLT_ACT_RESET            (1u << 3)
/* LOG_INFO */
#define IB_FLT_INFO_SRC(v)          ((v) & 0xFu)
#define IB_FLT_INFO_KIND(v)         (((v) >> 4) & 0x7u)
#define IB_FLT_INFO_CLS(v)          (((v) >> 8) & 0x3u)
#define IB_FLT_INFO_REQ(v)          (((v) >> 12) & 0x7u)
#define IB_FLT_INFO_SYND(v)         (((v) >> 16) & 0x7Fu)
#define IB_FLT_INFO_VALID           (1u << 31)
/* RWDT_CTRL */
#define IB_FLT_RWDT_EN              (1u << 0)
#define IB_FLT_RWDT_SAFE            (1u << 1)
#define IB_FLT_RWDT_RESET           (1u << 2)
/* WDT_CTRL, WDT_KICK, WDT_STATUS */
#define IB_FLT_WDT_EN               (1u << 0)
#define IB_FLT_WDT_LOCK             (1u << 1)
#define IB_FLT_WDT_CFG_BUSY         (1u << 2)
#define IB_FLT_WDT_KICK_KEY         0x00005A5Au
#define IB_FLT_WDTS_NUM(v)          ((v) & 0x3u)
#define IB_FLT_WDTS_EARLY           (1u << 2)
#define IB_FLT_WDTS_KICK_BUSY       (1u << 3)
/* INJ_CTRL */
#define IB_FLT_INJ_ITCM             (1u << 0)
#define IB_FLT_INJ_DTCM             (1u << 1)
#define IB_FLT_INJ_DC               (1u << 2)
#define IB_FLT_INJ_IC_TAG           (1u << 3)
#define IB_FLT_INJ_DC_TAG           (1u << 4)
#define IB_FLT_INJ_AXI_I_TIMEOUT    (1u << 8)
#define IB_FLT_INJ_AXI_D_TIMEOUT    (1u << 9)

/* Instruction trace (page IB_LPAGE_TRACE; the same registers at IB_DBG_TRACE_OFFSET + offset in
 * the APB debug map). Packet format: the instruction trace chapter of the documentation. */
#define IB_LPAGE_TRACE_BASE    (IB_LOCAL_BASE + 4u * IB_LPAGE_BYTES)
#define IB_DBG_TRACE_OFFSET    0x100u
#define IB_TR_CTRL             0x000u
#define IB_TR_STATUS           0x004u
#define IB_TR_WPTR             0x008u
#define IB_TR_RADDR            0x00Cu
#define IB_TR_RDATA            0x010u /* word at RADDR */
#define IB_TR_RDATAI           0x014u /* word at RADDR, then RADDR + 1 (read side effect) */
#define IB_TR_SYNC             0x018u /* PERIOD [15:0], reset 64 */
#define IB_TR_INFO             0x01Cu /* SIZE [15:0] words, VERSION [23:16] */
#define IB_TR_R0LO             0x020u
#define IB_TR_R0HI             0x024u
#define IB_TR_R1LO             0x028u
#define IB_TR_R1HI             0x02Cu
/* TRCTRL fields */
#define IB_TR_CTRL_EN          (1u << 0)
#define IB_TR_CTRL_STOPFULL    (1u << 1) /* 0 circular, 1 stop when full */
#define IB_TR_CTRL_TRIGSTART   (1u << 2) /* wait for a start trigger */
#define IB_TR_CTRL_PRIVM       (1u << 3)
#define IB_TR_CTRL_PRIVU       (1u << 4)
#define IB_TR_CTRL_R0MODE(m)   (((m) & 3u) << 5)
#define IB_TR_CTRL_R1MODE(m)   (((m) & 3u) << 7)
#define IB_TR_RANGE_OFF        0u
#define IB_TR_RANGE_INCLUDE    1u
#define IB_TR_RANGE_EXCLUDE    2u
#define IB_TR_CTRL_FLUSH       (1u << 16)
#define IB_TR_CTRL_CLEAR       (1u << 17)
/* TRSTATUS fields */
#define IB_TR_STATUS_STARTED   (1u << 0)
#define IB_TR_STATUS_WRAP      (1u << 1)
#define IB_TR_STATUS_STOPPED   (1u << 2)
#define IB_TR_STATUS_OVF       (1u << 3)
#define IB_TR_STATUS_BUSY      (1u << 4)
#define IB_TR_STATUS_OPEN      (1u << 5)
/* TCTRLn.TRACE of the debug triggers (bits 11:10) */
#define IB_TCTRL_TRACE_START   (1u << 10)
#define IB_TCTRL_TRACE_STOP    (2u << 10)
/* Packet words: bit 31 starts a packet, bits 30:27 its kind */
#define IB_TR_WORD_START       (1u << 31)
#define IB_TR_WORD_KIND(w)     (((w) >> 27) & 0xFu)
#define IB_TRK_SYNC            0x1u
#define IB_TRK_BMAP            0x2u
#define IB_TRK_JUMP            0x3u
#define IB_TRK_RET             0x4u
#define IB_TRK_TRAP            0x5u
#define IB_TRK_PRIV            0x6u
#define IB_TRK_HALT            0x7u
#define IB_TRK_RESUME          0x8u
#define IB_TRK_OVF             0x9u
#define IB_TRK_GAP             0xAu

/* Error event encodings (ib_pkg: ib_err_src_e, ib_err_kind_e, ib_err_class_e, ib_err_req_e) */
#define IB_ESRC_ITCM        0u
#define IB_ESRC_DTCM        1u
#define IB_ESRC_ICACHE      2u
#define IB_ESRC_DCACHE      3u
#define IB_ESRC_AXI_I       4u
#define IB_ESRC_AXI_D       5u
#define IB_ESRC_PERIPH      6u
#define IB_ESRC_RETIRE_WDT  7u
#define IB_ESRC_WDT         8u
#define IB_ESRC_CORE        9u
#define IB_ESRC_LOCKSTEP    10u /* ib_top_ls: address [7:0] groups, [8] self-test failure */
#define IB_EKIND_ECC_SINGLE 0u
#define IB_EKIND_ECC_DOUBLE 1u
#define IB_EKIND_PARITY     2u
#define IB_EKIND_BUS        3u
#define IB_EKIND_TIMEOUT    4u
#define IB_EKIND_WATCHDOG   5u
#define IB_EKIND_INJECTED   6u
#define IB_EKIND_LOCKSTEP   7u
#define IB_ECLS_CORRECTED   0u
#define IB_ECLS_UNCORRECTED 1u
#define IB_ECLS_FATAL       2u
#define IB_ECLS_LATENT      3u
#define IB_EREQ_CORE_A      0u
#define IB_EREQ_CORE_B      1u
#define IB_EREQ_DRAIN       2u
#define IB_EREQ_AXI         3u
#define IB_EREQ_SCRUB       4u

/* Memory attributes and exclusive accesses (page 5), register map chapter, "Memory attributes
 * and exclusive accesses". Regions: 4 in ftl, 2 in channel (MEM_INFO.REGIONS). */
#define IB_LPAGE_MEM_BASE      (IB_LOCAL_BASE + 5u * IB_LPAGE_BYTES)
#define IB_MEM_INFO            (IB_LPAGE_MEM_BASE + 0x000u) /* RO */
#define IB_MEM_INFO_REGIONS(v) ((v) & 0xFFu)
#define IB_MEM_INFO_MONITORS(v) (((v) >> 8) & 0xFFu)
#define IB_EXCL_RETRY          (IB_LPAGE_MEM_BASE + 0x004u) /* LIMIT [7:0], reset 15 */
#define IB_EXCL_RETRY_LIMIT_MASK 0xFFu
#define IB_EXCL_RETRY_RESET    15u
#define IB_EXCL_FAILS          (IB_LPAGE_MEM_BASE + 0x008u) /* exclusive writes answered OKAY */
#define IB_PMA_BASE(n)         (IB_LPAGE_MEM_BASE + 0x100u + 8u * (n)) /* BASE [31:12] */
#define IB_PMA_CFG(n)          (IB_LPAGE_MEM_BASE + 0x104u + 8u * (n)) /* EN [0], SIZE [12:8] */
#define IB_PMA_BASE_MASK       0xFFFFF000u
#define IB_PMA_CFG_EN          0x1u
#define IB_PMA_CFG_SIZE(log2)  (((log2) & 0x1Fu) << 8) /* log2 bytes, 12 .. 31 */
#define IB_PMA_CFG_MASK        0x00001F01u
#define IB_PMA_MIN_LOG2        12u
#define IB_FTL_PMA_REGIONS     4u
#define IB_CHANNEL_PMA_REGIONS 2u
/* Error event syndromes of the data master's exclusive accesses (source AXI_D, kind BUS) */
#define IB_EXCL_SYND_RETRY     0x01u /* AMO retry limit exhausted */
#define IB_EXCL_SYND_NOMON     0x02u /* exclusive read answered OKAY: no monitor at the slave */

/* Lockstep page (ib_top_ls only; in ib_top the page answers an access fault), doc lockstep */
#define IB_LPAGE_LS_BASE    (IB_LOCAL_BASE + 15u * IB_LPAGE_BYTES)
#define IB_LS_STATUS        (IB_LPAGE_LS_BASE + 0x000u) /* RO */
#define IB_LS_CTRL          (IB_LPAGE_LS_BASE + 0x004u) /* WO: ST_REQ bit 0 */
#define IB_LS_INFO          (IB_LPAGE_LS_BASE + 0x008u) /* RO: [7:0] LsDelay, [15:8] groups */
#define IB_LS_ST_LOCK       (1u << 0)
#define IB_LS_ST_ERR        (1u << 1)
#define IB_LS_ST_BUSY       (1u << 2)
#define IB_LS_ST_DONE       (1u << 3)
#define IB_LS_ST_FAIL       (1u << 4)
#define IB_LS_ERR_GROUPS(s) (((s) >> 8) & 0xFFu)
#define IB_LS_SEEN_GROUPS(s) (((s) >> 16) & 0xFFu)

#endif /* IB_REGS_H */
