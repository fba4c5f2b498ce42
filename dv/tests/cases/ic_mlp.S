/* ic_mlp.S: several line fills outstanding across redirects (test ic_mlp, code in AXI memory).
 * mlp_a (cold) ends its line with an always-taken branch that is not in the BTB, so fetch first
 * falls through into the next line, mlp_fall, which the miss of mlp_a prefetched (the test gives
 * that read a long latency); the branch then redirects to mlp_t (cold: a demand miss while the
 * prefetch is outstanding, itself followed by a prefetch of its next line, also slow), whose
 * first instruction jumps to mlp_f (cold: a miss at the decode redirect). The wrong-path code
 * adds 100 to a0; the right path returns 5. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

  .text
  .globl main
main:
  // The scenario starts after a delay loop: its fills and prefetches must not overlap the last
  // start-up traffic, whose timing depends on the D-cache.
  DELAY(100)
  li a0, 0
  call mlp_a
  CHECK(1, a0, 5)
  DELAY(400)
  call mlp_a
  CHECK(2, a0, 5)
  PASS

  IC_TRAP_HANDLER

  .section .text.mlp, "ax"
  .option push
  .option norvc
  .balign 1024
  .globl mlp_a
mlp_a:
  addi a0, zero, 0
  .rept 6
  nop
  .endr
  beq zero, zero, mlp_t
  .globl mlp_fall
mlp_fall:
  .rept 8
  addi a0, a0, 100
  .endr
  .balign 1024
  .globl mlp_t
mlp_t:
  j mlp_f
  .rept 7
  addi a0, a0, 100
  .endr
  .globl mlp_t_next
mlp_t_next:
  .rept 8
  addi a0, a0, 100
  .endr
  .balign 1024
  .globl mlp_f
mlp_f:
  addi a0, a0, 5
  ret
  .balign 64
  .option pop

  IC_TRAP_DATA
