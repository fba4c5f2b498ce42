/* cl_l2flush.S: L2 maintenance racing the other core's stores. L consecutive lines, R rounds.
 * Core 0 stores 0x0C000000 | (round << 8) | k to word 0 of line k, then flushes the line from
 * the L2 by address through the cluster page (L2OPADDR, L2OP flush; the L2 takes the dirty
 * data back from the L1 that holds it and writes the line to memory), waiting for L2STS.BUSY to
 * clear before the next operation; in round R / 2 it flushes the whole L2 (L2OP flush, ALL).
 * Core 1 stores 0x0D000000 | (round << 8) | k to word 1 of line k and loads word 0, walking
 * downwards. After a barrier each core checks both words of every line (checks 1, 2) and core 0
 * that no L2OP write was dropped (L2STS.DROP clear, check 3). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define FL_BASE 0x80600000
#define L 8
#define R 6
#define CL_PAGE 0x2000F000
#define L2OP 0x084
#define L2OPADDR 0x088
#define L2STS 0x08C
#define OP_FLUSH 2
#define OP_ALL 0x10

  .text
  .globl main
main:
  CL_INIT
  li s0, FL_BASE
  li s4, CL_PAGE
  li s2, 0             /* round */
round:
  bnez s11, core1
  li s3, 0
  mv a0, s0
1:
  slli t0, s2, 8
  or t0, t0, s3
  li t1, 0x0C000000
  or t0, t0, t1
  sw t0, 0(a0)
  sw a0, L2OPADDR(s4)
  li t1, OP_FLUSH
  sw t1, L2OP(s4)
2:
  lw t1, L2STS(s4)
  andi t1, t1, 1
  bnez t1, 2b
  addi a0, a0, 32
  addi s3, s3, 1
  li t0, L
  blt s3, t0, 1b
  li t0, R / 2
  bne s2, t0, next
  li t1, OP_FLUSH | OP_ALL
  sw t1, L2OP(s4)
3:
  lw t1, L2STS(s4)
  andi t1, t1, 1
  bnez t1, 3b
  j next
core1:
  li s3, L - 1
  addi a0, s0, (L - 1) * 32
4:
  slli t0, s2, 8
  or t0, t0, s3
  li t1, 0x0D000000
  or t0, t0, t1
  sw t0, 4(a0)
  lw t2, 0(a0)
  CL_DELAY(15)
  addi a0, a0, -32
  addi s3, s3, -1
  bgez s3, 4b
next:
  addi s2, s2, 1
  li t0, R
  blt s2, t0, round
  li a7, 1
  CL_BARRIER(a7)
  li s3, 0
  mv a0, s0
5:
  li t0, (R - 1) << 8
  or t0, t0, s3
  li t1, 0x0C000000
  or t1, t0, t1
  lw t2, 0(a0)
  beq t2, t1, 6f
  FAIL(1)
6:
  li t1, 0x0D000000
  or t1, t0, t1
  lw t2, 4(a0)
  beq t2, t1, 7f
  FAIL(2)
7:
  addi a0, a0, 32
  addi s3, s3, 1
  li t0, L
  blt s3, t0, 5b
  bnez s11, 8f
  lw t1, L2STS(s4)
  andi t1, t1, 2
  beqz t1, 8f
  FAIL(3)
8:
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
