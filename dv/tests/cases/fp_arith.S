/* fp_arith.S: RV32F instructions with results worked out by hand from "The RISC-V Instruction Set
 * Manual, Volume I: Unprivileged ISA", chapter "F" Standard Extension (version 2.2), and IEEE
 * 754-2008 (rounding 4.3, exceptions 7): every computational instruction, the five static rounding
 * modes and dynamic rounding from frm, flags read and cleared through fflags, fcsr and frm,
 * subnormal inputs and outputs, overflow, underflow after rounding, a fused multiply-add against
 * the rounded product, the canonical NaN, conversions at their range limits, FLW/FSW and the
 * compressed FP loads and stores, mstatus.FS (Clean stays Clean on FSW, Dirty with SD on an FP
 * write) and the illegal encodings (reserved rm, DYN with a reserved frm, fmt D, FS Off).
 * Checks end the program with their number; the testbench also checks every instruction against
 * the reference model (ftl only: F is illegal in channel, see fp_off.S). */
#include "ib_tb_asm.h"

/* fr = the single-precision bit pattern v (t5) */
#define LF(fr, v) \
  li t5, v;       \
  fmv.w.x fr, t5
/* check n: fr holds the bit pattern v */
#define FCHK(n, fr, v) \
  fmv.x.w t5, fr;      \
  CHECK(n, t5, v)
/* check n: fflags holds v; fflags is cleared */
#define FLG(n, v)            \
  csrrw t5, fflags, zero;    \
  CHECK(n, t5, v)
/* check n: exactly one trap since the last check, an illegal instruction with mtval v */
#define ILLEGAL(n, v)  \
  la t5, trap_rec;     \
  lw t4, 0(t5);        \
  CHECK(n, t4, 1);     \
  sw zero, 0(t5);      \
  lw t4, 4(t5);        \
  CHECK(n, t4, 2);     \
  lw t4, 8(t5);        \
  CHECK(n, t4, v)

#define NX 1
#define UF 2
#define OF 4
#define DZ 8
#define NV 16

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .globl main
main:
  /* mstatus.FS: Off, then Initial; fcsr written makes it Dirty with SD */
  li t0, 0x6000
  csrc mstatus, t0
  li t0, 0x2000
  csrs mstatus, t0
  csrr t1, mstatus
  li t2, 0x80006000
  and t1, t1, t2
  CHECK(1, t1, 0x2000)
  csrw fcsr, zero
  csrr t1, mstatus
  and t1, t1, t2
  CHECK(2, t1, 0x80006000)
  csrr t1, fcsr
  CHECK(3, t1, 0)

  LF(f1, 0x3f800000)  /* 1.0 */
  LF(f2, 0x40000000)  /* 2.0 */
  LF(f3, 0x40400000)  /* 3.0 */
  LF(f5, 0xbf800000)  /* -1.0 */
  LF(f6, 0x40800000)  /* 4.0 */

  /* Basic arithmetic, exact (no flags) */
  fadd.s f4, f1, f2
  FCHK(10, f4, 0x40400000)
  fsub.s f4, f1, f2
  FCHK(11, f4, 0xbf800000)
  fmul.s f4, f2, f3
  FCHK(12, f4, 0x40c00000)
  fdiv.s f4, f6, f2
  FCHK(13, f4, 0x40000000)
  fsqrt.s f4, f6
  FCHK(14, f4, 0x40000000)
  FLG(15, 0)

  /* 1/3 = 1.0101...b x 2^-2: RNE, RUP and RMM round up, RTZ and RDN truncate; NX */
  fdiv.s f4, f1, f3, rne
  FCHK(20, f4, 0x3eaaaaab)
  FLG(21, NX)
  fdiv.s f4, f1, f3, rtz
  FCHK(22, f4, 0x3eaaaaaa)
  fdiv.s f4, f1, f3, rdn
  FCHK(23, f4, 0x3eaaaaaa)
  fdiv.s f4, f1, f3, rup
  FCHK(24, f4, 0x3eaaaaab)
  fdiv.s f4, f1, f3, rmm
  FCHK(25, f4, 0x3eaaaaab)
  /* -1/3: RDN rounds away from zero, RUP toward it */
  fdiv.s f4, f5, f3, rdn
  FCHK(26, f4, 0xbeaaaaab)
  fdiv.s f4, f5, f3, rup
  FCHK(27, f4, 0xbeaaaaaa)
  FLG(28, NX)

  /* Dynamic rounding from frm; fcsr = frm << 5 | fflags */
  csrwi frm, 1
  fdiv.s f4, f1, f3
  FCHK(30, f4, 0x3eaaaaaa)
  csrwi frm, 3
  fdiv.s f4, f1, f3, dyn
  FCHK(31, f4, 0x3eaaaaab)
  csrr t1, fcsr
  CHECK(32, t1, 0x61)
  csrr t1, frm
  CHECK(33, t1, 3)
  csrwi fcsr, 0
  csrr t1, frm
  CHECK(34, t1, 0)

  /* Square root of 2 lies between 0x3fb504f3 and 0x3fb504f4, nearer the first */
  fsqrt.s f4, f2, rne
  FCHK(40, f4, 0x3fb504f3)
  fsqrt.s f4, f2, rup
  FCHK(41, f4, 0x3fb504f4)
  FLG(42, NX)
  fsqrt.s f4, f5
  FCHK(43, f4, 0x7fc00000)
  FLG(44, NV)

  /* Division by zero, 0/0, infinity - infinity */
  fmv.w.x f7, zero
  fdiv.s f4, f1, f7
  FCHK(50, f4, 0x7f800000)
  FLG(51, DZ)
  fdiv.s f4, f7, f7
  FCHK(52, f4, 0x7fc00000)
  FLG(53, NV)
  LF(f8, 0x7f800000)
  fsub.s f4, f8, f8
  FCHK(54, f4, 0x7fc00000)
  FLG(55, NV)
  fadd.s f4, f8, f1
  FCHK(56, f4, 0x7f800000)
  FLG(57, 0)

  /* Fused multiply-add: 2 * 3 + 1 and its three variants */
  fmadd.s f4, f2, f3, f1
  FCHK(60, f4, 0x40e00000)
  fmsub.s f4, f2, f3, f1
  FCHK(61, f4, 0x40a00000)
  fnmsub.s f4, f2, f3, f1
  FCHK(62, f4, 0xc0a00000)
  fnmadd.s f4, f2, f3, f1
  FCHK(63, f4, 0xc0e00000)
  FLG(64, 0)
  /* a = 1 + 2^-12: a * a - 1 = 2^-11 + 2^-24 exactly when fused; the rounded product is a tie
   * that rounds to even (1 + 2^-11), so the separate multiply and subtract give 2^-11 */
  LF(f9, 0x3f800800)
  fmadd.s f4, f9, f9, f5
  FCHK(65, f4, 0x3a000400)
  FLG(66, 0)
  fmul.s f4, f9, f9
  fadd.s f4, f4, f5
  FCHK(67, f4, 0x3a000000)
  FLG(68, NX)
  /* 0 * inf + qNaN is invalid */
  LF(f10, 0x7fc00000)
  fmadd.s f4, f7, f8, f10
  FCHK(69, f4, 0x7fc00000)
  FLG(70, NV)

  /* Overflow: the largest finite number times 2 */
  LF(f11, 0x7f7fffff)
  fmul.s f4, f11, f2, rne
  FCHK(80, f4, 0x7f800000)
  FLG(81, OF | NX)
  fmul.s f4, f11, f2, rtz
  FCHK(82, f4, 0x7f7fffff)
  FLG(83, OF | NX)
  /* Underflow after rounding: 2^-126 * 0.5 is an exact subnormal (no flag); (2^-126 + 2^-149) *
   * 0.5 is a tie at the subnormal position: RNE to even, RUP up; UF and NX */
  LF(f12, 0x3f000000)
  LF(f13, 0x00800000)
  fmul.s f4, f13, f12
  FCHK(84, f4, 0x00400000)
  FLG(85, 0)
  LF(f13, 0x00800001)
  fmul.s f4, f13, f12, rne
  FCHK(86, f4, 0x00400000)
  fmul.s f4, f13, f12, rup
  FCHK(87, f4, 0x00400001)
  FLG(88, UF | NX)
  /* Subnormal inputs: the smallest subnormal doubled; a subnormal times 2^24 is normal */
  LF(f14, 0x00000001)
  fadd.s f4, f14, f14
  FCHK(89, f4, 0x00000002)
  LF(f15, 0x4b800000)
  fmul.s f4, f14, f15
  FCHK(90, f4, 0x01000000)
  FLG(91, 0)

  /* Minimum and maximum, signed zeros and NaNs */
  LF(f16, 0x80000000)
  fmin.s f4, f16, f7
  FCHK(100, f4, 0x80000000)
  fmax.s f4, f16, f7
  FCHK(101, f4, 0x00000000)
  fmin.s f4, f10, f1
  FCHK(102, f4, 0x3f800000)
  fmax.s f4, f10, f10
  FCHK(103, f4, 0x7fc00000)
  FLG(104, 0)
  LF(f17, 0x7f800001)  /* signalling NaN */
  fmin.s f4, f17, f1
  FCHK(105, f4, 0x3f800000)
  FLG(106, NV)

  /* Sign injection (no flags, NaN bits kept) */
  fsgnj.s f4, f1, f5
  FCHK(110, f4, 0xbf800000)
  fsgnjn.s f4, f1, f5
  FCHK(111, f4, 0x3f800000)
  fsgnjx.s f4, f5, f5
  FCHK(112, f4, 0x3f800000)
  fneg.s f4, f17
  FCHK(113, f4, 0xff800001)
  fabs.s f4, f5
  FCHK(114, f4, 0x3f800000)
  FLG(115, 0)

  /* Compares: NaN compares false; FEQ signals only for a signalling NaN */
  feq.s t1, f1, f1
  CHECK(120, t1, 1)
  flt.s t1, f1, f2
  CHECK(121, t1, 1)
  fle.s t1, f2, f1
  CHECK(122, t1, 0)
  fle.s t1, f16, f7
  CHECK(123, t1, 1)
  feq.s t1, f10, f1
  CHECK(124, t1, 0)
  FLG(125, 0)
  flt.s t1, f10, f1
  CHECK(126, t1, 0)
  FLG(127, NV)
  feq.s t1, f17, f1
  CHECK(128, t1, 0)
  FLG(129, NV)

  /* Classification of all ten classes */
  LF(f18, 0xff800000)
  fclass.s t1, f18
  CHECK(130, t1, 0x001)
  fclass.s t1, f5
  CHECK(131, t1, 0x002)
  LF(f18, 0x80000001)
  fclass.s t1, f18
  CHECK(132, t1, 0x004)
  fclass.s t1, f16
  CHECK(133, t1, 0x008)
  fclass.s t1, f7
  CHECK(134, t1, 0x010)
  fclass.s t1, f14
  CHECK(135, t1, 0x020)
  fclass.s t1, f1
  CHECK(136, t1, 0x040)
  fclass.s t1, f8
  CHECK(137, t1, 0x080)
  fclass.s t1, f17
  CHECK(138, t1, 0x100)
  fclass.s t1, f10
  CHECK(139, t1, 0x200)
  fmv.x.w t1, f17
  CHECK(140, t1, 0x7f800001)
  FLG(141, 0)

  /* Float to integer: ties in every mode, range limits */
  LF(f19, 0x40200000)  /* 2.5 */
  LF(f20, 0xc0200000)  /* -2.5 */
  fcvt.w.s t1, f19, rne
  CHECK(150, t1, 2)
  fcvt.w.s t1, f19, rmm
  CHECK(151, t1, 3)
  fcvt.w.s t1, f20, rne
  CHECK(152, t1, -2)
  fcvt.w.s t1, f20, rmm
  CHECK(153, t1, -3)
  fcvt.w.s t1, f20, rdn
  CHECK(154, t1, -3)
  fcvt.w.s t1, f20, rup
  CHECK(155, t1, -2)
  fcvt.w.s t1, f20, rtz
  CHECK(156, t1, -2)
  FLG(157, NX)
  LF(f21, 0x4f000000)  /* 2^31 */
  fcvt.w.s t1, f21, rtz
  CHECK(158, t1, 0x7fffffff)
  FLG(159, NV)
  fcvt.wu.s t1, f21, rtz
  CHECK(160, t1, 0x80000000)
  FLG(161, 0)
  fcvt.w.s t1, f10, rtz
  CHECK(162, t1, 0x7fffffff)
  fcvt.w.s t1, f18, rtz  /* the negative subnormal -2^-149 truncates to 0, inexact */
  CHECK(163, t1, 0)
  FLG(164, NV | NX)
  LF(f22, 0xff800000)
  fcvt.w.s t1, f22, rtz
  CHECK(165, t1, 0x80000000)
  fcvt.wu.s t1, f5, rtz
  CHECK(166, t1, 0)
  FLG(167, NV)
  LF(f23, 0xbf000000)  /* -0.5 rounds to 0: NX only for WU */
  fcvt.wu.s t1, f23, rne
  CHECK(168, t1, 0)
  FLG(169, NX)

  /* Integer to float */
  li t1, -1
  fcvt.s.w f4, t1
  FCHK(170, f4, 0xbf800000)
  FLG(171, 0)
  li t1, 0x7fffffff
  fcvt.s.w f4, t1, rne
  FCHK(172, f4, 0x4f000000)
  fcvt.s.w f4, t1, rtz
  FCHK(173, f4, 0x4effffff)
  li t1, -1
  fcvt.s.wu f4, t1, rne
  FCHK(174, f4, 0x4f800000)
  FLG(175, NX)

  /* Loads and stores; FSW leaves FS Clean, FLW makes it Dirty */
  la s0, fp_data
  li t0, 0x6000
  csrc mstatus, t0
  li t0, 0x4000
  csrs mstatus, t0      /* FS = Clean */
  fsw f17, 0(s0)
  csrr t1, mstatus
  li t2, 0x80006000
  and t1, t1, t2
  CHECK(180, t1, 0x4000)
  lw t1, 0(s0)
  CHECK(181, t1, 0x7f800001)
  flw f24, 0(s0)
  csrr t1, mstatus
  and t1, t1, t2
  CHECK(182, t1, 0x80006000)
  FCHK(183, f24, 0x7f800001)
  /* compressed: c.fsw / c.flw through s0 (x8), c.fswsp / c.flwsp through sp */
  c.fsw f9, 4(s0)
  c.flw f15, 4(s0)
  FCHK(184, f15, 0x3f800800)
  addi sp, sp, -16
  c.fswsp f19, 8(sp)
  c.flwsp f25, 8(sp)
  addi sp, sp, 16
  FCHK(185, f25, 0x40200000)
  lw t1, 4(s0)
  CHECK(186, t1, 0x3f800800)

  /* Illegal: reserved rm, DYN with a reserved frm, fmt D, FS Off */
  .word 0x0020d253      /* fadd.s f4, f1, f2, rm = 101 */
  ILLEGAL(190, 0x0020d253)
  .word 0x0020e253      /* rm = 110 */
  ILLEGAL(191, 0x0020e253)
  .word 0xc000d1d3      /* fcvt.w.s x3, f1, rm = 101 */
  ILLEGAL(192, 0xc000d1d3)
  .word 0x02208253      /* fadd.d f4, f1, f2 */
  ILLEGAL(193, 0x02208253)
  .word 0x1a208243      /* fmadd with fmt = D */
  ILLEGAL(194, 0x1a208243)
  csrwi frm, 5
  .word 0x0020f253      /* fadd.s f4, f1, f2, dyn with frm = 101 */
  ILLEGAL(195, 0x0020f253)
  fsgnj.s f4, f1, f2    /* does not round: frm is not looked at */
  FCHK(196, f4, 0x3f800000)
  csrwi frm, 0
  .word 0x0020f253      /* the same with frm = RNE: 1 + 2 */
  FCHK(197, f4, 0x40400000)
  li t0, 0x6000
  csrc mstatus, t0      /* FS = Off */
  .word 0x0020f253
  ILLEGAL(198, 0x0020f253)
  csrr t1, fflags
  ILLEGAL(199, 0x00102373)
  li t0, 0x2000
  csrs mstatus, t0

  PASS

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0
fp_data:
  .word 0, 0, 0, 0
