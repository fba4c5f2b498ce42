/* dc_wbb.S: loads, stores and AMOs to a dirty victim while the write-back buffer holds it, run by
 * the dc_wbb test. Iteration k (0..15) uses its own set: lines X0..XW (W = DC_WAYS) at WB_BASE +
 * 32 k + j * DC_WAY. In iterations 0..7 X0..X(W-1) are written (every way of the set dirty, word
 * 0 and word 7 hold 0x71000000 + (k << 8) + j); in iterations 8..15 only X0 is written and
 * X1..X(W-1) are loaded after it, so that X0 is the pseudo-LRU victim and the refill of the
 * victim after its access replaces a clean line; at SYNC(10 + 2k) the test stops the data
 * master's write channels;
 * a load miss to XW then evicts one of the dirty lines, whose write-back waits in the buffer. At
 * SYNC(11 + 2k) the test passes the victim's address (from the pending AW) and the program
 * accesses the victim at once, by k % 4:
 *   0  load of word 7              1  store of word 7 (0x7f000000 + k)
 *   2  byte store to byte 1 of word 7 (0xa0 + k)    3  amoadd.w of k + 1 to word 7
 * The test reopens the write channels a few hundred cycles later. Then words 0 and 7 of every
 * line of the set are read back (the scoreboard checks the values); after all iterations a
 * whole-cache flush. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define WB_BASE (DC_BASE + 0x6000)
#define LINE(k, j) (WB_BASE + 32 * (k) + (j) * DC_WAY)

  .macro dirty_set k
  .if \k < 8
  dc_dirty_ways LINE(\k, 0), (0x71000000 + (\k << 8))
  .else
  /* X0 dirty, then X1..X(W-1) loaded: X0 is the least recently used line */
  li a0, LINE(\k, 0)
  li a3, 0x71000000 + (\k << 8)
  sw a3, 0(a0)
  sw a3, 28(a0)
  fence
  li a1, DC_WAY
  li a2, DC_WAYS - 1
1:
  add a0, a0, a1
  lw a4, 0(a0)
  addi a2, a2, -1
  bnez a2, 1b
  .endif
  fence
  .endm

  .macro read_set k
  li a0, LINE(\k, 0)
  li a1, DC_WAY
  li a2, DC_WAYS + 1
1:
  lw a4, 0(a0)
  lw a5, 28(a0)
  add a0, a0, a1
  addi a2, a2, -1
  bnez a2, 1b
  .endm

  .macro iter k
  dirty_set \k
  SYNC(10 + 2 * \k)
  li s1, LINE(\k, DC_WAYS)
  lw t1, 0(s1)
  SYNC(11 + 2 * \k)
  la t5, dc_ack
  lw s0, 4(t5)
  li t0, 0x7f000000 + \k
  .if (\k % 4) == 0
  lw t1, 28(s0)
  .elseif (\k % 4) == 1
  sw t0, 28(s0)
  .elseif (\k % 4) == 2
  li t0, 0xa0 + \k
  sb t0, 29(s0)
  .else
  li t0, \k + 1
  addi a1, s0, 28
  amoadd.w t1, t0, (a1)
  .endif
  fence
  read_set \k
  .endm

  /* iterations from..to */
  .macro iters from, to
  iter \from
  .if (\to) - (\from)
  iters "(\from + 1)", \to
  .endif
  .endm

  .text
  .globl main
main:
  iters 0, 15
  WHOLE(4)
  li a0, 0
  ret

  DC_SYNC_DATA
