/* dc_fence_local.S: FENCE and FENCE.I order a posted uncached store to AXI memory before a later
 * core-local access (core-local register block, DTCM), run by the dc_fence_local test. With the
 * D-cache disabled, six steps k: a word store of 0x5e000000 + k to DC_BASE + 0x400 + 4 k (an
 * uncached store, posted, whose B the memory model delays), FENCE (FENCE.I in steps 4 and 5),
 * then at once one core-local access:
 *   k = 0, 4  store of 0x7fff0000 + k to the machine timer's MTIMECMPH (core-local registers)
 *   k = 1     load of the machine timer's MTIME (core-local registers)
 *   k = 2     store of k to the DTCM word fence_mark + 8 k
 *   k = 3, 5  load of the DTCM word fence_mark + 8 k, which the test writes with 0xd0000000 + k
 *             through the AXI slave port while the store's B is still owed: the load must return
 *             the new word (checks 1 and 2)
 * The test checks at each access that the AXI memory holds the step's word and that no write of
 * the data master waits for its B. Then the cache is enabled again and the words are read back
 * (the scoreboard checks the values). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define TMR_BASE 0x20001000
#define T_MTIME 0x000
#define T_MTIMECMPH 0x00C

  /* the uncached store of step k and its fence; a2 = 0x7fff0000 + k for the register writes */
  .macro posted k, fence_op
  li a0, DC_BASE + 0x400 + 4 * \k
  li a1, 0x5e000000 + \k
  li a2, 0x7fff0000 + \k
  sw a1, 0(a0)
  \fence_op
  .endm

  .text
  .globl main
main:
  /* the synchronization words stay linked (the test's frame reads their symbols) */
  la t0, dc_sync
  li s1, TMR_BASE
  la s2, fence_mark
  li s3, 2
  /* D-cache disabled (I-cache enabled) */
  li t0, 1
  csrw 0x7c0, t0
  posted 0, fence
  sw a2, T_MTIMECMPH(s1)
  posted 1, fence
  lw a3, T_MTIME(s1)
  posted 2, fence
  sw s3, 16(s2)
  posted 3, fence
  lw a3, 24(s2)
  CHECK(1, a3, 0xd0000003)
  posted 4, fence.i
  sw a2, T_MTIMECMPH(s1)
  posted 5, fence.i
  lw a3, 40(s2)
  CHECK(2, a3, 0xd0000005)
  li t0, 3
  csrw 0x7c0, t0
  li a0, DC_BASE + 0x400
  lw t1, 0(a0)
  CHECK(3, t1, 0x5e000000)
  lw t1, 20(a0)
  CHECK(4, t1, 0x5e000005)
  lw t1, 16(s2)
  CHECK(5, t1, 2)
  li a0, 0
  ret

  .data
  .balign 8
  .globl fence_mark
fence_mark:
  .fill 12, 4, 0

  DC_SYNC_DATA
