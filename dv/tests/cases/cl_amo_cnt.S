/* cl_amo_cnt.S: a shared AMO counter. Both cores add to two counters in one line, N times
 * each, with amoadd.w (cnt_a: 1 from each core; cnt_b: 1 from core 0, 0x100 from core 1; the
 * aq, rl and aqrl forms in turn), with pseudo-random pauses. After a barrier each core reads
 * both counters: cnt_a must be 2 * N and cnt_b N + 0x100 * N (checks 1, 2), and the values the
 * core's own AMOs returned must have increased (check 3). Results: word 0 the last old value
 * of cnt_a this core saw. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define N 150

  .text
  .globl main
main:
  CL_INIT
  la s0, cnt_a
  addi s3, s0, 4
  li s1, N
  li s2, 1
  beqz s11, 1f
  li s2, 0x100
1:
  li s4, -1
loop:
  li t0, 1
  andi t2, s1, 3
  beqz t2, 10f
  addi t2, t2, -1
  beqz t2, 11f
  addi t2, t2, -1
  beqz t2, 12f
  amoadd.w.aqrl t1, t0, (s0)
  amoadd.w t3, s2, (s3)
  j 13f
10:
  amoadd.w t1, t0, (s0)
  amoadd.w.aq t3, s2, (s3)
  j 13f
11:
  amoadd.w.aq t1, t0, (s0)
  amoadd.w.rl t3, s2, (s3)
  j 13f
12:
  amoadd.w.rl t1, t0, (s0)
  amoadd.w.aqrl t3, s2, (s3)
13:
  /* the old values of one core's AMOs on one address increase */
  blt s4, t1, 14f
  FAIL(3)
14:
  mv s4, t1
  CL_DELAY(15)
  addi s1, s1, -1
  bnez s1, loop
  RESULT(0, s4)
  li s5, 1
  CL_BARRIER(s5)
  lw t0, 0(s0)
  CHECK(1, t0, 2 * N)
  lw t0, 0(s3)
  CHECK(2, t0, N + 0x100 * N)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  .balign 32
  .globl cnt_a
cnt_a:
  .word 0
cnt_b:
  .word 0
  .space 24
