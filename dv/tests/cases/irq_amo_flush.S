/* irq_amo_flush.S: run by the irq_amo_flush test. An AMO and an LR/SC increment on cacheable AXI
 * memory whose line the interrupt handler itself removes or cleans: the handler of the level
 * source 1 (priority 1, direct mode, handler in ITCM; `csrr x20, mcycle` first) runs
 * cbo.flush of the line of AMO_ADDR at its even runs and cbo.clean of it at its odd runs (x22
 * counts the runs), stores x20 to a peripheral register (the test drops the source there),
 * counts itself in x22 and returns. x20 to x25 are the handler's (x21 PERIPH_REG, x23 AMO_ADDR,
 * set by the program). The program: NAMO times cbo.flush of the line, a pause, amoadd.w of 1
 * to AMO_ADDR, the iteration number stored to `marker` (amo_marker_loop); then NLRSC times
 * cbo.flush of the line, a pause, an LR.W / SC.W increment of AMO_ADDR + 4 (retried while the
 * SC fails), the iteration number stored to `marker`. Every AMO and LR misses, so each starts a
 * refill of the line; the test raises the source at such a refill once enough cycles have
 * passed since the last handler. At the end the program checks both words (their initial
 * values + NAMO and + NLRSC). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NAMO 48
#define NLRSC 48
#define AMO_ADDR (DC_BASE + 0x3000)

  .text
  irq_entry
  andi x25, x22, 1
  bnez x25, 5f
  cbo.flush (x23)
  j 6f
5:
  cbo.clean (x23)
6:
  irq_exit_count x20

  irq_main
  li x23, AMO_ADDR
  amo_marker_loop AMO_ADDR, NAMO, 1
  CHECK(1, t1, 0x50003000 + NAMO)

  csrsi mstatus, 8
  li a0, AMO_ADDR + 4
  li a7, NLRSC
  li s2, 0
3:
  cbo.flush (a0)
  delay 50
4:
  lr.w t0, (a0)
  addi t0, t0, 1
  sc.w t3, t0, (a0)
  bnez t3, 4b
  sw s2, 0(s1)
  addi s2, s2, 1
  blt s2, a7, 3b

  csrci mstatus, 8
  lw t1, 0(a0)
  CHECK(2, t1, 0x50003004 + NLRSC)
  main_exit0

  marker_data
