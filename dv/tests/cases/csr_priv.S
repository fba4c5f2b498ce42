/* csr_priv.S: CSR instructions (all six forms, rd = x0 and rs1 = x0 variants) on mscratch,
 * mtvec (direct and vectored: exceptions go to the base), mepc (bit 0 reads zero), mcause and
 * mtval; machine information CSRs; mcountinhibit stopping mcycle and minstret; mcounteren gating
 * U-mode reads of cycle and instret; U-mode entry by MRET with MPP and MPIE/MIE handling; mret
 * refetch; minstret and mcycle writes. */
#include "ib_tb_asm.h"

  .text
  .globl trap_vector
  .balign 256
trap_vector:
  /* Exceptions (direct and vectored mode): count, return after the instruction, in M mode. */
  la t5, traps
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mcause
  sw t4, 4(t5)
  li t4, 0x1800
  csrs mstatus, t4
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  .globl main
main:
  li t0, 0x3fffffff
  csrw pmpaddr0, t0
  li t0, 0x0f
  csrw pmpcfg0, t0
  /* mscratch: all forms */
  li t0, 0xa5a5a5a5
  csrrw t1, mscratch, t0
  csrr t1, mscratch
  CHECK(1, t1, 0xa5a5a5a5)
  li t0, 0x0000ffff
  csrrs t1, mscratch, t0
  CHECK(2, t1, 0xa5a5a5a5)
  csrrc t1, mscratch, t0
  CHECK(3, t1, 0xa5a5ffff)
  csrr t1, mscratch
  CHECK(4, t1, 0xa5a50000)
  csrrwi t1, mscratch, 0x15
  csrrsi t1, mscratch, 0x0a
  CHECK(5, t1, 0x15)
  csrrci t1, mscratch, 0x01
  CHECK(6, t1, 0x1f)
  csrrs t1, mscratch, zero
  CHECK(7, t1, 0x1e)
  csrw mscratch, zero
  csrr t1, mscratch
  CHECK(8, t1, 0)
  /* mepc bit 0, mcause, mtval */
  li t0, 0x1235
  csrw mepc, t0
  csrr t1, mepc
  CHECK(9, t1, 0x1234)
  li t0, 0x8000000b
  csrw mcause, t0
  csrr t1, mcause
  CHECK(10, t1, 0x8000000b)
  li t0, 0xdeadbeef
  csrw mtval, t0
  csrr t1, mtval
  CHECK(11, t1, 0xdeadbeef)
  /* machine information */
  csrr t1, mhartid
  CHECK(12, t1, 0)
  csrr t1, mvendorid
  csrr t1, marchid
  csrr t1, mimpid
  csrr t1, misa
  /* vectored mtvec: an exception still goes to the base */
  la t0, trap_vector
  ori t0, t0, 1
  csrw mtvec, t0
  csrr t1, mtvec
  la t2, trap_vector + 1
  li a0, 13
  bne t1, t2, tb_exit
  ecall
  la t5, traps
  lw t4, 0(t5)
  CHECK(14, t4, 1)
  la t0, trap_vector
  csrw mtvec, t0
  /* mcountinhibit stops mcycle and minstret */
  csrwi mcountinhibit, 5
  csrr t0, mcycle
  csrr t2, minstret
  nop
  nop
  csrr t1, mcycle
  csrr t3, minstret
  /* the model checks both reads exactly (counters stopped); the differences go to result words
   * rather than into a branch, so that the control flow does not depend on counter values */
  sub t0, t1, t0
  sub t2, t3, t2
  RESULT(0, t0)
  RESULT(1, t2)
  csrwi mcountinhibit, 0
  csrr t1, mcountinhibit
  CHECK(15, t1, 0)
  /* mcycle runs again */
  csrr t0, mcycle
  nop
  nop
  nop
  csrr t1, mcycle
  beq t0, t1, fail
  /* U mode: cycle readable only with mcounteren.CY */
  csrw mcounteren, zero
  li t0, 0x1800
  csrc mstatus, t0
  la t0, 1f
  csrw mepc, t0
  mret
1:
  rdcycle t1
  ecall
  la t5, traps
  lw t4, 0(t5)
  CHECK(16, t4, 3)
  csrwi mcounteren, 5
  li t0, 0x1800
  csrc mstatus, t0
  la t0, 2f
  csrw mepc, t0
  mret
2:
  rdcycle t1
  rdinstret t1
  ecall
  la t5, traps
  lw t4, 0(t5)
  CHECK(17, t4, 4)
  /* MRET restores MIE from MPIE and sets MPIE */
  li t0, 0x88
  csrc mstatus, t0
  li t0, 0x1880
  csrs mstatus, t0
  la t0, 3f
  csrw mepc, t0
  mret
3:
  csrr t1, mstatus
  andi t1, t1, 0x88
  CHECK(18, t1, 0x88)
  csrci mstatus, 8
  /* counter writes */
  li t0, 1000
  csrw minstret, t0
  csrw mcycle, t0
  csrr t1, minstret
  csrr t1, mcycle
  csrw mhpmevent3, zero
  csrr t1, mhpmevent3
  CHECK(19, t1, 0)
  li a0, 0
  ret
fail:
  FAIL(99)

  .data
  .balign 4
traps:
  .word 0, 0
