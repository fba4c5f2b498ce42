/* fault_tcm.S: TCM error events through the fault collector's log (run by the fault_tcm test,
 * which places a jump to nmi_entry at the NMI vector and, by backdoor, flips one data bit in
 * each of the 16 words of flip_data (DTCM), one bit in each instruction word of flip_code (ITCM)
 * and two bits in the first word of dbl_word (DTCM)).
 *   flip_code loads the 16 flip_data words: corrected data, corrected fetches; ITCM and DTCM
 *   events in the same cycles, two errors per 64-bit access (both reported, each half by its
 *   own detector), more events than the log holds (overflow). The program then reads STATUS,
 *   CNT_CORRECTED and CNT_DROP (result words 0..2) and drains the log into result words 4..
 *   (LOG_INFO, LOG_ADDR per record; count in word 3).
 *   Before the start the test also reads flip_data and dbl_word through the AXI slave port
 *   (events with requester AXI; SLVERR on the double-bit beat), so CNT_UNCORRECTED is cleared
 *   after the drain.
 *   dbl_word: a load gives a precise load access fault and an uncorrected event, no NMI with the
 *   reset actions; then with ACT_UNCORRECTED = NMI | FAULT | SAFE the same load also raises the
 *   NMI, fault_o and the safe state; clearing FAULT_CAUSE drops fault_o, the safe state stays.
 * The values read are checked by the test's model of the collector. */
#include "ib_fault_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .balign 4
  .globl nmi_entry
nmi_entry:
  NMI_RECORD_ENTER(nmi_rec)
  sw s11, FLT_NMI_CAUSE(s9)
  .word 0x70200073 /* mnret */

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  la s0, flip_data
  la s1, trap_rec
  la s2, nmi_rec
  /* fetch may already have read flip_code ahead: the log need not be empty here */
  FLT_RD(t0, FLT_STATUS)
  j flip_code

  .balign 8
  .globl flip_code
flip_code:
  lw t0, 0(s0)
  lw t0, 4(s0)
  lw t0, 8(s0)
  lw t0, 12(s0)
  lw t0, 16(s0)
  lw t0, 20(s0)
  lw t0, 24(s0)
  lw t0, 28(s0)
  lw t0, 32(s0)
  lw t0, 36(s0)
  lw t0, 40(s0)
  lw t0, 44(s0)
  lw t0, 48(s0)
  lw t0, 52(s0)
  lw t0, 56(s0)
  lw t1, 60(s0)
  .globl flip_code_end
flip_code_end:
  FCHECK(2, t1, 0x10000f0f)
  WAIT_CYCLES(50)
  FLT_RD(t0, FLT_STATUS)
  FRESULT(0, t0)
  FLT_RD(t0, FLT_CNT_CORRECTED)
  FRESULT(1, t0)
  FLT_RD(t0, FLT_CNT_DROP)
  FRESULT(2, t0)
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
  sw zero, FLT_LOG_POP(s6)
  addi s3, s3, 8
  addi s4, s4, 1
  li t1, 30
  bltu s4, t1, 1b
2:
  FRESULT(3, s4)
  FLT_WR(FLT_STATUS, 2)
  FLT_WR(FLT_CNT_DROP, 0)
  FLT_WR(FLT_CNT_UNCORRECTED, 0)
  FLT_RD(t0, FLT_STATUS)
  FCHECK(3, t0, 0)
  /* uncorrectable load, reset actions: trap, no NMI */
  la s5, dbl_word
  lw t0, 0(s5)
  lw t3, 0(s1)
  FCHECK(4, t3, 1)
  lw t3, 4(s1)
  FCHECK(5, t3, 5)
  lw t3, 8(s1)
  sub t3, t3, s5
  FCHECK(6, t3, 0)
  WAIT_CYCLES(20)
  FLT_RD(t0, FLT_NMI_CAUSE)
  FCHECK(7, t0, 0)
  FLT_RD(t0, FLT_CNT_UNCORRECTED)
  FCHECK(8, t0, 1)
  /* with NMI, fault output and safe state */
  FLT_WR(FLT_ACT_UNCORRECTED, 7)
  lw t0, 0(s5)
  li t2, 2000
3:
  lw t3, 0(s2)
  bnez t3, 4f
  addi t2, t2, -1
  bnez t2, 3b
  FEXIT(9)
4:
  lw t3, 4(s2)
  FCHECK(10, t3, 2)
  lw t3, 0(s1)
  FCHECK(11, t3, 2)
  FLT_RD(t0, FLT_FAULT_CAUSE)
  FCHECK(12, t0, 2)
  FLT_RD(t0, FLT_STATUS)
  andi t0, t0, 0x18
  FCHECK(13, t0, 0x18)
  FLT_WR(FLT_FAULT_CAUSE, 2)
  FLT_RD(t0, FLT_STATUS)
  andi t0, t0, 0x38
  FCHECK(14, t0, 0x08)
  FLT_RD(t0, FLT_CNT_UNCORRECTED)
  FCHECK(15, t0, 2)
  FEXIT(0)

  FAULT_EXIT_CODE

  .data
  .balign 8
  .globl flip_data
flip_data:
  .word 0x10000000, 0x10000101, 0x10000202, 0x10000303
  .word 0x10000404, 0x10000505, 0x10000606, 0x10000707
  .word 0x10000808, 0x10000909, 0x10000a0a, 0x10000b0b
  .word 0x10000c0c, 0x10000d0d, 0x10000e0e, 0x10000f0f
  .balign 8
  .globl dbl_word
dbl_word:
  .word 0xc0ffee00, 0x12345678

  .bss
  .balign 4
trap_rec:
  .space 16
nmi_rec:
  .space 16
