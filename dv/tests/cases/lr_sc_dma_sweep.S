/* lr_sc_dma_sweep.S: LR.W, a fixed delay and SC.W on one DTCM word, repeated SWEEP_N times (run
 * by the lr_sc_dma_sweep test, which writes through the AXI slave port at a chosen cycle after
 * each LR's retirement, into the reserved granule or the next one, and then stores the iteration
 * number + 1 to the flag word by a second slave-port write).
 * Each iteration: the words 0, 2 and 4 of the reserved granule resv and word 0 of the next
 * granule are written with values of the iteration, FENCE, LR.W of word 0, a delay loop (no
 * memory access between LR and SC), SC.W of word 0, another delay loop (no core access that
 * could hold the slave's write back in the cycles after the SC), the SC's result stored to
 * sc_res[i]; then
 * the program waits for flag == i + 1, waits 64 loop turns (so that its loads come after the
 * reference model's window for racing DMA writes) and loads the four words (the reference model
 * checks their values). The SC's outcome depends on the test's write: the program checks only
 * that the result is 0 or 1. */
#include "ib_tb_asm.h"

#define SWEEP_N   128   /* iterations (the test's SweepN) */
#define SC_DELAY  12    /* delay-loop turns between LR and SC */
#define SC_QUIET  48    /* delay-loop turns after the SC, before the next memory access */

  .text
  .globl main
main:
  la s0, resv
  la s1, flag
  la s4, sc_res
  li s2, 0
  li s3, SWEEP_N
iter:
  /* initial words of the iteration: 0xA000_0000 + 16 i + k */
  slli t0, s2, 4
  li t1, 0xa0000000
  add t0, t0, t1
  sw t0, 0(s0)
  addi t1, t0, 2
  sw t1, 8(s0)
  addi t1, t0, 4
  sw t1, 16(s0)
  addi t1, t0, 8
  sw t1, 32(s0)
  li t2, 0x5c000000
  add t2, t2, s2       /* SC data */
  li t5, SC_DELAY
  fence
  lr.w t1, (s0)
1:
  addi t5, t5, -1
  bnez t5, 1b
  sc.w t4, t2, (s0)
  li t5, SC_QUIET
4:
  addi t5, t5, -1
  bnez t5, 4b
  slli t0, s2, 2
  add t0, t0, s4
  sw t4, 0(t0)
  li t6, 1
  bgtu t4, t6, sc_bad
  addi t6, s2, 1
2:
  lw t3, 0(s1)
  bne t3, t6, 2b
  li t5, 64
3:
  addi t5, t5, -1
  bnez t5, 3b
  lw t0, 0(s0)
  lw t0, 4(s0)
  lw t0, 8(s0)
  lw t0, 16(s0)
  lw t0, 32(s0)
  addi s2, s2, 1
  bltu s2, s3, iter
  li a0, 0
  ret
sc_bad:
  FAIL(1)

  .data
  .balign 64
  .globl resv
resv:
  .word 0, 0, 0, 0, 0, 0, 0, 0
next:
  .word 0, 0, 0, 0, 0, 0, 0, 0
  .globl flag
flag:
  .word 0, 0
  .balign 4
  .globl sc_res
sc_res:
  .space 4 * SWEEP_N
