/* irq_fault.S: an interrupt arriving around a faulting instruction that is followed by a store.
 * A store to PSET of the interrupt controller raises source 3 a few cycles later; after 0 to 30
 * filler instructions (swept, so the interrupt reaches WB before, with or after the fault) a load
 * from an unmapped address faults, and a store of the iteration number to `marker` follows it.
 * Per the interrupt-controller chapter of the specification: the interrupt is taken before the
 * faulting instruction when it is requested in its WB cycle, else the trap is taken and the
 * interrupt after the trap handler's MRET; the store behind the fault is never performed before
 * the trap (the trap handler checks `marker`), and it is performed once after the handler. Each
 * iteration must log exactly one interrupt and one trap; the order is recorded in `order`. */
#include "ib_tb_asm.h"

#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_PSET 0x030
#define R_MER 0x050
#define R_PRIO0 0x080
#define UNMAPPED 0x30000000
#define CSR_MNSTATUS 0x744

  .text
  .option push
  .option norvc
  .balign 256
vec_table:
  j exc_handler             /* 0: exceptions */
  .rept 18
  j bad_vec                 /* 1..18 */
  .endr
  j irq3                    /* 19: source 3 */
  .rept 60
  j bad_vec
  .endr
  .option pop

bad_vec:
  FAIL(90)

/* Load access fault: `marker` must still hold the previous iteration's value; skip the load. */
  .balign 4
exc_handler:
  csrw mscratch, t0
  csrr t0, mcause
  addi t0, t0, -5
  beqz t0, 1f
  FAIL(91)
1:
  lw t0, marker
  bne t0, s4, 2f
  la t0, n_exc
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  slli s6, s6, 1            /* order bit: 0 = trap */
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  csrr t0, mscratch
  mret
2:
  FAIL(92)

  .balign 4
irq3:
  csrw mscratch, t0
  la t0, n_irq
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  slli s6, s6, 1
  ori s6, s6, 1             /* order bit: 1 = interrupt */
  csrr t0, mscratch
  mret

  .globl main
main:
  mv s0, ra
  la t0, vec_table
  ori t0, t0, 1
  csrw mtvec, t0
  csrsi CSR_MNSTATUS, 8
  li s1, IRQ_BASE
  li t0, 0x1000             /* source 3: priority 1 */
  sw t0, R_PRIO0(s1)
  li t0, 0x8
  sw t0, R_ENABLE(s1)
  li t0, 3
  sw t0, R_MER(s1)
  li t0, 0x800
  csrs mie, t0
  csrsi mstatus, 8
  li s2, UNMAPPED
  la s3, marker
  li s4, 0                  /* value of marker before this iteration */
  li s5, 0                  /* iteration: filler count */
  li s7, 0                  /* interrupt-first iterations */
loop:
  li s6, 0
  la t1, sled_end
  slli t2, s5, 2
  sub t1, t1, t2
  li t0, 0x8
  sw t0, R_PSET(s1)
  jr t1
  .option push
  .option norvc
sled:
  .rept 30
  addi t3, t3, 1
  .endr
sled_end:
  lw t4, 0(s2)
  sw s5, 0(s3)
  .option pop
  addi s4, s5, 0
  /* wait for the interrupt if it comes after the trap */
  li t5, 200
1:
  la t0, n_irq
  lw t1, 0(t0)
  addi t2, s5, 1
  beq t1, t2, 2f
  addi t5, t5, -1
  bnez t5, 1b
  FAIL(93)
2:
  la t0, n_exc
  lw t1, 0(t0)
  addi t2, s5, 1
  beq t1, t2, 3f
  FAIL(94)
3:
  lw t0, marker
  beq t0, s5, 4f
  FAIL(95)
4:
  /* order: 0b10 interrupt then trap, 0b01 trap then interrupt */
  li t0, 2
  bne s6, t0, 5f
  addi s7, s7, 1
  j 6f
5:
  li t0, 1
  beq s6, t0, 6f
  FAIL(96)
6:
  la t0, order
  slli t1, s5, 2
  add t0, t0, t1
  sw s6, 0(t0)
  addi s5, s5, 1
  li t0, 31
  bltu s5, t0, loop
  /* both orders occurred over the sweep */
  beqz s7, 7f
  li t0, 31
  beq s7, t0, 7f
  csrci mstatus, 8
  mv ra, s0
  li a0, 0
  ret
7:
  FAIL(97)

  .data
  .balign 4
marker:
  .word 0
n_exc:
  .word 0
n_irq:
  .word 0
order:
  .space 128
