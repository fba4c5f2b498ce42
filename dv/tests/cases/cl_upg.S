/* cl_upg.S: latency of a store to a line Modified in the other core (the measurement monitor of
 * the cluster bench, mode 2: from the store's L1 miss to the answer that makes the line unique,
 * bound 40 cycles). N lines of one block. Turn 1: core 1 stores 0x1A000000 | k to word 0 of
 * line k (the lines become Modified in core 1). Turn 2: core 0 stores 0x0B000000 | k to word 1
 * of line k, one store at a time (fence rw, rw after each: the fence waits for the upgrade), so
 * that each is a ReadUnique whose snoop takes core 1's dirty line. Turn 3: core 1 stores
 * 0x1C000000 | k to word 2 of line k in the same way (core 0 now holds them Modified). The
 * other core waits at a barrier during each turn. Checks 1 to 3: both cores read the three
 * words of every line. For the bench: cl_perf_mode 2, the block, N lines per core. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define UPG_BASE 0x80280000
#define N 16

  .globl cl_perf_mode
  .set cl_perf_mode, 2
  .globl cl_perf_base
  .set cl_perf_base, UPG_BASE
  .globl cl_perf_size
  .set cl_perf_size, N * 32
  .globl cl_perf_lines
  .set cl_perf_lines, N

/* Stores tag | k to word w of line k of the block, each followed by fence rw, rw. */
  .macro upg_turn tag, w
  li t1, 0
  li t3, UPG_BASE
1:
  li t2, \tag
  or t2, t2, t1
  sw t2, (4 * \w)(t3)
  fence rw, rw
  addi t3, t3, 32
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 1b
  .endm

/* Check n: word w of line k of the block is tag | k. */
  .macro upg_check n, tag, w
  li t1, 0
  li t3, UPG_BASE
1:
  li t2, \tag
  or t2, t2, t1
  lw t0, (4 * \w)(t3)
  beq t0, t2, 2f
  FAIL(\n)
2:
  addi t3, t3, 32
  addi t1, t1, 1
  li t0, N
  blt t1, t0, 1b
  .endm

  .text
  .globl main
main:
  CL_INIT
  li s1, 1
  beqz s11, 1f
  upg_turn 0x1A000000, 0
1:
  CL_BARRIER(s1)       /* end of turn 1 */
  li s1, 2
  bnez s11, 2f
  upg_turn 0x0B000000, 1
2:
  CL_BARRIER(s1)       /* end of turn 2 */
  li s1, 3
  beqz s11, 3f
  upg_turn 0x1C000000, 2
3:
  CL_BARRIER(s1)       /* end of turn 3 */
  fence r, r
  upg_check 1, 0x1A000000, 0
  upg_check 2, 0x0B000000, 1
  upg_check 3, 0x1C000000, 2
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
