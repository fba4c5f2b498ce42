/* dc_fence_wr.S: FENCE orders a posted uncached store to AXI memory before a later
 * peripheral-port write, run by the dc_fence_wr test. With the D-cache disabled, four times:
 * a word store to DC_BASE + 0x400 + 4 k (0x5e000000 + k: an uncached store, posted, whose B the
 * memory model delays), FENCE (FENCE.I the last time), then a word store of k to the peripheral
 * register PERIPH + 0x10. The test checks at each peripheral write that the AXI memory holds the
 * word and that no write of the data master is still waiting for its B. Then the cache is
 * enabled again and the words are read back (the scoreboard checks the values). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define PERIPH 0x40000000

  .macro posted k, fence_op
  li a0, DC_BASE + 0x400 + 4 * \k
  li a1, 0x5e000000 + \k
  sw a1, 0(a0)
  \fence_op
  li a2, \k
  sw a2, 0x10(s1)
  .endm

  .text
  .globl main
main:
  /* the synchronization words stay linked (the test's frame reads their symbols) */
  la t0, dc_sync
  li s1, PERIPH
  /* D-cache disabled (I-cache enabled) */
  li t0, 1
  csrw 0x7c0, t0
  posted 0, fence
  posted 1, fence
  posted 2, fence
  posted 3, fence.i
  li t0, 3
  csrw 0x7c0, t0
  li a0, DC_BASE + 0x400
  lw t1, 0(a0)
  CHECK(1, t1, 0x5e000000)
  lw t1, 12(a0)
  CHECK(2, t1, 0x5e000003)
  li a0, 0
  ret

  DC_SYNC_DATA
