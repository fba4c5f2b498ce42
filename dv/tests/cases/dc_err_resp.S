/* dc_err_resp.S: the responses of the dc_err cases answered the other way (SLVERR where dc_err
 * has DECERR and the reverse) and a write-back of an evicted line, run by the dc_err_resp test,
 * which installs one error rule in the AXI memory model per case (lines at DC_BASE + 0x2800 +
 * 0x40 i):
 *   1  load miss, DECERR on a later beat: the load gets its data; the line is not allocated
 *   2  AMO miss, DECERR on the refill: store/AMO access fault
 *   3  write-back of a dirty line (cbo.clean), DECERR on B: imprecise, the program goes on
 *   4  store miss, SLVERR on the refill: imprecise (the store is lost)
 *   5  store miss, SLVERR on a later refill beat only: imprecise (the store is lost)
 *   6  write-back of a dirty line evicted by load misses to its set, SLVERR on B: imprecise
 *   7  store with the D-cache disabled (uncached, posted), SLVERR on B: imprecise
 *   8  load with the D-cache disabled (uncached), DECERR: load access fault
 * Case 8 runs last. The trap handler logs mcause and mtval and skips the instruction; the
 * program checks them. A line whose data was lost is not read again. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EB (DC_BASE + 0x2800)

DC_TRAP_LOG

  .text
  .globl main
main:
  li s11, 0
  li s0, EB
  /* 1 */
  LOAD_LATER_BEAT(1, s0, 0x000, 28, 0x50002800)
  /* 2 */
  AMO_FAULT(4, s0, 0x040)
  /* 3 */
  addi a1, s0, 0x080
  lw t0, 0(a1)
  li t0, 0x33
  sw t0, 4(a1)
  cbo.clean (a1)
  EXPECT_NO_TRAP(5)
  /* 4 */
  addi a1, s0, 0x0c0
  li t0, 0x44
  sw t0, 0(a1)
  fence
  EXPECT_NO_TRAP(6)
  /* 5 */
  addi a1, s0, 0x100
  li t0, 0x55
  sw t0, 8(a1)
  fence
  EXPECT_NO_TRAP(7)
  /* 6: the dirty line, then twice the ways in loads of its set */
  addi a1, s0, 0x140
  li t0, 0x66
  sw t0, 0(a1)
  fence
  li a2, DC_WAY
  li a3, 2 * DC_WAYS
  mv a4, a1
1:
  add a4, a4, a2
  lw t0, 0(a4)
  addi a3, a3, -1
  bnez a3, 1b
  EXPECT_NO_TRAP(8)
  /* 7 */
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0
  addi a1, s0, 0x180
  li t0, 0x77
  sw t0, 0(a1)
  fence
  li t0, 3
  csrw 0x7c0, t0
  EXPECT_NO_TRAP(9)
  /* 8 */
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0
  LOAD_FAULT(10, s0, 0x1c0)
  li t0, 3
  csrw 0x7c0, t0
  /* the other lines still work */
  addi a1, s0, 0x200
  lw t0, 0(a1)
  CHECK(11, t0, 0x50002a00)
  li a0, 0
  ret

DC_TRAP_LOG_DATA
