/* ecc.S: TCM SECDED recovery on every core path, run by the ecc test, which plants single- and
 * double-bit errors in the words named e_* and f_* (and wp_bad) by backdoor before the start:
 *   e_ld1, e_amo1, e_sb1, f_fn1: single-bit errors: the load, AMO, byte store (store-buffer
 *     read-modify-write) and fetch get corrected data;
 *   e_ld2, e_lr2, e_amo2, f_fn2: double-bit errors: load and LR take a load access fault, the
 *     AMO a store/AMO access fault, the call of f_fn2 an instruction access fault (mtval =
 *     the address in each case);
 *   e_pair_hi: double-bit error in the other half of the 64-bit word that a load reads: no trap;
 *   e_sb2: double-bit error under a byte store: the merge is dropped (word left unchanged);
 *   wp_bad: double-bit error in code fetched only on the wrong path after a jump: no trap.
 * The reference model checks every retired instruction (the test lists the double-error words
 * as injected faults); the checks below follow the TCM and CSR chapters. */
#include "ib_tb_asm.h"

/* Exactly one trap since the last check, with the given cause and mtval = treg. */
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

#define EXPECT_NONE(n) \
  la t5, trap_rec;     \
  lw t4, 0(t5);        \
  CHECK(n, t4, 0)

  .text
  .globl trap_vector
  .balign 4
/* Records the trap; resumes after the instruction, or at ra for a fetch fault. */
trap_vector:
  csrw mscratch, t0
  la t0, trap_rec
  sw t1, 16(t0)
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t1, mcause
  sw t1, 4(t0)
  csrr t1, mtval
  sw t1, 8(t0)
  csrr t1, mcause
  li t0, 1
  beq t1, t0, fetch_fault
  csrr t1, mepc
  lhu t0, 0(t1)
  andi t0, t0, 3
  addi t1, t1, 2
  li t6, 3
  bne t0, t6, 2f
  addi t1, t1, 2
2:
  csrw mepc, t1
  j 3f
fetch_fault:
  csrw mepc, ra
3:
  la t0, trap_rec
  lw t1, 16(t0)
  csrr t0, mscratch
  mret

  .globl main
main:
  mv s11, ra
  /* Loads */
  la s0, e_ld1
  lw a1, 0(s0)
  CHECK(1, a1, 0x11111111)
  la s0, e_ld2
  lw a1, 0(s0)
  EXPECTR(2, 5, s0)
  la s0, e_pair
  lw a1, 0(s0)
  CHECK(3, a1, 0x44444444)
  EXPECT_NONE(4)
  la s0, e_lr2
  lr.w a1, (s0)
  EXPECTR(5, 5, s0)
  /* AMOs */
  la s0, e_amo1
  li a2, 1
  amoadd.w a1, a2, (s0)
  CHECK(6, a1, 0x33333333)
  lw a1, 0(s0)
  CHECK(7, a1, 0x33333334)
  la s0, e_amo2
  amoadd.w a1, a2, (s0)
  EXPECTR(8, 7, s0)
  /* Byte stores: read-modify-write in the drain */
  la s0, e_sb1
  li a2, 0x5a
  sb a2, 1(s0)
  fence
  lw a1, 0(s0)
  CHECK(9, a1, 0x55555a55)
  la s0, e_sb2
  sb a2, 1(s0)
  fence
  EXPECT_NONE(10)
  /* Fetches */
  call f_fn1
  CHECK(11, a3, 0x77)
  li a3, 0
  call f_fn2
  la t3, f_fn2
  EXPECTR(12, 1, t3)
  CHECK(13, a3, 0)
  /* Wrong path: wp_bad is fetched after the jump (the first execution of a jump misses the
   * branch target buffer) and never executed */
  .option push
  .option norvc
  .balign 8
  addi a3, a3, 1
  j wp_skip
wp_bad:
  addi a3, a3, 16
  addi a3, a3, 16
  addi a3, a3, 16
  addi a3, a3, 16
wp_skip:
  .option pop
  CHECK(14, a3, 1)
  EXPECT_NONE(15)

  mv ra, s11
  li a0, 0
  ret

  .option push
  .option norvc
  .balign 8
f_fn1:
  li a3, 0x77
  ret
  .balign 8
f_fn2:
  li a3, 0x88
  ret
  .option pop

  .data
  .balign 8
trap_rec:
  .word 0, 0, 0, 0, 0, 0
  .balign 8
e_ld1:
  .word 0x11111111, 0
e_ld2:
  .word 0x22222222, 0
e_pair:
  .word 0x44444444
e_pair_hi:
  .word 0x44440000
e_lr2:
  .word 0x66666666, 0
e_amo1:
  .word 0x33333333, 0
e_amo2:
  .word 0x33330000, 0
e_sb1:
  .word 0x55555555, 0
e_sb2:
  .word 0x55550000, 0
