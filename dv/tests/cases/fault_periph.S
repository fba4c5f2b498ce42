/* fault_periph.S: the peripheral-port timeout through the fault collector to the NMI (run by the
 * fault_periph test, which places a jump to nmi_entry at the NMI vector and sets the latency of
 * each bus access in this order: A 1, B 1, C 400, D 1, E 100).
 *   The program enables the NMI (mnstatus.NMIE) and programs PERIPH_TIMEOUT to 100.
 *   A, B  a store and a load answered in the next cycle
 *   C     a load whose response is withheld: precise load access fault at the timeout, then the
 *         NMI: the handler finds NMI_CAUSE.TIMEOUT and the log record (peripheral source, kind
 *         timeout, class uncorrected, address of C), pops it and clears the cause
 *   D, E  after the late response: a store, and a load answered in the cycle the counter
 *         expires (a normal response: no trap, no NMI, no record)
 * Then the counters, the status and NMI_TAKEN are checked. */
#include "ib_fault_asm.h"

#define PERIPH 0x40000000

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .balign 4
  .globl nmi_entry
nmi_entry:
  NMI_RECORD_ENTER(nmi_rec)
  lw s11, FLT_LOG_INFO(s9)
  sw s11, 8(s10)
  lw s11, FLT_LOG_ADDR(s9)
  sw s11, 12(s10)
  sw zero, FLT_LOG_POP(s9)
  lw s11, 4(s10)
  sw s11, FLT_NMI_CAUSE(s9)
  .word 0x70200073 /* mnret */

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  FLT_WR(FLT_PERIPH_TIMEOUT, 100)
  FLT_RD(t0, FLT_PERIPH_TIMEOUT)
  FCHECK(1, t0, 100)
  li s0, PERIPH
  la s1, trap_rec
  la s2, nmi_rec
  /* A, B */
  li t1, 0x5555
  sw t1, 0(s0)
  lw t0, 0(s0)
  FCHECK(2, t0, 0x5555)
  /* C: timeout, access fault, NMI */
  lw t0, 4(s0)
  li t2, 2000
1:
  lw t3, 0(s2)
  bnez t3, 2f
  addi t2, t2, -1
  bnez t2, 1b
  FEXIT(3)
2:
  lw t3, 0(s1)
  FCHECK(4, t3, 1)
  lw t3, 4(s1)
  FCHECK(5, t3, 5)
  lw t3, 8(s1)
  FCHECK(6, t3, PERIPH + 4)
  lw t3, 4(s2)
  FCHECK(7, t3, 0x10)
  lw t3, 8(s2)
  FCHECK(8, t3, 0x80000146)
  lw t3, 12(s2)
  FCHECK(9, t3, PERIPH + 4)
  /* D, E after the late response of C */
  WAIT_CYCLES(600)
  li t1, 0x7777
  sw t1, 8(s0)
  lw t0, 8(s0)
  FCHECK(10, t0, 0x7777)
  WAIT_CYCLES(50)
  lw t3, 0(s2)
  FCHECK(11, t3, 1)
  lw t3, 0(s1)
  FCHECK(12, t3, 1)
  FLT_RD(t3, FLT_STATUS)
  FCHECK(13, t3, 0)
  FLT_RD(t3, FLT_CNT_UNCORRECTED)
  FCHECK(14, t3, 1)
  FLT_RD(t3, FLT_NMI_TAKEN)
  FCHECK(15, t3, 0x10)
  FLT_RD(t3, FLT_NMI_CAUSE)
  FCHECK(16, t3, 0)
  FEXIT(0)

  FAULT_EXIT_CODE

  .bss
  .balign 4
trap_rec:
  .space 16
nmi_rec:
  .space 16
