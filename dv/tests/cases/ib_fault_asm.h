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
