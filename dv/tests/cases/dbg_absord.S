/* dbg_absord.S: program of the abstract-command ordering test (dbg_absord). It stops at the
 * EBREAKs dbg_sync1 and dbg_sync2, where the test (with DCTRL.EBREAKM set) writes AXI memory
 * through abstract commands, reads it back at once, writes once more and resumes; right after
 * each EBREAK the program loads what the debugger wrote last, then the other words, and the
 * reference model checks every load against the debugger's writes. The test initializes the
 * area at DC_BASE (word at DC_BASE + o = 0x50000000 + o).
 *   before sync1 the program stores each line's address to word 0 of the DC_WAYS lines of set 0
 *   (DC_BASE + k * DC_WAY): every way of that set dirty, so a further line of the set needs a
 *   dirty victim written back before its refill;
 *   sync1 (D-cache enabled): the debugger writes into missing lines at DC_BASE + 0x100 + 32 k
 *   (k < 8) and DC_BASE + DC_WAYS * DC_WAY (set 0), and last DC_BASE + 0x200; the program loads
 *   DC_BASE + 0x200 first; then it flushes the D-cache and disables it (mcachectl.DC_EN = 0);
 *   sync2 (D-cache disabled, uncached posted stores): the debugger writes DC_BASE + 0x400 + 4 k
 *   (k < 4), and last DC_BASE + 0x420; the program loads DC_BASE + 0x420 first, then the others.
 * Without the debugger the first EBREAK traps (exit code 0x103). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s1, DC_BASE
  li s2, DC_WAY
  mv a0, s1
  li t3, DC_WAYS
1:
  sw a0, 0(a0)
  add a0, a0, s2
  addi t3, t3, -1
  bnez t3, 1b

  .globl dbg_sync1
dbg_sync1:
  ebreak
  lw t0, 0x200(s1)
  li a0, DC_BASE + 0x100
  li t3, 8
2:
  lw t0, 0(a0)
  lw t1, 4(a0)
  lw t2, 8(a0)
  lw t4, 12(a0)
  lw t5, 16(a0)
  lw t6, 20(a0)
  lw t0, 24(a0)
  lw t1, 28(a0)
  addi a0, a0, 32
  addi t3, t3, -1
  bnez t3, 2b
  li t3, DC_WAYS
  mul t3, t3, s2
  add a0, s1, t3
  lw t0, 0(a0)
  lw t1, 8(a0)
  mv a0, s1
  li t3, DC_WAYS
3:
  lw t0, 0(a0)
  add a0, a0, s2
  addi t3, t3, -1
  bnez t3, 3b
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0

  .globl dbg_sync2
dbg_sync2:
  ebreak
  lw t0, 0x420(s1)
  lw t1, 0x400(s1)
  lw t2, 0x404(s1)
  lw t4, 0x408(s1)
  lw t5, 0x40c(s1)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret
