/* ic_half.S: mispredicts into the last block of a cached line whose next line is absent (test
 * ic_half, code in AXI memory, memory at a fixed latency). Four rounds r = 0..3, each with its own
 * target line (half_fn<r>, alone in its 256-byte block: the target line, then its next line) and
 * its own cold branch: the call warms the target line (it runs through the line and its next line,
 * so both are cached), micinval invalidates the next line, then the conditional branch
 * half_br<r> (t0 nonzero), never seen by the predictor (predicted not taken), is taken to half_tgt<r> at offset
 * 24, the last block of the line: an EX redirect whose lower block hits and whose upper block
 * (the next line's first block) misses. The test class measures, per round, the cycles from the
 * branch's retirement to the target's and, on the fetch port, from the target block's grant to
 * its response. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#define ROUND(r)                 \
  jal ra, half_fn##r;            \
  la t0, half_fn##r + 32;        \
  csrw CSR_MICINVAL, t0;         \
  la ra, 1f;                     \
  .globl half_br##r;             \
half_br##r:                      \
  bnez t0, half_tgt##r;          \
  li a0, 0;                      \
1:

#define FN(r)                    \
  .balign 256;                   \
  .globl half_fn##r;             \
half_fn##r:                      \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  .globl half_tgt##r;            \
half_tgt##r:                     \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  addi a0, a0, 1;                \
  ret

  .text
  .globl main
main:
  li a0, 0
  ROUND(0)
  ROUND(1)
  ROUND(2)
  ROUND(3)
  /* Each round: 10 additions by the call, 4 by the branch's path. */
  CHECK(1, a0, 4 * 14)
  PASS

  IC_TRAP_HANDLER

  .section .text.half, "ax"
  .option push
  .option norvc
  FN(0)
  FN(1)
  FN(2)
  FN(3)
  .balign 256
  .option pop

  IC_TRAP_DATA
