/* fp_dbgreg.S: program of the abstract FP register-access test (dbg_fpreg, ftl). It stops at
 * the EBREAKs dbg_fsync1 .. dbg_fsync3, where the test (with DCTRL.EBREAKM set) accesses the FP
 * registers (REGNO 0x1020 + n) and fcsr; the program then uses what the debugger wrote and the
 * reference model checks every instruction against the values the debugger gave it:
 *   fsync1: mstatus.FS is Off: FP register and fcsr accesses are ERR 3; the debugger sets FS to
 *           Initial through mstatus, writes f0 .. f31 and fcsr (frm = RDN, NX set), reads them
 *   fsync2: the program has stored f0 .. f31 to dbg_fpr_buf, read fcsr and added f1 + f2 with
 *           dynamic rounding into f5; the debugger reads every FP register and fcsr, writes
 *           f6 and f7
 *   fsync3: the program has multiplied f6 * f7 into f8; the debugger reads f8 and sets FS Off
 *           again (FP accesses ERR 3), writes a0 = 0 (exit code)
 * Without the debugger the first EBREAK traps (exit code 0x103). */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  li t0, 0x6000
  csrc mstatus, t0      /* FS = Off */
  li a0, 0x5a5a0001
  la s1, dbg_fpr_buf

  .globl dbg_fsync1
dbg_fsync1:
  ebreak
  fsw f0, 0(s1)
  fsw f1, 4(s1)
  fsw f2, 8(s1)
  fsw f3, 12(s1)
  fsw f4, 16(s1)
  fsw f5, 20(s1)
  fsw f6, 24(s1)
  fsw f7, 28(s1)
  fsw f8, 32(s1)
  fsw f9, 36(s1)
  fsw f10, 40(s1)
  fsw f11, 44(s1)
  fsw f12, 48(s1)
  fsw f13, 52(s1)
  fsw f14, 56(s1)
  fsw f15, 60(s1)
  fsw f16, 64(s1)
  fsw f17, 68(s1)
  fsw f18, 72(s1)
  fsw f19, 76(s1)
  fsw f20, 80(s1)
  fsw f21, 84(s1)
  fsw f22, 88(s1)
  fsw f23, 92(s1)
  fsw f24, 96(s1)
  fsw f25, 100(s1)
  fsw f26, 104(s1)
  fsw f27, 108(s1)
  fsw f28, 112(s1)
  fsw f29, 116(s1)
  fsw f30, 120(s1)
  fsw f31, 124(s1)
  csrr s2, fcsr
  fadd.s f5, f1, f2, dyn
  csrr s3, fflags

  .globl dbg_fsync2
dbg_fsync2:
  ebreak
  fmul.s f8, f6, f7, rne

  .globl dbg_fsync3
dbg_fsync3:
  ebreak
  j tb_exit

  .data
  .balign 4
  .globl dbg_fpr_buf
dbg_fpr_buf:
  .space 128
