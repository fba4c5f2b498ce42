/* cl_rst_traffic.S: coherent traffic of both cores for the reset under traffic (the cluster
 * bench's ib_cl_rst_test resets the cluster at a random cycle of a first run, then runs the
 * program again to its end). Each core zeroes the count words of its private lines, then makes
 * N turns, each: cl_traffic_step (amoadd.w of 1 on the shared counter cnt, a load of the other
 * core's line, a store of a unique value to its own line), a store of a unique value to its word
 * of the false-shared line fs, and on its next private line (PL lines PRIV_STRIDE apart from
 * PRIV_BASE + 64 * role: one set of the L1 D-cache and of one L2 bank in both configurations,
 * more lines than either has ways, so that every turn misses in the L1 and, once the L2's set
 * is full, in the L2 with a dirty victim written back) a store of a unique value to word 0, its
 * load (check 1: the core's own value) and amoadd.w of 1 on word 1. After a barrier: cnt is
 * 2 * N (check 2), the other core's line holds its last value (check 3), each private line's
 * count is N / PL (check 4). Every byte a load reads was stored by a core or is in the image.
 * Results: word 0 the turns made. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define N 240
#define PL 12
#define PRIV_BASE 0x80400000
#define PRIV_STRIDE 0x8000

  .text
  .globl main
main:
  CL_INIT
  la s4, cnt
  la s5, line0
  la s6, line1
  beqz s11, 1f
  mv s5, s6
  la s6, line0
1:
  la s7, fs
  slli t0, s11, 2
  add s7, s7, t0
  li s8, PRIV_BASE
  slli t0, s11, 6
  add s8, s8, t0
  li s2, PRIV_STRIDE
  /* zero the count word of each private line */
  mv a0, s8
  li t1, PL
2:
  sw zero, 4(a0)
  add a0, a0, s2
  addi t1, t1, -1
  bnez t1, 2b
  li gp, 0
  li s9, 0             /* private line index */
  li s1, N
loop:
  cl_traffic_step
  li t0, 0x20000000
  slli t1, s11, 31
  or t0, t0, t1
  or t0, t0, gp
  sw t0, 0(s7)
  /* private line s9 */
  mul a0, s9, s2
  add a0, a0, s8
  li t0, 0x40000000
  or t0, t0, t1
  or t0, t0, gp
  sw t0, 0(a0)
  lw t2, 0(a0)
  beq t2, t0, 3f
  FAIL(1)
3:
  li t0, 1
  addi a1, a0, 4
  amoadd.w zero, t0, (a1)
  addi s9, s9, 1
  li t0, PL
  blt s9, t0, 4f
  li s9, 0
4:
  CL_DELAY(7)
  addi s1, s1, -1
  bnez s1, loop
  RESULT(0, gp)
  li s3, 1
  CL_BARRIER(s3)
  lw t0, 0(s4)
  CHECK(2, t0, 2 * N)
  lw t0, 0(s6)
  xori t1, s11, 1
  slli t1, t1, 31
  li t2, N
  or t1, t1, t2
  beq t0, t1, 5f
  FAIL(3)
5:
  mv a0, s8
  li t1, PL
6:
  lw t0, 4(a0)
  CHECK(4, t0, N / PL)
  add a0, a0, s2
  addi t1, t1, -1
  bnez t1, 6b
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(cnt)
  CL_LINE(line0)
  CL_LINE(line1)
  CL_LINE(fs)
