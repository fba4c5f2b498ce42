/* scrub_starve.S: run by the scrub_starve test. Sets the scrubbers' starvation limit
 * (TCM_SCRUB_STARVE) to 8, both scrubbers to one word read per cycle and enables them (TCM
 * configuration page), then waits in a loop in ITCM while the test streams FIXED DMA bursts
 * that take one DTCM bank (writes) and one ITCM bank (reads) in every cycle. The test measures
 * how long each scrub read waits for its bank. */
#include "ib_tb_asm.h"

#define TCM_PAGE 0x20003000
#define TCM_SCRUB_STARVE 0x04
#define SCRUB_ITCM_CTRL 0x10
#define SCRUB_ITCM_INTERVAL 0x14
#define SCRUB_DTCM_CTRL 0x30
#define SCRUB_DTCM_INTERVAL 0x34
#define ITER 12000

  .text
  .globl main
main:
  li t0, TCM_PAGE
  li t1, 8
  sw t1, TCM_SCRUB_STARVE(t0)
  li t1, 1
  sw t1, SCRUB_ITCM_INTERVAL(t0)
  sw t1, SCRUB_DTCM_INTERVAL(t0)
  sw t1, SCRUB_ITCM_CTRL(t0)
  sw t1, SCRUB_DTCM_CTRL(t0)
  li s1, ITER
1:
  addi s1, s1, -1
  bnez s1, 1b
  /* scrubbers off before the end */
  sw zero, SCRUB_ITCM_CTRL(t0)
  sw zero, SCRUB_DTCM_CTRL(t0)
  RESULT(0, s1)
  li a0, 0
  ret
