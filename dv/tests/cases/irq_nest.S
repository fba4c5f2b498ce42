/* irq_nest.S: interrupt controller, running level and nesting, WFI and the machine timer, driven
 * by software (PSET, mtimecmp) so that the expected order follows from the interrupt-controller
 * chapter of the specification alone:
 *  1. priority order with MIE clear: four sources pending at once are taken highest priority
 *     first, the lower number first among equal priorities;
 *  2. nesting to the deepest level: each handler triggers a source of the next priority and
 *     re-enables MIE; seven levels nest, an ECALL in the deepest handler pushes an eighth stack
 *     entry, equal priorities wait until the MRET of the running level and are then taken in the
 *     handler that is resumed; the running level and stack depth are logged at every entry;
 *  3. WFI with MIE clear waits until the timer compare is reached and continues after WFI;
 *  4. WFI with MIE set: the timer interrupt is taken with mepc = the instruction after WFI;
 *  5. direct mtvec mode: the handler reads the source from VECTOR.
 * Sources are numbered below 16 (channel configuration). Vectored table: mtvec + 4 x cause. */
#include "ib_tb_asm.h"

#define IRQ_BASE 0x20000000
#define TMR_BASE 0x20001000
#define R_STATUS 0x000
#define R_ENABLE 0x010
#define R_PSET 0x030
#define R_PCLR 0x038
#define R_VECTOR 0x048
#define R_MER 0x050
#define R_LEVEL 0x054
#define R_PRIO0 0x080
#define R_PRIO1 0x084
#define T_MTIME 0x000
#define T_MTIMECMP 0x008
#define T_MTIMECMPH 0x00c
#define CSR_MNSTATUS 0x744

/* Appends reg to the log (uses t1, t2). */
#define LOG(reg)        \
  la t1, log_idx;       \
  lw t2, 0(t1);         \
  addi t2, t2, 1;       \
  sw t2, 0(t1);         \
  slli t2, t2, 2;       \
  la t1, log_buf;       \
  add t1, t1, t2;       \
  sw reg, -4(t1)

/* t0 = LEVEL as a log field: level << 8 | depth << 12 (uses t1, t2). */
#define LEVEL_FIELD     \
  li t1, IRQ_BASE;      \
  lw t0, R_LEVEL(t1);   \
  andi t2, t0, 7;       \
  slli t2, t2, 8;       \
  srli t0, t0, 8;       \
  andi t0, t0, 15;      \
  slli t0, t0, 12;      \
  or t0, t0, t2

  .text
  .option push
  .option norvc
  .balign 256
vec_table:
  j exc_handler             /* 0: exceptions */
  .rept 6
  j bad_vec                 /* 1..6 */
  .endr
  j timer_handler           /* 7: machine timer */
  .rept 8
  j bad_vec                 /* 8..15 */
  .endr
  .rept 64
  j irq_ext                 /* 16 + source */
  .endr
  .option pop

bad_vec:
  FAIL(90)

/* External interrupt: log entry, optional action (trigger sources, re-enable MIE for a window),
 * log exit, return. */
  .balign 4
irq_ext:
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  csrr t0, mepc
  sw t0, 16(sp)
  csrr t0, mstatus
  sw t0, 20(sp)
  csrr t3, mcause
  andi t3, t3, 0x7f
  addi t3, t3, -16
  li t1, IRQ_BASE
  lw t0, R_VECTOR(t1)
  andi t0, t0, 0x7f
  beq t0, t3, 1f
  FAIL(91)
1:
  LEVEL_FIELD
  or t0, t0, t3
  LOG(t0)
  la t1, phase
  lw t0, 0(t1)
  li t1, 2
  bne t0, t1, 2f
  la t1, action
  slli t2, t3, 2
  add t1, t1, t2
  lw t0, 0(t1)
  beqz t0, 2f
  li t1, IRQ_BASE
  sw t0, R_PSET(t1)
  li t2, 15
  bne t3, t2, 3f
  ecall
3:
  csrsi mstatus, 8
  li t2, 80
4:
  addi t2, t2, -1
  bnez t2, 4b
  csrci mstatus, 8
2:
  li t0, 0x8000
  or t0, t0, t3
  LOG(t0)
  lw t0, 16(sp)
  csrw mepc, t0
  lw t0, 20(sp)
  csrw mstatus, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 32
  mret

/* ECALL from the deepest handler: logs 0x10000 | level | depth, resumes after it. */
  .balign 4
exc_handler:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  li t1, 11
  beq t0, t1, 1f
  FAIL(92)
1:
  LEVEL_FIELD
  li t1, 0x10000
  or t0, t0, t1
  LOG(t0)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

/* Timer: logs 0x20000, records mepc, disables the compare. */
  .balign 4
timer_handler:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  li t0, 0x20000
  LOG(t0)
  csrr t0, mepc
  la t1, timer_epc
  sw t0, 0(t1)
  li t1, TMR_BASE
  li t0, -1
  sw t0, T_MTIMECMP(t1)
  sw t0, T_MTIMECMPH(t1)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

/* Direct mode: one handler for every trap; logs 0x30000 | VECTOR source and clears it. */
  .balign 4
direct_handler:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  bltz t0, 1f
  FAIL(93)
1:
  li t1, IRQ_BASE
  lw t0, R_VECTOR(t1)
  andi t0, t0, 0x7f
  li t1, 0x30000
  or t0, t0, t1
  LOG(t0)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

/* Waits until the log holds n entries (a6 = n), with a bound. */
wait_log:
  li t5, 20000
1:
  la t1, log_idx
  lw t2, 0(t1)
  beq t2, a6, 2f
  addi t5, t5, -1
  bnez t5, 1b
  FAIL(94)
2:
  ret

/* Compares the log with the table at a5 (a6 entries) from entry a4; a7 = check number base. */
check_log:
  la t1, log_buf
  slli t2, a4, 2
  add t1, t1, t2
  mv t3, a5
  li t4, 0
1:
  beq t4, a6, 2f
  lw t5, 0(t1)
  lw t6, 0(t3)
  beq t5, t6, 3f
  add a0, a7, t4
  j tb_exit
3:
  addi t1, t1, 4
  addi t3, t3, 4
  addi t4, t4, 1
  j 1b
2:
  ret

  .globl main
main:
  mv s0, ra
  la t0, vec_table
  ori t0, t0, 1
  csrw mtvec, t0
  csrsi CSR_MNSTATUS, 8
  li s1, IRQ_BASE
  /* Priorities: src0 7, src2 1, src4 4, src6 4; src10 2, src11 5, src13 3, src14 6, src15 7 */
  li t0, 0x04040107
  sw t0, R_PRIO0(s1)
  li t0, 0x76305200
  sw t0, R_PRIO1(s1)
  li t0, 0xec55
  sw t0, R_ENABLE(s1)
  li t0, 3
  sw t0, R_MER(s1)
  li t0, 0x800
  csrs mie, t0

  /* 1. Priority order: 13 (3), 6 (4), 4 (4), 2 (1) pending together with MIE clear. */
  la t0, phase
  li t1, 1
  sw t1, 0(t0)
  li t0, 0x2054
  sw t0, R_PSET(s1)
  csrsi mstatus, 8
  li a6, 8
  call wait_log
  csrci mstatus, 8
  li a4, 0
  la a5, exp_prio
  li a6, 8
  li a7, 10
  call check_log

  /* 2. Nesting to the deepest level. */
  la t0, phase
  li t1, 2
  sw t1, 0(t0)
  li t0, 0x4
  sw t0, R_PSET(s1)
  csrsi mstatus, 8
  li a6, 27
  call wait_log
  csrci mstatus, 8
  li a4, 8
  la a5, exp_nest
  li a6, 19
  li a7, 30
  call check_log
  lw t0, R_LEVEL(s1)
  CHECK(60, t0, 0)
  lw t0, R_STATUS(s1)
  CHECK(61, t0, 0)

  /* 3. WFI with MIE clear: waits for the timer compare, continues after WFI. */
  li s2, TMR_BASE
  li t0, 0x80
  csrs mie, t0
  lw t0, T_MTIME(s2)
  addi s3, t0, 300
  sw zero, T_MTIMECMPH(s2)
  sw s3, T_MTIMECMP(s2)
  wfi
  lw t0, T_MTIME(s2)
  bgeu t0, s3, 1f
  FAIL(62)
1:
  la t1, log_idx
  lw t0, 0(t1)
  CHECK(63, t0, 27)
  li t0, -1
  sw t0, T_MTIMECMP(s2)
  sw t0, T_MTIMECMPH(s2)

  /* 4. WFI with MIE set: the timer interrupt is taken after WFI. */
  lw t0, T_MTIME(s2)
  addi s3, t0, 200
  sw zero, T_MTIMECMPH(s2)
  sw s3, T_MTIMECMP(s2)
  csrsi mstatus, 8
  wfi
after_wfi:
  csrci mstatus, 8
  la t1, log_idx
  lw t0, 0(t1)
  CHECK(64, t0, 28)
  la t1, log_buf
  lw t0, 108(t1)
  CHECK(65, t0, 0x20000)
  la t1, timer_epc
  lw t0, 0(t1)
  la t1, after_wfi
  beq t0, t1, 1f
  FAIL(66)
1:
  li t0, 0x80
  csrc mie, t0

  /* 5. Direct mode: source 11 through one handler. */
  la t0, phase
  sw zero, 0(t0)
  la t0, direct_handler
  csrw mtvec, t0
  li t0, 0x800
  sw t0, R_PSET(s1)
  csrsi mstatus, 8
  li a6, 29
  call wait_log
  csrci mstatus, 8
  la t1, log_buf
  lw t0, 112(t1)
  CHECK(67, t0, 0x3000b)
  lw t0, R_LEVEL(s1)
  CHECK(68, t0, 0)

  mv ra, s0
  li a0, 0
  ret

  .section .rodata
  .balign 4
/* Entry: source | level << 8 | depth << 12; exit: 0x8000 | source; ECALL: 0x10000 | level | depth */
exp_prio:
  .word 0x1404, 0x8004, 0x1406, 0x8006, 0x130d, 0x800d, 0x1102, 0x8002
exp_nest:
  .word 0x1102, 0x220a, 0x330d, 0x4404, 0x550b, 0x660e, 0x770f, 0x18700
  .word 0x800f, 0x7700, 0x8000, 0x800e, 0x800b, 0x8004, 0x4406, 0x8006
  .word 0x800d, 0x800a, 0x8002
/* Sources triggered by each source's handler in phase 2 (PSET word 0) */
action:
  .word 0                   /* 0 */
  .word 0
  .word 1 << 10             /* 2 -> 10 */
  .word 0
  .word (1 << 6) | (1 << 11) /* 4 -> 6 (equal, waits) and 11 */
  .word 0, 0, 0, 0, 0
  .word 1 << 13             /* 10 -> 13 */
  .word 1 << 14             /* 11 -> 14 */
  .word 0
  .word 1 << 4              /* 13 -> 4 */
  .word 1 << 15             /* 14 -> 15 */
  .word 1 << 0              /* 15 -> 0 (equal, waits), and an ECALL */

  .data
  .balign 4
phase:
  .word 0
log_idx:
  .word 0
timer_epc:
  .word 0
log_buf:
  .space 256
