/* ic_stale.S: maintenance while a fill of the rewritten line is in flight (test ic_stale, code in
 * AXI memory). Calling st_a (a miss) makes the I-cache prefetch the next line, st_b; the test
 * gives that read a long latency and the memory model takes its data at the address handshake,
 * so the prefetch carries the old code. The program asks the test to rewrite st_b (REQ(2)) and
 * executes FENCE.I while the prefetch is still outstanding: the fill buffer is stale, so st_b
 * must run the new code, also after the stale fill has completed (it must not be allocated).
 * The same with st_c / st_d and a line invalidate (micinval) of st_d. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

  .text
  .globl main
main:
  DELAY(100)  /* no fill outstanding: the miss of st_a finds the buffers for its prefetch */
  call st_a
  CHECK(1, a0, 1)
  REQ(2)
  fence.i
  call st_b
  CHECK(2, a0, 2)
  DELAY(1000)
  call st_b
  CHECK(3, a0, 2)
  DELAY(100)
  call st_c
  CHECK(4, a0, 3)
  REQ(4)
  la t0, st_d
  csrw CSR_MICINVAL, t0
  call st_d
  CHECK(5, a0, 4)
  DELAY(1000)
  call st_d
  CHECK(6, a0, 4)
  PASS

  IC_TRAP_HANDLER

  .section .text.stale, "ax"
  .option push
  .option norvc
  .balign 1024
  .globl st_a
st_a:
  addi a0, zero, 1
  ret
  .balign 32
  .globl st_b
st_b:
  addi a0, zero, 123
  ret
  .balign 1024
  .globl st_c
st_c:
  addi a0, zero, 3
  ret
  .balign 32
  .globl st_d
st_d:
  addi a0, zero, 125
  ret
  .balign 64
  .option pop

  IC_TRAP_DATA
