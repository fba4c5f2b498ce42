/* ls_selftest.S: the comparator self-test of ib_top_ls in lock mode on a software request (run as
 * prog:ls_selftest in the lockstep build only: in ib_top the lockstep page answers an access
 * fault). Register page LPAGE_LS of the core-local block, fields of the split-lock chapter:
 * LS_STATUS 0 LOCK, 1 ERR, 2 ST_BUSY, 3 ST_DONE, 4 ST_FAIL, 15:8 ERR_GROUPS, 23:16 SEEN_GROUPS;
 * LS_CTRL bit 0 starts a self-test; LS_INFO 7:0 LsDelay, 15:8 groups.
 *   The program waits for the self-test of the reset release to end and checks its status (lock
 *   mode, no error, done, every group seen), then requests two self-tests in turn: each must
 *   show BUSY right after the request and end with DONE, no failure, no error and all eight
 *   groups seen. LS_INFO must give LsDelay 2 and 8 groups; its duration field is stored to
 *   result word 0 (the lockstep checker of the testbench checks every self-test's duration). */
#include "ib_tb_asm.h"

#define LS_PAGE   0x2000f000
#define LS_STATUS 0x0
#define LS_CTRL   0x4
#define LS_INFO   0x8
#define ST_OK     0x00ff0009 /* SEEN all, DONE, LOCK; ERR, BUSY, FAIL, ERR_GROUPS clear */

  .text
  .globl main
main:
  li s0, LS_PAGE
  /* The self-test of the reset release */
1:
  lw t0, LS_STATUS(s0)
  andi t1, t0, 4
  bnez t1, 1b
  CHECK(1, t0, ST_OK)
  li s1, 2
2:
  /* A requested self-test: BUSY at once, then the same status as after the reset */
  li t0, 1
  sw t0, LS_CTRL(s0)
  lw t0, LS_STATUS(s0)
  andi t1, t0, 4
  CHECK(2, t1, 4)
3:
  lw t0, LS_STATUS(s0)
  andi t1, t0, 4
  bnez t1, 3b
  CHECK(3, t0, ST_OK)
  addi s1, s1, -1
  bnez s1, 2b
  lw t0, LS_CTRL(s0)
  CHECK(4, t0, 0)
  lw t0, LS_INFO(s0)
  srli t1, t0, 16
  RESULT(0, t1)
  li t1, 0xffff
  and t0, t0, t1
  CHECK(5, t0, 0x0802)
  PASS
