/* excl_sc.S: LR.W/SC.W increments of word 0 of the 32-byte DTCM granule cnt while the
 * axi_excl_sc test increments the same word, and two other words of the granule, by exclusive
 * read/write pairs of the AXI slave port. ITERS increments, each retried until its SC succeeds,
 * with 0 to 7 loop turns between LR and SC; one increment in four is followed by a plain store
 * to word 7 of the granule (which no one else writes). Result word 0: the SC failures. The
 * test checks word 0 against ITERS plus the slave's successful increments. */
#include "ib_tb_asm.h"

#define ITERS 200

  .text
  .globl main
main:
  la s0, cnt
  li s2, ITERS
  li s3, 0
  li s4, 0x1b873593
1:
  lr.w t0, (s0)
  addi t0, t0, 1
  slli t3, s4, 13
  xor s4, s4, t3
  srli t3, s4, 17
  xor s4, s4, t3
  slli t3, s4, 5
  xor s4, s4, t3
  andi t1, s4, 7
2:
  beqz t1, 3f
  addi t1, t1, -1
  j 2b
3:
  sc.w t2, t0, (s0)
  beqz t2, 4f
  addi s3, s3, 1
  j 1b
4:
  andi t1, s4, 0x30
  bnez t1, 5f
  sw s4, 28(s0)
5:
  addi s2, s2, -1
  bnez s2, 1b
  RESULT(0, s3)
  li a0, 0
  ret

  .data
  .balign 64
  .globl cnt
cnt:
  .word 0, 0, 0, 0, 0, 0, 0, 0
