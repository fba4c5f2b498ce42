/* ic_spec.S: no speculative bus read of the instruction master (test ic_spec, code in AXI
 * memory). PMP entries 0 and 1 (locked, NAPOT, read without execute) deny the fetch of den1 and
 * den2, 64 bytes each in AXI memory. The fall-through of a branch taken on its first, cold
 * execution (so mispredicted) is den1; the instruction after an ECALL is den2. In the AXI
 * device region (.devtext) the same two cases: dev_wrong1 follows a cold taken branch and
 * dev_wrong2 an ECALL. The trap handler resumes an ECALL at s10. The test class checks on the
 * instruction master that no read falls into den1, den2, dev_wrong1 or dev_wrong2, and takes
 * the fetch rate of straight-line device code from result word 1: the mcycle difference over
 * the call of dev_lin (DEV_N additions, a load immediate and the return), on its second call. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#define DEV_N 32
#define WRONG(n) .rept n; addi a0, a0, 99; .endr

  .option norvc
  .text
  .globl main
main:
  /* pmpaddr of a 64-byte NAPOT region: base / 4 + 7 */
  la t0, den1
  srli t0, t0, 2
  ori t0, t0, 7
  csrw pmpaddr0, t0
  la t0, den2
  srli t0, t0, 2
  ori t0, t0, 7
  csrw pmpaddr1, t0
  li t0, 0x9999
  csrw pmpcfg0, t0
  /* AXI memory: a mispredicted branch, then an ECALL, in front of a PMP-denied region */
  MARK(1)
  call sc_branch
  CHECK(1, a0, 5)
  MARK(2)
  la s10, 1f
  li a0, 6
  j sc_trap
1:
  CHECK(2, a0, 6)
  /* AXI device region: the same in front of dev_wrong1 and dev_wrong2 */
  MARK(3)
  call dev_br
  CHECK(3, a0, 7)
  MARK(4)
  la s10, 2f
  li a0, 8
  call dev_trap
2:
  CHECK(4, a0, 8)
  la t0, trap_cnt
  lw t1, 0(t0)
  CHECK(5, t1, 2)
  /* fetch rate of straight-line device code */
  MARK(5)
  call dev_lin
  CHECK(6, a0, 3 * DEV_N)
  csrr s2, mcycle
  call dev_lin
  csrr s3, mcycle
  CHECK(7, a0, 3 * DEV_N)
  sub s3, s3, s2
  RESULT(1, s3)
  MARK(6)
  PASS

/* ECALL resumes at s10; any other trap ends the program with exit code 0x100 + mcause. */
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t0, mcause
  li t1, 11
  bne t0, t1, 1f
  la t0, trap_cnt
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrw mepc, s10
  mret
1:
  addi a0, t0, 0x100
  j tb_exit

  .balign 64
sc_branch:
  li a0, 5
  .rept 14
  nop
  .endr
  bnez a0, sc_branch_ok
  .globl den1
den1:
  WRONG(16)
sc_branch_ok:
  ret

  .balign 64
sc_trap:
  .rept 15
  nop
  .endr
  ecall
  .globl den2
den2:
  WRONG(16)

  .section .devtext, "ax"
  .balign 8
  .globl dev_lin
dev_lin:
  li a0, 0
  .rept DEV_N
  addi a0, a0, 3
  .endr
  ret

  .balign 8
dev_br:
  li a0, 7
  bnez a0, dev_br_ok
  .globl dev_wrong1
dev_wrong1:
  WRONG(16)
dev_br_ok:
  ret

  .balign 8
dev_trap:
  nop
  ecall
  .globl dev_wrong2
dev_wrong2:
  WRONG(16)

  .bss
  .balign 4
trap_cnt:
  .space 4
