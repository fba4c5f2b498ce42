/* irq_amo_ncst.S: run by the irq_amo_ncst test. An AMO on non-cacheable AXI memory (memory
 * attribute region 0 over NC_BASE = DC_BASE + 0x2000, 4 KiB, set up by the region change
 * sequence at the start) whose word the interrupt handler itself writes: NAMO times the program
 * waits, runs amoadd.w of 1 to NC_BASE and stores the iteration number to `marker`. The test
 * raises the level source 1 (priority 1, direct mode, handler in ITCM) when the AMO's exclusive
 * read is on the bus, once enough cycles have passed since the last handler. The handler
 * (`csrr x20, mcycle` first) loads the word at NC_BASE and stores it plus 0x100 back (an
 * uncached read and a posted uncached store of the AMO's own word: the kept read is dropped and
 * the AMO must read again), stores it to a peripheral register (the test drops the source
 * there), counts itself in x22 and returns. x20 to x23 are the handler's (x21 PERIPH_REG, x23
 * NC_BASE, set by the program). At the end the program checks NC_BASE: the initial word + NAMO
 * + 0x100 per handler run. */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NAMO 64
#define NC_BASE (DC_BASE + 0x2000)

  .text
  irq_entry
  lw x20, 0(x23)
  addi x20, x20, 0x100
  sw x20, 0(x23)
  irq_exit_count x20

  irq_main
  li x23, NC_BASE
  nc_region0 NC_BASE
  amo_marker_loop NC_BASE, NAMO, 0
  slli t3, x22, 8
  sub t1, t1, t3
  CHECK(1, t1, 0x50002000 + NAMO)
  main_exit0

  marker_data
