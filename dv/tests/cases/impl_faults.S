/* impl_faults.S: access faults that this architecture defines beyond the base ISA (so the
 * program is not compared with Spike, which allows these accesses): AMO, LR and SC outside the
 * DTCM (ITCM, unmapped), and the trap it takes in either slot. Each is checked for mcause and
 * mtval; the handler skips the instruction. */
#include "ib_tb_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t0, mcause
  csrr t1, mtval
  la t2, trap_rec
  lw t3, 0(t2)
  addi t3, t3, 1
  sw t3, 0(t2)
  sw t0, 4(t2)
  sw t1, 8(t2)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

#define EXPECTR(n, cause, treg) \
  la t5, trap_rec;              \
  lw t4, 0(t5);                 \
  CHECK(n, t4, 1);              \
  sw zero, 0(t5);               \
  lw t4, 4(t5);                 \
  CHECK(n, t4, cause);          \
  lw t4, 8(t5);                 \
  li a0, n;                     \
  bne t4, treg, tb_exit

  .globl main
main:
  la s3, main
  li s4, 0x30000000
  la s5, word
  amoswap.w a2, a1, (s3)
  EXPECTR(1, 7, s3)
  amoadd.w a2, a1, (s4)
  EXPECTR(2, 7, s4)
  lr.w a2, (s3)
  EXPECTR(3, 5, s3)
  sc.w a2, a1, (s3)
  EXPECTR(4, 7, s3)
  /* the same in DTCM works */
  li a1, 5
  amoadd.w a2, a1, (s5)
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(5, t4, 0)
  lw t4, 0(s5)
  CHECK(6, t4, 12)
  CHECK(7, a2, 7)
  li a0, 0
  ret

  .data
  .balign 8
word:
  .word 7
trap_rec:
  .word 0, 0, 0
