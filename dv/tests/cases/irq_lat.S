/* irq_lat.S: workload for the interrupt latency and preemption test (test class irq_lat), which
 * drives the interrupt inputs. Every source is enabled with priority (n mod 7) + 1, even sources
 * rising edge, odd sources level. The handler (shared by all vectors 16 + n) re-enables MIE at
 * once, so a source of higher priority preempts it; it stores its source number to `mailbox` (the
 * test then drops a level source), counts itself with an AMO, and returns. The main loop runs
 * divides, peripheral-port and core-local device loads, DTCM AMOs, store bursts drained by a
 * fence, CSR writes and FENCE.I, until the test writes `stop` through the AXI slave port.
 * `ready` is written once the controller is set up. nmi_h is the NMI handler (the test writes a
 * jump to it at the NMI vector through the AXI slave port). */
#include "ib_tb_asm.h"

#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_MODE 0x040
#define R_MER 0x050
#define R_LEVEL 0x054
#define R_PRIO 0x080
#define PERIPH 0x40000000
#define CSR_MNSTATUS 0x744
#ifdef IB_TB_SMALL_TCM
#define NSRC 16
#else
#define NSRC 64
#endif

  .text
  .option push
  .option norvc
  .balign 512
  .globl vec_table
vec_table:
  .rept 16
  j bad_vec
  .endr
  .rept 64
  j irq_h
  .endr
  .option pop

bad_vec:
  FAIL(90)

  .balign 4
irq_h:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  csrr t0, mepc
  sw t0, 8(sp)
  csrr t0, mstatus
  sw t0, 12(sp)
  csrsi mstatus, 8
  csrr t0, mcause
  andi t0, t0, 0x7f
  addi t0, t0, -16
  la t1, mailbox
  sw t0, 0(t1)
  la t1, irq_count
  li t0, 1
  amoadd.w zero, t0, (t1)
  li t0, 12
1:
  addi t0, t0, -1
  bnez t0, 1b
  csrci mstatus, 8
  lw t0, 8(sp)
  csrw mepc, t0
  lw t0, 12(sp)
  csrw mstatus, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 16
  mret

/* NMI: counts itself and returns (the test places a jump to it at the NMI vector by DMA). */
  .globl nmi_h
  .balign 4
nmi_h:
  csrw 0x740, t0            /* mnscratch */
  csrw mscratch, t1
  la t0, nmi_count
  li t1, 1
  amoadd.w zero, t1, (t0)
  csrr t1, mscratch
  csrr t0, 0x740
  .word 0x70200073          /* mnret */

  .globl main
main:
  mv s0, ra
  la t0, vec_table
  ori t0, t0, 1
  csrw mtvec, t0
  csrsi CSR_MNSTATUS, 8
  li s1, IRQ_BASE
  /* Priorities: (n mod 7) + 1, eight 4-bit fields per word */
  li t0, 0
  li t3, 0
1:
  li t1, 7
  remu t2, t0, t1
  addi t2, t2, 1
  andi t4, t0, 7
  slli t4, t4, 2
  sll t2, t2, t4
  or t3, t3, t2
  andi t4, t0, 7
  li t1, 7
  bne t4, t1, 2f
  srli t4, t0, 3
  slli t4, t4, 2
  add t4, t4, s1
  sw t3, R_PRIO(t4)
  li t3, 0
2:
  addi t0, t0, 1
  li t1, NSRC
  bltu t0, t1, 1b
  /* Modes: odd sources level (0), even sources edge (1); all enabled */
  li t0, 0x55555555
#if NSRC == 16
  li t1, 0x5555
  sw t1, R_MODE(s1)
  li t1, 0xffff
  sw t1, R_ENABLE(s1)
#else
  sw t0, R_MODE(s1)
  sw t0, R_MODE + 4(s1)
  li t1, -1
  sw t1, R_ENABLE(s1)
  sw t1, R_ENABLE + 4(s1)
#endif
  li t0, 3
  sw t0, R_MER(s1)
  li t0, 0x800
  csrs mie, t0
  csrsi mstatus, 8
  la t0, ready
  li t1, 1
  sw t1, 0(t0)

  li s2, PERIPH
  la s3, scratch
  li s4, 0xfff
  li s5, 3
workload:
  div s6, s4, s5
  lw t0, 0(s2)
  addi t0, t0, 1
  sw t0, 4(s2)
  li t1, 1
  amoadd.w t2, t1, (s3)
  sw t0, 8(s3)
  sw t1, 12(s3)
  sw t2, 16(s3)
  sw t0, 20(s3)
  sw t1, 24(s3)
  sw t2, 28(s3)
  fence
  csrw mscratch, t0
  lw t1, R_LEVEL(s1)
  lw t2, 8(s2)
  addi t3, s3, 4
  amoswap.w t1, t0, (t3)
  lw t2, R_MER(s1)
  amoor.w t1, t2, (s3)
  andi t4, s5, 0x3ff
  remu s6, t4, s5
  addi s5, s5, 2
  sw t0, 32(s3)
  sw t1, 36(s3)
  sw t2, 40(s3)
  sw t0, 44(s3)
  sw t1, 48(s3)
  sw t2, 52(s3)
  sw t0, 56(s3)
  sw t1, 60(s3)
  sw t2, 8(s3)
  sw t0, 12(s3)
  fence
  lw t2, 12(s2)
  fence.i
  lw t0, stop
  beqz t0, workload

  csrci mstatus, 8
  mv ra, s0
  li a0, 0
  ret

  .data
  .balign 64
  .globl stop
stop:
  .word 0, 0
  .globl ready
ready:
  .word 0
  .globl mailbox
mailbox:
  .word 0
  .globl irq_count
irq_count:
  .word 0
  .globl nmi_count
nmi_count:
  .word 0
  .balign 64
scratch:
  .space 64
