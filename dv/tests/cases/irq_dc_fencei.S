/* irq_dc_fencei.S: run by the irq_dc_fencei test. FENCE.I under interrupt handlers that
 * store to cacheable memory: the handler of the level external interrupt source 1 (priority 1,
 * direct mode, in ITCM) stores to a peripheral register (an event), swaps t0 with mscratch
 * (the address of its save area in DTCM), saves t1 and t2 there, increments the word COUNT in
 * cacheable AXI memory (a load, an add, a store: the line becomes dirty at every take),
 * restores the registers, stores to PERIPH_REG (the test drops the source there) and returns.
 * x21 holds PERIPH_REG (the program uses it for nothing else). NROUND rounds r = 1 .. NROUND:
 * a store of r << 16 | j to word 0 of each of the 16 lines at LINES + 32 j, fence.i, a store of
 * r to the peripheral register MARKER. The test raises no interrupt in round 1, and from the
 * first marker on raises the source again a number of cycles after each handler's last store.
 * At the end the program checks the last round's words and that COUNT is still readable. */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"

#define NROUND 6
#define LINES 0x80090000
#define COUNT 0x800B0000
#define R_EVENT 4  /* PERIPH_REG + 4: the handler's first store */
#define R_MARKER 8 /* PERIPH_REG + 8: the round's marker */

  .text
  .balign 4
  .globl irq_handler
irq_handler:
  sw x0, R_EVENT(x21)
  csrrw t0, mscratch, t0
  sw t1, 0(t0)
  sw t2, 4(t0)
  li t1, COUNT
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  lw t1, 0(t0)
  lw t2, 4(t0)
  csrrw t0, mscratch, t0
  sw x0, 0(x21)
  .globl irq_ret
irq_ret:
  mret

  .globl main
main:
  mv s0, ra
  li x21, PERIPH_REG
  la t0, save_area
  csrw mscratch, t0
  irq_src1_on t1
  li s1, 1
  li s2, NROUND
1:
  li a0, LINES
  slli t4, s1, 16
  li t3, 16
2:
  sw t4, 0(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 2b
  .globl fence_pc
fence_pc:
  fence.i
  sw s1, R_MARKER(x21)
  addi s1, s1, 1
  ble s1, s2, 1b

  csrci mstatus, 8
  li a0, LINES
  lw t1, 0(a0)
  CHECK(1, t1, (NROUND << 16))
  lw t1, 32 * 15(a0)
  CHECK(2, t1, (NROUND << 16) + 15)
  main_exit0

  .data
  .balign 8
save_area:
  .word 0, 0
