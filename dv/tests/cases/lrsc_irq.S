/* lrsc_irq.S: run by the atomic_irq test (LR/SC mode). An LR/ADDI/SC/BNEZ increment of the DTCM
 * word `counter`, N times (3000; 2000 with the small TCMs), while the test raises the level
 * external interrupt source 1 (priority 1, direct mode) again 1 to 40 cycles after each
 * handler's store and streams DMA bursts into `dma_win` (2 KiB of DTCM, no other use). Each
 * increment has 0 to 3 loads of words in the counter's DTCM bank before the LR (they are redone
 * with a failed SC) and 0 or 1 between LR and SC: the eight combinations in turn. TCM_STARVE is
 * set to 1. The handler is `sw x0, 0(x21)` to a peripheral register, then `mret`; it keeps
 * every other register. The word must end at exactly N (result word 0, check 1); `irq_on`
 * (written 1 once the interrupt is enabled) starts the test's interrupt stream, `done` stops
 * it. */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"

#ifdef IB_TB_SMALL_TCM
#define N_INCR 2000
#else
#define N_INCR 3000
#endif

  /* One increment: nb loads of the counter's bank before the LR, nm between LR and SC. */
  .macro incr nb, nm
1:
  .if \nb >= 1
  lw x7, 16(x9)
  .endif
  .if \nb >= 2
  lw x8, 4(x9)
  .endif
  .if \nb >= 3
  lw x7, 32(x9)
  .endif
  lr.w x5, (x9)
  .if \nm
  lw x8, 16(x9)
  .endif
  addi x5, x5, 1
  sc.w x6, x5, (x9)
  bnez x6, 1b
  .endm

  .text
  irq_handler_ack

  .globl main
main:
  li x21, PERIPH_REG
  la x9, counter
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
  CHECK(1, t0, N_INCR)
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
