/* fp_off.S: F instructions where the FP state is not accessible, in both configurations. With
 * mstatus.FS = Off (and always in a configuration without the FP unit, where misa.F is clear and
 * FS is not writable) every F instruction, its compressed loads and stores and every access to
 * fflags, frm and fcsr is an illegal instruction with mtval = its encoding (the 16-bit encoding
 * for a compressed one), and the program resumes after it. With the FP unit the same
 * instructions then run without a trap once FS is Initial, and FS becomes Dirty.
 * The RISC-V Privileged specification (mstatus.FS, misa) and the architecture's floating-point
 * section give the rules; the encodings are the Unprivileged specification's. */
#include "ib_tb_asm.h"

/* s1 = 1: the instruction just executed trapped as illegal with mtval enc; s1 = 0: no trap */
#define EXPECT_T(n, enc) \
  la t5, trap_rec;       \
  lw t4, 0(t5);          \
  sw zero, 0(t5);        \
  beqz s1, 98f;          \
  CHECK(n, t4, 1);       \
  lw t4, 4(t5);          \
  CHECK(n, t4, 2);       \
  lw t4, 8(t5);          \
  CHECK(n, t4, enc);     \
  j 97f;                 \
98:                      \
  CHECK(n, t4, 0);       \
97:

  .text
  .globl trap_vector
  .balign 4
/* Records the trap (count, mcause, mtval) and resumes after the instruction: its length from
 * mtval (an illegal instruction's encoding). */
trap_vector:
  la t5, trap_rec
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mcause
  sw t4, 4(t5)
  csrr t4, mtval
  sw t4, 8(t5)
  andi t4, t4, 3
  addi t4, t4, -3
  csrr t5, mepc
  addi t5, t5, 2
  bnez t4, 1f
  addi t5, t5, 2
1:
  csrw mepc, t5
  mret

  .globl main
main:
  la s0, fp_data
  csrr s2, misa
  andi s2, s2, 0x20     /* misa.F */
  li t0, 0x6000
  csrc mstatus, t0      /* FS = Off */
  csrr t1, mstatus
  and t1, t1, t0
  CHECK(1, t1, 0)
  li s1, 1
  call try_all
  beqz s2, no_fpu

  /* FP unit present: FS = Initial, the same instructions retire (on FP registers written
   * first: their values after reset are undefined) */
  li t0, 0x2000
  csrs mstatus, t0
  li t0, 0x3fc00000
  fmv.w.x f2, t0
  fmv.w.x f3, t0
  fmv.w.x f4, t0
  fmv.w.x f9, t0
  li s1, 0
  call try_all
  csrr t1, mstatus
  li t0, 0x80006000
  and t1, t1, t0
  CHECK(2, t1, 0x80006000)
  /* ... and trap again once FS is Off */
  li t0, 0x6000
  csrc mstatus, t0
  li s1, 1
  call try_all
  PASS

no_fpu:
  /* No FP unit: FS cannot be set, misa.F stays clear, everything still traps */
  li t0, 0x6000
  csrs mstatus, t0
  csrr t1, mstatus
  li t0, 0x80006000
  and t1, t1, t0
  CHECK(3, t1, 0)
  li s1, 1
  call try_all
  PASS

try_all:
  addi sp, sp, -16
  fadd.s f1, f2, f3, rne
  EXPECT_T(10, 0x003100d3)
  fmadd.s f1, f2, f3, f4, rne
  EXPECT_T(11, 0x203100c3)
  flw f5, 0(s0)
  EXPECT_T(12, 0x00042287)
  fsw f5, 4(s0)
  EXPECT_T(13, 0x00542227)
  fmv.x.w t1, f5
  EXPECT_T(14, 0xe0028353)
  fcvt.s.w f6, t1, rne
  EXPECT_T(15, 0xd0030353)
  feq.s t1, f5, f6
  EXPECT_T(16, 0xa062a353)
  fsqrt.s f7, f6, rne
  EXPECT_T(17, 0x580303d3)
  c.flw f8, 0(s0)
  EXPECT_T(18, 0x6000)
  c.fsw f8, 8(s0)
  EXPECT_T(19, 0xe400)
  c.flwsp f9, 0(sp)
  EXPECT_T(20, 0x6482)
  c.fswsp f9, 4(sp)
  EXPECT_T(21, 0xe226)
  csrr t1, fflags
  EXPECT_T(22, 0x00102373)
  csrw frm, t1
  EXPECT_T(23, 0x00231073)
  csrr t1, fcsr
  EXPECT_T(24, 0x00302373)
  fmv.w.x f10, zero
  EXPECT_T(25, 0xf0000553)
  addi sp, sp, 16
  ret

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0
fp_data:
  .word 0x3f800000, 0, 0, 0
