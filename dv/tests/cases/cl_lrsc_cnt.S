/* cl_lrsc_cnt.S: shared LR/SC counters. cnt_c: both cores increment it N times with an
 * LR.W / SC.W loop (retried on a failed SC); cnt_d (another line): core 0 increments it with
 * LR/SC, core 1 with amoadd.w, N times each, with pseudo-random pauses. After a barrier each
 * core reads both: each must be 2 * N (checks 1, 2). Results: word 0 the SC failures of this
 * core. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define N 120

  .text
  .globl main
main:
  CL_INIT
  la s0, cnt_c
  la s3, cnt_d
  li s1, N
  li s4, 0
loop:
1:
  lr.w t0, (s0)
  addi t0, t0, 1
  sc.w t1, t0, (s0)
  beqz t1, 2f
  addi s4, s4, 1
  j 1b
2:
  beqz s11, 3f
  li t2, 1
  amoadd.w t3, t2, (s3)
  j 4f
3:
  lr.w.aq t0, (s3)
  addi t0, t0, 1
  sc.w.rl t1, t0, (s3)
  beqz t1, 4f
  addi s4, s4, 1
  j 3b
4:
  CL_DELAY(7)
  addi s1, s1, -1
  bnez s1, loop
  RESULT(0, s4)
  li s5, 1
  CL_BARRIER(s5)
  lw t0, 0(s0)
  CHECK(1, t0, 2 * N)
  lw t0, 0(s3)
  CHECK(2, t0, 2 * N)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(cnt_c)
  CL_LINE(cnt_d)
