/* dc_ecc_ops.S: SECDED errors met by partial stores, AMOs, a dirty-line copy and back-to-back
 * loads, run by the dc_ecc_ops test, which flips bits in the RAM models while the program waits
 * at each SYNC point (lines at DC_BASE + 0x5000 + 0x40 i, initialized by the test):
 *   1  clean line L1, one data bit of word 1: a byte store to it merges with the corrected word
 *      (the load after it returns 0x500050a5)
 *   2  clean line L2, two data bits of word 1: a byte store to it is dropped for that word; then
 *      cbo.inval L2 and a load of word 0 refetch
 *   3  clean line L3, one data bit of word 2: amoadd.w reads the corrected word
 *   4  clean line L4, two data bits of word 2: amoadd.w takes a store/AMO access fault; a load
 *      of the word then refetches it
 *   5  dirty line L5 (word 0 stored), two data bits of word 3: cbo.clean writes the line back as
 *      read; then cbo.inval L5
 *   6  clean line L6, one data bit in each of its eight words: eight back-to-back loads, then
 *      the eight loads again one at a time
 * The trap handler logs mcause and mtval and skips the instruction (DC_TRAP_LOG). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EO (DC_BASE + 0x5000)

DC_TRAP_LOG

  .text
  .macro spaced off
  lw t1, \off(s0)
  .rept 8
  addi t2, t2, 1
  .endr
  .endm

  .globl main
main:
  li s11, 0
  /* 1 */
  li s0, EO
  lw t0, 0(s0)
  SYNC(1)
  li t0, 0xa5
  sb t0, 4(s0)
  fence
  lw t1, 4(s0)
  CHECK(1, t1, 0x500050a5)
  SYNC(2)
  /* 2 */
  li s0, EO + 0x40
  lw t0, 0(s0)
  SYNC(3)
  li t0, 0x5a
  sb t0, 4(s0)
  fence
  SYNC(4)
  cbo.inval (s0)
  lw t0, 0(s0)
  CHECK(2, t0, 0x50005040)
  /* 3 */
  li s0, EO + 0x80
  lw t0, 0(s0)
  SYNC(5)
  li t0, 0x100
  addi a1, s0, 8
  amoadd.w t1, t0, (a1)
  CHECK(3, t1, 0x50005088)
  lw t1, 8(s0)
  CHECK(4, t1, 0x50005188)
  SYNC(6)
  /* 4 */
  li s0, EO + 0xc0
  lw t0, 0(s0)
  SYNC(7)
  li t0, 0x100
  addi a1, s0, 8
  amoadd.w t1, t0, (a1)
  EXPECT_TRAP(5, 7, a1)
  lw t1, 8(s0)
  CHECK(6, t1, 0x500050c8)
  /* 5 */
  li s0, EO + 0x100
  li t0, 0x55
  sw t0, 0(s0)
  fence
  lw t1, 12(s0)
  SYNC(8)
  cbo.clean (s0)
  SYNC(9)
  cbo.inval (s0)
  /* 6 */
  li s0, EO + 0x140
  lw t0, 0(s0)
  SYNC(10)
  lw t0, 0(s0)
  lw t1, 4(s0)
  lw t2, 8(s0)
  lw t3, 12(s0)
  lw t4, 16(s0)
  lw t5, 20(s0)
  lw t6, 24(s0)
  lw a2, 28(s0)
  SYNC(11)
  spaced 0
  spaced 4
  spaced 8
  spaced 12
  spaced 16
  spaced 20
  spaced 24
  spaced 28
  SYNC(12)
  li a0, 0
  ret

  DC_SYNC_DATA
DC_TRAP_LOG_DATA
