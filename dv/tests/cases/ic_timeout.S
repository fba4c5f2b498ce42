/* ic_timeout.S: AXI read timeouts of the instruction master (test ic_timeout, which sets the
 * first-beat latency of the first fill of each function's line; the limit is the configuration's
 * reset value, Cfg.AxiTimeoutReset cycles). Leaf functions, each in its own 256-byte block:
 *   tmo_exact   first beat in the cycle the counter expires: a normal response, no trap
 *   tmo_expire  first beat one cycle later: the fill completes with an error at the expiry, the
 *               call faults at its first instruction; the retry fetches the line again
 *   tmo_late    first beat long after the expiry: fault; the retry runs while the expired read's
 *               ID is quarantined; the program then waits until the late response has come
 * The handler resumes a fetch fault at ra. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

  .text
  .globl main
main:
  li a0, 0
  call tmo_exact
  EXPECT_NO_TRAP(1)
  CHECK(2, a0, 61)
  li a0, 0
  call tmo_expire
  EXPECT_TRAP(3, tmo_expire)
  CHECK(4, a0, 0)
  call tmo_expire
  EXPECT_NO_TRAP(5)
  CHECK(6, a0, 62)
  li a0, 0
  call tmo_late
  EXPECT_TRAP(7, tmo_late)
  CHECK(8, a0, 0)
  call tmo_late
  EXPECT_NO_TRAP(9)
  CHECK(10, a0, 63)
  /* wait for the late response (about 3000 cycles after the expiry) */
  MARK(1)
  li s0, 3000
1:
  addi s0, s0, -1
  bnez s0, 1b
  MARK(2)
  PASS

  IC_TRAP_HANDLER

  .section .text.tmo, "ax"
  .option push
  .option norvc
  .balign 256
  .globl tmo_exact
tmo_exact:
  addi a0, zero, 61
  ret
  .balign 256
  .globl tmo_expire
tmo_expire:
  addi a0, zero, 62
  ret
  .balign 256
  .globl tmo_late
tmo_late:
  addi a0, zero, 63
  ret
  .balign 256
  .option pop

  IC_TRAP_DATA
