/* cl_l2tag.S: the L2's tag and directory error injection (L2INJ.TAG_ARM with L2INJMASK bit 0:
 * one bit flipped over the first way's word of the next tag row written) and the cluster
 * collector's log. From core 0's ITCM (no instruction fill writes a tag row between the arm and
 * the load's fill; pauses as in cl_l2inj): armed, a load of word 0 of a line no one has read
 * (its allocation or fill writes the line's row), the line cleaned out of the L1 and loaded
 * again (a lookup of the row); both loads return the image's value (check 1). Expected from the
 * L2 chapter (ECC: a single-bit tag error is corrected and the row rewritten, class corrected;
 * events of the tag and directory banks, source ICACHE in the cluster chapter): at least one
 * record, each of source ICACHE, kind ECC_SINGLE, class corrected, with the line's set (address
 * bits 12:5, common to both configurations' set and bank bits; check 2); CNT_CORRECTED equal to
 * the records, CNT_UNCORRECTED and CNT_FATAL 0, no NMI cause, no fault cause (check 3). A third
 * load after the records are read adds no record (the row was rewritten; check 4). Core 1 meets
 * core 0 at a barrier; both then read the barrier word twelve times. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define CL_PAGE    0x2000F000
#define L2INJ      0x090
#define L2INJMASK  0x094
#define L2INJMASKH 0x098
#define TAG_ARM    2
#define FLT_CL     0x2000F800
#define FLT_NMI_CAUSE   0x008
#define FLT_FAULT_CAUSE 0x00C
#define FLT_CNT_COR     0x030
#define FLT_CNT_UNC     0x034
#define FLT_CNT_FATAL   0x038
#define FLT_LOG_INFO    0x050
#define FLT_LOG_ADDR    0x054
#define FLT_LOG_POP     0x05C
#define INFO_MASK  0x800003FF
#define INFO_SBE   0x80000002    /* VALID, CLS corrected, KIND ECC_SINGLE, SRC ICACHE */
#define SET_MASK   0x1FE0        /* address bits 12:5 */
#define VAL_T      0x2B3C4D01
#define KERNEL_ORG 0x0
#define KERNEL_PAD 128

  .text
  .globl main
main:
  CL_INIT
  li s1, 1
  bnez s11, 9f
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  li s4, CL_PAGE
  la s0, tag_a
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  CHECK(1, a1, VAL_T)
  CHECK(1, a2, VAL_T)
  li s3, 100           /* the events reach the log */
1:
  addi s3, s3, -1
  bnez s3, 1b
  li s5, 0             /* records */
  li s6, FLT_CL
2:
  lw t1, FLT_LOG_INFO(s6)
  bgez t1, 4f
  li t2, INFO_MASK
  and t1, t1, t2
  CHECK(2, t1, INFO_SBE)
  lw t1, FLT_LOG_ADDR(s6)
  xor t1, t1, s0
  li t2, SET_MASK
  and t1, t1, t2
  CHECK(2, t1, 0)
  sw zero, FLT_LOG_POP(s6)
  addi s5, s5, 1
  j 2b
4:
  bnez s5, 5f
  FAIL(2)
5:
  lw t1, FLT_CNT_COR(s6)
  bne t1, s5, 6f
  lw t1, FLT_CNT_UNC(s6)
  bnez t1, 6f
  lw t1, FLT_CNT_FATAL(s6)
  bnez t1, 6f
  lw t1, FLT_NMI_CAUSE(s6)
  bnez t1, 6f
  lw t1, FLT_FAULT_CAUSE(s6)
  beqz t1, 7f
6:
  FAIL(3)
7:
  cbo.flush (s0)       /* a third lookup of the row */
  fence rw, rw
  lw a3, 0(s0)
  CHECK(1, a3, VAL_T)
  li s3, 100
8:
  addi s3, s3, -1
  bnez s3, 8b
  lw t1, FLT_LOG_INFO(s6)
  srli t1, t1, 31
  CHECK(4, t1, 0)
  RESULT(0, s5)
9:
  CL_BARRIER(s1)
  la t0, cl_barrier    /* reads of AXI memory for the bench's least count */
  li t1, 12
10:
  lw t2, 0(t0)
  addi t1, t1, -1
  bnez t1, 10b
  PASS

/* Run from ITCM: a1 and a2 the two loads of the line at s0 after the tag arm; s4 the cluster
 * page. */
  .balign 4
k_begin:
  li t1, 300           /* fills that fetch started before the call end */
1:
  addi t1, t1, -1
  bnez t1, 1b
  li t0, 1
  sw t0, L2INJMASK(s4)
  sw zero, L2INJMASKH(s4)
  li t0, TAG_ARM
  sw t0, L2INJ(s4)
  lw a1, 0(s0)
  li t1, 200           /* fetch stays in ITCM until the line's fill is written */
2:
  addi t1, t1, -1
  bnez t1, 2b
  cbo.flush (s0)
  fence rw, rw
  lw a2, 0(s0)
  li t1, 200
3:
  addi t1, t1, -1
  bnez t1, 3b
  ret
k_end:

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  .balign 32
tag_a:
  .word VAL_T, 0x2B3C4D11, 0x2B3C4D21, 0x2B3C4D31, 0x2B3C4D41, 0x2B3C4D51, 0x2B3C4D61, 0x2B3C4D71
