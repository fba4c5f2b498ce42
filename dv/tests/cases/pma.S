/* pma.S: memory attribute regions with both caches enabled (run by the pma test). DC_BASE holds
 * 0x50000000 + o; P2 = DC_BASE + 0x2000, P3 = DC_BASE + 0x3000.
 *   1  a word of P2 + 0x100 loaded (line filled) and stored (line dirty) while P2 is cacheable
 *   2  region 0 over P2 by the chapter's sequence (FENCE, whole D-cache flush, PMA_CFG0 EN = 0,
 *      PMA_BASE0, PMA_CFG0 = 4 KiB enabled, FENCE.I); SYNC(1)
 *   3  in the region: the word stored in 1 read back (written back by the flush, read
 *      uncached), eight word stores to P2 + 0x200 read back, halfword and byte stores and loads,
 *      a load of P2 + 0x300 (initial word)
 *   4  region 1 over P3 by the sequence; the code of func_src copied to P3 by word stores,
 *      FENCE.I, called twice (returns 0x5a6); SYNC(2)
 *   5  both regions disabled by the sequence; P2 + 0x200 loaded again (cacheable, a line fill
 *      allowed), its words still the stored ones
 * The test checks that between SYNC(1) and SYNC(2) no line of P2 or P3 is refilled on the data
 * master, the loads and stores of P2 are single uncached transfers, and every fetch of P3 is one
 * 64-bit block. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define PMA_BASE0 0x20005100
#define PMA_CFG0  0x20005104
#define PMA_BASE1 0x20005108
#define PMA_CFG1  0x2000510c
#define PMA_4K_EN ((12 << 8) | 1)

#define REGION(basereg, cfgreg, base, cfg) \
  fence;                                   \
  WHOLE(4);                                \
  li t3, cfgreg;                           \
  sw zero, 0(t3);                          \
  li t3, basereg;                          \
  li t4, base;                             \
  sw t4, 0(t3);                            \
  li t3, cfgreg;                           \
  li t4, cfg;                              \
  sw t4, 0(t3);                            \
  fence.i

  .text
  .globl main
main:
  li t0, 3
  csrw 0x7c0, t0
  /* 1: cacheable, the line dirty */
  li a1, DC_BASE + 0x2100
  lw t0, 0(a1)
  CHECK(1, t0, 0x50002100)
  li t0, 0x7e57c0de
  sw t0, 4(a1)
  /* 2: region 0 over P2 */
  REGION(PMA_BASE0, PMA_CFG0, DC_BASE + 0x2000, PMA_4K_EN)
  li t3, PMA_CFG0
  lw t0, 0(t3)
  CHECK(2, t0, PMA_4K_EN)
  SYNC(1)
  /* 3: uncached accesses */
  li a1, DC_BASE + 0x2100
  lw t0, 4(a1)
  CHECK(3, t0, 0x7e57c0de)
  li a1, DC_BASE + 0x2200
  FILL(a1, 0x6b000000)
  VERIFY(4, a1, 0x6b000000)
  li t0, 0x1234
  sh t0, 2(a1)
  li t0, 0x56
  sb t0, 1(a1)
  lw t0, 0(a1)
  CHECK(5, t0, 0x12345600)
  lhu t0, 2(a1)
  CHECK(6, t0, 0x1234)
  lbu t0, 1(a1)
  CHECK(7, t0, 0x56)
  li a1, DC_BASE + 0x2300
  lw t0, 0(a1)
  CHECK(8, t0, 0x50002300)
  /* 4: fetch from region 1 */
  REGION(PMA_BASE1, PMA_CFG1, DC_BASE + 0x3000, PMA_4K_EN)
  la a1, func_src
  la a2, func_end
  li a3, DC_BASE + 0x3000
1:
  lw t0, 0(a1)
  sw t0, 0(a3)
  addi a1, a1, 4
  addi a3, a3, 4
  bltu a1, a2, 1b
  fence.i
  li s1, DC_BASE + 0x3000
  jalr ra, s1
  CHECK(9, a0, 0x5a6)
  jalr ra, s1
  CHECK(10, a0, 0x5a6)
  SYNC(2)
  /* 5: both regions disabled */
  REGION(PMA_BASE0, PMA_CFG0, 0, 0)
  REGION(PMA_BASE1, PMA_CFG1, 0, 0)
  li a1, DC_BASE + 0x2200
  lw t0, 0(a1)
  CHECK(11, t0, 0x12345600)
  lw t0, 28(a1)
  CHECK(12, t0, 0x6b000007)
  li a0, 0
  j tb_exit

  .balign 4
func_src:
  li a0, 0x5a5
  addi a0, a0, 1
  ret
  .balign 4
func_end:

DC_SYNC_DATA
