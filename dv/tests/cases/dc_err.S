/* dc_err.S: SLVERR and DECERR on every path of the D-cache and the data master, run by the
 * dc_err test, which installs one error rule in the AXI memory model per case (lines at
 * DC_BASE + 0x2000 + 0x40 i, device words at 0x60001000 + 0x40 i):
 *   1  load miss, SLVERR on the critical beat: precise load access fault
 *   2  load miss, DECERR on every beat: load access fault
 *   3  load miss, SLVERR on a later beat: the load gets its data; the line is not allocated
 *   4  AMO miss, SLVERR on the refill: store/AMO access fault
 *   5  AXI device load, SLVERR: load access fault
 *   6  AXI device store, DECERR: store access fault
 *   7  AXI device load, DECERR; AXI device store, SLVERR: both fault
 *   8  load with the D-cache disabled (uncached), SLVERR: load access fault
 *   9  write-back of a dirty line (cbo.clean), SLVERR on B: imprecise, the program goes on
 *  10  store miss, DECERR on the refill: imprecise (the store is lost), the program goes on
 *  11  store with the D-cache disabled (uncached, posted), DECERR on B: imprecise
 * Case 8 runs last. The trap handler logs mcause and mtval and skips the instruction; the
 * program checks them. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EB (DC_BASE + 0x2000)
#define DEV 0x60001000

DC_TRAP_LOG

  .text
  .globl main
main:
  li s11, 0
  li s0, EB
  li s1, DEV
  /* 1 */
  LOAD_FAULT(1, s0, 0x008)
  /* 2 */
  LOAD_FAULT(2, s0, 0x040)
  /* 3 */
  LOAD_LATER_BEAT(3, s0, 0x080, 4, 0x50002080)
  /* 4 */
  AMO_FAULT(6, s0, 0x0c0)
  /* 5 */
  mv a1, s1
  lw t0, 0(a1)
  EXPECT_TRAP(7, 5, a1)
  /* 6 */
  addi a1, s1, 0x040
  sw t0, 0(a1)
  EXPECT_TRAP(8, 7, a1)
  /* 7 */
  LOAD_FAULT(9, s1, 0x080)
  addi a1, s1, 0x0c0
  sw t0, 0(a1)
  EXPECT_TRAP(10, 7, a1)
  /* 9 */
  addi a1, s0, 0x140
  li t0, 0x99
  sw t0, 0(a1)
  cbo.clean (a1)
  EXPECT_NO_TRAP(12)
  /* 10 */
  addi a1, s0, 0x180
  sw t0, 0(a1)
  fence
  EXPECT_NO_TRAP(13)
  /* 11 */
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0
  addi a1, s0, 0x1c0
  sw t0, 0(a1)
  fence
  li t0, 3
  csrw 0x7c0, t0
  EXPECT_NO_TRAP(14)
  /* 8 */
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0
  addi a1, s0, 0x100
  lw t0, 0(a1)
  EXPECT_TRAP(11, 5, a1)
  li t0, 3
  csrw 0x7c0, t0
  /* the other lines still work */
  addi a1, s0, 0x200
  lw t0, 0(a1)
  CHECK(15, t0, 0x50002200)
  li a0, 0
  ret

DC_TRAP_LOG_DATA
