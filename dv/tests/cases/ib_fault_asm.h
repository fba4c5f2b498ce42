/* ib_fault_asm.h: fault-collector register offsets (page 2 of the core-local block) and the
 * program frame of the fault tests. The fault tests place a jump to nmi_entry at the NMI vector
 * (0x80); in the channel layout that word lies inside crt0's tb_exit, so these programs end
 * through fault_exit (FEXIT, FCHECK) and never return from main.
 *   FCHECK(n, reg, value)  ends with exit code n when reg differs from value (uses t6)
 *   FEXIT(n)               ends with exit code n (0: pass)
 *   FRESULT(i, reg)        stores reg to result word i (uses t6)
 *   FLT_RD(reg, off)       reg = fault register off (uses t6)
 *   FLT_WR(off, val)       fault register off = val (uses t5, t6)
 *   WAIT_CYCLES(n)         busy-waits about n cycles (mcycle; uses t3, t4)
 *   NMI_RECORD_ENTER(rec)  NMI handler start: counts the NMI in word 0 of rec, s9 = FLT_BASE,
 *                          s11 = NMI_CAUSE, also stored in word 1 (uses s9 to s11)
 * TRAP_RECORD_SKIP4 of ib_tb_asm.h is the trap handler of most of these programs. */
#ifndef IB_FAULT_ASM_H
#define IB_FAULT_ASM_H

#include "ib_tb_asm.h"

#define FLT_BASE            0x20002000
#define FLT_CTRL            0x000
#define FLT_STATUS          0x004
#define FLT_NMI_CAUSE       0x008
#define FLT_FAULT_CAUSE     0x00C
#define FLT_ACT_CORRECTED   0x010
#define FLT_ACT_UNCORRECTED 0x014
#define FLT_ACT_FATAL       0x018
#define FLT_ACT_LATENT      0x01C
#define FLT_ACT_TIMEOUT     0x020
#define FLT_NMI_TAKEN       0x024
#define FLT_CNT_CORRECTED   0x030
#define FLT_CNT_UNCORRECTED 0x034
#define FLT_CNT_FATAL       0x038
#define FLT_CNT_LATENT      0x03C
#define FLT_CNT_DROP        0x040
#define FLT_LOG_INFO        0x050
#define FLT_LOG_ADDR        0x054
#define FLT_LOG_TIME        0x058
#define FLT_LOG_POP         0x05C
#define FLT_TIME            0x060
#define FLT_AXI_TIMEOUT     0x070
#define FLT_PERIPH_TIMEOUT  0x074
#define FLT_RWDT_CTRL       0x080
#define FLT_RWDT_LIMIT      0x084
#define FLT_WDT_CTRL        0x090
#define FLT_WDT_OPEN        0x094
#define FLT_WDT_LIMIT       0x098
#define FLT_WDT_KICK        0x09C
#define FLT_WDT_STATUS      0x0A0
#define FLT_INJ_CTRL        0x0B0
#define FLT_INJ_MASK_LO     0x0B4
#define FLT_INJ_MASK_HI     0x0B8
#define WDT_KEY             0x5A5A
#define CSR_MNSTATUS        0x744
#define MNSTATUS_NMIE       8

#define FEXIT(n) \
  li a0, n;      \
  j fault_exit

#define FCHECK(n, reg, value) \
  li t6, value;               \
  beq reg, t6, 99f;           \
  li a0, n;                   \
  j fault_exit;               \
99:

#define FRESULT(i, reg) \
  la t6, tb_result;     \
  sw reg, (4 * (i))(t6)

#define FLT_RD(reg, off) \
  li t6, FLT_BASE;       \
  lw reg, off(t6)

#define FLT_WR(off, val) \
  li t5, val;            \
  li t6, FLT_BASE;       \
  sw t5, off(t6)

#define NMI_RECORD_ENTER(rec) \
  la s10, rec;                 \
  lw s11, 0(s10);              \
  addi s11, s11, 1;            \
  sw s11, 0(s10);              \
  li s9, FLT_BASE;             \
  lw s11, FLT_NMI_CAUSE(s9);   \
  sw s11, 4(s10)

#define WAIT_CYCLES(n) \
  csrr t3, mcycle;     \
  li t4, n;            \
  add t4, t3, t4;      \
98:                    \
  csrr t3, mcycle;     \
  bltu t3, t4, 98b

/* Handlers and waits of the timeout and injection programs (fault_axi_d, fault_axi_i,
 * fault_inject, fault_inj_dc, fault_rwdt_wfi); they keep their records in FAULT_RECORDS and
 * expect s1 = trap_rec and s2 = nmi_rec.
 *   FAULT_TRAP_HANDLER    trap_vector: counts the trap and keeps mcause and mtval in trap_rec;
 *                         an instruction access fault returns to ra (a called function's first
 *                         fetch faulted), any other trap skips its instruction (uses t4, t5)
 *   FAULT_NMI_HANDLER     nmi_entry: counts the NMI and keeps NMI_CAUSE, LOG_INFO and LOG_ADDR
 *                         in nmi_rec, pops that record, clears the causes it read in NMI_CAUSE
 *                         and FAULT_CAUSE, MNRET (uses s9..s11)
 *   WAIT_NMI(code, n)     until n NMIs were taken, bounded, else exit code (uses t1..t3)
 *   WAIT_INJ_DONE(code)   until INJ_CTRL reads 0, bounded, else exit code (uses t1, t2, t6)
 *   DRAIN_LOG             after 40 cycles, pops every record (uses t0, t1, t3, t4) */
#define FAULT_TRAP_HANDLER \
  .globl trap_vector;      \
  .balign 4;               \
trap_vector:               \
  la t5, trap_rec;         \
  lw t4, 0(t5);            \
  addi t4, t4, 1;          \
  sw t4, 0(t5);            \
  csrr t4, mtval;          \
  sw t4, 8(t5);            \
  csrr t4, mcause;         \
  sw t4, 4(t5);            \
  li t5, 1;                \
  beq t4, t5, 1f;          \
  csrr t4, mepc;           \
  addi t4, t4, 4;          \
  csrw mepc, t4;           \
  mret;                    \
1:                         \
  csrw mepc, ra;           \
  mret

#define FAULT_NMI_HANDLER       \
  .globl nmi_entry;             \
  .balign 4;                    \
nmi_entry:                      \
  la s10, nmi_rec;              \
  lw s11, 0(s10);               \
  addi s11, s11, 1;             \
  sw s11, 0(s10);               \
  li s9, FLT_BASE;              \
  lw s11, FLT_NMI_CAUSE(s9);    \
  sw s11, 4(s10);               \
  lw s11, FLT_LOG_INFO(s9);     \
  sw s11, 8(s10);               \
  lw s11, FLT_LOG_ADDR(s9);     \
  sw s11, 12(s10);              \
  sw zero, FLT_LOG_POP(s9);     \
  lw s11, 4(s10);               \
  sw s11, FLT_NMI_CAUSE(s9);    \
  sw s11, FLT_FAULT_CAUSE(s9);  \
  .word 0x70200073 /* mnret */

#define WAIT_NMI(code, n) \
  li t2, 20000;           \
1:                        \
  lw t3, 0(s2);           \
  li t1, n;               \
  beq t3, t1, 2f;         \
  addi t2, t2, -1;        \
  bnez t2, 1b;            \
  FEXIT(code);            \
2:

#define WAIT_INJ_DONE(code)  \
  li t2, 2000;               \
1:                           \
  FLT_RD(t1, FLT_INJ_CTRL);  \
  beqz t1, 2f;               \
  addi t2, t2, -1;           \
  bnez t2, 1b;               \
  FEXIT(code);               \
2:

#define DRAIN_LOG           \
  WAIT_CYCLES(40);          \
  li t0, FLT_BASE;          \
1:                          \
  lw t1, FLT_LOG_INFO(t0);  \
  bgez t1, 2f;              \
  sw zero, FLT_LOG_POP(t0); \
  j 1b;                     \
2:

#define FAULT_RECORDS \
  .bss;               \
  .balign 4;          \
trap_rec:             \
  .space 16;          \
nmi_rec:              \
  .space 16

/* Program end: (code << 1) | 1 to tohost. */
#define FAULT_EXIT_CODE \
  .globl fault_exit;    \
fault_exit:             \
  slli a0, a0, 1;       \
  ori a0, a0, 1;        \
  la t0, tohost;        \
  sw a0, 0(t0);         \
97:                     \
  j 97b

#endif
