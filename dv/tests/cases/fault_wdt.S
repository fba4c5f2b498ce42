/* fault_wdt.S: the windowed watchdog (run by the fault_wdt test, which places a jump to nmi_entry
 * at the NMI vector and writes the kick delays, in core cycles, into wdt_delays: three kicks
 * inside the window, one too early, one inside the window).
 *   The program enables the NMI, programs WDT_OPEN 40 and WDT_LIMIT 100 (wdt_clk cycles), sets
 *   WDT_CTRL.EN and LOCK, waits for the copy into the watchdog domain, and checks that a write
 *   of WDT_OPEN is now ignored (STATUS.LOCK_VIOL). Then it kicks after each delay (measured from
 *   the previous kick, the first from the end of the copy), and stops kicking: the window closes
 *   twice (late). The NMI handler records, per NMI, NMI_CAUSE, WDT_STATUS and the log record, pops
 *   it and clears the cause. Expected: three NMIs (early expiry 1, late expiry 1, late expiry 2)
 *   and after the last the safe state and the reset request; no further expiry afterwards. */
#include "ib_fault_asm.h"

#define NKICKS 5

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  FEXIT(0x100)

  .balign 4
  .globl nmi_entry
nmi_entry:
  la s10, nmi_rec
  lw s11, 0(s10)
  addi s11, s11, 1
  sw s11, 0(s10)
  slli s11, s11, 4
  add s8, s10, s11
  li s9, FLT_BASE
  lw s11, FLT_NMI_CAUSE(s9)
  sw s11, 0(s8)
  lw s11, FLT_WDT_STATUS(s9)
  sw s11, 4(s8)
  lw s11, FLT_LOG_INFO(s9)
  sw s11, 8(s8)
  sw zero, FLT_LOG_POP(s9)
  lw s11, 0(s8)
  sw s11, FLT_NMI_CAUSE(s9)
  .word 0x70200073 /* mnret */

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  la s2, nmi_rec
  FLT_WR(FLT_WDT_OPEN, 40)
  FLT_WR(FLT_WDT_LIMIT, 100)
  FLT_WR(FLT_WDT_CTRL, 3)
1:
  FLT_RD(t0, FLT_WDT_CTRL)
  andi t0, t0, 4
  bnez t0, 1b
  csrr s5, mcycle
  FLT_WR(FLT_WDT_OPEN, 1)
  FLT_RD(t0, FLT_WDT_OPEN)
  FCHECK(1, t0, 40)
  FLT_RD(t0, FLT_STATUS)
  andi t0, t0, 4
  FCHECK(2, t0, 4)
  FLT_WR(FLT_STATUS, 4)
  /* kicks */
  la s3, wdt_delays
  li s4, NKICKS
3:
  lw t0, 0(s3)
2:
  csrr t1, mcycle
  sub t2, t1, s5
  bltu t2, t0, 2b
  csrr s5, mcycle
  FLT_WR(FLT_WDT_KICK, WDT_KEY)
  addi s3, s3, 4
  addi s4, s4, -1
  bnez s4, 3b
  /* no more kicks: two late expiries */
  li t2, 100000
4:
  lw t3, 0(s2)
  li t4, 3
  beq t3, t4, 5f
  addi t2, t2, -1
  bnez t2, 4b
  FEXIT(3)
5:
  FLT_RD(t3, FLT_STATUS)
  andi t3, t3, 0x28
  FCHECK(4, t3, 0x28)
  /* records: early expiry 1, late expiry 1, late expiry 2 */
  lw t3, 16(s2)
  FCHECK(5, t3, 0x40)
  lw t3, 20(s2)
  andi t3, t3, 7
  FCHECK(6, t3, 5)
  lw t3, 24(s2)
  FCHECK(7, t3, 0x80050258)
  lw t3, 40(s2)
  FCHECK(8, t3, 0x80010258)
  lw t3, 56(s2)
  FCHECK(9, t3, 0x80020258)
  lw t3, 52(s2)
  andi t3, t3, 7
  FCHECK(10, t3, 2)
  /* the watchdog stopped after its second expiry */
  WAIT_CYCLES(3000)
  lw t3, 0(s2)
  FCHECK(11, t3, 3)
  FEXIT(0)

  FAULT_EXIT_CODE

  .data
  .balign 4
  .globl wdt_delays
wdt_delays:
  .word 500, 500, 500, 150, 500

  .bss
  .balign 4
nmi_rec:
  .space 80
