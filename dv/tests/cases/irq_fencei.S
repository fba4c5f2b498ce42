/* irq_fencei.S: run by the irq_fencei test. Forward progress of FENCE.I under interrupts: the
 * handler of the level external interrupt source 1 (priority 1, direct mode, in ITCM) is
 * `csrr x20, mcycle`, a store of x20 to a peripheral register (the test drops the source
 * there), a count in x22 and `mret`. Three rounds r = 1, 2, 3 with 2, 16 and 16 dirty lines:
 * the program stores r to `start`, then r << 16 | j to word 0 and word 7 of line j at
 * DC_BASE + 0x1000 + 32 j (write-allocate: the lines are filled from AXI memory and made
 * dirty), waits for the fills, runs FENCE.I and stores r to `done`. From the start store the
 * test raises the source again about 20 cycles after each handler's return until the done store
 * retires (so the interrupts already arrive when the FENCE.I starts), then checks that the AXI
 * memory holds the stored words. */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

  /* round r: start store, n dirty lines, FENCE.I, done store */
  .macro round r, n
  li t0, \r
  sw t0, 0(s1)
  li a0, DC_BASE + 0x1000
  li t3, \n
  li t4, (\r << 16)
1:
  sw t4, 0(a0)
  sw t4, 28(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 1b
  li a0, DC_BASE + 0x1000
  li t3, \n
2:
  lw t1, 4(a0)
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 2b
  li t2, 200
3:
  addi t2, t2, -1
  bnez t2, 3b
  fence.i
  li t0, \r
  sw t0, 0(s2)
  .endm

  .text
  irq_handler_count

  irq_main
  irq_src1_on t1
  la s1, start
  la s2, done
  round 1, 2
  round 2, 16
  round 3, 16
  csrci mstatus, 8
  li a0, DC_BASE + 0x1000
  lw t1, 28(a0)
  CHECK(1, t1, 0x30000)
  main_exit0

  .data
  .balign 8
  .globl start
start:
  .word 0, 0
  .globl done
done:
  .word 0, 0
