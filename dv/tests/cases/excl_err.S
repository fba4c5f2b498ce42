/* excl_err.S: the retry limit and the errors of the exclusive accesses on non-cacheable AXI
 * memory (D-cache disabled), run by the axi_excl_err test, which sets the data master's memory
 * model at each SYNC. W(k) = DC_BASE + 0x1000 + 0x40 k; EXCL_RETRY = 0x20005004, EXCL_FAILS =
 * 0x20005008.
 *   SYNC 1  (every exclusive write fails) LIMIT = 3: amoadd.w to W0 takes a store/AMO access
 *           fault after four attempts (EXCL_FAILS + 4), W0 unchanged; lr.w/sc.w of W1: the SC
 *           fails (rd = 1, EXCL_FAILS + 1, no trap)
 *   SYNC 2  LIMIT = 0: amoadd.w to W0 faults after one attempt (EXCL_FAILS + 1)
 *   SYNC 3  (exclusive writes succeed; error rules and a window without a monitor installed)
 *           LIMIT = 15: lr.w of W2 (SLVERR on R): load access fault; lr.w, sc.w of W3 (DECERR
 *           on B): store/AMO access fault; amoadd.w to W4 (DECERR on R) and to W5 (SLVERR on B):
 *           store/AMO access faults; W6 in the window without a monitor: lr.w load access fault,
 *           amoadd.w store/AMO access fault; then amoadd.w to W7 succeeds (old word returned).
 * Each fault is checked for mcause and mtval (the handler skips the instruction; it uses t0 to
 * t3, so each AMO sets its operand t1 again). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EXCL_RETRY 0x20005004
#define EXCL_FAILS 0x20005008
#define W(k) (DC_BASE + 0x1000 + 0x40 * (k))

  .option norvc

DC_TRAP_LOG

  .text
  .globl main
main:
  li s11, 0
  li t0, 1
  csrw 0x7c0, t0
  li s1, EXCL_RETRY
  li s2, EXCL_FAILS
  li t0, 3
  sw t0, 0(s1)
  SYNC(1)
  lw s3, 0(s2)
  li a1, W(0)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_TRAP(1, 7, a1)
  lw t0, 0(s2)
  sub t0, t0, s3
  CHECK(2, t0, 4)
  lw t0, 0(a1)
  CHECK(3, t0, 0x50001000)
  li a1, W(1)
  lr.w t0, (a1)
  addi t0, t0, 1
  sc.w t1, t0, (a1)
  EXPECT_NO_TRAP(4)
  CHECK(5, t1, 1)
  lw t0, 0(s2)
  sub t0, t0, s3
  CHECK(6, t0, 5)
  sw zero, 0(s1)
  SYNC(2)
  lw s3, 0(s2)
  li a1, W(0)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_TRAP(7, 7, a1)
  lw t0, 0(s2)
  sub t0, t0, s3
  CHECK(8, t0, 1)
  li t0, 15
  sw t0, 0(s1)
  SYNC(3)
  li a1, W(2)
  lr.w t0, (a1)
  EXPECT_TRAP(9, 5, a1)
  li a1, W(3)
  lr.w t0, (a1)
  EXPECT_NO_TRAP(10)
  sc.w t1, t0, (a1)
  EXPECT_TRAP(11, 7, a1)
  li a1, W(4)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_TRAP(12, 7, a1)
  li a1, W(5)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_TRAP(13, 7, a1)
  li a1, W(6)
  lr.w t0, (a1)
  EXPECT_TRAP(14, 5, a1)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_TRAP(15, 7, a1)
  li a1, W(7)
  li t1, 1
  amoadd.w t0, t1, (a1)
  EXPECT_NO_TRAP(16)
  CHECK(17, t0, 0x500011c0)
  lw t0, 0(a1)
  CHECK(18, t0, 0x500011c1)
  li a0, 0
  ret

DC_SYNC_DATA
DC_TRAP_LOG_DATA
