/* branch_bench.S: branch microbenchmarks (results read by the branch_perf test). Fixed costs
 * (mcycle reads, the mispredicted loop exit) cancel out: each figure is the difference of two
 * runs of different lengths, or of two runs of the same instructions on different data.
 *   0,1  unrolled groups (7 independent ADDs, a decrement, a NOP): cycles(96) - cycles(32), 64
 *   2,3  loop of the same group with a taken BNEZ: cycles(320 iterations) - cycles(64), 256
 *   4,5  bit loop, random bits: cycles, mispredicts
 *   6,7  bit loop, alternating bits (0x55555555 words): cycles, mispredicts
 *   8    branches executed by each bit loop
 *   9    call loop: mispredicts (branches and returns)
 * The bit loop shifts the next bit out of a word loaded in advance and branches on it over one
 * instruction. The random words are 8 xorshift32 words followed by their 8 complements, so both
 * runs have exactly 256 one bits among their 512: every instruction executes the same number
 * of times in both runs, only the order of the directions (and so the predictor's outcome)
 * differs. Mispredicts are counted by mhpmcounter3 with the mispredict event (selector 8). The
 * labels bit_loop_start and bit_loop_stop mark the measured window for the testbench's
 * retirement-trace analysis. Every measured run follows a run of the same code, so that code in
 * AXI memory (IB_TB_CODE_AXI) is measured from the warm I-cache.
 * The call loop (labels call_loop_start, call_loop_stop) calls rs_g and then rs_h for each bit
 * of new random words; rs_g branches on the bit (mispredicted about half the time) right before
 * its return. The wrong path behind a mispredict returns (pops rs_g's return address) and calls
 * rs_h (pushes over that entry) before the branch resolves, so rs_g's own return is predicted
 * right only if the mispredict restores the return-stack top entry, not only its pointer. The
 * testbench counts the mispredicted returns from the retirement trace. */
#include "ib_tb_asm.h"

#define GROUP        \
  addi t0, t0, 1;    \
  addi t1, t1, 1;    \
  addi t2, t2, 1;    \
  addi t3, t3, 1;    \
  addi t4, t4, 1;    \
  addi t5, t5, 1;    \
  addi a5, a5, 1

#define WORDS 16

  .text
  .globl main
main:
  mv s9, ra
  li t0, 8
  csrw mhpmevent3, t0
  /* unrolled: 32 and 96 groups (code in AXI memory: a first pass warms the I-cache, the second
   * is measured) */
#ifdef IB_TB_CODE_AXI
  li s8, 2
#else
  li s8, 1
#endif
unrolled_pass:
  .balign 8
  csrr s10, mcycle
  .rept 32
  GROUP; addi a0, a0, -1; nop
  .endr
  csrr s11, mcycle
  sub s5, s11, s10
  .balign 8
  csrr s10, mcycle
  .rept 96
  GROUP; addi a0, a0, -1; nop
  .endr
  csrr s11, mcycle
  sub s11, s11, s10
  sub s11, s11, s5
  addi s8, s8, -1
  bnez s8, unrolled_pass
  RESULT(0, s11)
  li s11, 64
  RESULT(1, s11)
  /* loop: 64 and 320 iterations, each run after a warm-up run */
  li a1, 64
  call loop_run
  mv s5, a0
  li a1, 320
  call loop_run
  sub s11, a0, s5
  RESULT(2, s11)
  li s11, 256
  RESULT(3, s11)
  /* random words: 8 xorshift32 words, then their complements */
  la s0, words
  li t0, 0x2545f491
  li t1, WORDS / 2
1:
  slli t2, t0, 13
  xor t0, t0, t2
  srli t2, t0, 17
  xor t0, t0, t2
  slli t2, t0, 5
  xor t0, t0, t2
  sw t0, 0(s0)
  not t3, t0
  sw t3, 4 * (WORDS / 2)(s0)
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 1b
  call bit_loop
  call bit_loop
  RESULT(4, a0)
  RESULT(5, a1)
  /* alternating words */
  la s0, words
  li t0, 0x55555555
  li t1, WORDS
2:
  sw t0, 0(s0)
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 2b
  call bit_loop
  call bit_loop
  RESULT(6, a0)
  RESULT(7, a1)
  li s11, WORDS * 32
  RESULT(8, s11)
  /* call loop on new random words */
  la s0, words
  li t0, 0x6b43a9b5
  li t1, WORDS
4:
  slli t2, t0, 13
  xor t0, t0, t2
  srli t2, t0, 17
  xor t0, t0, t2
  slli t2, t0, 5
  xor t0, t0, t2
  sw t0, 0(s0)
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 4b
  call call_loop
  call call_loop
  RESULT(9, a0)
  mv ra, s9
  li a0, 0
  ret

/* loop_run(a1 = iterations): a0 = cycles of the second of two runs */
loop_run:
  li s8, 2
1:
  mv a0, a1
  .balign 8
  csrr s10, mcycle
2:
  GROUP
  addi a0, a0, -1
  bnez a0, 2b
  csrr s11, mcycle
  addi s8, s8, -1
  bnez s8, 1b
  sub a0, s11, s10
  ret

/* bit_loop: branches on the 32 bits of each of the WORDS words; a0 = cycles, a1 = mispredicts */
bit_loop:
  la s0, words
  li s1, WORDS
  .globl bit_loop_start
bit_loop_start:
  csrr s10, mcycle
  csrr s7, mhpmcounter3
  .balign 8
1:
  lw s2, 0(s0)
  addi s0, s0, 4
  li s3, 32
2:
  andi t1, s2, 1
  srli s2, s2, 1
  beqz t1, 3f
  addi a2, a2, 1
3:
  addi s3, s3, -1
  bnez s3, 2b
  addi s1, s1, -1
  bnez s1, 1b
  .globl bit_loop_stop
bit_loop_stop:
  csrr s11, mcycle
  csrr s6, mhpmcounter3
  sub a0, s11, s10
  sub a1, s6, s7
  ret

/* call_loop: rs_g and rs_h called for each of the 32 bits of each of the WORDS words; a0 =
 * mispredicts */
call_loop:
  mv s6, ra
  la s0, words
  li s1, WORDS
  .globl call_loop_start
call_loop_start:
  csrr s10, mhpmcounter3
1:
  lw s2, 0(s0)
  addi s0, s0, 4
  li s3, 32
2:
  call rs_g
  call rs_h
  addi s3, s3, -1
  bnez s3, 2b
  addi s1, s1, -1
  bnez s1, 1b
  .globl call_loop_stop
call_loop_stop:
  csrr s11, mhpmcounter3
  sub a0, s11, s10
  mv ra, s6
  ret

/* rs_g: a branch on the next bit of s2 right before the return */
  .balign 8
rs_g:
  andi t1, s2, 1
  srli s2, s2, 1
  beqz t1, 1f
  addi a2, a2, 1
1:
  ret

rs_h:
  addi a3, a3, 1
  ret

  .data
  .balign 8
words:
  .space 4 * WORDS
