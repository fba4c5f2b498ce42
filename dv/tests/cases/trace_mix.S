/* trace_mix.S: a program for the instruction-trace tests: a counted loop with a nested branch,
 * direct, indirect and recursive calls, exceptions in M mode (ECALL, illegal instruction,
 * misaligned load, EBREAK) with a handler that returns past them, a stretch in U mode entered
 * by MRET and left by ECALL, a function in the section .devtext (the AXI device region in the
 * AXI-memory layout, so that its jumps and trap return have long differences there), the PCs
 * trig_start_pc and trig_stop_pc for trace triggers, the functions fn_incl and fn_excl (the
 * address ranges [fn_incl, fn_incl_end) and [fn_excl, fn_excl_end) of the filter tests) and a
 * loop of indirect jumps (ovf_a, ovf_b) dense enough to fill the trace unit's input FIFO with
 * TRSYNC.PERIOD 1. Result word 0: traps taken (6). */
#include "ib_tb_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  la t5, traps
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mcause
  li t6, 8
  beq t4, t6, 1f
  /* M-mode exception: return past the (4-byte) instruction */
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret
1:
  /* ECALL from U mode: back to M mode at u_back */
  li t4, 0x1800
  csrs mstatus, t4
  la t4, u_back
  csrw mepc, t4
  mret

  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  /* PMP entry 0: NAPOT over every address, R, W, X (U mode runs everywhere) */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  /* a counted loop with a nested branch */
  li s0, 30
  li s1, 0
1:
  andi t0, s0, 3
  bnez t0, 2f
  addi s1, s1, 1
2:
  addi s0, s0, -1
  bnez s0, 1b
  /* calls: direct, indirect, recursive */
  call fn_incl
  la t1, fn_excl
  jalr t1
  li a0, 5
  call fn_rec
  /* exceptions in M mode, each returned past */
  .option push
  .option norvc
  ecall
  .word 0
  la t0, misal
  lw t1, 1(t0)
  ebreak
  .option pop
  /* U mode: a loop and a call, then ECALL back to M mode */
  li t0, 0x1800
  csrc mstatus, t0
  la t0, u_code
  csrw mepc, t0
  mret
u_code:
  li t2, 10
3:
  addi t2, t2, -1
  bnez t2, 3b
  call fn_incl
  .option push
  .option norvc
  ecall
  .option pop
u_back:
  /* the function in .devtext (a far jump in the AXI-memory layout) */
  la t1, dev_fn
  jalr t1
  .globl trig_start_pc
trig_start_pc:
  addi s1, s1, 1
  call fn_incl
  .globl trig_stop_pc
trig_stop_pc:
  addi s1, s1, 1
  call fn_excl
  /* indirect jumps back to back */
  la a0, ovf_b
  la a1, ovf_a
  li a2, 300
  .globl ovf_a
ovf_a:
  addi a2, a2, -1
  beqz a2, 4f
  jr a0
  .globl ovf_b
ovf_b:
  jr a1
4:
  la t0, traps
  lw t1, 0(t0)
  RESULT(0, t1)
  CHECK(1, t1, 6)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .globl fn_incl
fn_incl:
  li t3, 5
5:
  addi t3, t3, -1
  bnez t3, 5b
  ret
  .globl fn_incl_end
fn_incl_end:

  .globl fn_excl
fn_excl:
  li t3, 3
6:
  addi t3, t3, -1
  bnez t3, 6b
  ret
  .globl fn_excl_end
fn_excl_end:

/* fn_rec(a0): recursion to depth a0 */
fn_rec:
  addi sp, sp, -16
  sw ra, 12(sp)
  addi a0, a0, -1
  beqz a0, 7f
  call fn_rec
7:
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

#ifdef IB_TB_CODE_AXI
  .section .devtext, "ax"
#endif
  .balign 4
dev_fn:
  li t3, 4
8:
  addi t3, t3, -1
  bnez t3, 8b
  .option push
  .option norvc
  ecall
  .option pop
  ret

  .data
  .balign 4
traps:
  .word 0
misal:
  .word 0, 0
