/* pmp_mprv.S: mstatus.MPRV with the PMP. Entry 3 is the background region (NAPOT over every
 * address, RWX), entry 0 an NA4 without permission on a data word. With MPRV = 1 (and
 * mnstatus.NMIE = 1, without which MPRV acts as 0) M-mode loads and stores are checked with
 * MPP: denied while MPP = U (also after a trap handler's MRET, which leaves MPP = U), allowed
 * with MPP = M; fetches stay M-mode. Every retired instruction is compared with the reference
 * model; the checks (cause, mtval, trap counts) follow the PMP chapter. Not compared with the
 * ISA simulator (no Smrnmi there). */
#include "ib_pmp_asm.h"

  .globl main
main:
  mv s11, ra
  la s0, d_area
  li t0, -1
  csrw pmpaddr3, t0
  CFG0(0)
  /* MPRV with NMIE = 0: no effect */
  srli t0, s0, 2
  csrw pmpaddr0, t0
  CFG0(A_NA4)
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  lw a1, 0(s0)
  EXPECT_NONE(1)
  li t0, 0x20000
  csrc mstatus, t0
  /* ---- MPRV: loads and stores checked with MPP (needs mnstatus.NMIE = 1) ---- */
  csrsi mnstatus, 8
  srli t0, s0, 2
  csrw pmpaddr0, t0
  CFG0(A_NA4)
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  lw a1, 4(s0)
  lw a1, 0(s0)
  EXPECTN(2, 1, 5, s0)
  /* MPP is U again after the handler's MRET */
  sw a1, 0(s0)
  EXPECTN(3, 1, 7, s0)
  li t0, 0x1800
  csrs mstatus, t0
  lw a1, 0(s0)
  sw a1, 0(s0)
  EXPECT_NONE(4)
  li t0, 0x20000
  csrc mstatus, t0

  /* MPRV is cleared by MRET to U mode */
  li t0, 0x20000
  csrs mstatus, t0
  ENTER_U(u_mprv)
1:
  csrr t1, mstatus
  li t0, 0x20000
  and t1, t1, t0
  CHECK(5, t1, 0)

  mv ra, s11
  li a0, 0
  ret

  .balign 4
u_mprv:
  ecall

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0, 0, 0

  .bss
  .balign 64
d_area:
  .space 64
