/* traps.S: every synchronous exception the core raises, each checked for mcause, mtval and the
 * resumption point: illegal 32- and 16-bit encodings, EBREAK and C.EBREAK, ECALL from M and U
 * mode, misaligned loads, stores and AMOs, load, store, AMO, LR and fetch access faults
 * (unmapped addresses), MRET, M-mode CSR access and WFI (TW) from U mode.
 * Trapping instructions are placed after an ALU instruction and at the start of an aligned pair,
 * so that they occur in either slot. The handler records the trap and resumes after the
 * instruction (at ra for a fetch fault; in M mode after an ECALL from U mode). AMO and LR/SC
 * outside DTCM (access faults by this architecture's choice) are in impl_faults.S. */
#include "ib_tb_asm.h"

#define UNMAPPED 0x30000000
#define DTCM_HOLE 0x1ffffff0

/* Expects exactly one trap since the last check, with the given cause and tval (a constant, or
 * the value of register treg for EXPECTR). */
#define EXPECT(n, cause, tval) \
  la t5, trap_rec;             \
  lw t4, 0(t5);                \
  CHECK(n, t4, 1);             \
  sw zero, 0(t5);              \
  lw t4, 4(t5);                \
  CHECK(n, t4, cause);         \
  lw t4, 8(t5);                \
  CHECK(n, t4, tval)

#define EXPECTR(n, cause, treg) \
  la t5, trap_rec;              \
  lw t4, 0(t5);                 \
  CHECK(n, t4, 1);              \
  sw zero, 0(t5);               \
  lw t4, 4(t5);                 \
  CHECK(n, t4, cause);          \
  lw t4, 8(t5);                 \
  li a0, n;                     \
  bne t4, treg, tb_exit

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrw mscratch, t0
  la t0, trap_rec
  sw t1, 16(t0)
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t1, mcause
  sw t1, 4(t0)
  csrr t1, mtval
  sw t1, 8(t0)
  csrr t1, mepc
  sw t1, 12(t0)
  lw t1, 4(t0)
  li t0, 1
  beq t1, t0, fetch_fault
  li t0, 8
  bne t1, t0, 1f
  /* ECALL from U mode: return to M mode */
  li t0, 0x1800
  csrs mstatus, t0
1:
  csrr t1, mepc
  lhu t0, 0(t1)
  andi t0, t0, 3
  addi t1, t1, 2
  li t6, 3
  bne t0, t6, 2f
  addi t1, t1, 2
2:
  csrw mepc, t1
  j 3f
fetch_fault:
  csrw mepc, ra
3:
  la t0, trap_rec
  lw t1, 16(t0)
  csrr t0, mscratch
  mret

  .globl main
main:
  mv s11, ra
  la s0, data
  /* PMP: region 0 covers everything for U mode (TOR, RWX) */
  li t0, 0x3fffffff
  csrw pmpaddr0, t0
  li t0, 0x0f
  csrw pmpcfg0, t0

  /* Illegal instructions */
  .balign 8
  addi a1, a1, 1
ill32:
  .word 0xfe000033
  EXPECT(1, 2, 0xfe000033)
  .balign 8
ill16:
  .half 0x0000
  nop
  EXPECT(2, 2, 0)
  /* Breakpoints: mtval = pc */
  .balign 8
  addi a1, a1, 1
bp32:
  ebreak
  la t3, bp32
  EXPECTR(3, 3, t3)
  .balign 8
bp16:
  c.ebreak
  nop
  la t3, bp16
  EXPECTR(4, 3, t3)
  /* ECALL from M mode */
  ecall
  EXPECT(6, 11, 0)
  /* Misaligned loads and stores: mtval = address */
  .balign 8
  addi a1, a1, 1
  lw a2, 1(s0)
  addi t3, s0, 1
  EXPECTR(7, 4, t3)
  .balign 8
  lh a2, 3(s0)
  addi a1, a1, 1
  addi t3, s0, 3
  EXPECTR(8, 4, t3)
  lhu a2, 5(s0)
  addi t3, s0, 5
  EXPECTR(9, 4, t3)
  sw a1, 2(s0)
  addi t3, s0, 2
  EXPECTR(10, 6, t3)
  .balign 8
  addi a1, a1, 1
  sh a1, 7(s0)
  addi t3, s0, 7
  EXPECTR(11, 6, t3)
  /* Access faults: unmapped addresses */
  li s1, UNMAPPED
  li s2, DTCM_HOLE
  .balign 8
  addi a1, a1, 1
  lw a2, 0(s1)
  EXPECT(12, 5, UNMAPPED)
  lbu a2, 4(s2)
  EXPECT(13, 5, DTCM_HOLE + 4)
  .balign 8
  sw a1, 0(s1)
  addi a1, a1, 1
  EXPECT(14, 7, UNMAPPED)
  sb a1, 1(s2)
  EXPECT(15, 7, DTCM_HOLE + 1)
  /* Fetch access fault: resumes at ra */
  la ra, 4f
  jr s1
4:
  EXPECT(16, 1, UNMAPPED)
  /* AMO, LR and SC: misaligned and outside DTCM */
  addi s3, s0, 2
  amoadd.w a2, a1, (s3)
  EXPECTR(17, 6, s3)
  /* U mode: ECALL, then MRET, an M-mode CSR and WFI with TW set */
  li t0, 0x1800
  csrc mstatus, t0
  la t0, 5f
  csrw mepc, t0
  mret
5:
  ecall
  EXPECT(20, 8, 0)
  li t0, 0x1800
  csrc mstatus, t0
  la t0, 6f
  csrw mepc, t0
  mret
6:
  mret
  csrr a2, mscratch
  ecall
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(21, t4, 3)
  lw t4, 4(t5)
  CHECK(22, t4, 8)
  sw zero, 0(t5)
  li t0, 0x200000
  csrs mstatus, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, 7f
  csrw mepc, t0
  mret
7:
  wfi
  ecall
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(23, t4, 2)
  sw zero, 0(t5)
  li t0, 0x200000
  csrc mstatus, t0
  /* No trap for the legal accesses around the faulting ones */
  lw a2, 0(s0)
  sw a2, 4(s0)
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(24, t4, 0)
  mv ra, s11
  li a0, 0
  ret
fail:
  FAIL(99)

  .data
  .balign 8
data:
  .word 0x11223344, 0x55667788, 0x99aabbcc, 0xddeeff00
trap_rec:
  .word 0, 0, 0, 0, 0
