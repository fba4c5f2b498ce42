/* fp_tput.S: FMA throughput kernels of the architecture's floating-point targets, each timed with
 * mcycle at two lengths so that the fixed cost of the measurement cancels (ib_test_fp_tput takes
 * the slopes and checks them):
 *   1. an independent FMADD stream beside integer work: FMADD and ADDI alternating, 64 and 192
 *      FMADDs (target: one FMADD per cycle);
 *   2. a dependent chain: each FMADD adds into the previous one's result, 32 and 96 FMADDs
 *      (target: one per FMA latency, 5 cycles);
 *   3. a dot product of two arrays in DTCM, unrolled four ways with four partial sums, 16 and 48
 *      iterations of eight FLW and four FMADD, software-pipelined, run once before the
 *      measurements so that the loop branch is predicted (target: 0.5 FMADD per cycle).
 * Results (tb_result): 0, 1 the stream's cycles at 64 and 192; 2, 3 the chain's at 32 and 96;
 * 4, 5 the dot product's at 16 and 48 iterations. The dot products of small integers are exact and
 * checked against an integer sum (exit codes 1, 2). Only with the FP unit (ftl). */
#include "ib_tb_asm.h"

#define N_DOT 48

/* n alternating FMADD (eight destinations, fixed sources) and ADDI */
.macro FMA_STREAM n
  .rept \n / 8
  fmadd.s f8, f1, f2, f3
  addi t2, t2, 1
  fmadd.s f9, f1, f2, f3
  addi t3, t3, 1
  fmadd.s f10, f1, f2, f3
  addi t2, t2, 1
  fmadd.s f11, f1, f2, f3
  addi t3, t3, 1
  fmadd.s f12, f1, f2, f3
  addi t2, t2, 1
  fmadd.s f13, f1, f2, f3
  addi t3, t3, 1
  fmadd.s f14, f1, f2, f3
  addi t2, t2, 1
  fmadd.s f15, f1, f2, f3
  addi t3, t3, 1
  .endr
.endm

/* n FMADDs into fd, each reading the previous one's result */
.macro FMA_CHAIN n, fd
  .rept \n
  fmadd.s \fd, f1, f2, \fd
  .endr
.endm

  .text
  .option norvc
  .globl main
main:
  li t0, 0x2000
  csrs mstatus, t0      /* FS = Initial */
  csrwi frm, 0
  la s0, tb_result
  li t0, 0x3f800000
  fmv.w.x f1, t0        /* 1.0 */
  li t0, 0x3f000000
  fmv.w.x f2, t0        /* 0.5 */
  li t0, 0x40000000
  fmv.w.x f3, t0        /* 2.0 */
  fmv.w.x f16, zero
  fmv.w.x f17, zero

  /* 1: independent stream */
  .balign 8
  csrr t0, mcycle
  FMA_STREAM 64
  csrr t1, mcycle
  sub t1, t1, t0
  sw t1, 0(s0)
  .balign 8
  csrr t0, mcycle
  FMA_STREAM 192
  csrr t1, mcycle
  sub t1, t1, t0
  sw t1, 4(s0)

  /* 2: dependent chain; the two lengths on two registers, so that the second chain does not
   * wait for the first one's last result */
  .balign 8
  csrr t0, mcycle
  FMA_CHAIN 32, f16
  csrr t1, mcycle
  sub t1, t1, t0
  sw t1, 8(s0)
  .balign 8
  csrr t0, mcycle
  FMA_CHAIN 96, f17
  csrr t1, mcycle
  sub t1, t1, t0
  sw t1, 12(s0)

  /* 3: arrays x[i] = i mod 7 - 3, y[i] = i mod 5 - 2 (4 * N_DOT each) and the integer reference
   * sums over 64 and 192 elements (s2, s3) */
  la a0, dot_x
  la a1, dot_y
  li t0, 0              /* i */
  li t1, 0              /* i mod 7 */
  li t2, 0              /* i mod 5 */
  li s2, 0
  li s3, 0
  li t6, 4 * N_DOT
1:
  addi a2, t1, -3
  addi a3, t2, -2
  fcvt.s.w f0, a2
  fsw f0, 0(a0)
  fcvt.s.w f0, a3
  fsw f0, 0(a1)
  mul a4, a2, a3
  add s3, s3, a4
  li a5, 64
  bge t0, a5, 2f
  add s2, s2, a4
2:
  addi a0, a0, 4
  addi a1, a1, 4
  addi t0, t0, 1
  addi t1, t1, 1
  li a5, 7
  bne t1, a5, 3f
  li t1, 0
3:
  addi t2, t2, 1
  li a5, 5
  bne t2, a5, 4f
  li t2, 0
4:
  bne t0, t6, 1b

  li a4, N_DOT          /* once unmeasured: the branch predictor learns the loop */
  call dot
  li a4, 16
  call dot
  sw t1, 16(s0)
  mv s4, a5
  li a4, N_DOT
  call dot
  sw t1, 20(s0)
  li a0, 1
  bne s4, s2, 9f
  li a0, 2
  bne a5, s3, 9f
  PASS
9:
  j tb_exit

/* dot: a4 iterations over dot_x, dot_y; t1 = cycles of the kernel, a5 = (int) of the sum.
 * Software-pipelined: the loop multiplies the elements the previous iteration loaded while it
 * loads the next ones, so no FMADD waits for a load; each FMADD pairs with an FLW, the two
 * ADDIs and the branch with the others (eight FLW, one memory operation per cycle). */
dot:
  la a0, dot_x
  la a1, dot_y
  slli a2, a4, 4
  add a2, a2, a0
  fmv.w.x f8, zero
  fmv.w.x f9, zero
  fmv.w.x f10, zero
  fmv.w.x f11, zero
  .balign 8
  csrr t0, mcycle
  flw f0, 0(a0)
  flw f1, 0(a1)
  flw f2, 4(a0)
  flw f3, 4(a1)
  flw f4, 8(a0)
  flw f5, 8(a1)
  flw f6, 12(a0)
  flw f7, 12(a1)
  addi a0, a0, 16
  addi a1, a1, 16
  .balign 8
5:
  fmadd.s f8, f0, f1, f8
  flw f0, 0(a0)
  flw f1, 0(a1)
  fmadd.s f9, f2, f3, f9
  flw f2, 4(a0)
  addi a0, a0, 16
  flw f3, 4(a1)
  fmadd.s f10, f4, f5, f10
  flw f4, -8(a0)
  addi a1, a1, 16
  flw f5, -8(a1)
  fmadd.s f11, f6, f7, f11
  flw f6, -4(a0)
  flw f7, -4(a1)
  bne a0, a2, 5b
  fmadd.s f8, f0, f1, f8
  fmadd.s f9, f2, f3, f9
  fmadd.s f10, f4, f5, f10
  fmadd.s f11, f6, f7, f11
  csrr t1, mcycle
  sub t1, t1, t0
  fadd.s f8, f8, f9
  fadd.s f10, f10, f11
  fadd.s f8, f8, f10
  fcvt.w.s a5, f8, rtz
  ret

  .data
  .balign 16
dot_x:
  .space 16 * N_DOT
dot_y:
  .space 16 * N_DOT
