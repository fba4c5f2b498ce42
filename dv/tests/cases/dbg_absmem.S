/* dbg_absmem.S: program of the abstract memory-access test (dbg_memacc). It stops at the
 * EBREAKs dbg_sync1 .. dbg_sync3, where the test (with DCTRL.EBREAKM set) accesses memory
 * through abstract commands and moves DPC past the EBREAK; the program then loads what the
 * debugger wrote, and the reference model checks every load against the debugger's writes:
 *   before sync1 the program dirties the D-cache line at DBG_AXI (AXI memory, which the test
 *   initialized) with word, halfword and byte stores;
 *   sync1: the debugger reads that line (coherent with the cache), dbg_dtcm and dbg_itcm, and
 *          writes words, halfwords and bytes into all three; the program loads them, flushes
 *          the D-cache and disables it (mcachectl.DC_EN = 0);
 *   sync2: the debugger accesses AXI memory uncached, the AXI device region, the peripheral
 *          port and the core-local page; the program stores a word into the AXI device region
 *          (DBG_AXIDEV_ST), loads the uncached words and enables the D-cache again;
 *   sync3: error cases and the busy rules; the program ends.
 * Without the debugger the first EBREAK traps (exit code 0x103). */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define DBG_AXI 0x80004000
#define DBG_AXIDEV_ST 0x60000418
#define DBG_AXIDEV_VAL 0x2468ace1

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  la s0, dbg_dtcm
  li s1, DBG_AXI
  la s2, dbg_itcm
  li t0, 0xa1b2c3d4
  sw t0, 0(s1)
  li t0, 0x0badf00d
  sw t0, 4(s1)
  li t0, 0x5566
  sh t0, 8(s1)
  li t0, 0x77
  sb t0, 11(s1)
  lw t1, 12(s1)

  .globl dbg_sync1
dbg_sync1:
  ebreak
  lw t0, 0(s0)
  lw t1, 4(s0)
  lw t2, 8(s0)
  lw t3, 12(s0)
  lw t0, 0(s1)
  lw t1, 4(s1)
  lw t2, 8(s1)
  lw t3, 12(s1)
  lw t4, 16(s1)
  lw t0, 0(s2)
  lw t1, 4(s2)
  lw t2, 8(s2)
  WHOLE(4)
  li t0, 1
  csrw 0x7c0, t0

  .globl dbg_sync2
dbg_sync2:
  ebreak
  /* an AXI device store after the debugger's AXI device write: the bus checks compare the
     program's store with its own AXI write, not with the debugger's */
  li t4, DBG_AXIDEV_ST
  li t5, DBG_AXIDEV_VAL
  sw t5, 0(t4)
  lw t0, 0x40(s1)
  lw t1, 0x44(s1)
  lw t2, 0x48(s1)
  lw t3, 0(s1)
  li t0, 3
  csrw 0x7c0, t0

  .globl dbg_sync3
dbg_sync3:
  ebreak
  lw t0, 16(s0)
  lw t1, 20(s0)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 8
  .globl dbg_itcm
dbg_itcm:
  .word 0x01234567, 0x89abcdef, 0xfedcba98, 0x76543210

  .data
  .balign 8
  .globl dbg_dtcm
dbg_dtcm:
  .word 0x11223344, 0x55667788, 0x99aabbcc, 0xddeeff00
  .word 0, 0, 0, 0
