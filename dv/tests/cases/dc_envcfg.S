/* dc_envcfg.S: cache-block operations in U-mode under menvcfg (RISC-V CMO specification; the
 * D-cache chapter, ports with the load-store unit), without stores to AXI memory. Run by the
 * dc_envcfg test. PMP entry 0 is NAPOT over the whole address space (RWX) before U-mode.
 *   1  menvcfg = 0: cbo.clean, cbo.flush and cbo.inval in U-mode are illegal (three traps)
 *   2  CBCFE = 1: cbo.clean and cbo.flush in U-mode retire; cbo.inval (CBIE = 00) is illegal
 *   3  CBIE = 01 and 11: cbo.inval in U-mode retires
 *   4  menvcfg reads back CBIE and CBCFE; the reserved CBIE = 10 reads 00 */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t0, mcause
  li t1, 8
  beq t0, t1, 1f
  li t1, 2
  bne t0, t1, 2f
  addi s9, s9, 1
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  csrw mepc, s10
  li t1, 0x1800
  csrs mstatus, t1
  mret
2:
  li a0, 90
  j tb_exit

to_user:
  mv s10, ra
  csrw mepc, a1
  li t1, 0x1800
  csrc mstatus, t1
  mret

  .globl main
main:
  mv s11, ra
  li s9, 0
  li s0, DC_BASE + 0x600
  lw t0, 0(s0)
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  /* 1 */
  csrw menvcfg, zero
  la a1, user_all
  call to_user
  CHECK(1, s9, 3)
  /* 2 */
  li t0, 0x40
  csrw menvcfg, t0
  la a1, user_all
  call to_user
  CHECK(2, s9, 4)
  /* 3 */
  li t0, 0x10
  csrw menvcfg, t0
  la a1, user_inval
  call to_user
  CHECK(3, s9, 4)
  li t0, 0x30
  csrw menvcfg, t0
  la a1, user_inval
  call to_user
  CHECK(4, s9, 4)
  /* 4 */
  li t0, 0x70
  csrw menvcfg, t0
  csrr t1, menvcfg
  CHECK(5, t1, 0x70)
  li t0, 0x20
  csrw menvcfg, t0
  csrr t1, menvcfg
  CHECK(6, t1, 0)
  mv ra, s11
  li a0, 0
  ret

user_all:
  cbo.clean (s0)
  cbo.flush (s0)
  cbo.inval (s0)
  ecall
user_inval:
  cbo.inval (s0)
  ecall
