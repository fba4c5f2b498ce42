/* cl_mp.S: message passing between the cores (RVWMO litmus test MP), K rounds in each of three
 * phases. Round i of phase p uses the value v = (p << 16) | i for every store. Core 0 writes
 * data = v, then flag = v, then waits until ack = v; core 1 waits until flag = v, reads data,
 * then writes ack = v.
 *   phase 1: fence w,w between core 0's stores, fence r,r between core 1's loads: data must
 *            be v (check 1);
 *   phase 2: the flag is written by amoswap.w.rl and polled by lr.w.aq: data must be v
 *            (check 2);
 *   phase 3: no fence: data may be older; the rounds in which core 1 read an older value are
 *            counted (result word 0 of core 1), every load is still checked by the bench's
 *            coherence checker.
 * Check 3: core 0's swap returned the flag of the round before. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define K 40

  .text
  .globl main
main:
  CL_INIT
  la s0, mp_data
  la s1, mp_flag
  la s2, mp_ack
  li s6, 0
  li s3, 1
phase:
  li s4, 1
round:
  slli s5, s3, 16
  or s5, s5, s4
  bnez s11, core1
  /* core 0 */
  CL_DELAY(15)
  sw s5, 0(s0)
  li t0, 2
  beq s3, t0, 2f
  li t0, 1
  bne s3, t0, 1f
  fence w, w
1:
  sw s5, 0(s1)
  j 3f
2:
  amoswap.w.rl t1, s5, (s1)
  addi t2, s5, -1
  li t0, 1
  bne s4, t0, 4f
  /* first round of phase 2: the flag held phase 1's last value */
  li t2, (1 << 16) | K
4:
  beq t1, t2, 3f
  FAIL(3)
3:
  lw t0, 0(s2)
  bne t0, s5, 3b
  j next
core1:
  li t0, 2
  beq s3, t0, 6f
5:
  lw t0, 0(s1)
  bne t0, s5, 5b
  li t0, 1
  bne s3, t0, 7f
  fence r, r
  j 7f
6:
  lr.w.aq t0, (s1)
  bne t0, s5, 6b
7:
  lw t1, 0(s0)
  beq t1, s5, 8f
  li t0, 3
  beq s3, t0, 9f
  li t0, 1
  beq s3, t0, 10f
  FAIL(2)
10:
  FAIL(1)
9:
  addi s6, s6, 1
8:
  CL_DELAY(7)
  sw s5, 0(s2)
next:
  addi s4, s4, 1
  li t0, K
  ble s4, t0, round
  addi s3, s3, 1
  li t0, 3
  ble s3, t0, phase
  RESULT(0, s6)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(mp_data)
  CL_LINE(mp_flag)
  CL_LINE(mp_ack)
