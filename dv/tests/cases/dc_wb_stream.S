/* dc_wb_stream.S: miss streams through the write-back buffer in cycles (mcycle), run by the
 * dc_wb_stream test with the data master's memory model at a fixed latency. N = the lines of
 * the D-cache (DC_WAY * DC_WAYS / 32); regions A, B, C of N lines each (one store or load per
 * line, word 0), every line of a region in its own set and way slot. Result words:
 *   0  N stores to B, each a miss whose victim (a line of A, loaded first) is clean
 *   1  N stores to C, each a miss whose victim (a line of B) is dirty: one write-back each
 *   2  N loads from A, each a miss whose victim (a line of C) is dirty
 *   3  N loads from B, each a miss whose victim (a line of A) is clean
 * Each stream ends with FENCE (the store buffer drained) before its second mcycle read; a
 * whole-cache flush ends the program. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define N ((DC_WAY * DC_WAYS) / 32)
#define REG_A (DC_BASE + 0x00000)
#define REG_B (DC_BASE + 1 * DC_WAY * DC_WAYS)
#define REG_C (DC_BASE + 2 * DC_WAY * DC_WAYS)

  .macro stores base
  li a0, \base
  li a1, N
1:
  sw a1, 0(a0)
  addi a0, a0, 32
  addi a1, a1, -1
  bnez a1, 1b
  .endm

  .macro loads base
  li a0, \base
  li a1, N
1:
  lw t0, 0(a0)
  addi a0, a0, 32
  addi a1, a1, -1
  bnez a1, 1b
  .endm

  .text
  .globl main
main:
  /* the synchronization words stay linked (the test's frame reads their symbols) */
  la t0, dc_sync
  loads REG_A
  fence
  csrr s0, mcycle
  stores REG_B
  fence
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(0, s1)
  csrr s0, mcycle
  stores REG_C
  fence
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(1, s1)
  csrr s0, mcycle
  loads REG_A
  fence
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(2, s1)
  csrr s0, mcycle
  loads REG_B
  fence
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(3, s1)
  WHOLE(4)
  li a0, 0
  ret

  DC_SYNC_DATA
