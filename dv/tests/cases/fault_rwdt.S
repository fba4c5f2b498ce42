/* fault_rwdt.S: the retire watchdog on a hung device access, and the lock of the fault
 * collector's configuration (run by the fault_rwdt test, which places a jump to nmi_entry at the
 * NMI vector and answers the one peripheral load after 1350 cycles).
 *   The program enables the NMI, raises PERIPH_TIMEOUT to 3000 and sets the retire watchdog to
 *   300 cycles with the safe state on a second expiry. The peripheral load then holds the core
 *   without retirement: the watchdog expires every 300 cycles (first, then second ones: safe
 *   state); the NMI waits for the device access and is taken after it. The handler counts the
 *   NMIs, records NMI_CAUSE and drains the log (source, class, syndrome, address of each record).
 *   Then: CTRL.LOCK, a write to a locked register (ignored, STATUS.LOCK_VIOL), a write to the
 *   read-only TIME (access fault), and the safe state still set. */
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
  /* drain the log into nmi_rec[4..]: count at 8, then info/address pairs */
  addi s8, s10, 16
1:
  lw s11, FLT_LOG_INFO(s9)
  bgez s11, 2f
  sw s11, 0(s8)
  lw s11, FLT_LOG_ADDR(s9)
  sw s11, 4(s8)
  sw zero, FLT_LOG_POP(s9)
  addi s8, s8, 8
  lw s11, 8(s10)
  addi s11, s11, 1
  sw s11, 8(s10)
  j 1b
2:
  lw s11, 4(s10)
  sw s11, FLT_NMI_CAUSE(s9)
  .word 0x70200073 /* mnret */

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  FLT_WR(FLT_PERIPH_TIMEOUT, 3000)
  FLT_WR(FLT_RWDT_LIMIT, 300)
  FLT_WR(FLT_RWDT_CTRL, 3)
  FLT_RD(t0, FLT_RWDT_CTRL)
  FCHECK(1, t0, 3)
  FLT_RD(t0, FLT_RWDT_LIMIT)
  FCHECK(2, t0, 300)
  li s0, PERIPH
  la s1, trap_rec
  la s2, nmi_rec
  /* hung device access */
  lw t0, 0(s0)
  li t2, 3000
1:
  lw t3, 0(s2)
  bnez t3, 2f
  addi t2, t2, -1
  bnez t2, 1b
  FEXIT(3)
2:
  FCHECK(4, t3, 1)
  lw t3, 4(s2)
  FCHECK(5, t3, 0x20)
  lw t3, 8(s2)
  FRESULT(0, t3)
  li t4, 2
  bltu t3, t4, 9f
  /* first record: retire watchdog, fatal, expiry 1; second: expiry 2 */
  lw t3, 16(s2)
  FCHECK(6, t3, 0x80010257)
  lw t3, 24(s2)
  FCHECK(7, t3, 0x80020257)
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 0x3f
  FCHECK(8, t3, 0x08)
  /* lock */
  FLT_WR(FLT_CTRL, 1)
  FLT_WR(FLT_RWDT_LIMIT, 50)
  FLT_RD(t3, FLT_RWDT_LIMIT)
  FCHECK(9, t3, 300)
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 0x3f
  FCHECK(10, t3, 0x0c)
  FLT_WR(FLT_STATUS, 4)
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 0x3f
  FCHECK(11, t3, 0x08)
  /* a write to a read-only register answers an access fault */
  FLT_WR(FLT_TIME, 0)
  lw t3, 0(s1)
  FCHECK(12, t3, 1)
  lw t3, 4(s1)
  FCHECK(13, t3, 7)
  FLT_RD(t3, FLT_CTRL)
  FCHECK(14, t3, 1)
  FEXIT(0)
9:
  FEXIT(15)

  FAULT_EXIT_CODE

  .bss
  .balign 4
trap_rec:
  .space 16
nmi_rec:
  .space 96
