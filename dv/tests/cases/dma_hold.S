/* dma_hold.S: run by the dma_hold test. A loop of loads that wait in EX: each DTCM load is
 * paired with a divide (the pair stays in EX while the divider iterates) or follows a device
 * load (ME waits for the device response), so the load is held in EX for many cycles while the
 * test streams DMA writes into the upper half of the DTCM. The loaded words are summed and the
 * sum is checked (the data words are written first and not touched by the DMA). */
#include "ib_tb_asm.h"

#define PERIPH 0x40000000
#define ITER 600

  .text
  .globl main
main:
  la s0, words
  li s2, PERIPH
  li s1, ITER
  li a1, 0x7fffffff
  li a2, 3
  li s3, 0
  /* four data words, in both DTCM banks */
  li t0, 1
  sw t0, 0(s0)
  li t0, 2
  sw t0, 8(s0)
  li t0, 4
  sw t0, 16(s0)
  li t0, 8
  sw t0, 24(s0)
  sw zero, 0(s2)
  .balign 8
1:
  /* divide and load in one pair: held in EX while the divide runs */
  div a3, a1, a2
  lw t1, 0(s0)
  div a4, a1, a2
  lw t2, 8(s0)
  /* device load in ME: the DTCM loads behind it wait in EX for the response */
  lw t3, 0(s2)
  lw t4, 16(s0)
  lw t5, 24(s0)
  add s3, s3, t1
  add s3, s3, t2
  add s3, s3, t4
  add s3, s3, t5
  add s3, s3, t3
  addi s1, s1, -1
  bnez s1, 1b
  RESULT(0, s3)
  CHECK(1, s3, 15 * ITER)
  li a0, 0
  ret

  .data
  .balign 32
words:
  .space 32
