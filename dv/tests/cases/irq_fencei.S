/* irq_fencei.S: run by the irq_fencei test. Forward progress of FENCE.I under interrupts: the
 * handler of the level external interrupt source 1 (priority 1, direct mode, in ITCM) is
 * `csrr x20, mcycle`, a store of x20 to a peripheral register (the test drops the source
 * there), a count in x22 and `mret`. Three rounds r = 1, 2, 3 with 2, 16 and 16 dirty lines:
 * the program stores r to `start`, then r << 16 | j to word 0 and word 7 of line j at
 * DC_BASE + 0x1000 + 32 j (write-allocate: the lines are filled from AXI memory and made
 * dirty), waits for the fills, runs FENCE.I and stores r to `done`. From the start store the
 * test raises the source again about 20 cycles after each handler's return until the done store
 * retires (so the interrupts already arrive when the FENCE.I starts), then checks that the AXI
 * memory holds the stored words. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_MER 0x050
#define R_PRIO 0x080
#define PERIPH_REG 0x40000020

  /* round r: start store, n dirty lines, FENCE.I, done store */
  .macro round r, n
  li t0, \r
  sw t0, 0(s1)
  li a0, DC_BASE + 0x1000
  li t3, \n
  li t4, (\r << 16)
1:
  sw t4, 0(a0)
  sw t4, 28(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 1b
  li a0, DC_BASE + 0x1000
  li t3, \n
2:
  lw t1, 4(a0)
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 2b
  li t2, 200
3:
  addi t2, t2, -1
  bnez t2, 3b
  fence.i
  li t0, \r
  sw t0, 0(s2)
  .endm

  .text
  .balign 4
  .globl irq_handler
irq_handler:
  csrr x20, mcycle
  sw x20, 0(x21)
  addi x22, x22, 1
  mret

  .globl main
main:
  mv s0, ra
  li x21, PERIPH_REG
  li x22, 0
  la t0, irq_handler
  csrw mtvec, t0
  li t1, IRQ_BASE
  li t0, 0x10               /* source 1: priority 1 (PRIO word 0, bits 7:4); level (reset) */
  sw t0, R_PRIO(t1)
  li t0, 2
  sw t0, R_ENABLE(t1)
  li t0, 3
  sw t0, R_MER(t1)
  li t0, 0x800
  csrs mie, t0
  csrsi 0x744, 8            /* mnstatus.NMIE: interrupts enabled at all (Smrnmi) */
  csrsi mstatus, 8
  la s1, start
  la s2, done
  round 1, 2
  round 2, 16
  round 3, 16
  csrci mstatus, 8
  li a0, DC_BASE + 0x1000
  lw t1, 28(a0)
  CHECK(1, t1, 0x30000)
  mv ra, s0
  li a0, 0
  ret

  .data
  .balign 8
  .globl start
start:
  .word 0, 0
  .globl done
done:
  .word 0, 0
