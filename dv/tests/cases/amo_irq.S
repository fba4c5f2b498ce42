/* amo_irq.S: run by the atomic_irq test (AMO mode). As lrsc_irq.S, with AMOs instead of LR/SC:
 * N times (3000; 2000 with the small TCMs) an `amoadd.w` of 1 to the DTCM word `counter` and an
 * `amomaxu.w` of the iteration number (1 .. N) to the word after it, with 0 to 3 loads of words
 * in their DTCM bank before the AMOs and 0 or 1 between them (the eight combinations in turn),
 * while the test raises the level external interrupt source 1 (priority 1, direct mode) again 1
 * to 40 cycles after each handler's store and streams DMA bursts into `dma_win`. TCM_STARVE is
 * set to 1. The handler is `sw x0, 0(x21)` to a peripheral register, then `mret`. Both words
 * must end at exactly N (result words 0 and 1, checks 1 and 2). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"

#ifdef IB_TB_SMALL_TCM
#define N_INCR 2000
#else
#define N_INCR 3000
#endif

  /* One iteration: nb loads of the counter's bank before the AMOs, nm between them. */
  .macro incr nb, nm
  addi x10, x10, 1
  .if \nb >= 1
  lw x7, 16(x9)
  .endif
  .if \nb >= 2
  lw x8, 20(x9)
  .endif
  .if \nb >= 3
  lw x7, 32(x9)
  .endif
  amoadd.w x5, x11, (x9)
  .if \nm
  lw x8, 16(x9)
  .endif
  amomaxu.w x6, x10, (x12)
  .endm

  .text
  irq_handler_ack

  .globl main
main:
  li x21, PERIPH_REG
  la x9, counter
  addi x12, x9, 4
  li x10, 0
  li x11, 1
  li t0, TCM_STARVE
  li t1, 1
  sw t1, 0(t0)
  irq_src1_on t3
  la t0, irq_on
  li t1, 1
  sw t1, 0(t0)
  li s2, N_INCR / 8
loop:
  incr 0, 0
  incr 1, 1
  incr 2, 0
  incr 3, 1
  incr 0, 1
  incr 1, 0
  incr 2, 1
  incr 3, 0
  addi s2, s2, -1
  bnez s2, loop
  la t0, done
  li t1, 1
  sw t1, 0(t0)
  csrci mstatus, 8
  lw t0, 0(x9)
  RESULT(0, t0)
  lw t1, 4(x9)
  RESULT(1, t1)
  CHECK(1, t0, N_INCR)
  CHECK(2, t1, N_INCR)
  li a0, 0
  ret

  .data
  .balign 64
  .globl counter
counter:
  .word 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  .globl irq_on
irq_on:
  .word 0
  .globl done
done:
  .word 0
  .balign 2048
  .globl dma_win
dma_win:
  .space 2048
