/* cl_l2inj.S: the L2's data error injection (L2INJ.DATA_ARM with L2INJMASK: the mask flipped
 * over the first word of the next line written to the data array) and the cluster fault
 * collector's log. Core 0, on two lines of the shared data that no one has read before:
 *   single-bit error (mask bit 0): armed, the load of word 0 of line A (its fill writes the
 *   flipped word) returns the image's value (check 1); the line is flushed from the L1 and
 *   loaded again (the scrubbed line: the same value, check 1); the cluster collector holds one
 *   record, source ICACHE (the L2's data banks, cluster chapter), kind ECC_SINGLE, class
 *   corrected, line A, and CNT_CORRECTED is 1 (check 2);
 *   double-bit error (mask bits 0 and 1): armed, the load of word 0 of line B takes a precise
 *   load access fault (mtval the address, mepc the load; check 3; the L2 chapter: a double
 *   error answers SLVERR, class uncorrected for a clean line); one record, kind ECC_DOUBLE,
 *   class uncorrected, line B, CNT_UNCORRECTED 1, no NMI cause (check 4).
 * The arms and loads run from core 0's ITCM (no instruction fill writes the data array between
 * an arm and its line's fill). Core 1 meets core 0 at a barrier; both then read the barrier
 * word twelve times. For the bench: line B as the window of allowed load faults (no memory
 * error), one fault of core 0. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define CL_PAGE    0x2000F000
#define L2INJ      0x090
#define L2INJMASK  0x094
#define L2INJMASKH 0x098
#define DATA_ARM   1
#define FLT_CL     0x2000F800
#define FLT_NMI_CAUSE 0x008
#define FLT_CNT_COR   0x030
#define FLT_CNT_UNC   0x034
#define FLT_LOG_INFO  0x050
#define FLT_LOG_ADDR  0x054
#define FLT_LOG_POP   0x05C
#define INFO_MASK  0x800003FF
#define INFO_SBE   0x80000002    /* VALID, CLS corrected, KIND ECC_SINGLE, SRC ICACHE */
#define INFO_DBE   0x80000112    /* VALID, CLS uncorrected, KIND ECC_DOUBLE, SRC ICACHE */
#define VAL_A      0x1A2B3C01
#define VAL_B      0x1A2B3C02
#define KERNEL_ORG 0x0        /* ITCM */
#define KERNEL_PAD 128

  .globl cl_buserr_loads
  .set cl_buserr_loads, 1
  .globl cl_buserr_loads1
  .set cl_buserr_loads1, 0
  .globl cl_buserr_lines
  .set cl_buserr_lines, 0
  .globl cl_faultok_size
  .set cl_faultok_size, 32

/* Check n: the oldest record of the cluster log has the masked INFO \info and the line at
 * \line; it is removed. */
  .macro one_record n, info, line
  li t0, FLT_CL
  lw t1, FLT_LOG_INFO(t0)
  li t2, INFO_MASK
  and t1, t1, t2
  CHECK(\n, t1, \info)
  lw t1, FLT_LOG_ADDR(t0)
  xor t1, t1, \line
  srli t1, t1, 5
  CHECK(\n, t1, 0)
  li t0, FLT_CL
  sw zero, FLT_LOG_POP(t0)
  .endm

  .text
  .globl main
main:
  CL_INIT
  li s1, 1
  bnez s11, 9f
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  li s4, CL_PAGE
  la s0, inj_a
  la s2, inj_b
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  CHECK(1, a1, VAL_A)
  CHECK(1, a2, VAL_A)
  li s3, 100           /* the events reach the log */
1:
  addi s3, s3, -1
  bnez s3, 1b
  la t0, trap_rec      /* the double error's fault */
  lw t1, 0(t0)
  CHECK(3, t1, 1)
  lw t1, 4(t0)
  CHECK(3, t1, 5)
  lw t1, 8(t0)
  bne t1, s2, 2f
  lw t1, 12(t0)
  la t2, ld_dbl        /* its ITCM address: KERNEL_ORG + (ld_dbl - k_begin) */
  la t3, k_begin
  sub t2, t2, t3
  addi t2, t2, KERNEL_ORG
  beq t1, t2, 3f
2:
  FAIL(3)
3:
  /* the log: the single error's record, then the double error's */
  one_record 2, INFO_SBE, s0
  one_record 4, INFO_DBE, s2
  li t0, FLT_CL
  lw t1, FLT_LOG_INFO(t0)
  srli t1, t1, 31
  CHECK(4, t1, 0)         /* no other record */
  lw t1, FLT_CNT_COR(t0)
  CHECK(2, t1, 1)
  lw t1, FLT_CNT_UNC(t0)
  CHECK(4, t1, 1)
  lw t1, FLT_NMI_CAUSE(t0)
  CHECK(4, t1, 0)
9:
  CL_BARRIER(s1)
  la t0, cl_barrier    /* reads of AXI memory for the bench's least count */
  li t1, 12
10:
  lw t2, 0(t0)
  addi t1, t1, -1
  bnez t1, 10b
  PASS

/* Run from ITCM, so that no instruction fill writes the L2's data array between an arm and
 * the load whose fill it is meant for (a pause of 200 loop turns after each such load keeps
 * fetch from running ahead past the return into code not yet fetched, one of 300 before the
 * first arm lets the fills that fetch started before the call end): a1 and a2 the two loads of line A (s0) after the
 * single-bit arm, a3 the load of line B (s2) after the double-bit arm (it faults; the handler
 * skips it). s4: the cluster page. */
  .balign 4
k_begin:
  li t1, 300           /* fills that fetch started before the call (the line after it) end */
3:
  addi t1, t1, -1
  bnez t1, 3b
  li t0, 1
  sw t0, L2INJMASK(s4)
  sw zero, L2INJMASKH(s4)
  li t0, DATA_ARM
  sw t0, L2INJ(s4)
  lw a1, 0(s0)
  li t1, 200           /* fetch stays in ITCM until the line's fill is written */
1:
  addi t1, t1, -1
  bnez t1, 1b
  cbo.flush (s0)
  fence rw, rw
  lw a2, 0(s0)
  li t0, 3
  sw t0, L2INJMASK(s4)
  li t0, DATA_ARM
  sw t0, L2INJ(s4)
  .option push
  .option norvc
ld_dbl:
  lw a3, 0(s2)
  .option pop
  li t1, 200
2:
  addi t1, t1, -1
  bnez t1, 2b
  ret
k_end:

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
  .balign 32
inj_a:
  .word VAL_A, 0x1A2B3C11, 0x1A2B3C21, 0x1A2B3C31, 0x1A2B3C41, 0x1A2B3C51, 0x1A2B3C61, 0x1A2B3C71
  .globl inj_b
inj_b:
  .word VAL_B, 0x1A2B3C12, 0x1A2B3C22, 0x1A2B3C32, 0x1A2B3C42, 0x1A2B3C52, 0x1A2B3C62, 0x1A2B3C72
