/* cl_evict.S: evictions racing snoops. L lines EV_STRIDE apart (one set of the L1 D-cache and
 * one set of one L2 bank in both configurations, more lines than either has ways), R rounds.
 * Core 0 stores 0x0A000000 | (round << 8) | k to word 0 of line k and loads word 1, walking
 * the lines upwards, and flushes each line (cbo.flush) in odd rounds; core 1 stores
 * 0x0B000000 | (round << 8) | k to word 1 and loads word 0, walking downwards. Each core's
 * walk evicts its own lines from its L1 (write-backs, Evicts) and the L2's victims are
 * back-invalidated, while the other core's stores snoop the same lines. After a barrier each
 * core checks both words of every line (checks 1 and 2). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define EV_BASE 0x80400000
#define EV_STRIDE 0x8000
#define L 12
#define R 8

  .text
  .globl main
main:
  CL_INIT
  li s0, EV_BASE
  li s1, EV_STRIDE
  li s2, 0             /* round */
round:
  bnez s11, core1
  li s3, 0             /* line k */
  mv a0, s0
1:
  slli t0, s2, 8
  or t0, t0, s3
  li t1, 0x0A000000
  or t0, t0, t1
  sw t0, 0(a0)
  lw t2, 4(a0)
  andi t1, s2, 1
  beqz t1, 2f
  cbo.flush (a0)
2:
  CL_DELAY(3)
  add a0, a0, s1
  addi s3, s3, 1
  li t0, L
  blt s3, t0, 1b
  j next
core1:
  li s3, L - 1
  li t0, (L - 1) * EV_STRIDE
  add a0, s0, t0
3:
  slli t0, s2, 8
  or t0, t0, s3
  li t1, 0x0B000000
  or t0, t0, t1
  sw t0, 4(a0)
  lw t2, 0(a0)
  CL_DELAY(3)
  sub a0, a0, s1
  addi s3, s3, -1
  bgez s3, 3b
next:
  addi s2, s2, 1
  li t0, R
  blt s2, t0, round
  li a7, 1
  CL_BARRIER(a7)
  li s3, 0
  mv a0, s0
4:
  li t0, (R - 1) << 8
  or t0, t0, s3
  li t1, 0x0A000000
  or t1, t0, t1
  lw t2, 0(a0)
  beq t2, t1, 5f
  FAIL(1)
5:
  li t1, 0x0B000000
  or t1, t0, t1
  lw t2, 4(a0)
  beq t2, t1, 6f
  FAIL(2)
6:
  add a0, a0, s1
  addi s3, s3, 1
  li t0, L
  blt s3, t0, 4b
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
