/* cl_haltgrp.S: the program side of the halt-group test (the bench's ib_cl_dbg_seq halts and
 * resumes the cores through the debug APB port). Core 0 writes HALTGRP = 3 and reads it back
 * (check 1); both cores store 1 to cl_dbg_ready and run coherent traffic for P turns (an
 * amoadd.w on a shared counter, a load of the other core's line, a store of a unique value to
 * its own; the bench halts both cores meanwhile and resumes them one after the other). After a
 * barrier core 0 writes HALTGRP = 0 (check 1 again), and after another both store 2 and run P
 * more turns, in which core 1 reads HALTSTS each turn: bit 0 (core 0 halted, as the bench halts
 * it alone now) must be seen set at least once (check 2), bit 1 (itself) never (the bench
 * checks every HALTSTS read too). At the end the shared counter must be 4P (check 3).
 * Results: word 0 core 1's HALTSTS reads with bit 0 set. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define P 150
#define CL_PAGE 0x2000F000
#define HALTGRP 0x040
#define HALTSTS 0x044

  .text
  .globl main
main:
  CL_INIT
  li s0, CL_PAGE
  la s4, shared_cnt
  la s5, line0
  la s6, line1
  beqz s11, 1f
  la s5, line1
  la s6, line0
1:
  bnez s11, 2f
  li t0, 3
  sw t0, HALTGRP(s0)
  lw t1, HALTGRP(s0)
  andi t1, t1, 3
  CHECK(1, t1, 3)
2:
  li s7, 1
  CL_BARRIER(s7)
  la s1, cl_dbg_ready
  li t0, 1
  sw t0, 0(s1)
  li s2, 0
  call turns
  li s7, 2
  CL_BARRIER(s7)
  bnez s11, 3f
  sw zero, HALTGRP(s0)
  lw t1, HALTGRP(s0)
  andi t1, t1, 3
  CHECK(1, t1, 0)
3:
  li s7, 3
  CL_BARRIER(s7)
  li t0, 2
  sw t0, 0(s1)
  call turns
  li s7, 4
  CL_BARRIER(s7)
  RESULT(0, s2)
  bnez s11, 4f
  j 5f
4:
  bnez s2, 5f
  FAIL(2)
5:
  lw t0, 0(s4)
  li t1, 4 * P
  beq t0, t1, 6f
  FAIL(3)
6:
  PASS

/* turns: P turns of traffic; core 1 counts in s2 the HALTSTS reads with bit 0 set (uses t0, t1,
 * s3, gp). */
turns:
  li s3, P
1:
  cl_traffic_step
  beqz s11, 2f
  lw t0, HALTSTS(s0)
  andi t0, t0, 1
  add s2, s2, t0
2:
  CL_DELAY(3)
  addi s3, s3, -1
  bnez s3, 1b
  ret

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(shared_cnt)
  CL_LINE(line0)
  CL_LINE(line1)

  .bss
  .balign 4
  .globl cl_dbg_ready
cl_dbg_ready:
  .space 4
