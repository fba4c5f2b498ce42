/* irq_dc_x.S: run by the irq_dc_xlat test. Interrupt latency behind exclusive accesses on
 * non-cacheable AXI memory (memory attribute region 0 over NC_BASE = DC_BASE + 0x2000, 4 KiB, set
 * up by the region change sequence at the start): the handler of the level external interrupt
 * source 1 (priority 1, direct mode, in ITCM) starts with `csrr x20, mcycle`, stores x20 to a
 * peripheral register (the test drops the source there), counts itself in x22 and returns (x20
 * to x22 are the handler's; the program uses none of them). Two cases, each 24 times (k = 0 ..
 * 23); every time the program waits, stores the marker (case << 8 | k) to `marker`, runs the
 * operation, stores the marker to `after` and waits for the handler (the test raises the source
 * k cycles after the marker store's retirement):
 *   1  amoadd.w of 1 to NC_BASE (an exclusive read, the AMO ALU, an exclusive write)
 *   2  an LR.W/SC.W increment of NC_BASE + 0x40, retried until the SC succeeds
 * The test initializes the AXI memory (word at DC_BASE + o = 0x50000000 + o). At the end the
 * program checks both words (initial word + 24; checks 1 and 2). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NK 24
#define NC_BASE (DC_BASE + 0x2000)

  .text
  irq_handler_count

  irq_main
  nc_region0 NC_BASE
  irq_src1_on t1
  la s1, marker
  la s2, after
  li s11, 1
  li a7, NK

  /* case 1: AMO on non-cacheable AXI memory */
  li s9, 0
1:
  li a0, NC_BASE
  delay 100
  mark 1
  amoadd.w x0, s11, (a0)
  after_wait
  blt s9, a7, 1b

  /* case 2: LR/SC increment on non-cacheable AXI memory */
  li s9, 0
2:
  li a0, NC_BASE + 0x40
  delay 100
  mark 2
3:
  lr.w t1, (a0)
  addi t1, t1, 1
  sc.w t3, t1, (a0)
  bnez t3, 3b
  after_wait
  blt s9, a7, 2b

  csrci mstatus, 8
  li a0, NC_BASE
  lw t1, 0(a0)
  CHECK(1, t1, 0x50000000 + 0x2000 + NK)
  lw t1, 0x40(a0)
  CHECK(2, t1, 0x50000000 + 0x2040 + NK)
  main_exit0

  marker_data
  .globl after
after:
  .word 0, 0
