/* ic_err.S: bus errors on instruction fetch from AXI memory (test ic_err, which places per-beat
 * error windows, with random data on the error beats, on the marked lines). Each function is a
 * leaf in its own 64-byte block, entered at its first byte (the critical beat of the fill):
 *   err_crit       SLVERR on its first 8 bytes: fetch fault at its first instruction
 *   err_crit_dec   DECERR on its first 8 bytes: the same
 *   err_late       SLVERR on bytes 16..23 (a later beat): the instructions at 0..15 retire,
 *                  err_late_bad faults
 *   err_late_unused DECERR on bytes 24..31: it returns at byte 4, the error beat is never used
 *   pf_fn          its next line (pf_next) answers DECERR: the prefetch or the sequential
 *                  fetch of that line never traps
 *   wp_fn          an always-taken branch (first run: not in the BTB) at byte 28 skips the
 *                  next line, which answers SLVERR: a wrong-path fetch never traps (the line
 *                  is prefetched after the miss of wp_fn, and the sequential wrong-path fetch
 *                  takes the error from that fill buffer)
 * The handler resumes a fetch fault at ra. Then the program asks the test to remove the error
 * windows (REQ(1)) and calls every function again: no line with an error beat was allocated, so
 * they all run their real code. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

  .text
  .globl main
main:
  // The scenario starts after a delay loop: its fills and prefetches must not overlap the last
  // start-up traffic, whose timing depends on the D-cache.
  DELAY(100)
  EXPECT_NO_TRAP(1)
  li a0, 0
  call err_crit
  EXPECT_TRAP(2, err_crit)
  CHECK(3, a0, 0)
  call err_crit_dec
  EXPECT_TRAP(4, err_crit_dec)
  CHECK(5, a0, 0)
  li a0, 0
  call err_late
  EXPECT_TRAP(6, err_late_bad)
  CHECK(7, a0, 24)
  call err_late_unused
  EXPECT_NO_TRAP(8)
  CHECK(9, a0, 31)
  DELAY(100)  /* no fill outstanding: the misses below find free buffers for their prefetch */
  call pf_fn
  EXPECT_NO_TRAP(10)
  CHECK(11, a0, 41)
  DELAY(100)
  call wp_fn
  EXPECT_NO_TRAP(12)
  CHECK(13, a0, 52)
  /* error windows removed: every line is fetched again with its real code */
  REQ(1)
  call err_crit
  CHECK(20, a0, 11)
  call err_crit_dec
  CHECK(21, a0, 12)
  call err_late
  CHECK(22, a0, 124)
  call err_late_unused
  CHECK(23, a0, 31)
  call pf_next
  CHECK(24, a0, 42)
  call wp_fn
  CHECK(25, a0, 52)
  EXPECT_NO_TRAP(26)
  PASS

  IC_TRAP_HANDLER

  .section .text.err, "ax"
  .option push
  .option norvc
  .balign 64
  .globl err_crit
err_crit:
  addi a0, zero, 11
  ret
  .balign 64
  .globl err_crit_dec
err_crit_dec:
  addi a0, zero, 12
  ret
  .balign 64
  .globl err_late
err_late:
  addi a0, zero, 21
  addi a0, a0, 1
  addi a0, a0, 1
  addi a0, a0, 1
  .globl err_late_bad
err_late_bad:
  addi a0, a0, 100
  ret
  .balign 64
  .globl err_late_unused
err_late_unused:
  addi a0, zero, 31
  ret
  .rept 6
  nop
  .endr
  .balign 64
  .globl pf_fn
pf_fn:
  addi a0, zero, 41
  ret
  .balign 32
  .globl pf_next
pf_next:
  addi a0, zero, 42
  ret
  .balign 64
  .globl wp_fn
wp_fn:
  addi a0, zero, 51
  .rept 6
  nop
  .endr
  beq zero, zero, wp_tgt
  .globl wp_line
wp_line:
  .rept 8
  addi a0, a0, 100
  .endr
wp_tgt:
  addi a0, a0, 1
  ret
  .balign 64
  .option pop

  IC_TRAP_DATA
