/* fault_log.S: error events through the fault collector's log (run by the fault_log test, which
 * places a jump to nmi_entry at the NMI vector, flips one bit in each word of ecc_words and two
 * bits in ecc_dbl by backdoor before the start; the testbench's model of the collector checks
 * every page read below: records, counters, status, causes, error answers). The corrupted words
 * are the even words of ecc_words, one per 64-bit TCM word, so that each load finds one error.
 *   1. Twelve loads of words with a single-bit error, without popping: twelve corrected events
 *      from the DTCM, alternately on the event ports of bank 0 and bank 1 (half 0); the queue
 *      takes eight, the slots of those two ports one each, two are dropped (CNT_DROP,
 *      OVERFLOW). The counters and STATUS are read, then every record (LOG_INFO, LOG_ADDR,
 *      LOG_TIME) and LOG_POP until the queue is empty; OVERFLOW and the counters are cleared.
 *   2. ACT_UNCORRECTED = NMI | FAULT: a load of the word with a double-bit error takes a load
 *      access fault and raises the NMI (the handler reads NMI_CAUSE and FAULT_CAUSE, clears
 *      them, reads and pops the record); fault_o follows FAULT_CAUSE.
 *   3. CTRL.LOCK: a write of ACT_FATAL is ignored and sets STATUS.LOCK_VIOL (W1C).
 *   4. A read of LOG_POP and a write of TIME answer an error (load and store access faults). */
#include "ib_fault_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  la t5, trap_rec
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mcause
  sw t4, 4(t5)
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  .balign 4
  .globl nmi_entry
nmi_entry:
  NMI_RECORD_ENTER(nmi_rec)
  lw s8, FLT_FAULT_CAUSE(s9)
  sw s8, 8(s10)
  lw s8, FLT_LOG_INFO(s9)
  lw s8, FLT_LOG_ADDR(s9)
  lw s8, FLT_LOG_TIME(s9)
  sw zero, FLT_LOG_POP(s9)
  sw s11, FLT_NMI_CAUSE(s9)
  li s8, 0x7f
  sw s8, FLT_FAULT_CAUSE(s9)
  .word 0x70200073 /* mnret */

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  /* 1: twelve corrected events */
  la s0, ecc_words
  lw t0, 0(s0)
  lw t0, 8(s0)
  lw t0, 16(s0)
  lw t0, 24(s0)
  lw t0, 32(s0)
  lw t0, 40(s0)
  lw t0, 48(s0)
  lw t0, 56(s0)
  lw t0, 64(s0)
  lw t0, 72(s0)
  lw t0, 80(s0)
  lw t0, 88(s0)
  WAIT_CYCLES(40)
  FLT_RD(t1, FLT_STATUS)
  FLT_RD(t1, FLT_CNT_CORRECTED)
  FCHECK(1, t1, 12)
  FLT_RD(t1, FLT_CNT_DROP)
  FCHECK(2, t1, 2)
  li s1, 0
1:
  FLT_RD(t1, FLT_LOG_INFO)
  bgez t1, 2f
  FLT_RD(t2, FLT_LOG_ADDR)
  FLT_RD(t2, FLT_LOG_TIME)
  FLT_WR(FLT_LOG_POP, 0)
  addi s1, s1, 1
  j 1b
2:
  FCHECK(3, s1, 10)
  FLT_RD(t1, FLT_STATUS)
  FLT_WR(FLT_STATUS, 2)
  FLT_RD(t1, FLT_STATUS)
  FLT_WR(FLT_CNT_CORRECTED, 0)
  FLT_WR(FLT_CNT_DROP, 0)
  FLT_RD(t1, FLT_CNT_CORRECTED)
  FCHECK(4, t1, 0)
  /* 2: double-bit error: access fault and NMI with FAULT */
  FLT_WR(FLT_ACT_UNCORRECTED, 3)
  la s2, ecc_dbl
  lw t0, 0(s2)
  WAIT_CYCLES(60)
  la s3, nmi_rec
  lw t1, 0(s3)
  FCHECK(5, t1, 1)
  lw t1, 4(s3)
  FCHECK(6, t1, 2)
  lw t1, 8(s3)
  FCHECK(7, t1, 2)
  la s3, trap_rec
  lw t1, 0(s3)
  FCHECK(8, t1, 1)
  FLT_RD(t1, FLT_NMI_TAKEN)
  FLT_RD(t1, FLT_CNT_UNCORRECTED)
  FCHECK(9, t1, 1)
  FLT_RD(t1, FLT_STATUS)
  /* 3: lock */
  FLT_WR(FLT_CTRL, 1)
  FLT_WR(FLT_ACT_FATAL, 0)
  FLT_RD(t1, FLT_ACT_FATAL)
  FCHECK(10, t1, 3)
  FLT_RD(t1, FLT_STATUS)
  FLT_WR(FLT_STATUS, 4)
  FLT_RD(t1, FLT_STATUS)
  /* 4: error answers */
  FLT_RD(t1, FLT_LOG_POP)
  FLT_WR(FLT_TIME, 0)
  FLT_RD(t1, FLT_TIME)
  la s3, trap_rec
  lw t1, 0(s3)
  FCHECK(11, t1, 3)
  FEXIT(0)

  FAULT_EXIT_CODE

  .data
  .balign 4
  .globl ecc_words
  .balign 8
ecc_words: /* one corrupted word per 64-bit TCM word (the even words) */
  .word 0x11111111, 0, 0x22222222, 0, 0x33333333, 0, 0x44444444, 0
  .word 0x55555555, 0, 0x66666666, 0, 0x77777777, 0, 0x88888888, 0
  .word 0x99999999, 0, 0xaaaaaaaa, 0, 0xbbbbbbbb, 0, 0xcccccccc, 0
  .globl ecc_dbl
ecc_dbl:
  .word 0x0badf00d, 0

  .bss
  .balign 4
trap_rec:
  .space 16
nmi_rec:
  .space 16
