/* irq_amo_evict.S: run by the irq_amo_evict test. An AMO on cacheable AXI memory whose line an
 * interrupt handler evicts: NAMO times the program flushes the line of AMO_ADDR (cbo.flush, so
 * that the AMO misses), waits, runs amoadd.w of 1 to AMO_ADDR and stores the iteration number
 * to `marker`. The test raises the level source 1 (priority 1, direct mode, handler in ITCM)
 * when the AMO's refill read is on the bus, so the interrupt is taken while the AMO waits for
 * its refill. The handler (`csrr x20, mcycle` first) loads one word from each of 2 * DC_WAYS
 * other lines of the AMO's set (AMO_ADDR + k * DC_WAY: misses that replace the set's lines),
 * stores the last word to a peripheral register (the test drops the source there), counts
 * itself in x22 and returns. x20 to x26 are the handler's (x21 PERIPH_REG, x23 AMO_ADDR, x24
 * DC_WAY, set by the program). At the end the program checks AMO_ADDR (initial word + NAMO). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NAMO 16
#define AMO_ADDR (DC_BASE + 0x3000)

  .text
  irq_entry
  mv x25, x23
  li x20, 2 * DC_WAYS
3:
  add x25, x25, x24
  lw x26, 0(x25)
  addi x20, x20, -1
  bnez x20, 3b
  irq_exit_count x26

  irq_main
  li x23, AMO_ADDR
  li x24, DC_WAY
  amo_marker_loop AMO_ADDR, NAMO, 1
  CHECK(1, t1, 0x50003000 + NAMO)
  main_exit0

  marker_data
