/* irq_dc_load.S: run by the irq_dc_load test. FENCE.I behind dirty D-cache lines under an
 * interrupt load: the handler of the level external interrupt source 1 (priority 1, direct
 * mode, in ITCM) stores mcycle to a peripheral register (the test drops the source there),
 * counts itself in x22 and returns (x20 to x22 are the handler's; the program uses none of
 * them). NIT times the program makes the 16 lines at DC_BASE + 0x400 + 32 j dirty (stores of
 * k + j, k the iteration), stores the marker 0x100 | k to `marker`, runs fence.i, stores
 * 0x200 | k to `marker` and waits; the test raises the source again about 20 cycles after each
 * handler's return from the first marker until the second. At the end the program checks the
 * last values stored (checks 1 and 2) and that each line was written back (check 3: the test
 * reads the AXI memory model at each second marker instead, see the test). */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NIT 6

  .text
  irq_handler_count

  irq_main
  irq_src1_on t1
  la s1, marker
  li s9, 0
  li a7, NIT
1:
  li a0, DC_BASE + 0x400
  li t3, 16
  mv t4, s9
2:
  sw t4, 0(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 2b
  delay 100
  li t0, 0x100
  or t0, t0, s9
  sw t0, 0(s1)
  fence.i
  li t0, 0x200
  or t0, t0, s9
  sw t0, 0(s1)
  delay 300
  addi s9, s9, 1
  blt s9, a7, 1b

  csrci mstatus, 8
  li a0, DC_BASE
  lw t1, 0x400(a0)
  CHECK(1, t1, NIT - 1)
  lw t1, 0x400 + 32 * 15(a0)
  CHECK(2, t1, NIT - 1 + 15)
  main_exit0

  marker_data
