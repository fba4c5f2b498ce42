/* fault_inject.S: the fault collector's error-injection registers on every built target (run by
 * the fault_inject test, which places a jump to nmi_entry at the NMI vector, fills inj_table and
 * writes two leaf functions into AXI memory: FN_TAG and FN_TMO each set a0 to 0x5a and return).
 *   1..8  TCM: for each inj_table entry {mask low, mask high, kind (1 single, 2 double), target
 *         (0..3 a DTCM word, 4..7 an ITCM word)}: INJ_MASK_LO/HI, then INJ_CTRL.DTCM_ARM or
 *         ITCM_ARM, a word store to the target (the next write of that TCM: the flip goes into
 *         its code word), INJ_CTRL reads 0 again (done); a load of the target: single, the
 *         stored value (corrected); double, a precise load access fault with mtval = target
 *   9     I-cache tag: INJ_CTRL.IC_TAG_ARM, FN_TAG called (its line is filled: the allocation
 *         takes the wrong parity bit), INJ_CTRL reads 0; called twice more (the lookup finds the
 *         parity error, the line is refetched): a0 is right every time
 *   10    INJ_CTRL.AXI_I_TIMEOUT, FN_TMO called: its fill expires at once and completes with an
 *         error: the instruction access fault (mtval FN_TMO; the handler returns to ra), or the
 *         NMI before the faulting instruction and a refetch after MNRET (a0 right); the NMI;
 *         called again after the late response: a0 right
 *   11    INJ_CTRL.AXI_D_TIMEOUT, a load miss in AXI memory: load access fault, NMI; the same
 *         load again after the late response gets its data
 *   12    CTRL.LOCK: a write of INJ_CTRL is ignored (LOCK_VIOL), a DTCM write and load then see
 *         no flip
 * After each case the program pops every record into the fault model's log (the test checks
 * them: source, kind, class, address, syndrome); the NMI handler pops its own record. */
#include "ib_fault_asm.h"

#define FN_TAG 0x82000000
#define FN_TMO 0x82000100
#define DC_AREA 0x81003000

  .text
  FAULT_TRAP_HANDLER
  FAULT_NMI_HANDLER

/* The n-th NMI taken, with cause. */
#define EXPECT_NMI(code, n, cause) \
  WAIT_NMI(code, n);               \
  lw t3, 4(s2);                    \
  FCHECK(code + 1, t3, cause)

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  la s1, trap_rec
  la s2, nmi_rec
  la s3, inj_table
  li s4, 0            /* case */
  li s5, 0            /* traps expected */
  la s6, dtcm_words
  la s7, itcm_words

  /* 1..8: TCM injections */
tcm_case:
  slli t0, s4, 4
  add a2, s3, t0      /* table entry */
  lw t0, 0(a2)
  li t6, FLT_BASE
  sw t0, FLT_INJ_MASK_LO(t6)
  lw t0, 4(a2)
  sw t0, FLT_INJ_MASK_HI(t6)
  lw a3, 8(a2)        /* kind */
  lw a4, 12(a2)       /* target */
  andi t0, a4, 3
  slli t0, t0, 3
  li t1, 4
  bltu a4, t1, 5f
  add a1, s7, t0
  li t0, 1            /* ITCM_ARM */
  j 6f
5:
  add a1, s6, t0
  li t0, 2            /* DTCM_ARM */
6:
  li t1, 0x12340000
  add a5, t1, s4      /* stored value */
  sw t0, FLT_INJ_CTRL(t6)
  sw a5, 0(a1)
  WAIT_INJ_DONE(10)
  lw t1, 0(a1)
  li t0, 2
  beq a3, t0, 7f
  /* single: corrected value, no trap */
  beq t1, a5, 8f
  FEXIT(11)
7:
  /* double: load access fault at the target */
  addi s5, s5, 1
  lw t3, 4(s1)
  FCHECK(12, t3, 5)
  lw t3, 8(s1)
  beq t3, a1, 8f
  FEXIT(13)
8:
  lw t3, 0(s1)
  beq t3, s5, 9f
  FEXIT(14)
9:
  DRAIN_LOG
  addi s4, s4, 1
  li t0, 8
  bltu s4, t0, tcm_case

  /* 9: I-cache tag parity */
  FLT_WR(FLT_INJ_CTRL, 0x8)
  li t0, FN_TAG
  li a0, 0
  jalr ra, 0(t0)
  FCHECK(20, a0, 0x5a)
  WAIT_INJ_DONE(21)
  li t0, FN_TAG
  li a0, 0
  jalr ra, 0(t0)
  FCHECK(22, a0, 0x5a)
  li t0, FN_TAG
  li a0, 0
  jalr ra, 0(t0)
  FCHECK(23, a0, 0x5a)
  lw t3, 0(s1)
  beq t3, s5, 1f
  FEXIT(24)
1:
  DRAIN_LOG

  /* 10: forced timeout on the instruction master: the instruction access fault, or the NMI
   * before the faulting instruction and a refetch after MNRET */
  FLT_WR(FLT_INJ_CTRL, 0x100)
  li t0, FN_TMO
  li a0, 0
  jalr ra, 0(t0)
  lw t3, 0(s1)
  beq t3, s5, 3f
  addi s5, s5, 1
  FCHECK(30, a0, 0)
  lw t3, 0(s1)
  beq t3, s5, 1f
  FEXIT(31)
1:
  lw t3, 4(s1)
  FCHECK(32, t3, 1)
  lw t3, 8(s1)
  li t1, FN_TMO
  beq t3, t1, 4f
  FEXIT(33)
3:
  FCHECK(35, a0, 0x5a)
4:
  EXPECT_NMI(34, 1, 0x14)
  WAIT_CYCLES(1000)
  li t0, FN_TMO
  li a0, 0
  jalr ra, 0(t0)
  FCHECK(36, a0, 0x5a)
  DRAIN_LOG

  /* 11: forced timeout on the data master */
  FLT_WR(FLT_INJ_CTRL, 0x200)
  li a1, DC_AREA
  lw t0, 0(a1)
  EXPECT_NMI(40, 2, 0x10)
  addi s5, s5, 1
  lw t3, 0(s1)
  beq t3, s5, 1f
  FEXIT(42)
1:
  lw t3, 4(s1)
  FCHECK(43, t3, 5)
  lw t3, 8(s1)
  beq t3, a1, 1f
  FEXIT(44)
1:
  WAIT_CYCLES(1000)
  lw t0, 4(a1)
  FCHECK(45, t0, 0x50003004)
  DRAIN_LOG

  FLT_RD(t3, FLT_INJ_CTRL)
  FCHECK(50, t3, 0)
  FLT_RD(t3, FLT_NMI_CAUSE)
  FCHECK(51, t3, 0)

  /* 12: CTRL.LOCK: a write of INJ_CTRL is ignored (STATUS.LOCK_VIOL); the next DTCM write and
   * its load see no flip (no new record, CNT_CORRECTED and CNT_UNCORRECTED unchanged) */
  FLT_RD(s8, FLT_CNT_CORRECTED)
  FLT_RD(s9, FLT_CNT_UNCORRECTED)
  FLT_WR(FLT_CTRL, 1)
  FLT_WR(FLT_INJ_CTRL, 2)
  FLT_RD(t3, FLT_INJ_CTRL)
  FCHECK(52, t3, 0)
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 4
  FCHECK(53, t3, 4)
  li t0, 0x3c3c3c3c
  sw t0, 0(s6)
  lw t1, 0(s6)
  FCHECK(54, t1, 0x3c3c3c3c)
  WAIT_CYCLES(40)
  FLT_RD(t3, FLT_CNT_CORRECTED)
  bne t3, s8, 1f
  FLT_RD(t3, FLT_CNT_UNCORRECTED)
  bne t3, s9, 1f
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 1
  FCHECK(55, t3, 0)
  FEXIT(0)
1:
  FEXIT(56)

  FAULT_EXIT_CODE

  /* ITCM targets: four 64-bit words, away from the code that fetch may read ahead */
  .balign 64
  .space 64
  .globl itcm_words
itcm_words:
  .word 0, 0, 0, 0, 0, 0, 0, 0

  .data
  .balign 8
  .globl inj_table
inj_table:
  .space 128
  .globl dtcm_words
dtcm_words:
  .word 0, 0, 0, 0, 0, 0, 0, 0

  FAULT_RECORDS
