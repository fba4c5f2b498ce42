/* mispred_cost.S: cycles lost per mispredict, from the difference of runs of the same loop on
 * different data (results read by the mispred_cost test).
 * Loop (256 iterations): a forward BEQZ on bit 0 of a pattern word (shifted right each
 * iteration; a new word is loaded every 32 iterations, so the condition is ready early) over
 * four ALU instructions, then the shift, the decrement and a backward BNEZ. Sixteen copies of the
 * loop (mp_v0 .. mp_v15): 32-bit code (v0..v7) or compressed code (v8..v15); the BEQZ in slot 0
 * of its pair (its condition written by the instruction right before it, so the two cannot
 * pair: v0..v3, v8..v11) or in slot 1 (an instruction that reads the condition sits between
 * them, so it starts the pair and the BEQZ is its partner: v4..v7, v12..v15); the loop head,
 * and with it the BEQZ's target and fall-through, at halfword offset 0, 1, 2 or 3 of its fetch
 * block (1 to 3 compressed NOPs after an 8-byte alignment, executed once per word in every run).
 * Each copy runs on five pattern sets of 8 words (256 bits): random (4 xorshift32 words and
 * their complements: exactly 128 ones), all zero (BEQZ always taken), all one (never taken),
 * sparse (AND of three random words: mostly taken, so its mispredicts are mostly not-taken ones)
 * and dense (OR of three: mostly not taken, mispredicts mostly taken ones).
 * mp_result word 2 * (5 * v + p) = mcycle difference of copy v on pattern p (0 random, 1 zero,
 * 2 one, 3 sparse, 4 dense), word 2 * (5 * v + p) + 1 = its mispredicts (mhpmcounter3, event
 * selector 8, read around the loop). Words 160 and 161: the one bits of the sparse and dense sets.
 * Labels mp_start_<v>, mp_stop_<v> and mp_br_<v> mark each copy's measured window and its BEQZ
 * for the testbench's retirement-trace analysis. */
#include "ib_tb_asm.h"

#define WORDS 8

/* MPV id, rvc, slot, pad: copy id of the loop. */
.macro MPV id, rvc, slot, pad
  .balign 8
  .globl mp_v\id
mp_v\id:
  .option push
  .if \rvc
  .option rvc
  .else
  .option norvc
  .endif
  mv s0, a0
  li s1, WORDS
  .globl mp_start_\id
mp_start_\id:
  csrr s10, mcycle
  csrr s7, mhpmcounter3
1:
  lw a5, 0(s0)
  addi s0, s0, 4
  li a1, 32
  .balign 8
  .option push
  .option rvc
  .rept \pad
  c.nop
  .endr
  .option pop
2:
  andi a4, a5, 1
  .if \slot
  add a3, a3, a4
  .endif
  .globl mp_br_\id
mp_br_\id:
  beqz a4, 3f
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
3:
  srli a5, a5, 1
  addi a1, a1, -1
  bnez a1, 2b
  addi s1, s1, -1
  bnez s1, 1b
  .globl mp_stop_\id
mp_stop_\id:
  csrr s11, mcycle
  csrr s6, mhpmcounter3
  sub a0, s11, s10
  sub a1, s6, s7
  .option pop
  ret
.endm

/* RUNV id: copy id on the five pattern sets, results stored. */
.macro RUNV id
  .irp p, 0, 1, 2, 3, 4
  la a0, patterns + 4 * WORDS * \p
  call mp_v\id
  la t6, mp_result
  sw a0, 8 * (5 * \id + \p)(t6)
  sw a1, 8 * (5 * \id + \p) + 4(t6)
  .endr
.endm

/* XS32 reg: one xorshift32 step of reg (uses t6). */
.macro XS32 r
  slli t6, \r, 13
  xor \r, \r, t6
  srli t6, \r, 17
  xor \r, \r, t6
  slli t6, \r, 5
  xor \r, \r, t6
.endm

  .text
  .globl main
main:
  mv s9, ra
  li t0, 8
  csrw mhpmevent3, t0
  /* pattern sets: random, zero, one, sparse, dense */
  la s0, patterns
  li t0, 0x2545f491
  li t1, WORDS / 2
1:
  XS32 t0
  sw t0, 0(s0)
  not t2, t0
  sw t2, 4 * (WORDS / 2)(s0)
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 1b
  la s0, patterns + 4 * WORDS
  li t1, WORDS
  li t2, -1
2:
  sw zero, 0(s0)
  sw t2, 4 * WORDS(s0)
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 2b
  la s0, patterns + 3 * 4 * WORDS
  li t0, 0x6b43a9b5
  li t1, WORDS
  li a2, 0
  li a3, 0
3:
  XS32 t0
  mv t2, t0
  mv t3, t0
  XS32 t0
  and t2, t2, t0
  or t3, t3, t0
  XS32 t0
  and t2, t2, t0
  or t3, t3, t0
  sw t2, 0(s0)
  sw t3, 4 * WORDS(s0)
  cpop t2, t2
  cpop t3, t3
  add a2, a2, t2
  add a3, a3, t3
  addi s0, s0, 4
  addi t1, t1, -1
  bnez t1, 3b
  la t6, mp_result
  sw a2, 4 * 160(t6)
  sw a3, 4 * 161(t6)
  .irp v, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  RUNV \v
  .endr
  mv ra, s9
  li a0, 0
  ret

  /* 32-bit code: slot 0 at offsets 0..3, slot 1 at offsets 0..3 */
  MPV 0, 0, 0, 0
  MPV 1, 0, 0, 1
  MPV 2, 0, 0, 2
  MPV 3, 0, 0, 3
  MPV 4, 0, 1, 0
  MPV 5, 0, 1, 1
  MPV 6, 0, 1, 2
  MPV 7, 0, 1, 3
  /* compressed code: the same */
  MPV 8, 1, 0, 0
  MPV 9, 1, 0, 1
  MPV 10, 1, 0, 2
  MPV 11, 1, 0, 3
  MPV 12, 1, 1, 0
  MPV 13, 1, 1, 1
  MPV 14, 1, 1, 2
  MPV 15, 1, 1, 3

  .data
  .balign 8
patterns:
  .space 5 * 4 * WORDS

  .bss
  .balign 4
  .globl mp_result
mp_result:
  .space 4 * 162
