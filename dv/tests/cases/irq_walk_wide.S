/* irq_walk_wide.S: run by the irq_walk_wide test. FENCE.I and the whole D-cache clean of
 * mcachectl (OP 2, DC_BUSY polled) under interrupt handlers that make many lines dirty: the
 * handler of the level source 1 (priority 1, direct mode, in ITCM; `csrr x20, mcycle` first)
 * stores its run number (x22 + 1) to word 0 of each of the NH lines at HLINES + 32 k (cacheable
 * AXI memory, in the cache: store hits that make NH lines dirty at every take), stores x20 to
 * a peripheral register (the test drops the source there), counts itself in x22 and returns.
 * x20 to x26 are the handler's (x21 PERIPH_REG, x23 HLINES, set by the program). The program
 * first loads every line it and the handler store to (they stay in the cache: the two groups
 * of lines are in different sets), then NROUND rounds r = 1 .. NROUND: a store of r << 16 | j
 * to word 0 of each of the 16 lines at LINES + 32 j; in odd rounds fence.i (fence_pc); in even
 * rounds a write of mcachectl with OP 2 (csr_clean_pc) and a loop that reads mcachectl until
 * DC_BUSY is clear (poll_done after it); then a store of r to the peripheral register MARKER.
 * At the end the program checks the last round's words. */
#include "ib_tb_asm.h"
#include "ib_irq_asm.h"
#include "ib_dc_asm.h"

#define NROUND 24
#define NH 16
#define LINES (DC_BASE + 0x1000)
#define HLINES (DC_BASE + 0x2200)
#define R_MARKER 8 /* PERIPH_REG + 8: the round's marker */
#define MCACHECTL_CLEAN 0x23 /* OP 2 (D-cache clean-all), DC_EN and IC_EN kept set */
#define DC_BUSY 0x200

  .text
  irq_entry
  addi x24, x22, 1
  mv x25, x23
  li x26, NH
7:
  sw x24, 0(x25)
  addi x25, x25, 32
  addi x26, x26, -1
  bnez x26, 7b
  irq_exit_count x20

  irq_main
  li x23, HLINES
  li a0, LINES
  li a1, HLINES
  li t3, 16
1:
  lw t0, 0(a0)
  lw t0, 0(a1)
  addi a0, a0, 32
  addi a1, a1, 32
  addi t3, t3, -1
  bnez t3, 1b
  irq_src1_on t1
  li s1, 1
  li s2, NROUND
2:
  li a0, LINES
  slli t4, s1, 16
  li t3, 16
3:
  sw t4, 0(a0)
  addi t4, t4, 1
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 3b
  andi t0, s1, 1
  beqz t0, 4f
  .globl fence_pc
fence_pc:
  fence.i
  j 6f
4:
  li t0, MCACHECTL_CLEAN
  .globl csr_clean_pc
csr_clean_pc:
  csrw 0x7c0, t0
5:
  csrr t0, 0x7c0
  andi t0, t0, DC_BUSY
  bnez t0, 5b
  .globl poll_done
poll_done:
  nop
6:
  sw s1, R_MARKER(x21)
  addi s1, s1, 1
  ble s1, s2, 2b

  csrci mstatus, 8
  li a0, LINES
  lw t1, 0(a0)
  CHECK(1, t1, (NROUND << 16))
  lw t1, 32 * 15(a0)
  CHECK(2, t1, (NROUND << 16) + 15)
  main_exit0
