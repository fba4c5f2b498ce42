/* tcm_edge.S: run by the tcm_edge test. Loads and stores whose base register lies in a TCM and
 * whose address leaves it (LSU chapter, region decode: legal input; the read issued on the
 * base's port is not used). Bases and offsets, with the window sizes of the configuration:
 *   1  x9 = ITCM base + 8,  offset -16     4  x9 = DTCM base + 8, offset -16
 *   2  x9 = ITCM end - 8,   offset +16     5  x9 = ITCM base + 4, offset -8
 *   3  x9 = DTCM end - 8,   offset +16     6  x9 = DTCM end - 4,  offset +4
 * each with LW, LH, LHU, LB, LBU, SW, SH, SB; then C.LW from ITCM end - 4 and DTCM end - 4
 * with offset 4, C.SW to DTCM end - 4 with offset 4. Cases 1 and 5 wrap to 0xFFFF_FFF8 and
 * 0xFFFF_FFFC, cacheable AXI memory (the test initializes that line): the loads and stores are
 * performed there (through the D-cache). Every other address lies in no region: a load or
 * store access fault. LR.W, SC.W and AMOADD.W have no offset: the last
 * DTCM word (legal, no trap, run before the test's error injection, since its row is one of
 * those below), LR.W, SC.W, AMOADD.W at the DTCM end and LR.W at the ITCM end - 4 (access
 * faults). The reference model decides every trap; the program counts 39.
 * After the in-window atomics the program stores 1 to `ready` and waits for `go` (written by
 * the test through the AXI slave port once it has injected double-bit errors into the rows the
 * out-of-window reads would address). At the end it stores the fault collector's STATUS and
 * event counters to result words 1..5 (all must be 0: nothing logged) and the trap count to
 * result word 0. The trap handler skips the faulting instruction (2 or 4 bytes). */
#include "ib_tb_asm.h"

#ifdef IB_TB_SMALL_TCM
#define ITCM_BYTES 0x2000
#define DTCM_BYTES 0x2000
#else
#define ITCM_BYTES 0x20000
#define DTCM_BYTES 0x20000
#endif
#define ITCM_BASE 0x0
#define DTCM_BASE 0x10000000
#define ITCM_END (ITCM_BASE + ITCM_BYTES)
#define DTCM_END (DTCM_BASE + DTCM_BYTES)
#define FLT_BASE 0x20002000
#define N_TRAPS 39

  /* The eight loads and stores with base b and offset off. */
  .macro edge b, off
  li x9, \b
  lw x5, \off(x9)
  lh x5, \off(x9)
  lhu x5, \off(x9)
  lb x5, \off(x9)
  lbu x5, \off(x9)
  sw x6, \off(x9)
  sh x6, \off(x9)
  sb x6, \off(x9)
  .endm

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  la t5, trap_count
  lw t4, 0(t5)
  addi t4, t4, 1
  sw t4, 0(t5)
  csrr t4, mepc
  lhu t5, 0(t4)
  andi t5, t5, 3
  addi t5, t5, -3
  bnez t5, 1f
  addi t4, t4, 2
1:
  addi t4, t4, 2
  csrw mepc, t4
  mret

  .globl main
main:
  li x6, 0x5a5a5a5a
  /* in-window atomics on the last DTCM word */
  li x9, DTCM_END - 4
  lr.w x5, (x9)
  sc.w x7, x6, (x9)
  amoadd.w x5, x6, (x9)
  la t0, ready
  li t1, 1
  sw t1, 0(t0)
  la t0, go
1:
  lw t1, 0(t0)
  beqz t1, 1b
  edge ITCM_BASE + 8, -16
  edge ITCM_END - 8, 16
  edge DTCM_END - 8, 16
  edge DTCM_BASE + 8, -16
  edge ITCM_BASE + 4, -8
  edge DTCM_END - 4, 4
  li x9, ITCM_END - 4
  c.lw x13, 4(x9)
  li x9, DTCM_END - 4
  c.lw x13, 4(x9)
  c.sw x13, 4(x9)
  li x9, DTCM_END
  lr.w x5, (x9)
  sc.w x7, x6, (x9)
  amoadd.w x5, x6, (x9)
  li x9, ITCM_END - 4
  lr.w x5, (x9)
  /* the fault collector: nothing logged, no event counted */
  li s1, FLT_BASE
  lw t0, 0x004(s1)
  RESULT(1, t0)
  lw t0, 0x030(s1)
  RESULT(2, t0)
  lw t0, 0x034(s1)
  RESULT(3, t0)
  lw t0, 0x038(s1)
  RESULT(4, t0)
  lw t0, 0x03c(s1)
  RESULT(5, t0)
  la t0, trap_count
  lw t1, 0(t0)
  RESULT(0, t1)
  CHECK(1, t1, N_TRAPS)
  li a0, 0
  ret

  .data
  .balign 8
  .globl go
go:
  .word 0, 0
  .globl ready
ready:
  .word 0
trap_count:
  .word 0
