/* csr_b2b.S: back-to-back CSR instructions on the CSRs whose writes take effect in order without
 * a refetch: each write is followed at once by a read (or a read-modify-write) of the same CSR,
 * or of another, so that the reader is in the stage behind the writer. mscratch (all six forms,
 * chained), mepc (bit 0), mcause, mtval, mnscratch, mnepc, mncause, mcounteren, mcountinhibit,
 * mhpmevent3, mip (writes ignored), mstatus.MPIE (no refetch) and MPP (refetch); minstret and
 * minstreth written and read at once (no count in the write cycle, the carry into the upper half
 * after the read); mcycle written and read at once; mepc written then MRET at once; mtvec written
 * then ECALL at once, direct and vectored; a pending software interrupt taken at once after the
 * csrsi of mstatus.MIE (before the next instruction, even a csrci of MIE) and after the csrs of
 * mie.MSIE. The reference model checks every retirement; the CHECKs give the values of the CSR
 * chapter of the specification. */
#include "ib_tb_asm.h"

#define TMR_MSIP 0x20001010

/* Fails with exit code n when registers a and b differ. */
#define CHECK_EQ(n, a, b) \
  beq a, b, 98f;          \
  li a0, n;               \
  j tb_exit;              \
98:

  .text
  .globl trap_vector
  .balign 256
trap_vector:
  /* Exceptions and interrupts: count, record mcause and mepc; an exception returns past its
   * 4-byte instruction, an interrupt clears MSIP and returns to the interrupted instruction. */
  la t5, traps
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mcause
  sw t4, 4(t5)
  csrr t3, mepc
  sw t3, 8(t5)
  bltz t4, 1f
  addi t3, t3, 4
  csrw mepc, t3
  mret
1:
  li t4, TMR_MSIP
  sw zero, 0(t4)
  mret

  /* Second direct handler (mtvec written just before an ECALL): marks word 3 and returns past
   * the ECALL. */
  .balign 64
trap_alt:
  la t5, traps
  li t4, 0xa17
  sw t4, 12(t5)
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  /* Vector table: exceptions (entry 0) to trap_alt2, the software interrupt (entry 3) to
   * vec_soft; the others end the program. */
  .balign 64
  .option push
  .option norvc
vec_table:
  j trap_alt2
  j vec_bad
  j vec_bad
  j vec_soft
  j vec_bad
  j vec_bad
  j vec_bad
  j vec_bad
  .option pop
vec_bad:
  FAIL(90)
trap_alt2:
  la t5, traps
  li t4, 0xa27
  sw t4, 12(t5)
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret
vec_soft:
  la t5, traps
  csrr t4, mepc
  sw t4, 16(t5)
  li t4, TMR_MSIP
  sw zero, 0(t4)
  mret

  .globl main
main:
  csrsi mnstatus, 8
  /* mscratch: write then read, and a chain of read-modify-writes each reading the last write */
  li t0, 0x12345678
  csrw mscratch, t0
  csrr t1, mscratch
  CHECK(1, t1, 0x12345678)
  li t0, 0x0f0f0f0f
  li t2, 0x00ff0000
  csrrw t1, mscratch, t0
  csrrs t3, mscratch, t2
  csrrc a1, mscratch, t0
  csrrwi a2, mscratch, 0x1b
  csrrsi a3, mscratch, 0x04
  csrrci a4, mscratch, 0x03
  csrr a5, mscratch
  CHECK(2, t1, 0x12345678)
  CHECK(3, t3, 0x0f0f0f0f)
  CHECK(4, a1, 0x0fff0f0f)
  CHECK(5, a2, 0x00f00000)
  CHECK(6, a3, 0x1b)
  CHECK(7, a4, 0x1f)
  CHECK(8, a5, 0x1c)
  /* mepc (bit 0 reads zero), mcause, mtval, interleaved writes and reads */
  li t0, 0x00001235
  li t2, 0x8000000b
  csrw mepc, t0
  csrw mcause, t2
  csrr t1, mepc
  csrrw t3, mtval, t0
  csrr a1, mcause
  csrr a2, mtval
  CHECK(9, t1, 0x1234)
  CHECK(10, a1, 0x8000000b)
  CHECK(11, a2, 0x1235)
  /* Smrnmi scratch, epc, cause */
  li t0, 0xdeadbeef
  csrw mnscratch, t0
  csrr t1, mnscratch
  csrrw t3, mnepc, t0
  csrr a1, mnepc
  csrw mncause, t0
  csrr a2, mncause
  CHECK(12, t1, 0xdeadbeef)
  CHECK(13, a1, 0xdeadbeee)
  CHECK(14, a2, 0xdeadbeef)
  /* mcounteren, mcountinhibit, mhpmevent3, mip (writes ignored) */
  li t0, -1
  csrw mcounteren, t0
  csrr t1, mcounteren
  csrw mhpmevent3, t0
  csrr t3, mhpmevent3
  csrw mip, t0
  csrr a1, mip
  csrw mcounteren, zero
  csrr a2, mcounteren
  CHECK(15, t1, 0x7ff)
  CHECK(16, t3, 0x1f)
  CHECK(17, a1, 0)
  CHECK(18, a2, 0)
  csrwi mcountinhibit, 4
  csrr t1, mcountinhibit
  csrwi mcountinhibit, 0
  csrr t3, mcountinhibit
  CHECK(19, t1, 4)
  CHECK(20, t3, 0)
  /* minstret: the write does not count itself; a read returns the instructions before it */
  li t0, 100
  csrw minstret, t0
  csrr t1, minstret
  csrr t3, minstret
  CHECK(21, t1, 100)
  CHECK(22, t3, 101)
  /* minstreth: the lower half all ones, the upper half written, then the carry after a read */
  li t0, -1
  csrw minstret, t0
  csrwi minstreth, 5
  csrr t1, minstret
  csrr t3, minstreth
  csrr a1, minstret
  CHECK(23, t1, 0xffffffff)
  CHECK(24, t3, 6)
  CHECK(25, a1, 1)
  /* mcycle written, read at once: counts from the written value after the write cycle */
  csrw mcycle, zero
  csrr t1, mcycle
  csrwi mcycleh, 3
  csrr t3, mcycleh
  sltiu t1, t1, 8
  CHECK(26, t1, 1)
  CHECK(27, t3, 3)
  /* mstatus: MPIE written (no refetch) and read at once; MPP = U written (refetch) and read */
  li t0, 0x80
  csrs mstatus, t0
  csrr t1, mstatus
  andi t1, t1, 0x88
  CHECK(28, t1, 0x80)
  li t0, 0x1800
  csrc mstatus, t0
  csrr t1, mstatus
  and t1, t1, t0
  CHECK(29, t1, 0)
  csrs mstatus, t0
  csrr t1, mstatus
  and t1, t1, t0
  CHECK(30, t1, 0x1800)
  /* mepc written, MRET at once (MPP = M, MIE stays 0 with MPIE = 0) */
  li t0, 0x80
  csrc mstatus, t0
  la t0, 1f
  csrw mepc, t0
  mret
  FAIL(31)
1:
  /* mtvec written, ECALL at once: direct to trap_alt, then vectored (exceptions at the base) */
  la t0, trap_alt
  csrw mtvec, t0
  ecall
  la t5, traps
  lw t1, 12(t5)
  CHECK(32, t1, 0xa17)
  la t0, vec_table + 1
  csrw mtvec, t0
  ecall
  lw t1, 12(t5)
  CHECK(33, t1, 0xa27)
  /* Vectored software interrupt: MSIP pending, mie.MSIE set, then MIE set and cleared at once:
   * the interrupt is taken between the two (mepc = the csrci). */
  li t0, TMR_MSIP
  li t1, 1
  sw t1, 0(t0)
  lw t1, 0(t0)
  csrsi mie, 8
  csrsi mstatus, 8
2:
  csrci mstatus, 8
  lw t1, 16(t5)
  la t3, 2b
  CHECK_EQ(34, t1, t3)
  /* MIE set, MSIE clear: the interrupt is taken at once after csrs mie (mepc = the addi) */
  csrci mie, 8
  li t0, TMR_MSIP
  li t1, 1
  sw t1, 0(t0)
  lw t1, 0(t0)
  sw zero, 16(t5)
  csrsi mstatus, 8
  li t0, 8
  csrs mie, t0
3:
  addi a1, zero, 1
  csrci mstatus, 8
  lw t1, 16(t5)
  la t3, 3b
  CHECK_EQ(35, t1, t3)
  csrci mie, 8
  /* mtvec back to the direct handler, ECALL at once */
  la t0, trap_vector
  csrw mtvec, t0
  ecall
  lw t1, 0(t5)
  CHECK(36, t1, 1)
  lw t1, 4(t5)
  CHECK(37, t1, 11)
  PASS

  .data
  .balign 4
traps:
  .word 0, 0, 0, 0, 0
