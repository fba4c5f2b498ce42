/* fault_rwdt_wfi.S: the retire watchdog holds while the core waits in WFI and while it is halted
 * by the debugger, and fires on a hung device access (run by the fault_rwdt_wfi test, which
 * places a jump to nmi_entry at the NMI vector, halts the core over the debug port for 3000
 * cycles while the program spins in phase 2, and answers the peripheral load of phase 3 after
 * 800 cycles). The program enables the NMI, sets the retire watchdog to 300 cycles and
 * PERIPH_TIMEOUT to 5000.
 *   1  WFI with mstatus.MIE clear until the machine timer compare, 3000 cycles ahead: no
 *      expiry (CNT_FATAL 0, no NMI)
 *   2  marks result word 0, then spins (the test halts the core meanwhile); no expiry
 *   3  a peripheral load answered after 800 cycles: the watchdog expires (NMI with
 *      NMI_CAUSE.RETIRE_WDT after the access)
 * Result word 1: CNT_FATAL after phases 1 and 2. */
#include "ib_fault_asm.h"

#define PERIPH 0x40000000
#define TMR_BASE 0x20001000
#define T_MTIME 0x000
#define T_MTIMECMP 0x008
#define T_MTIMECMPH 0x00C
#define LIMIT 300

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  li a0, 90
  j fault_exit

  FAULT_NMI_HANDLER

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  FLT_WR(FLT_PERIPH_TIMEOUT, 5000)
  FLT_WR(FLT_RWDT_LIMIT, LIMIT)
  FLT_RD(t0, FLT_RWDT_LIMIT)
  FCHECK(1, t0, LIMIT)
  la s1, trap_rec
  la s2, nmi_rec

  /* 1: WFI until the timer compare */
  li s4, TMR_BASE
  li t0, 0x80
  csrs mie, t0
  lw t0, T_MTIME(s4)
  li t1, 3000
  add s3, t0, t1
  sw zero, T_MTIMECMPH(s4)
  sw s3, T_MTIMECMP(s4)
  wfi
  lw t0, T_MTIME(s4)
  bgeu t0, s3, 1f
  FEXIT(2)
1:
  li t0, -1
  sw t0, T_MTIMECMP(s4)
  sw t0, T_MTIMECMPH(s4)
  li t0, 0x80
  csrc mie, t0

  /* 2: spin while the test halts the core */
  li t0, 1
  FRESULT(0, t0)
  li t2, 20000
1:
  addi t2, t2, -1
  bnez t2, 1b
  lw t3, 0(s2)
  FCHECK(3, t3, 0)
  FLT_RD(t3, FLT_CNT_FATAL)
  FRESULT(1, t3)
  FCHECK(4, t3, 0)

  /* 3: hung device access */
  li s0, PERIPH
  lw t0, 0(s0)
  li t2, 3000
1:
  lw t3, 0(s2)
  bnez t3, 2f
  addi t2, t2, -1
  bnez t2, 1b
  FEXIT(5)
2:
  FCHECK(6, t3, 1)
  lw t3, 4(s2)
  FCHECK(7, t3, 0x20)
  FEXIT(0)

  FAULT_EXIT_CODE

  FAULT_RECORDS
