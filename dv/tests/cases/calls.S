/* calls.S: calls and returns deeper than the return stack (recursion to depth 10, mutual
 * recursion), indirect calls through a table, tail calls, and branches mispredicted with a call
 * or a return on the wrong path, so that the return stack and the global history are repaired.
 * Results checked against values computed by hand. */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  /* recursive sum 1..10 */
  li a0, 10
  call rsum
  CHECK(1, a0, 55)
  /* mutual recursion: is_even(9) = 0, is_even(12) = 1 */
  li a0, 9
  call is_even
  CHECK(2, a0, 0)
  li a0, 12
  call is_even
  CHECK(3, a0, 1)
  /* indirect calls */
  li s0, 0
  li s1, 0
  la s2, ftab
1:
  slli t0, s1, 2
  add t0, t0, s2
  lw t0, 0(t0)
  mv a0, s0
  jalr t0
  mv s0, a0
  addi s1, s1, 1
  li t0, 3
  blt s1, t0, 1b
  /* ((0 + 3) * 2) ^ 5 = 3 */
  CHECK(4, s0, 3)
  /* tail call */
  li a0, 4
  call tail_a
  CHECK(5, a0, 14)
  /* data-dependent branches with calls on both paths, 64 times */
  li s3, 0x1d872b41
  li s4, 64
  li s5, 0
2:
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 17
  xor s3, s3, t0
  slli t0, s3, 5
  xor s3, s3, t0
  andi t1, s3, 1
  beqz t1, 3f
  call inc1
  j 4f
3:
  call inc2
4:
  addi s4, s4, -1
  bnez s4, 2b
  /* count of inc1 + 2 * inc2 = 64 + (number of even values) */
  mv a0, s5
  call count_even_ref
  CHECK(6, a0, 0)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* rsum(n) = n + rsum(n - 1), rsum(0) = 0 */
rsum:
  beqz a0, 1f
  addi sp, sp, -16
  sw ra, 12(sp)
  sw a0, 8(sp)
  addi a0, a0, -1
  call rsum
  lw t0, 8(sp)
  add a0, a0, t0
  lw ra, 12(sp)
  addi sp, sp, 16
1:
  ret

is_even:
  beqz a0, 1f
  addi a0, a0, -1
  addi sp, sp, -16
  sw ra, 12(sp)
  call is_odd
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
1:
  li a0, 1
  ret
is_odd:
  beqz a0, 1f
  addi a0, a0, -1
  addi sp, sp, -16
  sw ra, 12(sp)
  call is_even
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
1:
  li a0, 0
  ret

f_add3:
  addi a0, a0, 3
  ret
f_dbl:
  slli a0, a0, 1
  ret
f_xor5:
  xori a0, a0, 5
  ret

tail_a:
  addi a0, a0, 5
  j tail_b
tail_b:
  addi a0, a0, 5
  ret

inc1:
  addi s5, s5, 1
  ret
inc2:
  addi s5, s5, 2
  ret

/* a0 = total from the loop; recomputes it without calls and returns the difference */
count_even_ref:
  li t2, 0x1d872b41
  li t3, 64
  li t4, 0
1:
  slli t0, t2, 13
  xor t2, t2, t0
  srli t0, t2, 17
  xor t2, t2, t0
  slli t0, t2, 5
  xor t2, t2, t0
  andi t1, t2, 1
  addi t4, t4, 2
  sub t4, t4, t1
  addi t3, t3, -1
  bnez t3, 1b
  sub a0, a0, t4
  ret

  .section .rodata
  .balign 4
ftab:
  .word f_add3, f_dbl, f_xor5
