/* dc_en_drain.S: stores made with the D-cache disabled reach AXI memory even when they drain
 * from the store buffer after the cache has been enabled again (run by prog:dc_en_drain).
 * Three rounds, each with the D-cache disabled: word, halfword and byte stores to four lines
 * (DC_BASE + 0x600 + 0x20 k and the same lines one way further), the cache enabled by the
 * instruction right behind the last store (the uncached stores are still in the store buffer),
 * then the whole-cache invalidate and its DC_BUSY poll. The invalidate drops every dirty line,
 * so a store that had entered the cache instead of memory would be lost: every word is read
 * back and checked against the value stored. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define DE_BASE (DC_BASE + 0x600)

  .macro round w0, h1
  li t0, 1
  csrw 0x7c0, t0
  li a0, DE_BASE
  li a2, DE_BASE + DC_WAY
  li a1, \w0
  sw a1, 0(a0)
  sw a1, 0x24(a0)
  sh a1, 0x48(a0)
  sb a1, 0x6c(a0)
  li a1, \h1
  sw a1, 0(a2)
  sh a1, 0x22(a2)
  sb a1, 0x4b(a2)
  sw a1, 0x6c(a2)
  li t0, 3
  csrw 0x7c0, t0
  WHOLE(3)
  .endm

  .macro check n, w0, h1
  li a0, DE_BASE
  li a2, DE_BASE + DC_WAY
  lw t1, 0(a0)
  CHECK(\n + 0, t1, \w0)
  lw t1, 0x24(a0)
  CHECK(\n + 1, t1, \w0)
  lhu t1, 0x48(a0)
  CHECK(\n + 2, t1, (\w0) & 0xffff)
  lbu t1, 0x6c(a0)
  CHECK(\n + 3, t1, (\w0) & 0xff)
  lw t1, 0(a2)
  CHECK(\n + 4, t1, \h1)
  lhu t1, 0x22(a2)
  CHECK(\n + 5, t1, (\h1) & 0xffff)
  lbu t1, 0x4b(a2)
  CHECK(\n + 6, t1, (\h1) & 0xff)
  lw t1, 0x6c(a2)
  CHECK(\n + 7, t1, \h1)
  .endm

  .text
  .globl main
main:
  round 0x6d0e1a21, 0x5a3c9e47
  check 1, 0x6d0e1a21, 0x5a3c9e47
  round 0x13579bdf, 0x2468ace0
  check 11, 0x13579bdf, 0x2468ace0
  /* the lines now in the cache (clean, from the loads above) take the stores as well */
  round 0x0badf00d, 0x7fee1dea
  check 21, 0x0badf00d, 0x7fee1dea
  li a0, 0
  ret
