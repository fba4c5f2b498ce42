/* local_faults.S: accesses that the core-local register block refuses with an access fault
 * (registers chapter: load access fault 5 or store access fault 7, mtval = the address), each
 * checked here for mcause and mtval and by the scoreboard against the reference model's
 * prediction; the handler skips the instruction. In M-mode: a byte load and a halfword load
 * at offsets that are not word aligned, and a byte store at offset 1 (timer page); a word load
 * past the timer page's last register (offset 0x018); a word load of the interrupt controller's
 * bitmap word of sources 32 to 63 in channel (16 sources; ftl has it, so the load is answered
 * there); a word load and a word store in pages without a unit (pages 6 and 14). In U-mode
 * (PMP entry 0 over everything, RWX): a word load and a word store of the timer page. A load
 * of PRESCALE in M-mode is answered. An ECALL from U-mode returns to M-mode after it. Not
 * compared with Spike (no core-local block there). */
#include "ib_tb_asm.h"

  /* every faulting access is a 4-byte instruction: the handler skips 4 bytes */
  .option norvc

#define TMR_BASE 0x20001000
#define IRQ_BASE 0x20000000
#define PAGE6 0x20006000
#define PAGE14 0x2000e000

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t4, mcause
  addi t4, t4, -8
  bnez t4, 1f
  /* ECALL from U-mode: back to M-mode after it */
  li t4, 0x1800
  csrs mstatus, t4
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret
1:
  TRAP_RECORD_SKIP4(trap_rec)

/* One trap with cause and mtval (register treg) expected since the last check. */
#define EXPECT(n, cause, treg) \
  la t5, trap_rec;             \
  lw t4, 0(t5);                \
  CHECK(n, t4, 1);             \
  sw zero, 0(t5);              \
  lw t4, 4(t5);                \
  CHECK(n, t4, cause);         \
  lw t4, 8(t5);                \
  li a0, n;                    \
  bne t4, treg, tb_exit

#define EXPECT_NONE(n)         \
  la t5, trap_rec;             \
  lw t4, 0(t5);                \
  CHECK(n, t4, 0)

  .globl main
main:
  li s0, TMR_BASE
  addi s1, s0, 0x15
  lb a1, 0(s1)
  EXPECT(1, 5, s1)
  addi s1, s0, 0x16
  lh a1, 0(s1)
  EXPECT(2, 5, s1)
  addi s1, s0, 0x11
  sb zero, 0(s1)
  EXPECT(3, 7, s1)
  addi s1, s0, 0x18
  lw a1, 0(s1)
  EXPECT(4, 5, s1)
  li s1, IRQ_BASE + 0x14
  lw a1, 0(s1)
#ifdef IB_TB_SMALL_TCM
  EXPECT(5, 5, s1)
#else
  EXPECT_NONE(5)
#endif
  li s1, PAGE6
  lw a1, 0(s1)
  EXPECT(6, 5, s1)
  li s1, PAGE14 + 0x10
  sw a1, 0(s1)
  EXPECT(7, 7, s1)
  /* answered: PRESCALE (reset 0) */
  lw a1, 0x14(s0)
  EXPECT_NONE(8)
  CHECK(9, a1, 0)
  /* U-mode: PMP entry 0 NAPOT over everything, RWX; MPP = U, then MRET to u_code */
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
  addi s1, s0, 0x14
  lw a1, 0(s1)
  EXPECT(10, 5, s1)
  sw zero, 0(s0)
  EXPECT(11, 7, s0)
  ecall
  /* back in M-mode */
  li a0, 0
  j tb_exit

  .data
  .balign 8
trap_rec:
  .word 0, 0, 0
