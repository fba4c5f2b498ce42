/* ras_calls.S: calls, returns and interrupts from power-up, all code in the ITCM (test class
 * ras_reset, which pulses interrupt source 1). The program's fetch must use no prediction state
 * that nothing has written since reset (fetch chapter, return stack and BTB):
 *  1. before any call but crt0's, after a delay loop (past the I-cache's tag initialization),
 *     a return executed 16 times at one pc (ras_empty_ret) with ra set by hand: the first pops
 *     crt0's entry, the later ones pop with the return stack empty, wrapping over entries that
 *     no call has written;
 *  2. the interrupt controller: source 1 rising edge, priority 1, enabled; MEIE, mnstatus.NMIE
 *     and MIE set;
 *  3. ITER iterations of: a recursive call chain of depth 1 to 8 (deeper than the return stack,
 *     so it overflows and the returns past its depth mispredict), a mispredicted branch right
 *     before a return (rs_g), three returns with ra set by hand (unbalanced pops), each
 *     interrupted at random by the test's pulses;
 *  4. the handler (vectored, source 1) saves its registers, calls a leaf and returns from it,
 *     executes a return with ra set by hand, counts itself and returns with MRET.
 * Then it spins (calls and returns) until MIN_IRQ interrupts were taken. Result words: 0
 * interrupts taken, 1 the recursion sum, 2 iterations. The reference model checks every
 * retired instruction; the program checks the recursion sum (exit code 1). */
#include "ib_tb_asm.h"

#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_MODE 0x040
#define R_MER 0x050
#define R_PRIO 0x080
#define CSR_MNSTATUS 0x744
#define ITER 300
#define MIN_IRQ 20
#define SPIN_MAX 4000

  .text
  .option push
  .option norvc
  .balign 512
vec_table:
  .rept 16
  j bad_vec
  .endr
  j bad_vec
  j irq_h
  .rept 14
  j bad_vec
  .endr
  .option pop

bad_vec:
  FAIL(90)

  .balign 4
irq_h:
  addi sp, sp, -16
  sw ra, 0(sp)
  sw t0, 4(sp)
  sw t1, 8(sp)
  call irq_leaf
  la ra, 1f
  ret
1:
  la t0, irq_count
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw ra, 0(sp)
  lw t0, 4(sp)
  lw t1, 8(sp)
  addi sp, sp, 16
  mret

irq_leaf:
  addi t0, t0, 3
  ret

  .globl main
main:
  mv s9, ra
  /* a delay without calls: past the I-cache's tag initialization after reset (256 cycles in
   * ftl), which holds off fetch requests into AXI memory */
  li s1, 400
0:
  addi s1, s1, -1
  bnez s1, 0b
  /* 1. returns with the return stack empty */
  li s1, 16
1:
  la ra, 2f
  .globl ras_empty_ret
ras_empty_ret:
  ret
2:
  addi s1, s1, -1
  bnez s1, 1b
  /* 2. the interrupt controller: source 1 edge, priority 1, enabled */
  la t0, vec_table
  ori t0, t0, 1
  csrw mtvec, t0
  li s1, IRQ_BASE
  li t0, 0x10
  sw t0, R_PRIO(s1)
  li t0, 2
  sw t0, R_MODE(s1)
  sw t0, R_ENABLE(s1)
  li t0, 3
  sw t0, R_MER(s1)
  li t0, 0x800
  csrs mie, t0
  csrsi CSR_MNSTATUS, 8
  csrsi mstatus, 8
  /* 3. calls and returns */
  li s2, 0              /* iteration */
  li s3, 0              /* recursion sum */
  li s4, 0x2545f491     /* xorshift32 state: branch directions */
3:
  andi a0, s2, 7
  addi a0, a0, 1
  call rec
  add s3, s3, a0
  slli t0, s4, 13
  xor s4, s4, t0
  srli t0, s4, 17
  xor s4, s4, t0
  slli t0, s4, 5
  xor s4, s4, t0
  mv a1, s4
  call rs_g
  call rs_g
  la ra, 4f
  ret
4:
  la ra, 5f
  ret
5:
  la ra, 6f
  jr ra
6:
  addi s2, s2, 1
  li t0, ITER
  bltu s2, t0, 3b
  /* recursion sum: ITER / 8 rounds of 1 + 3 + ... + 15 (rec(n) = 2n - 1 summed 1..n = n^2) */
  li t0, (ITER / 8) * (1 + 4 + 9 + 16 + 25 + 36 + 49 + 64) + 1 + 4 + 9 + 16
  beq s3, t0, 7f
  FAIL(1)
7:
  /* 4. wait for the interrupts */
  li s5, SPIN_MAX
8:
  li a0, 3
  call rec
  la t0, irq_count
  lw t1, 0(t0)
  li t2, MIN_IRQ
  bgeu t1, t2, 9f
  addi s5, s5, -1
  bnez s5, 8b
  FAIL(2)
9:
  csrci mstatus, 8
  la t0, irq_count
  lw t1, 0(t0)
  RESULT(0, t1)
  RESULT(1, s3)
  RESULT(2, s2)
  mv ra, s9
  li a0, 0
  ret

/* rec(a0 = n): n^2 as the sum over k = 1..n of 2k - 1, one call level per k */
rec:
  addi sp, sp, -16
  sw ra, 0(sp)
  sw a0, 4(sp)
  li t1, 1
  beq a0, t1, 1f
  addi a0, a0, -1
  call rec
  /* a0 = rec(n - 1) = (n - 1)^2; return n^2 = a0 + 2n - 1 */
  lw t1, 4(sp)
  slli t1, t1, 1
  addi t1, t1, -1
  add a0, a0, t1
  lw ra, 0(sp)
  addi sp, sp, 16
  ret
1:
  li a0, 1
  lw ra, 0(sp)
  addi sp, sp, 16
  ret

/* rs_g(a1): a branch on bit 0 of a1 right before the return (mispredicted about half the
 * time); shifts a1 */
  .balign 8
rs_g:
  andi t1, a1, 1
  srli a1, a1, 1
  beqz t1, 1f
  addi a2, a2, 1
1:
  ret

  .bss
  .balign 4
irq_count:
  .space 4
