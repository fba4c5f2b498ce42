/* ib_ic_asm.h: macros of the I-cache test programs (code in AXI memory, dv/sw.mk axi layouts).
 *   IC_TRAP_HANDLER      trap_vector: counts the trap and records mcause, mtval and mepc in
 *                        trap_rec; an instruction access fault resumes at ra (the faulting code is
 *                        a leaf function entered by a call); any other trap ends the program
 *                        with exit code 0x100 + mcause
 *   IC_TRAP_DATA         trap_rec in .bss
 *   MARK(n)              stores n to result word 50 (phase marker the test class follows)
 *   REQ(n)               stores n to result word 60 (request to the test class), then DELAY
 *   DELAY(n)             n iterations of a two-instruction loop
 *   EXPECT_TRAP(n, tval) exactly one fetch fault since the last check, at the address of label
 *                        tval (uses t4, t5, t6)
 *   EXPECT_NO_TRAP(n)    no trap since the last check
 * Results 50 and 60 are word stores to tb_result, which the scoreboard records at retirement. */
#ifndef IB_IC_ASM_H
#define IB_IC_ASM_H

/* Cache-control CSRs (machine mode, custom space) */
#define CSR_MCACHECTL 0x7c0
#define CSR_MICINVAL  0x7c1

#define IC_TRAP_HANDLER      \
  .globl trap_vector;        \
  .balign 4;                 \
trap_vector:                 \
  csrw mscratch, t0;         \
  la t0, trap_rec;           \
  sw t1, 16(t0);             \
  lw t1, 0(t0);              \
  addi t1, t1, 1;            \
  sw t1, 0(t0);              \
  csrr t1, mcause;           \
  sw t1, 4(t0);              \
  csrr t1, mtval;            \
  sw t1, 8(t0);              \
  csrr t1, mepc;             \
  sw t1, 12(t0);             \
  lw t1, 4(t0);              \
  li t0, 1;                  \
  beq t1, t0, 97f;           \
  csrr a0, mcause;           \
  addi a0, a0, 0x100;        \
  j tb_exit;                 \
97:                          \
  csrw mepc, ra;             \
  la t0, trap_rec;           \
  lw t1, 16(t0);             \
  csrr t0, mscratch;         \
  mret

#define IC_TRAP_DATA  \
  .bss;               \
  .balign 4;          \
  .globl trap_rec;    \
trap_rec:             \
  .space 20

#define MARK(n)       \
  li t6, n;           \
  la t5, tb_result;   \
  sw t6, 200(t5)

#define DELAY(n)      \
  li t6, n;           \
98:                   \
  addi t6, t6, -1;    \
  bnez t6, 98b

#define REQ(n)        \
  li t6, n;           \
  la t5, tb_result;   \
  sw t6, 240(t5);     \
  DELAY(64)

#define EXPECT_TRAP(n, tval) \
  la t5, trap_rec;           \
  lw t4, 0(t5);              \
  CHECK(n, t4, 1);           \
  sw zero, 0(t5);            \
  lw t4, 4(t5);              \
  CHECK(n, t4, 1);           \
  lw t4, 8(t5);              \
  la t6, tval;               \
  beq t4, t6, 96f;           \
  li a0, n;                  \
  j tb_exit;                 \
96:

#define EXPECT_NO_TRAP(n) \
  la t5, trap_rec;        \
  lw t4, 0(t5);           \
  CHECK(n, t4, 0)

#endif
