/* ic_uncached.S: uncached fetch from the AXI device region (test ic_uncached). dev_fn lies in
 * the section .devtext (0x6000_0000): 32-bit and compressed instructions, a 32-bit instruction
 * across two fetch blocks and a loop of DEV_ITERS iterations. main (AXI memory) calls it
 * DEV_CALLS times and checks its result each time. The test class checks that every fetch from
 * the region was a single transfer (instruction-master checker) and that the code was fetched
 * again on every pass (no allocation): at least DEV_CALLS x (function size + (DEV_ITERS - 1) x
 * loop size) / bus width transfers. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#define DEV_CALLS 4
#define DEV_ITERS 5

  .text
  .globl main
main:
  li s0, DEV_CALLS
1:
  li a1, 0
  call dev_fn
  CHECK(1, a1, DEV_ITERS * 7 + 100)
  addi s0, s0, -1
  bnez s0, 1b
  /* a second function in the region */
  call dev_fn2
  CHECK(2, a0, 0x1234)
  PASS

  IC_TRAP_HANDLER

  .section .devtext, "ax"
  .balign 8
  .globl dev_fn
dev_fn:
  li a2, DEV_ITERS
  c.nop
  c.nop
  .option push
  .option norvc
  addi a1, a1, 100
  .option pop
  .globl dev_loop
dev_loop:
  c.addi a1, 3
  .option push
  .option norvc
  addi a1, a1, 4
  .option pop
  c.addi a2, -1
  c.bnez a2, dev_loop
  .globl dev_loop_end
dev_loop_end:
  ret
  .globl dev_fn_end
dev_fn_end:
  .balign 8
  .globl dev_fn2
dev_fn2:
  lui a0, 0x1
  addi a0, a0, 0x234
  ret

  IC_TRAP_DATA
