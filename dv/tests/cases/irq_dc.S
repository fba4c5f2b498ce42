/* irq_dc.S: run by the irq_dc_lat test. Interrupt latency behind D-cache sequences: the handler
 * of the level external interrupt source 1 (priority 1, direct mode, in ITCM) starts with
 * `csrr x20, mcycle`, stores x20 to a peripheral register (the test drops the source there),
 * counts itself in x22 and returns (x20 to x22 are the handler's; the program uses none of
 * them). Four cases, each 24 times (k = 0 .. 23); every time the program prepares the D-cache,
 * waits, stores the marker (case << 8 | k) to `marker`, runs the operation, stores the marker
 * to `after` and waits for the handler (the test raises the source k cycles after the marker
 * store's retirement):
 *   1  amoadd.w of 1 to DC_BASE (cacheable AXI memory), its line flushed from the D-cache first
 *   2  cbo.flush of the line at DC_BASE + 0x100, made dirty by a store of k first
 *   3  fence.i with the two lines at DC_BASE + 0x200 and + 0x220 dirty (stores of k)
 *   4  fence.i with the 16 lines at DC_BASE + 0x400 + 32 j dirty (stores of k + j)
 * The test initializes the AXI memory (word at DC_BASE + o = 0x50000000 + o). At the end the
 * program checks the AMO word (0x50000000 + 24) and the last values stored (checks 1 to 4). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NK 24

  .text
  irq_handler_count

  irq_main
  irq_src1_on t1
  la s1, marker
  la s2, after
  li s11, 1
  li a7, NK

  /* case 1: AMO on a line not in the D-cache */
  li s9, 0
1:
  li a0, DC_BASE
  cbo.flush (a0)
  delay 100
  mark 1
  amoadd.w x0, s11, (a0)
  after_wait
  blt s9, a7, 1b

  /* case 2: CBO.FLUSH of a dirty line */
  li s9, 0
2:
  li a0, DC_BASE + 0x100
  sw s9, 0(a0)
  lw t1, 4(a0)
  delay 100
  mark 2
  cbo.flush (a0)
  after_wait
  blt s9, a7, 2b

  /* case 3: FENCE.I with two dirty lines */
  li s9, 0
3:
  li a0, DC_BASE + 0x200
  sw s9, 0(a0)
  sw s9, 32(a0)
  lw t1, 4(a0)
  lw t1, 36(a0)
  delay 100
  mark 3
  fence.i
  after_wait
  blt s9, a7, 3b

  /* case 4: FENCE.I with 16 dirty lines */
  li s9, 0
4:
  li a0, DC_BASE + 0x400
  li t3, 16
  mv t4, s9
5:
  sw t4, 0(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 5b
  li a0, DC_BASE + 0x400
  lw t1, 4(a0)
  lw t1, 4 + 32 * 15(a0)
  delay 200
  mark 4
  fence.i
  after_wait
  blt s9, a7, 4b

  csrci mstatus, 8
  li a0, DC_BASE
  lw t1, 0(a0)
  CHECK(1, t1, 0x50000000 + NK)
  lw t1, 0x100(a0)
  CHECK(2, t1, NK - 1)
  lw t1, 0x220(a0)
  CHECK(3, t1, NK - 1)
  lw t1, 0x400 + 32 * 15(a0)
  CHECK(4, t1, NK - 1 + 15)
  main_exit0

  marker_data
  .globl after
after:
  .word 0, 0
