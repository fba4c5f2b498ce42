/* irq_cbo_dirty.S: run by the irq_cbo_dirty test. cbo.clean and cbo.flush of a line that the
 * interrupt handler makes dirty again at every take: the handler of the level source 1
 * (priority 1, direct mode, handler in ITCM; `csrr x20, mcycle` first) adds 1 to word 0 of the
 * line at CBO_ADDR (cacheable AXI memory: a load, an add, a store), stores x20 to a peripheral
 * register (the test drops the source there), counts itself in x22 and returns. x20 to x25 are
 * the handler's (x21 PERIPH_REG, x23 CBO_ADDR, set by the program). The program, NCBO times: a
 * store of the iteration number to word 1 of the line (the line dirty), a pause, cbo.clean
 * (even iterations, at cbo_clean_pc) or cbo.flush (odd ones, at cbo_flush_pc) of the line, the
 * iteration number stored to `marker`. The test raises the source while a CBO's write-back is on
 * the bus, once enough cycles have passed since the last handler. At the end the program checks
 * word 1 (the last iteration number). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NCBO 64
#define CBO_ADDR (DC_BASE + 0x3000)

  .text
  irq_entry
  lw x25, 0(x23)
  addi x25, x25, 1
  sw x25, 0(x23)
  irq_exit_count x20

  irq_main
  li x23, CBO_ADDR
  irq_src1_on t1
  la s1, marker
  li a0, CBO_ADDR
  li a7, NCBO
  li s2, 0
1:
  sw s2, 4(a0)
  delay 50
  andi t0, s2, 1
  bnez t0, 2f
  .globl cbo_clean_pc
cbo_clean_pc:
  cbo.clean (a0)
  j 3f
2:
  .globl cbo_flush_pc
cbo_flush_pc:
  cbo.flush (a0)
3:
  sw s2, 0(s1)
  addi s2, s2, 1
  blt s2, a7, 1b

  csrci mstatus, 8
  lw t1, 4(a0)
  CHECK(1, t1, NCBO - 1)
  main_exit0

  marker_data
