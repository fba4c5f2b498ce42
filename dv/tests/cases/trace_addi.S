/* trace_addi.S: trace throughput of straight-line code (test class trace_tput): a loop of 20
 * ADDI (the last the loop count's decrement) and a BNEZ, run 200 times from the ITCM. Result
 * word 0: the sum of the first ADDI's register. */
#include "ib_tb_asm.h"

#define ITER 200

  .text
  .globl main
main:
  mv s9, ra
  li s1, ITER
  li t0, 0
  .balign 8
1:
  addi t0, t0, 1
  .rept 9
  addi t1, t1, 1
  addi t2, t2, 1
  .endr
  addi s1, s1, -1
  bnez s1, 1b
  RESULT(0, t0)
  CHECK(1, t0, ITER)
  mv ra, s9
  li a0, 0
  ret
