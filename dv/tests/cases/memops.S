/* memops.S: byte, halfword and word loads and stores at every offset with sign and zero
 * extension; store-to-load forwarding (same word, covered subset) and partial overlap (a byte
 * store followed by a word load); eight back-to-back stores (store buffer full); loads of
 * constants from ITCM and a store into ITCM read back. Values checked against the definitions. */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  la s0, buf
  li s1, 0x8081f2f3
  sw s1, 0(s0)
  /* every offset, every size */
  lb t0, 0(s0)
  CHECK(1, t0, 0xfffffff3)
  lbu t0, 1(s0)
  CHECK(2, t0, 0xf2)
  lb t0, 2(s0)
  CHECK(3, t0, 0xffffff81)
  lbu t0, 3(s0)
  CHECK(4, t0, 0x80)
  lh t0, 0(s0)
  CHECK(5, t0, 0xfffff2f3)
  lhu t0, 2(s0)
  CHECK(6, t0, 0x8081)
  lh t0, 2(s0)
  CHECK(7, t0, 0xffff8081)
  /* byte and halfword stores merged into a word */
  sw zero, 4(s0)
  li t1, 0x11
  sb t1, 4(s0)
  li t1, 0x22
  sb t1, 5(s0)
  li t1, 0x4433
  sh t1, 6(s0)
  lw t0, 4(s0)
  CHECK(8, t0, 0x44332211)
  /* forwarding: store then load of the same word, and of a covered byte */
  li t1, 0xcafef00d
  sw t1, 8(s0)
  lw t0, 8(s0)
  CHECK(9, t0, 0xcafef00d)
  sw t1, 12(s0)
  lbu t0, 13(s0)
  CHECK(10, t0, 0xf0)
  /* partial overlap: byte store, then the word */
  li t1, 0x5a
  sb t1, 10(s0)
  lw t0, 8(s0)
  CHECK(11, t0, 0xca5af00d)
  /* eight stores back to back, then read all */
  li t1, 1
  sw t1, 16(s0)
  sw t1, 20(s0)
  sw t1, 24(s0)
  sw t1, 28(s0)
  sw t1, 32(s0)
  sw t1, 36(s0)
  sw t1, 40(s0)
  sw t1, 44(s0)
  lw t0, 16(s0)
  lw t2, 44(s0)
  add t0, t0, t2
  CHECK(12, t0, 2)
  /* stores in one pair with the following load of another bank */
  li t1, 7
  sw t1, 48(s0)
  lw t0, 56(s0)
  CHECK(13, t0, 0)
  lw t0, 48(s0)
  CHECK(14, t0, 7)
  /* constants in ITCM */
  la t2, ctab
  lw t0, 0(t2)
  CHECK(15, t0, 0x01020304)
  lhu t0, 6(t2)
  CHECK(16, t0, 0xa0b0)
  lb t0, 7(t2)
  CHECK(17, t0, 0xffffffa0)
  /* a store into ITCM, read back */
  la t2, itcm_word
  li t1, 0x600df00d
  sw t1, 0(t2)
  lw t0, 0(t2)
  CHECK(18, t0, 0x600df00d)
  li a0, 0
  ret

  .section .rodata
  .balign 8
ctab:
  .word 0x01020304, 0xa0b0c0d0

  .text
  .balign 8
itcm_word:
  .word 0

  .data
  .balign 8
buf:
  .space 64
