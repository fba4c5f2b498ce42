/* fetch_dbl.S: fetch restarts on every halfword of a 64-bit fetch block, for the double-width
 * fetch of a restart (fetch chapter). An indirect jump goes to a rotating table of eight
 * targets, two at each halfword offset of their blocks, so the BTB predicts the previous target
 * and every jump is an EX redirect. Each target starts with 32-bit instructions that span into
 * the next block and the block after it, so the instructions after the target come from the
 * second block of the double response. Around each jump a store and a load go to two words of
 * the ITCM in alternating banks (drain and core data port requests beside the restart fetch:
 * the second block is then refused or the fetch waits). Targets 4 to 7 lie in the last block
 * of a 32-byte line (their next block is in the next line, another I-cache set). The
 * reference model checks every retired instruction; the sums below check that every target
 * ran once per pass. */
#include "ib_tb_asm.h"

#define PASSES 64

/* Exact placement: no linker relaxation (alignment is padded by the assembler). */
  .option norelax
  .text
  .globl main
main:
  mv s11, ra
  li s1, PASSES
  li s3, 0
  li a1, 0
  li a3, 0
  la s2, tgt_table
  la s4, itcm_words
1:
  andi t0, s3, 7
  slli t0, t0, 2
  add t0, s2, t0
  lw t1, 0(t0)
  andi t3, s3, 1
  slli t3, t3, 3
  add t2, s4, t3
  xori t3, t3, 8
  add t5, s4, t3
  sw s3, 0(t2)
  lw t4, 0(t5)
  jalr x0, 0(t1)
back:
  addi s3, s3, 1
  addi s1, s1, -1
  bnez s1, 1b
  /* each of the eight targets adds its number (1 to 8) to a1 eight times */
  CHECK(1, a3, PASSES)
  CHECK(2, a1, 288)
  mv ra, s11
  li a0, 0
  ret

/* Target k at halfword (k mod 4) of its block; 32-bit instructions span the next blocks. */
#define TARGET(lbl, n)  \
lbl:                    \
  addi a1, a1, n;       \
  xori a2, a1, 0x55;    \
  addi a3, a3, 1;       \
  add a4, a2, a3;       \
  j back

  .option push
  .option norvc
  .balign 32
  TARGET(tgt0, 1)
  .balign 8
  .option rvc
  c.nop
  .option norvc
  TARGET(tgt1, 2)
  .balign 8
  .option rvc
  c.nop
  c.nop
  .option norvc
  TARGET(tgt2, 3)
  .balign 8
  .option rvc
  c.nop
  c.nop
  c.nop
  .option norvc
  TARGET(tgt3, 4)
  /* the same offsets in the last block of a 32-byte line */
  .balign 32
  .space 24
  TARGET(tgt4, 5)
  .balign 32
  .space 24
  .option rvc
  c.nop
  .option norvc
  TARGET(tgt5, 6)
  .balign 32
  .space 24
  .option rvc
  c.nop
  c.nop
  .option norvc
  TARGET(tgt6, 7)
  .balign 32
  .space 24
  .option rvc
  c.nop
  c.nop
  c.nop
  .option norvc
  TARGET(tgt7, 8)
  /* two ITCM words in the two banks (stored and loaded around the jumps) */
  .balign 16
itcm_words:
  .word 0, 0, 0, 0
  .option pop

  .section .rodata
  .balign 4
tgt_table:
  .word tgt0, tgt1, tgt2, tgt3, tgt4, tgt5, tgt6, tgt7
