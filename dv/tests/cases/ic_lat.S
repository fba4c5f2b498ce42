/* ic_lat.S: miss latency to the first instruction (test ic_lat, memory at a fixed latency). The
 * call at lat_call enters lat_fn, alone in its 256-byte block, four times: 0 cold (BTB and
 * I-cache), 1 hit, 2 miss after a line invalidate (micinval) with the call predicted, 3 hit. The
 * test class measures, from the retirement trace, the cycles from the call's retirement to the
 * retirement of lat_fn's first instruction in each run, and the fill's address and first beat
 * on the instruction master. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

  .text
  .globl main
main:
  li s0, 0
  la s1, lat_fn
1:
  li t1, 2
  bne s0, t1, 2f
  csrw CSR_MICINVAL, s1
2:
  .globl lat_call
lat_call:
  jal ra, lat_fn
  addi s0, s0, 1
  li t1, 4
  bne s0, t1, 1b
  CHECK(1, a0, 4 * 71)
  PASS

  IC_TRAP_HANDLER

  .section .text.lat, "ax"
  .option push
  .option norvc
  .balign 256
  .globl lat_fn
lat_fn:
  addi a0, a0, 71
  ret
  .balign 256
  .option pop

  IC_TRAP_DATA
