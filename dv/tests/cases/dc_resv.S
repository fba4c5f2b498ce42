/* dc_resv.S: the LR/SC reservation on a line of AXI memory against maintenance (architecture
 * section 5: cleared by eviction or maintenance of the reserved D-cache line) and its own
 * stores. Run by the dc_resv test (its data is initialized by the test).
 *   1  LR, store to another word of the granule, SC: succeeds
 *   2  LR, cbo.clean of the reserved line, SC: fails
 *   3  LR, cbo.flush of the reserved line, SC: fails
 *   4  LR, whole-cache clean, SC: fails
 *   5  LR, cbo.clean of another line, SC: succeeds
 *   6  LR, an AMO to the reserved word, SC: succeeds (the hart's own write)
 *   7  LR; enough loads of the same set to evict the reserved line; SC: fails or succeeds (the
 *      model accepts a failure after an eviction); the memory word matches the result */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

  .text
  .globl main
main:
  li s0, DC_BASE + 0x400
  li s1, DC_BASE + 0x440
  li t2, 0x11
  /* 1 */
  lr.w t0, (s0)
  sw t2, 4(s0)
  sc.w t1, t2, (s0)
  CHECK(1, t1, 0)
  /* 2 */
  lr.w t0, (s0)
  cbo.clean (s0)
  sc.w t1, t2, (s0)
  CHECK(2, t1, 1)
  /* 3 */
  lr.w t0, (s0)
  cbo.flush (s0)
  sc.w t1, t2, (s0)
  CHECK(3, t1, 1)
  /* 4 */
  lr.w t0, (s0)
  WHOLE(2)
  sc.w t1, t2, (s0)
  CHECK(4, t1, 1)
  /* 5 */
  lr.w t0, (s0)
  cbo.clean (s1)
  sc.w t1, t2, (s0)
  CHECK(5, t1, 0)
  /* 6 */
  lr.w t0, (s0)
  amoadd.w t3, t2, (s0)
  li t2, 0x22
  sc.w t1, t2, (s0)
  CHECK(6, t1, 0)
  lw t3, 0(s0)
  CHECK(7, t3, 0x22)
  /* 7 */
  li t2, 0x33
  lr.w t0, (s0)
  li a2, DC_WAY
  add a3, s0, a2
  li a4, 2 * DC_WAYS
1:
  lw t3, 0(a3)
  add a3, a3, a2
  addi a4, a4, -1
  bnez a4, 1b
  sc.w t1, t2, (s0)
  lw t3, 0(s0)
  beqz t1, 2f
  CHECK(8, t3, 0x22)
  j 3f
2:
  CHECK(9, t3, 0x33)
3:
  li a0, 0
  ret
