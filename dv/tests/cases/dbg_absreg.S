/* dbg_absreg.S: program of the abstract register-access test (dbg_regacc). It stops at the
 * EBREAKs dbg_sync1 .. dbg_sync4, where the test (with DCTRL.EBREAKM set) reads and writes
 * registers and moves DPC past the EBREAK; the program then uses what the debugger wrote and
 * the reference model checks every instruction against the values the debugger gave it:
 *   sync1: the debugger writes every GPR, x31 = dbg_gpr_buf; the program stores x0 .. x30 there
 *   sync2: the debugger restores the GPRs it read at sync1, writes mscratch and mtvec =
 *          dbg_tvec; the program reads them and takes an ECALL to the written mtvec
 *   sync3: the debugger writes mepc = dbg_mret_to, mstatus (MPP = M, MPIE), minstret and
 *          mcycle; the program reads the counters and takes MRET to the written mepc
 *   sync4: the debugger reads the registers the program set and writes a0 = 0 (exit code)
 * Without the debugger the first EBREAK traps (exit code 0x103). */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  sw s0, 8(sp)
  li a0, 0x5a5a0001
  li s0, 0x13572468
  la x31, dbg_gpr_buf  /* the debugger writes it again; keeps the buffer in the image */

  .globl dbg_sync1
dbg_sync1:
  ebreak
  sw x0, 0(x31)
  sw x1, 4(x31)
  sw x2, 8(x31)
  sw x3, 12(x31)
  sw x4, 16(x31)
  sw x5, 20(x31)
  sw x6, 24(x31)
  sw x7, 28(x31)
  sw x8, 32(x31)
  sw x9, 36(x31)
  sw x10, 40(x31)
  sw x11, 44(x31)
  sw x12, 48(x31)
  sw x13, 52(x31)
  sw x14, 56(x31)
  sw x15, 60(x31)
  sw x16, 64(x31)
  sw x17, 68(x31)
  sw x18, 72(x31)
  sw x19, 76(x31)
  sw x20, 80(x31)
  sw x21, 84(x31)
  sw x22, 88(x31)
  sw x23, 92(x31)
  sw x24, 96(x31)
  sw x25, 100(x31)
  sw x26, 104(x31)
  sw x27, 108(x31)
  sw x28, 112(x31)
  sw x29, 116(x31)
  sw x30, 120(x31)
  /* A sum over the written registers: each add reads two of them. */
  add t6, x1, x3
  add t6, t6, x4
  add t6, t6, x30

  .globl dbg_sync2
dbg_sync2:
  ebreak
  csrr t0, mscratch
  csrr t1, mtvec
  la t2, dbg_tvec
  bne t1, t2, 1f
  ecall
  j 2f
1:
  FAIL(1)
2:
  .globl dbg_sync3
dbg_sync3:
  ebreak
  csrr t0, minstret
  csrr t1, mcycle
  csrr t2, mstatus
  csrr t3, mepc
  mret
  FAIL(2)

  .balign 4
  .globl dbg_mret_to
dbg_mret_to:
  li t4, 0x600d
  .globl dbg_sync4
dbg_sync4:
  ebreak
  lw s0, 8(sp)
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

/* ECALL handler at the mtvec the debugger wrote: skips the ECALL. */
  .balign 4
  .globl dbg_tvec
dbg_tvec:
  csrr t3, mcause
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  .data
  .balign 4
  .globl dbg_gpr_buf
dbg_gpr_buf:
  .space 128
