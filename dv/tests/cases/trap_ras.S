/* trap_ras.S: return-stack and global-history restore at a commit redirect. In a loop, main
 * calls f1, f1 calls f2, f2 calls f3 (ftl; in channel, with a two-entry return stack, f2 is the
 * last level), and the last level takes an ECALL before its return. The fetch past the ECALL
 * predicts the returns on the wrong path (popping the return stack) and runs on through
 * straight-line code in main, which pushes nothing, before the trap redirects to the handler.
 * The commit redirect restores the return-stack pointer and history of the trapping instruction,
 * so after the handler's MRET the returns are predicted from intact entries. Without the restore
 * the pointer is off and the returns mispredict in every iteration (ftl: 109 mispredicts in 32
 * iterations without the restore, 13 with it). Checks: the call count, and fewer than one
 * mispredict per iteration over the measured iterations (mhpmcounter3 counting the mispredict
 * event, which also counts wrong-path branches resolved before a trap flushes them). */
#include "ib_tb_asm.h"

#define WARM 8
#define ITER 32
#define MAX_MISS ITER

/* 32 uncompressed ALU instructions: 16 fetch blocks, longer than the trap's way to WB. */
#define STRAIGHT    \
  .option push;     \
  .option norvc;    \
  .rept 32;         \
  addi t2, t2, 1;   \
  .endr;            \
  .option pop

  .text
  .globl main
main:
  mv s9, ra
  li t0, 8 /* mhpmevent3: event bit 7, mispredict */
  csrw mhpmevent3, t0
  li s0, 0 /* ECALLs taken */
  li s1, WARM
1:
  call f1
  STRAIGHT
  addi s1, s1, -1
  bnez s1, 1b
  csrr s2, mhpmcounter3
  li s1, ITER
2:
  call f1
  STRAIGHT
  addi s1, s1, -1
  bnez s1, 2b
  csrr s3, mhpmcounter3
  sub s3, s3, s2
  RESULT(0, s3)
  CHECK(1, s0, WARM + ITER)
  li t0, MAX_MISS
  bgeu s3, t0, 3f
  mv ra, s9
  li a0, 0
  ret
3:
  FAIL(2)

/* Each level saves its return address in its own register (no stack traffic). */
  .balign 8
f1:
  mv s4, ra
  call f2
  mv ra, s4
  ret

#ifndef IB_TB_SMALL_TCM
  .balign 8
f2:
  mv s5, ra
  call f3
  mv ra, s5
  ret
#define LEAF f3
#else
#define LEAF f2
#endif

/* The ECALL and the return sit in one fetch block, so the return is looked up right behind it. */
  .balign 8
LEAF:
  addi s0, s0, 1
  ecall
  ret

/* ECALL handler: skip the ECALL, return. Any other trap ends the program. */
  .balign 4
  .globl trap_vector
trap_vector:
  csrr t0, mcause
  li t1, 11 /* environment call from M-mode */
  bne t0, t1, 4f
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
4:
  csrr a0, mcause
  addi a0, a0, 0x100
  j tb_exit
