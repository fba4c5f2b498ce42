/* dc_evict.S: dirty evictions racing cache-block operations and accesses to a line in the
 * write-back buffer (requirements' corner case), run by the dc_evict test with a slow write
 * channel. Iteration k (0..11) uses its own set: lines X0..XW (W = DC_WAYS) at DC_BASE + 0x800 +
 * 32 k + j * DC_WAY. X0..X(W-1) are written (every way of the set dirty) and X1..X(W-1) read
 * again; then a miss to XW evicts one of them (the pseudo-LRU victim) and, at once (after k / 6
 * fill instructions), an operation or access targets T = X(k % W), by k % 6:
 *   0  store miss to XW, cbo.clean T       1  load miss to XW, cbo.clean T
 *   2  load miss to XW, cbo.flush T        3  store miss to XW, cbo.inval T
 *   4  store miss to XW, load of T         5  store miss to XW, store to T (word 7 + 0x100)
 * The target index cycles, so in some iterations T is the victim, still in the write-back
 * buffer. Then word 0 of every line of the set is read back (not T in variant 3: dropped if it
 * was still in the cache), and word 7 of T in variant 5; after all iterations a whole-cache
 * flush. The test checks memory against the model and the write-backs per line. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EV_BASE (DC_BASE + 0x800)

/* line j of iteration k */
#define LINE(k, j) (EV_BASE + 32 * (k) + (j) * DC_WAY)

  .macro fill_set k
  dc_dirty_ways LINE(\k, 0), (0x70000000 + (\k << 8))
  /* X1..X(W-1) used again: X0 is the least recently used line, the victim of the next miss */
  li a0, LINE(\k, 1)
  li a2, DC_WAYS - 1
2:
  lw a4, 0(a0)
  add a0, a0, a1
  addi a2, a2, -1
  bnez a2, 2b
  .endm

  .macro pad n
  .rept \n
  addi zero, zero, 0
  .endr
  .endm

  /* word 0 of every line of the set (the target T of variant 3 may have been dropped) */
  .macro check_set k, n, skip
  li a0, LINE(\k, 0)
  li a1, DC_WAY
  li a2, 0
  li a3, 0x70000000 + (\k << 8)
1:
  li a5, \skip
  beq a2, a5, 4f
  lw a5, 0(a0)
  bne a5, a3, 2f
4:
  add a0, a0, a1
  addi a3, a3, 1
  addi a2, a2, 1
  li a5, DC_WAYS
  bne a2, a5, 1b
  j 3f
2:
  li a0, \n
  j tb_exit
3:
  .endm

  .macro iter k
  fill_set \k
  li s0, LINE(\k, (\k % DC_WAYS))
  li s1, LINE(\k, DC_WAYS)
  li t0, 0x7f000000 + \k
  .if (\k % 6) == 0
  sw t0, 0(s1)
  pad (\k / 6)
  cbo.clean (s0)
  .elseif (\k % 6) == 1
  lw t1, 0(s1)
  pad (\k / 6)
  cbo.clean (s0)
  .elseif (\k % 6) == 2
  lw t1, 0(s1)
  pad (\k / 6)
  cbo.flush (s0)
  .elseif (\k % 6) == 3
  sw t0, 0(s1)
  pad (\k / 6)
  cbo.inval (s0)
  .elseif (\k % 6) == 4
  sw t0, 0(s1)
  pad (\k / 6)
  lw t1, 28(s0)
  .else
  sw t0, 0(s1)
  pad (\k / 6)
  lw t2, 28(s0)
  addi t2, t2, 0x100
  sw t2, 28(s0)
  .endif
  .if (\k % 6) == 3
  check_set \k, (100 + \k), (\k % DC_WAYS)
  .else
  check_set \k, (100 + \k), -1
  .endif
  .if (\k % 6) == 5
  lw a4, 28(s0)
  li a3, 0x70000100 + (\k << 8) + (\k % DC_WAYS)
  li a0, 200 + \k
  bne a4, a3, tb_exit
  .endif
  .endm

  .text
  .globl main
main:
  iter 0
  iter 1
  iter 2
  iter 3
  iter 4
  iter 5
  iter 6
  iter 7
  iter 8
  iter 9
  iter 10
  iter 11
  WHOLE(4)
  li a0, 0
  ret
