/* fp_class.S: every FP-unit operation with a first operand of each class, and the overflow,
 * underflow and invalid flags of each FMA-pipe operation (the test plan's cg_fp_cls and
 * cg_fp_flag cover points, which the random stream reaches only by chance). Twelve first
 * operands, both signs of zero, subnormal, normal, infinity, quiet and signalling NaN, against
 * b = c = 1.0; then the smallest normal squared (underflow) and 2^127 squared or doubled
 * (overflow) through FMUL, FADD, FSUB and the four fused operations, and a signalling NaN through
 * each (invalid). The results are checked by the reference model and, on Spike, against its
 * commit log; the program checks the accrued flags at the end (NV, OF, UF and NX, no DZ).
 * Only with the FP unit (ftl). */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  li t0, 0x2000
  csrs mstatus, t0      /* FS = Initial */
  csrwi fcsr, 0
  la s0, cls_vals
  li s1, 12
  li t0, 0x3f800000
  fmv.w.x f2, t0        /* b = 1.0 */
  fmv.w.x f3, t0        /* c = 1.0 */
1:
  flw f1, 0(s0)
  fmadd.s f4, f1, f2, f3
  fmsub.s f5, f1, f2, f3
  fnmsub.s f6, f1, f2, f3
  fnmadd.s f7, f1, f2, f3
  fadd.s f8, f1, f2
  fsub.s f9, f1, f2
  fmul.s f10, f1, f2
  fdiv.s f11, f1, f2
  fsqrt.s f12, f1
  fsgnj.s f13, f1, f2
  fsgnjn.s f14, f1, f2
  fsgnjx.s f15, f1, f2
  fmin.s f16, f1, f2
  fmax.s f17, f1, f2
  feq.s t1, f1, f2
  flt.s t2, f1, f2
  fle.s t3, f1, f2
  fclass.s t4, f1
  fmv.x.w t5, f1
  fcvt.w.s a2, f1, rtz
  fcvt.wu.s a3, f1, rtz
  addi s0, s0, 4
  addi s1, s1, -1
  bnez s1, 1b

  /* Underflow: (2^-126)^2 */
  li t0, 0x00800000
  fmv.w.x f20, t0
  fmv.w.x f21, zero
  fmul.s f4, f20, f20
  fmadd.s f4, f20, f20, f21
  fmsub.s f4, f20, f20, f21
  fnmsub.s f4, f20, f20, f21
  fnmadd.s f4, f20, f20, f21
  /* Overflow: 2^127 squared, doubled, minus its negation */
  li t0, 0x7f000000
  fmv.w.x f22, t0
  fneg.s f23, f22
  fmul.s f4, f22, f22
  fadd.s f4, f22, f22
  fsub.s f4, f22, f23
  fmadd.s f4, f22, f22, f22
  fmsub.s f4, f22, f22, f23
  fnmsub.s f4, f22, f22, f23
  fnmadd.s f4, f22, f22, f22
  /* Invalid: a signalling NaN through each FMA-pipe operation */
  li t0, 0x7f800001
  fmv.w.x f24, t0
  fmadd.s f4, f24, f2, f3
  fmsub.s f4, f2, f24, f3
  fnmsub.s f4, f2, f3, f24
  fnmadd.s f4, f24, f2, f3
  fadd.s f4, f2, f24
  fsub.s f4, f24, f2
  fmul.s f4, f2, f24
  csrr t0, fflags
  CHECK(1, t0, 0x17)
  PASS

  .data
  .balign 4
cls_vals:
  .word 0x00000000, 0x80000000    /* zeros */
  .word 0x00000001, 0x807fffff    /* subnormals */
  .word 0x40490fdb, 0xc2f60000    /* normals */
  .word 0x7f800000, 0xff800000    /* infinities */
  .word 0x7fc00000, 0xffc12345    /* quiet NaNs */
  .word 0x7f800001, 0xff812345    /* signalling NaNs */
