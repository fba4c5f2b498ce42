/* fault_multi.S: error events of two or more detectors of one source in one cycle (run by the
 * fault_multi test). Before the start the test flips by backdoor one bit in each 32-bit half of
 * the 64-bit block dbl_blk (ITCM) and one bit in one half of the block after it, one bit in each
 * half of dtcm_pair and of axi_pair (DTCM), and reads axi_pair through the AXI slave port (both
 * halves checked in one access: two DTCM events, requester AXI).
 *   The jump to dbl_blk restarts fetch there: the double read of the restart checks dbl_blk in
 *   one bank and the block after it in the other bank in the same cycle (three ITCM events).
 *   The load of dtcm_pair checks both halves of its word in one cycle (two DTCM events).
 *   The program then drains the log into result words 4.. (LOG_INFO, LOG_ADDR, LOG_TIME per
 *   record; count in word 3), with STATUS before the drain in word 0, and fails unless
 *   OVERFLOW is clear and CNT_DROP is 0 (no event lost). The test checks the records. */
#include "ib_fault_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  FEXIT(90)

  .balign 4
  .globl nmi_entry
nmi_entry:
  FEXIT(91)

  .globl main
main:
  la s0, dtcm_pair
  j dbl_blk
  /* fetch never reaches the restart target sequentially */
  .balign 128
  .skip 128

  .option push
  .option norvc
  .balign 16
  .globl dbl_blk
dbl_blk:
  addi t0, zero, 1
  addi t1, zero, 2
  addi t2, zero, 3
  addi t3, zero, 4
  .option pop
  FCHECK(1, t3, 4)
  /* one load checks both halves; the other half is loaded once its write-back is done (a
   * second read before it would report the errors again) */
  lw t4, 0(s0)
  FCHECK(2, t4, 0x5a5a0001)
  WAIT_CYCLES(50)
  lw t5, 4(s0)
  FCHECK(3, t5, 0xa5a50002)
  WAIT_CYCLES(50)
  FLT_RD(t0, FLT_STATUS)
  FRESULT(0, t0)
  andi t0, t0, 2
  FCHECK(4, t0, 0)
  FLT_RD(t0, FLT_CNT_DROP)
  FRESULT(1, t0)
  FCHECK(5, t0, 0)
  /* drain the log */
  la s3, tb_result
  addi s3, s3, 16
  li s4, 0
  li s6, FLT_BASE
1:
  lw t0, FLT_LOG_INFO(s6)
  bgez t0, 2f
  sw t0, 0(s3)
  lw t0, FLT_LOG_ADDR(s6)
  sw t0, 4(s3)
  lw t0, FLT_LOG_TIME(s6)
  sw t0, 8(s3)
  sw zero, FLT_LOG_POP(s6)
  addi s3, s3, 12
  addi s4, s4, 1
  li t1, 24
  bltu s4, t1, 1b
2:
  FRESULT(3, s4)
  FEXIT(0)

  FAULT_EXIT_CODE

  .data
  .balign 8
  .globl dtcm_pair
dtcm_pair:
  .word 0x5a5a0001, 0xa5a50002
  .balign 8
  .globl axi_pair
axi_pair:
  .word 0x11110003, 0x22220004
