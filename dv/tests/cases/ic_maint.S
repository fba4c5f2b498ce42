/* ic_maint.S: I-cache maintenance with the code in AXI memory (test ic_maint). The leaf function
 * ic_patch_fn (its own 64-byte block) returns a value in a0 set by its first instruction. The
 * program asks the testbench (REQ(n), result word 60) to rewrite that instruction in memory to
 * "addi a0, zero, n", as an agent writing the code memory would, and then makes the new code
 * visible by: FENCE.I; invalidate-all (mcachectl operation 1); line invalidate (micinval with an
 * address inside the function); with the I-cache disabled (mcachectl IC_EN = 0) no maintenance
 * is needed; after enabling it again FENCE.I drops the line filled before the disable. Each call
 * checks the value; the warm calls before the first rewrite hit the cache. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#define MCACHECTL_EN     0x3
#define MCACHECTL_IC_OFF 0x2
#define MCACHECTL_IC_INV (0x10 | MCACHECTL_EN)

  .text
  .globl main
main:
  /* warm: three calls of the original code */
  li s0, 3
1:
  call ic_patch_fn
  CHECK(1, a0, 1)
  addi s0, s0, -1
  bnez s0, 1b
  /* FENCE.I */
  REQ(2)
  fence.i
  call ic_patch_fn
  CHECK(2, a0, 2)
  call ic_patch_fn
  CHECK(3, a0, 2)
  /* invalidate-all by mcachectl */
  REQ(3)
  li t0, MCACHECTL_IC_INV
  csrw CSR_MCACHECTL, t0
  call ic_patch_fn
  CHECK(4, a0, 3)
  /* line invalidate by an address inside the line (not its first byte) */
  REQ(4)
  la t0, ic_patch_fn
  addi t0, t0, 4
  csrw CSR_MICINVAL, t0
  call ic_patch_fn
  CHECK(5, a0, 4)
  call ic_patch_fn
  CHECK(6, a0, 4)
  /* line invalidate of another line: both functions still return their values */
  la t0, ic_other_fn
  csrw CSR_MICINVAL, t0
  call ic_patch_fn
  CHECK(7, a0, 4)
  call ic_other_fn
  CHECK(8, a0, 77)
  /* I-cache disabled: every fetch is uncached, a rewrite is seen without maintenance */
  li t0, MCACHECTL_IC_OFF
  csrw CSR_MCACHECTL, t0
  csrr t1, CSR_MCACHECTL
  andi t1, t1, 3
  CHECK(9, t1, MCACHECTL_IC_OFF)
  REQ(5)
  call ic_patch_fn
  CHECK(10, a0, 5)
  REQ(6)
  call ic_patch_fn
  CHECK(11, a0, 6)
  /* enabled again: FENCE.I drops the line filled before the disable (value 4) */
  li t0, MCACHECTL_EN
  csrw CSR_MCACHECTL, t0
  fence.i
  call ic_patch_fn
  CHECK(12, a0, 6)
  call ic_patch_fn
  CHECK(13, a0, 6)
  PASS

  IC_TRAP_HANDLER

  .balign 64
  .globl ic_patch_fn
ic_patch_fn:
  .option push
  .option norvc
  addi a0, zero, 1
  ret
  .option pop
  .balign 64
  .globl ic_other_fn
ic_other_fn:
  .option push
  .option norvc
  addi a0, zero, 77
  ret
  .option pop
  .balign 64

  IC_TRAP_DATA
