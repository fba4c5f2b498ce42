/* dbg_absdone.S: program of the abstract-write completion test (dbg_absdone). It runs from the
 * ITCM and waits in a loop on the DTCM word dbg_go, where the test halts it (DCTRL.HALTREQ),
 * writes AXI memory through abstract commands (D-cache disabled, then enabled) and last writes
 * dbg_go = 1 through an abstract command before the resume. After the loop the program loads
 * the two words the debugger wrote into AXI memory (the reference model checks them against the
 * debugger's writes, and the program against the values the test writes) and ends with exit
 * code 0. dbg_go is 0 at the start (.bss). */
#include "ib_tb_asm.h"

#define ABS_NC   0x80007010  /* written with the D-cache disabled (uncached posted store) */
#define ABS_MISS 0x80007404  /* written with the D-cache enabled (a line not in the cache) */

  .text
  .globl main
main:
  la t1, dbg_go
  .globl dbg_wait
dbg_wait:
  lw t0, 0(t1)
  beqz t0, dbg_wait
  li s1, ABS_NC
  lw t2, 0(s1)
  CHECK(1, t2, 0x5a5a1234)
  li s1, ABS_MISS
  lw t2, 0(s1)
  CHECK(2, t2, 0x0badcafe)
  li a0, 0
  ret

  .bss
  .balign 4
  .globl dbg_go
dbg_go:
  .word 0
