/* scrub.S: run by the scrub test. Sets both TCM scrubbers to one word read per cycle and enables
 * them (TCM configuration page), then runs a load/store loop on a small DTCM buffer (core DTCM
 * traffic while the test streams DMA into the DTCM) whose body spans several fetch blocks, so
 * that both ITCM banks have idle cycles for the ITCM scrubber. The test plants the errors and
 * checks what the scrubbers find and fix. */
#include "ib_tb_asm.h"

#define TCM_PAGE 0x20003000
#define SCRUB_ITCM_CTRL 0x10
#define SCRUB_ITCM_INTERVAL 0x14
#define SCRUB_DTCM_CTRL 0x30
#define SCRUB_DTCM_INTERVAL 0x34
#ifdef IB_TB_SMALL_TCM
#define ITER 3000
#else
#define ITER 40000
#endif

  .text
  .globl main
main:
  li t0, TCM_PAGE
  li t1, 1
  sw t1, SCRUB_ITCM_INTERVAL(t0)
  sw t1, SCRUB_DTCM_INTERVAL(t0)
  sw t1, SCRUB_ITCM_CTRL(t0)
  sw t1, SCRUB_DTCM_CTRL(t0)
  la s0, buf
  li s1, ITER
  li a1, 0
  .balign 8
1:
  lw a2, 0(s0)
  addi a1, a1, 3
  sw a1, 4(s0)
  lw a3, 8(s0)
  add a2, a2, a3
  sw a2, 12(s0)
  xor a3, a3, a1
  sw a3, 8(s0)
  lw a4, 4(s0)
  add a1, a1, a4
  addi s1, s1, -1
  bnez s1, 1b
  RESULT(0, a1)
  li a0, 0
  ret

  .data
  .balign 8
buf:
  .word 1, 2, 3, 4
