/* trace_local.S: self-hosted trace through the core-local page LPAGE_TRACE (trace chapter,
 * "Registers"): the program configures the trace unit (stop-when-full, both privileges,
 * TRSYNC.PERIOD 8), clears it, reads TRINFO (result word 1), enables tracing, runs loops and
 * calls, reads TRWPTR (result word 2) and that many words with TRRDATAI while tracing, runs on,
 * clears EN, waits for TRSTATUS.BUSY = 0, reads TRWPTR (result word 3) and the words from the
 * first TRWPTR on. Every TRRDATAI value reaches the testbench through the retirement port (the
 * loads' rd_wdata, which the scoreboard checks against the core-local block's answer). */
#include "ib_tb_asm.h"

#define TR_BASE 0x20004000
#define TRCTRL 0x00
#define TRSTATUS 0x04
#define TRWPTR 0x08
#define TRRADDR 0x0c
#define TRRDATAI 0x14
#define TRSYNC 0x18
#define TRINFO 0x1c
#define CFG 0x1a /* PRIVU, PRIVM, MODE stop-when-full */

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s0, TR_BASE
  li t0, CFG
  sw t0, TRCTRL(s0)
  li t0, 8
  sw t0, TRSYNC(s0)
  li t0, (1 << 17) | CFG
  sw t0, TRCTRL(s0)
  lw t1, TRINFO(s0)
  RESULT(1, t1)
  li t0, CFG | 1
  sw t0, TRCTRL(s0)
  /* traced work */
  li s1, 24
1:
  andi t0, s1, 1
  beqz t0, 2f
  call work
2:
  addi s1, s1, -1
  bnez s1, 1b
  /* read while tracing */
  lw s2, TRWPTR(s0)
  sw zero, TRRADDR(s0)
  mv t2, s2
3:
  beqz t2, 4f
  lw t1, TRRDATAI(s0)
  addi t2, t2, -1
  j 3b
4:
  li s1, 6
5:
  call work
  addi s1, s1, -1
  bnez s1, 5b
  /* stop, drain, read the rest */
  li t0, CFG
  sw t0, TRCTRL(s0)
6:
  lw t1, TRSTATUS(s0)
  andi t1, t1, 0x10
  bnez t1, 6b
  lw s3, TRWPTR(s0)
  sub t2, s3, s2
7:
  blez t2, 8f
  lw t1, TRRDATAI(s0)
  addi t2, t2, -1
  j 7b
8:
  RESULT(2, s2)
  RESULT(3, s3)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

work:
  li t3, 3
9:
  addi t3, t3, -1
  bnez t3, 9b
  ret
