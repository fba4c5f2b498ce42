/* cl_wrerr.S: a bus error answered to the L2's write-back of a dirty line. The bench answers
 * every write burst that touches the window (one line at WRE_BASE) with SLVERR (reads OKAY).
 * Core 0 sets mnstatus.NMIE and places a jump to its NMI handler at the NMI vector (ITCM 0x80),
 * stores 0x3C000001 to word 0 of the line (a ReadUnique, answered OKAY) and flushes the line
 * from the L2 by address (L2OPADDR, L2OP flush; the L2 takes the dirty data from the L1 and
 * writes the line to memory), then waits for L2STS.BUSY to clear. Expected from the
 * architecture's errors section (SLVERR on a write-back: imprecise, fatal, NMI) and the fault
 * chapter (ACT_FATAL after reset: NMI and FAULT): the cluster collector records the error
 * (source AXI_D, kind BUS, class fatal, the line; check 4) and raises the NMI, which goes to
 * core 0 (CLNMI 0 after reset), with NMI_CAUSE.FATAL (check 3); the handler reads the cause and
 * the record, removes it, clears NMI_CAUSE and FAULT_CAUSE (fault_o falls) and returns with
 * MNRET. Checks: the NMI comes within 2,000 loop turns (check 1) and once (check 2); afterwards
 * the log is empty, CNT_FATAL is 1 and both causes are clear (check 5). Core 1 meets core 0 at
 * the barrier; both then read the barrier word twelve times. For the bench: the window and one
 * NMI. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define WRE_BASE  0x80390000
#define NMI_VEC   0x80           /* Cfg.NmiVector, ITCM */
#define CL_PAGE   0x2000F000
#define L2OP      0x084
#define L2OPADDR  0x088
#define L2STS     0x08C
#define OP_FLUSH  2
#define FLT_CL    0x2000F800     /* the cluster collector in the cluster page */
#define FLT_NMI_CAUSE   0x008
#define FLT_FAULT_CAUSE 0x00C
#define FLT_CNT_FATAL   0x038
#define FLT_LOG_INFO    0x050
#define FLT_LOG_ADDR    0x054
#define FLT_LOG_POP     0x05C
#define CAUSE_FATAL     4        /* NMI_CAUSE.FATAL */
/* LOG_INFO of a write bus error: VALID, CLS fatal (2), KIND BUS (3), SRC AXI_D (5) */
#define INFO_MASK 0x800003FF
#define INFO_EXP  0x80000235

  .globl cl_buserr_loads
  .set cl_buserr_loads, 0
  .globl cl_buserr_lines
  .set cl_buserr_lines, 0
  .globl cl_wrerr_base
  .set cl_wrerr_base, WRE_BASE
  .globl cl_wrerr_size
  .set cl_wrerr_size, 32
  .globl cl_wrerr_nmis
  .set cl_wrerr_nmis, 1

  .text
  .globl main
main:
  CL_INIT
  li s1, 1
  bnez s11, 9f
  cl_copy_itcm h_start, h_end, NMI_VEC
  fence.i
  li t0, 8
  csrs 0x744, t0       /* mnstatus.NMIE */
  li s0, WRE_BASE
  li t0, 0x3C000001
  sw t0, 0(s0)
  fence rw, rw
  li s4, CL_PAGE
  sw s0, L2OPADDR(s4)
  li t1, OP_FLUSH
  sw t1, L2OP(s4)
1:
  lw t1, L2STS(s4)
  andi t1, t1, 1
  bnez t1, 1b
  la s2, nmi_rec
  li s3, 2000
2:
  lw t1, 0(s2)
  bnez t1, 3f
  addi s3, s3, -1
  bnez s3, 2b
  FAIL(1)
3:
  li s3, 200           /* no second NMI */
4:
  addi s3, s3, -1
  bnez s3, 4b
  lw t1, 0(s2)
  CHECK(2, t1, 1)
  lw t1, 4(s2)
  CHECK(3, t1, CAUSE_FATAL)
  lw t1, 8(s2)
  li t2, INFO_MASK
  and t1, t1, t2
  CHECK(4, t1, INFO_EXP)
  lw t1, 12(s2)
  xor t1, t1, s0
  srli t1, t1, 5
  CHECK(4, t1, 0)
  li t0, FLT_CL
  lw t1, FLT_LOG_INFO(t0)
  srli t1, t1, 31
  CHECK(5, t1, 0)
  lw t1, FLT_CNT_FATAL(t0)
  CHECK(5, t1, 1)
  lw t1, FLT_NMI_CAUSE(t0)
  CHECK(5, t1, 0)
  lw t1, FLT_FAULT_CAUSE(t0)
  CHECK(5, t1, 0)
9:
  CL_BARRIER(s1)
  la t0, cl_barrier    /* reads of AXI memory for the bench's least count */
  li t1, 12
10:
  lw t2, 0(t0)
  addi t1, t1, -1
  bnez t1, 10b
  PASS

/* The NMI handler (AXI memory): registers a2 to a5 (the main program does not use them). */
  .balign 4
nmi_entry:
  la a3, nmi_rec
  lw a4, 0(a3)
  addi a4, a4, 1
  sw a4, 0(a3)
  li a5, FLT_CL
  lw a4, FLT_NMI_CAUSE(a5)
  sw a4, 4(a3)
  lw a4, FLT_LOG_INFO(a5)
  sw a4, 8(a3)
  lw a4, FLT_LOG_ADDR(a5)
  sw a4, 12(a3)
  sw zero, FLT_LOG_POP(a5)
  lw a4, 4(a3)
  sw a4, FLT_NMI_CAUSE(a5)
  li a4, 0x7F
  sw a4, FLT_FAULT_CAUSE(a5)
  .word 0x70200073     /* mnret */

/* Copied to the NMI vector: a jump to nmi_entry by its absolute address. */
  .balign 4
  .option push
  .option norelax
  .option norvc
h_start:
  lui a2, %hi(nmi_entry)
  jalr zero, %lo(nmi_entry)(a2)
h_end:
  .option pop

  .bss
  .balign 4
nmi_rec:
  .space 16

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
