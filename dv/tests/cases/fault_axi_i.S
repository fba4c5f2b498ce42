/* fault_axi_i.S: response timeouts of the AXI4 instruction master through the fault collector to
 * the NMI (run by the fault_axi_i test, which places a jump to nmi_entry at the NMI vector and
 * writes four leaf functions into AXI memory, each setting a0 to 0x5a and returning, with the
 * first beat of their first fill answered: FN_EXACT in the cycle its counter expires, FN_LATE0
 * and FN_LATE1 one cycle later, FN_LATE2 1500 cycles late). The program programs AXI_TIMEOUT to
 * 200 cycles.
 *   0  FN_LATE0 with the NMI still masked (mnstatus.NMIE 0): the fill expires and completes with
 *      an error: the instruction access fault at FN_LATE0 is taken; then the program sets NMIE
 *      and the NMI of the timeout is taken at once
 *   1  FN_EXACT: a normal response (a0 right, no trap, no NMI)
 *   2  FN_LATE1: the fill expires and completes with an error: either the instruction access
 *      fault at FN_LATE1 is taken (the handler returns to the caller; a0 stays 0), or the NMI
 *      is taken before the faulting instruction (the oldest) and it is fetched again after
 *      MNRET (a0 right); then the NMI with NMI_CAUSE TIMEOUT and FATAL, record of the
 *      instruction master
 *   3  FN_LATE2: as 2
 *   4  after the late responses the functions run (the fill buffers' IDs are free again)
 * Result word 0: the number of instruction access faults taken (case 0 and any of 2, 3). */
#include "ib_fault_asm.h"

#define FN_LATE0 0x82000100
#define FN_EXACT 0x82000200
#define FN_LATE1 0x82000300
#define FN_LATE2 0x82000400
#define LIMIT 200
#define INFO_MASK 0x8000037f
#define INFO_AXI_I_TMO 0x80000244 /* source 4, kind timeout, class fatal */

  .text
  FAULT_TRAP_HANDLER
  FAULT_NMI_HANDLER

#define CALL_FN(fn) \
  li t0, fn;        \
  li a0, 0;         \
  jalr ra, 0(t0)

/* A timed-out call: an instruction access fault at fn (s5 counts them) or a refetch after the
 * NMI, then the NMI n. */
#define EXPECT_TMO(code, n, fn)  \
  CALL_FN(fn);                   \
  lw t3, 0(s1);                  \
  beq t3, s5, 6f;                \
  addi s5, s5, 1;                \
  FCHECK(code, a0, 0);           \
  lw t3, 0(s1);                  \
  beq t3, s5, 4f;                \
  FEXIT(code + 1);               \
4:                               \
  lw t3, 4(s1);                  \
  FCHECK(code + 2, t3, 1);       \
  lw t3, 8(s1);                  \
  li t1, fn;                     \
  beq t3, t1, 5f;                \
  FEXIT(code + 3);               \
6:                               \
  FCHECK(code + 8, a0, 0x5a);    \
5:                               \
  WAIT_NMI(code + 4, n);         \
  lw t3, 4(s2);                  \
  FCHECK(code + 5, t3, 0x14);    \
  lw t3, 8(s2);                  \
  li t1, INFO_MASK;              \
  and t3, t3, t1;                \
  FCHECK(code + 6, t3, INFO_AXI_I_TMO); \
  lw t3, 12(s2);                 \
  andi t3, t3, -8;               \
  li t1, fn;                     \
  beq t3, t1, 3f;                \
  FEXIT(code + 7);               \
3:

  .globl main
main:
  FLT_WR(FLT_AXI_TIMEOUT, LIMIT)
  FLT_RD(t0, FLT_AXI_TIMEOUT)
  FCHECK(1, t0, LIMIT)
  la s1, trap_rec
  la s2, nmi_rec
  li s5, 0

  /* 0: NMI masked: the instruction access fault */
  CALL_FN(FN_LATE0)
  FCHECK(2, a0, 0)
  lw t3, 0(s1)
  FCHECK(3, t3, 1)
  lw t3, 4(s1)
  FCHECK(4, t3, 1)
  lw t3, 8(s1)
  li t1, FN_LATE0
  beq t3, t1, 1f
  FEXIT(5)
1:
  li s5, 1
  lw t3, 0(s2)
  FCHECK(6, t3, 0)
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  WAIT_NMI(7, 1)
  lw t3, 4(s2)
  FCHECK(8, t3, 0x14)
  WAIT_CYCLES(300)

  /* 1: first beat in the expiry cycle */
  CALL_FN(FN_EXACT)
  FCHECK(10, a0, 0x5a)
  WAIT_CYCLES(300)
  lw t3, 0(s1)
  FCHECK(11, t3, 1)
  lw t3, 0(s2)
  FCHECK(12, t3, 1)

  /* 2, 3 */
  EXPECT_TMO(20, 2, FN_LATE1)
  EXPECT_TMO(30, 3, FN_LATE2)

  /* 4 */
  WAIT_CYCLES(2000)
  CALL_FN(FN_LATE1)
  FCHECK(40, a0, 0x5a)
  CALL_FN(FN_LATE2)
  FCHECK(41, a0, 0x5a)
  CALL_FN(FN_EXACT)
  FCHECK(42, a0, 0x5a)
  lw t3, 0(s1)
  beq t3, s5, 1f
  FEXIT(43)
1:
  FRESULT(0, s5)
  FLT_RD(t3, FLT_CNT_FATAL)
  FCHECK(44, t3, 3)
  FLT_RD(t3, FLT_STATUS)
  FCHECK(45, t3, 0)
  FEXIT(0)

  FAULT_EXIT_CODE

  FAULT_RECORDS
