/* trace_call.S: trace throughput with calls (test class trace_tput): a loop of six ADDI and a
 * JAL to a function that returns with RET, run 200 times from the ITCM. Result word 0: the
 * function's call count. */
#include "ib_tb_asm.h"

#define ITER 200

  .text
  .globl main
main:
  mv s9, ra
  li s1, ITER
  li a0, 0
  .balign 8
1:
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi s1, s1, -1
  jal ra, fn
  bnez s1, 1b
  RESULT(0, a0)
  CHECK(1, a0, ITER)
  mv ra, s9
  li a0, 0
  ret

fn:
  addi a0, a0, 1
  ret
