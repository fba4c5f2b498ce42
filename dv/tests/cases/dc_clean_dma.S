/* dc_clean_dma.S: completion of the whole-cache clean, flush and FENCE.I clean as software sees
 * it, run by the dc_clean_dma test. Lines (D-cache sets last-1 and last, every way j): L(s, j) =
 * DC_BASE + DC_WAY - 64 + 32 s + j * DC_WAY, s = 0, 1; the last step of a walk finds a dirty
 * line, so its write-back is the last one.
 *   1  every line written (word 0 and word 7 hold 0xd1000000 + j, set 1: + 0x100), whole-cache
 *      clean polling DC_BUSY, SYNC(1) at once: the test checks the AXI memory (what a DMA read
 *      of the buffer started now sees) and that no write burst is outstanding
 *   2  as 1 with 0xd2000000 and a whole-cache flush
 *   3  as 1 with 0xd3000000 and FENCE.I (clean of the D-cache)
 * Each step then reads every line back (the scoreboard checks the values). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define SET0 (DC_BASE + DC_WAY - 64)
#define SET1 (DC_BASE + DC_WAY - 32)

  .macro read_back base
  li a0, \base
  li a1, DC_WAY
  li a2, DC_WAYS
1:
  lw a4, 0(a0)
  lw a5, 28(a0)
  add a0, a0, a1
  addi a2, a2, -1
  bnez a2, 1b
  .endm

  .text
  .globl main
main:
  /* 1: clean */
  dc_dirty_ways SET0, 0xd1000000
  dc_dirty_ways SET1, 0xd1000100
  WHOLE(2)
  SYNC(1)
  read_back SET0
  read_back SET1
  /* 2: flush */
  dc_dirty_ways SET0, 0xd2000000
  dc_dirty_ways SET1, 0xd2000100
  WHOLE(4)
  SYNC(2)
  read_back SET0
  read_back SET1
  /* 3: FENCE.I */
  dc_dirty_ways SET0, 0xd3000000
  dc_dirty_ways SET1, 0xd3000100
  fence.i
  SYNC(3)
  read_back SET0
  read_back SET1
  li a0, 0
  ret

  DC_SYNC_DATA
