/* cl_l2lat.S: latency of an L1 D-cache miss that hits in the L2 (the measurement monitor of the
 * cluster bench, mode 1: from the L1's miss to the critical word answered to the core, bound 14
 * cycles). Each core in its turn (core 0, then core 1; the other waits at a barrier) builds a
 * chain over the N lines of its own block (word 0 of line k holds the address of line
 * (k + 1) mod N; store misses, ReadUnique, not measured), cleans and invalidates every line
 * (cbo.flush: the lines stay in the L2 only), then follows the chain from its ITCM (one load per
 * line, each load's address the previous load's value, so one miss at a time: each a ReadShared
 * that hits in the L2) and follows it once more (L1 hits). Check 1: both walks end at line 0.
 * For the bench: cl_perf_mode 1, the block (both cores' lines), N lines per core. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define LAT_BASE 0x80200000
#define LAT_CORE 0x1000      /* core c's block at LAT_BASE + c * LAT_CORE */
#define N 16                 /* lines per core */
#define KERNEL_ORG 0x0       /* ITCM */
#define KERNEL_PAD 128

  .globl cl_perf_mode
  .set cl_perf_mode, 1
  .globl cl_perf_base
  .set cl_perf_base, LAT_BASE
  .globl cl_perf_size
  .set cl_perf_size, 2 * LAT_CORE
  .globl cl_perf_lines
  .set cl_perf_lines, N

  .text
  .globl main
main:
  CL_INIT
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  li s0, LAT_BASE
  slli t0, s11, 12
  add s0, s0, t0
  li s1, 1
  beqz s11, 1f
  CL_BARRIER(s1)       /* core 1 waits for the end of core 0's turn */
  li s1, 2
1:
  li t1, 0             /* chain: word 0 of line k = address of line (k + 1) mod N */
2:
  addi t2, t1, 1
  andi t2, t2, N - 1
  slli t2, t2, 5
  add t2, t2, s0
  slli t3, t1, 5
  add t3, t3, s0
  sw t2, 0(t3)
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 2b
  fence rw, rw
  li t1, 0
3:
  slli t3, t1, 5
  add t3, t3, s0
  cbo.flush (t3)
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 3b
  fence rw, rw
  mv a0, s0            /* the walk of L2 hits */
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  beq a0, s0, 4f
  FAIL(1)
4:
  mv a0, s0            /* the walk of L1 hits */
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  beq a0, s0, 5f
  FAIL(1)
5:
  CL_BARRIER(s1)       /* core 0: releases core 1; core 1: ends its turn */
  bnez s11, 6f
  li s1, 2
  CL_BARRIER(s1)
6:
  PASS

/* The walk: N dependent loads from a0 (run from ITCM). */
  .balign 4
k_begin:
  li t1, N
7:
  lw a0, 0(a0)
  addi t1, t1, -1
  bnez t1, 7b
  ret
k_end:

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
