/* dbg_run.S: program of the run-control test (dbg_run). The test (DCTRL.EBREAKM set) halts it
 * at the EBREAKs dbg_sync1 .. dbg_sync3 and moves DPC:
 *   sync1, sync2: mcycle read just before and just after each (the test holds the halts with
 *          STOPCOUNT 0, then 1, and checks the differences from the retirement records);
 *   sync3: the test resumes at dbg_skip_to instead of after the EBREAK (the FAIL is skipped);
 *   dbg_wfi: WFI with no interrupt enabled, so that only the debugger's halt ends the wait;
 *   dbg_ebu1, dbg_ebu2: EBREAKs in U-mode, the first with DCTRL.EBREAKU (halt, PRV U), the
 *          second without (breakpoint exception from U-mode; the handler returns to M-mode
 *          at u_done).
 * Without the debugger the first EBREAK traps (exit code 0x103). */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  .globl dbg_cyc0
dbg_cyc0:
  csrr s5, mcycle
  .globl dbg_sync1
dbg_sync1:
  ebreak
  .globl dbg_cyc1
dbg_cyc1:
  csrr s6, mcycle
  .globl dbg_cyc2
dbg_cyc2:
  csrr s5, mcycle
  .globl dbg_sync2
dbg_sync2:
  ebreak
  .globl dbg_cyc3
dbg_cyc3:
  csrr s6, mcycle
  .globl dbg_sync3
dbg_sync3:
  ebreak
  FAIL(1)

  .balign 4
  .globl dbg_skip_to
dbg_skip_to:
  csrw mie, zero
  .globl dbg_wfi
dbg_wfi:
  wfi
  /* PMP entry 0 over everything with R, W, X; to U-mode at u_code */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, u_code
  csrw mepc, t0
  mret
u_code:
  .globl dbg_ebu1
dbg_ebu1:
  ebreak
  .globl dbg_ebu2
dbg_ebu2:
  ebreak
  FAIL(2)
  .globl u_done
u_done:
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* Trap handler: a breakpoint from U-mode returns to M-mode at u_done; anything else ends the
 * program with 0x100 + mcause. */
  .balign 4
  .globl trap_vector
trap_vector:
  csrr t0, mcause
  li t1, 3
  bne t0, t1, 1f
  csrr t0, mstatus
  li t1, 0x1800
  and t0, t0, t1
  bnez t0, 1f
  csrs mstatus, t1
  la t0, u_done
  csrw mepc, t0
  mret
1:
  csrr a0, mcause
  addi a0, a0, 0x100
  j tb_exit
