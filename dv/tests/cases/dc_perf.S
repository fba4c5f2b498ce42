/* dc_perf.S: D-cache latencies in cycles (mcycle), run by the dc_perf test with the data
 * master's memory model at a fixed read latency. Result words:
 *   0  64 dependent loads (pointer chase) hitting in the D-cache (warm line)
 *   1  the same 64 dependent loads in DTCM
 *   2  64 dependent loads each missing (lines of distinct sets, after a whole-cache flush)
 *   3  16 times: a load miss and its use (after a flush of that line)
 *   4  16 times: a load miss, 16 independent loads hitting another warm line, then the use
 *   5  16 times: the 16 hitting loads alone
 * Per load: hit = r0 / 64, miss = r2 / 64; hits under a miss: (r4 - r3) / 256 against r5 / 256. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define HIT_CHAIN (DC_BASE + 0x1000)  /* 64 words in 8 lines */
#define MISS_CHAIN (DC_BASE + 0x4000) /* 64 lines, 32 bytes apart */
#define MISS_LINES (DC_BASE + 0x6000) /* 32 lines for the hit-under-miss runs */
#define WARM (DC_BASE + 0x1800)       /* one warm line */

  .macro chase n
  .rept \n
  lw a0, 0(a0)
  .endr
  .endm

  .macro hits16
  .rept 4
  lw t0, 0(s2)
  lw t1, 4(s2)
  lw t2, 8(s2)
  lw t3, 12(s2)
  .endr
  .endm

  .text
  .globl main
main:
  /* chains: each word holds the address of the next */
  li a0, HIT_CHAIN
  li a1, 64
1:
  addi a2, a0, 4
  sw a2, 0(a0)
  mv a0, a2
  addi a1, a1, -1
  bnez a1, 1b
  la a0, dtcm_chain
  li a1, 64
1:
  addi a2, a0, 4
  sw a2, 0(a0)
  mv a0, a2
  addi a1, a1, -1
  bnez a1, 1b
  li a0, MISS_CHAIN
  li a1, 64
1:
  addi a2, a0, 32
  sw a2, 0(a0)
  mv a0, a2
  addi a1, a1, -1
  bnez a1, 1b
  /* 0: hits (one warm-up pass first) */
  li a0, HIT_CHAIN
  chase 64
  li a0, HIT_CHAIN
  csrr s0, mcycle
  chase 64
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(0, s1)
  /* 1: DTCM */
  la a0, dtcm_chain
  chase 64
  la a0, dtcm_chain
  csrr s0, mcycle
  chase 64
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(1, s1)
  /* 2: misses */
  WHOLE(4)
  li a0, MISS_CHAIN
  csrr s0, mcycle
  chase 64
  csrr s1, mcycle
  sub s1, s1, s0
  RESULT(2, s1)
  /* 3, 4, 5: hit under miss */
  li s2, WARM
  lw t0, 0(s2)
  li s3, MISS_LINES
  li s4, 16
  li s5, 0
1:
  cbo.flush (s3)
  lw t0, 0(s2)
  csrr s0, mcycle
  lw a0, 0(s3)
  add a1, a0, a0
  csrr s1, mcycle
  sub s1, s1, s0
  add s5, s5, s1
  addi s3, s3, 32
  addi s4, s4, -1
  bnez s4, 1b
  RESULT(3, s5)
  li s4, 16
  li s5, 0
1:
  cbo.flush (s3)
  lw t0, 0(s2)
  csrr s0, mcycle
  lw a0, 0(s3)
  hits16
  add a1, a0, a0
  csrr s1, mcycle
  sub s1, s1, s0
  add s5, s5, s1
  addi s3, s3, 32
  addi s4, s4, -1
  bnez s4, 1b
  RESULT(4, s5)
  li s4, 16
  li s5, 0
1:
  lw t0, 0(s2)
  csrr s0, mcycle
  hits16
  csrr s1, mcycle
  sub s1, s1, s0
  add s5, s5, s1
  addi s4, s4, -1
  bnez s4, 1b
  RESULT(5, s5)
  li a0, 0
  ret

  .data
  .balign 32
dtcm_chain:
  .space 260
