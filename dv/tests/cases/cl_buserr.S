/* cl_buserr.S: bus errors of AXI memory answered to the L2's line reads. The bench answers every
 * read burst that touches the SLVERR window (two lines at RDE_BASE) with SLVERR and every one
 * that touches the DECERR window (two lines at RDE2_BASE) with DECERR; writes answer OKAY.
 * Four steps, one load each of a line no one has read before: core 0 loads word 1 of line 0 of
 * the SLVERR window, then of the DECERR window; core 1 of line 1 of each. Expected from the
 * architecture's errors section: a precise load access fault (mcause 5, mtval the address,
 * mepc the load; the trap handler counts and skips the load, check 1), a record in the loading
 * core's own fault collector (source AXI_D, kind BUS, class uncorrected, the load's line; check
 * 2; the count in result word 2), and in the cluster collector one record per R beat (the L2
 * chapter) of the same fields, read and removed by core 0 after each step (the window answers
 * only the core CLNMI names, 0 after reset; check 3), CNT_UNCORRECTED counting them and no NMI
 * cause, no fatal event and no overflow (check 4). A barrier ends each load and each reading.
 * Result words of core 0: the cluster records checked (word 0), CNT_UNCORRECTED (word 1).
 * For the bench: the windows, the loads per core and the lines faulted in all. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define RDE_BASE  0x80380000
#define RDE2_BASE 0x80380100
#define FLT_OWN   0x20002000     /* the core's fault collector page */
#define FLT_CL    0x2000F800     /* the cluster collector in the cluster page */
#define FLT_NMI_CAUSE 0x008
#define FLT_STATUS    0x004
#define FLT_CNT_UNC   0x034
#define FLT_CNT_FATAL 0x038
#define FLT_LOG_INFO  0x050
#define FLT_LOG_ADDR  0x054
#define FLT_LOG_POP   0x05C
/* LOG_INFO of an AXI read bus error: VALID, CLS uncorrected (1), KIND BUS (3), SRC AXI_D (5),
 * under the mask of those fields */
#define INFO_MASK 0x800003FF
#define INFO_EXP  0x80000135

  .globl cl_buserr_loads
  .set cl_buserr_loads, 2
  .globl cl_buserr_lines
  .set cl_buserr_lines, 4
  .globl cl_rderr_base
  .set cl_rderr_base, RDE_BASE
  .globl cl_rderr_size
  .set cl_rderr_size, 64
  .globl cl_rderr2_base
  .set cl_rderr2_base, RDE2_BASE
  .globl cl_rderr2_size
  .set cl_rderr2_size, 64

/* Reads and removes the records of collector page \page while LOG_INFO is valid; each must
 * have the fields of INFO_EXP and the line of s5 (else check \n fails); a2 counts them. */
  .macro drain_log page, n
  li t0, \page
1:
  lw t1, FLT_LOG_INFO(t0)
  bgez t1, 3f
  li t2, INFO_MASK
  and t2, t1, t2
  li t3, INFO_EXP
  beq t2, t3, 2f
  FAIL(\n)
2:
  lw t2, FLT_LOG_ADDR(t0)
  xor t2, t2, s5
  srli t2, t2, 5
  beqz t2, 4f
  FAIL(\n)
4:
  sw zero, FLT_LOG_POP(t0)
  addi a2, a2, 1
  j 1b
3:
  .endm

/* Step \j: core \owner loads word 1 of the line at \addr (s5); barrier 2j + 1; core 0 reads the
 * cluster log; barrier 2j + 2. */
  .macro step j, owner, addr
  li s5, \addr
  li t0, \owner
  bne s11, t0, 5f
  la t0, trap_rec
  lw s6, 0(t0)         /* traps so far */
  .option push
  .option norvc
  .globl ld_\j
ld_\j:
  lw a1, 4(s5)         /* the faulting load (4 bytes: the handler skips it) */
  .option pop
  la t0, trap_rec
  lw t1, 0(t0)
  addi s6, s6, 1
  beq t1, s6, 6f
  FAIL(1)
6:
  lw t1, 4(t0)
  li t2, 5
  beq t1, t2, 7f
  FAIL(1)
7:
  lw t1, 8(t0)
  addi t2, s5, 4
  beq t1, t2, 8f
  FAIL(1)
8:
  lw t1, 12(t0)
  la t2, ld_\j
  beq t1, t2, 9f
  FAIL(1)
9:
  mv a2, s7            /* the own collector's records of this line */
  drain_log FLT_OWN, 2
  bne a2, s7, 10f
  FAIL(2)
10:
  mv s7, a2
5:
  li s1, 2 * \j + 1
  CL_BARRIER(s1)
  bnez s11, 11f
  mv a2, s8
  drain_log FLT_CL, 3
  bne a2, s8, 12f
  FAIL(3)
12:
  mv s8, a2
11:
  li s1, 2 * \j + 2
  CL_BARRIER(s1)
  .endm

  .text
  .globl main
main:
  CL_INIT
  li s7, 0             /* own collector records */
  li s8, 0             /* cluster collector records (core 0) */
  step 0, 0, RDE_BASE
  step 1, 0, RDE2_BASE
  step 2, 1, RDE_BASE + 32
  step 3, 1, RDE2_BASE + 32
  RESULT(2, s7)
  bnez s11, 13f
  li t0, FLT_CL
  RESULT(0, s8)
  lw t1, FLT_CNT_UNC(t0)
  RESULT(1, t1)
  lw t1, FLT_NMI_CAUSE(t0)
  beqz t1, 14f
  FAIL(4)
14:
  lw t1, FLT_CNT_FATAL(t0)
  beqz t1, 15f
  FAIL(4)
15:
  lw t1, FLT_STATUS(t0)
  andi t1, t1, 2       /* OVERFLOW */
  beqz t1, 13f
  FAIL(4)
13:
  PASS

/* Trap handler: counts the trap, keeps mcause, mtval and mepc, returns past the load. */
  .globl trap_vector
  .balign 4
trap_vector:
  la t5, trap_rec
  csrr t4, mepc
  sw t4, 12(t5)
  TRAP_RECORD_SKIP4(trap_rec)

  .bss
  .balign 4
trap_rec:
  .space 16

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
