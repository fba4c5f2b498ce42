/* pipe_lat.S: pipeline latency microbenchmarks, each a straight-line block between two mcycle
 * reads, with its result checked. Result words (cycles, instructions):
 *   0,1  64 dependent ADDs (ALU to ALU forwarding, no bubble expected)
 *   2,3  64 independent ADDs over 8 registers (dual issue)
 *   4,5  32 dependent loads (pointer chase in DTCM: load-use, 1 bubble)
 *   6,7  32 dependent MULs (multiply-use, 1 bubble)
 *   8,9  16 dependent DIVs with small operands (early out)
 *   10,11 16 dependent DIVs with large quotients
 *   12,13 16 dependent DIVs by zero
 *   14   the empty block (two mcycle reads), subtracted by the test
 *   15,16 32 intra-pair RAW pairs (ADD a0 then ADD a1 from a0)
 *   17,18 32 load + independent ADD pairs */
#include "ib_tb_asm.h"


#define BLOCK_START csrr s10, mcycle
#define BLOCK_END(i, n) \
  csrr s11, mcycle;     \
  sub s11, s11, s10;    \
  RESULT(i, s11);       \
  li s11, n;            \
  RESULT(i + 1, s11)

  .text
  .globl main
main:
  /* warm up: touch the pointer-chase word */
  la a3, chase
  sw a3, 0(a3)
  lw a4, 0(a3)
  /* empty block */
  .balign 8
  csrr s10, mcycle
  csrr s11, mcycle
  sub s11, s11, s10
  RESULT(14, s11)

  li a0, 0
  .balign 8
  BLOCK_START
  .rept 64
  addi a0, a0, 1
  .endr
  BLOCK_END(0, 64)
  CHECK(1, a0, 64)

  li t0, 0
  li t1, 0
  li t2, 0
  li t3, 0
  li t4, 0
  li t5, 0
  li a1, 0
  li a2, 0
  .balign 8
  BLOCK_START
  .rept 16
  addi t0, t0, 1; addi t1, t1, 1; addi t2, t2, 1; addi t3, t3, 1
  .endr
  .rept 16
  addi t4, t4, 1; addi t5, t5, 1; addi a1, a1, 1; addi a2, a2, 1
  .endr
  BLOCK_END(2, 128)
  add t0, t0, t5
  CHECK(2, t0, 32)

  mv a4, a3
  .balign 8
  BLOCK_START
  .rept 32
  lw a4, 0(a4)
  .endr
  BLOCK_END(4, 32)
  bne a4, a3, fail

  li a0, 3
  li a1, 1
  .balign 8
  BLOCK_START
  .rept 32
  mul a0, a0, a1
  .endr
  BLOCK_END(6, 32)
  CHECK(3, a0, 3)

  li a0, 100
  li a1, 1
  .balign 8
  BLOCK_START
  .rept 16
  div a0, a0, a1
  .endr
  BLOCK_END(8, 16)
  CHECK(4, a0, 100)

  li a0, 0x7fffffff
  li a1, 1
  .balign 8
  BLOCK_START
  .rept 16
  divu a0, a0, a1
  .endr
  BLOCK_END(10, 16)
  CHECK(5, a0, 0x7fffffff)

  li a0, 5
  li a1, 0
  .balign 8
  BLOCK_START
  .rept 16
  divu a0, a0, a1
  .endr
  BLOCK_END(12, 16)
  CHECK(6, a0, 0xffffffff)

  li a0, 0
  li a1, 0
  .balign 8
  BLOCK_START
  .rept 32
  addi a0, a1, 1; addi a1, a0, 1
  .endr
  BLOCK_END(15, 64)
  CHECK(7, a1, 64)

  li a2, 0
  .balign 8
  BLOCK_START
  .rept 32
  lw a4, 0(a3); addi a2, a2, 1
  .endr
  BLOCK_END(17, 64)
  CHECK(8, a2, 32)
  li a0, 0
  ret
fail:
  FAIL(99)

  .data
  .balign 8
chase:
  .word 0
