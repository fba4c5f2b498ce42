/* cl_stream.S: streaming of L2 hits to both cores at once (the measurement monitor of the
 * cluster bench, mode 3: per core, the cycles from the first beat of its first line to the last
 * beat of its last line divided by its lines, bound 4). Each core writes word 0 of each of the N
 * lines of its own block (0x5A000000 | (core << 16) | k), cleans and invalidates them
 * (cbo.flush: they stay in the L2 only), meets the other core at a barrier and loads word 0 of
 * every line with N independent loads from its ITCM (eight destination registers in turn).
 * Check 1: the sum of the values loaded. For the bench: cl_perf_mode 3, both blocks, N lines
 * per core. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define STR_BASE 0x80300000
#define STR_CORE 0x2000      /* core c's block at STR_BASE + c * STR_CORE */
#define N 32
#define KERNEL_ORG 0x0
#define KERNEL_PAD 128

  .globl cl_perf_mode
  .set cl_perf_mode, 3
  .globl cl_perf_base
  .set cl_perf_base, STR_BASE
  .globl cl_perf_size
  .set cl_perf_size, 2 * STR_CORE
  .globl cl_perf_lines
  .set cl_perf_lines, N

  .text
  .globl main
main:
  CL_INIT
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  li s0, STR_BASE
  slli t0, s11, 13
  add s0, s0, t0
  li s2, 0x5A000000    /* the value of line k: s2 | k */
  slli t0, s11, 16
  or s2, s2, t0
  li s3, 0             /* their sum */
  li t1, 0
  mv t3, s0
1:
  or t2, s2, t1
  sw t2, 0(t3)
  add s3, s3, t2
  addi t3, t3, 32
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 1b
  fence rw, rw
  li t1, 0
  mv t3, s0
2:
  cbo.flush (t3)
  addi t3, t3, 32
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 2b
  fence rw, rw
  li s1, 1
  CL_BARRIER(s1)
  mv a0, s0
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  bne a0, s3, 3f
  li s1, 2
  CL_BARRIER(s1)
  PASS
3:
  FAIL(1)

/* N independent loads of word 0 of the lines from a0; a0 = their sum. */
  .macro str_load8 off
  lw t0, (\off + 0)(a0)
  lw t1, (\off + 32)(a0)
  lw t2, (\off + 64)(a0)
  lw t3, (\off + 96)(a0)
  lw t4, (\off + 128)(a0)
  lw t5, (\off + 160)(a0)
  lw a1, (\off + 192)(a0)
  lw a2, (\off + 224)(a0)
  add a3, a3, t0
  add a3, a3, t1
  add a3, a3, t2
  add a3, a3, t3
  add a3, a3, t4
  add a3, a3, t5
  add a3, a3, a1
  add a3, a3, a2
  .endm

  .balign 4
k_begin:
  li a3, 0
  str_load8 0
  str_load8 256
  str_load8 512
  str_load8 768
  mv a0, a3
  ret
k_end:

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
