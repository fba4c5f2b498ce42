/* cl_pinirq.S: interrupts from the external pins of both cores during coherent traffic. Each
 * core copies its handler into its own ITCM (at HVEC, direct mode), sets up its interrupt
 * controller (sources 1, 2, 3 and 5, rising edge, priorities 1 to 4, MER = ME | HIE), enables
 * MEIE and stores 1 to cl_pin_ready; the bench then raises cl_pin_n pulses on each core's pins
 * (ib_cl_pin_stim). The handler counts the take per source in DTCM (the take acknowledges an
 * edge source). Meanwhile the main loop runs coherent traffic on shared lines: amoadd.w on a
 * shared counter, an LR/SC increment of a second shared counter (a take clears the
 * reservation; the SC then fails and the loop retries), loads of the other core's line and
 * stores of unique values to its own. Once cl_pin_n takes were counted (check 1: within a
 * bounded number of turns) the core checks that every take was of an enabled source (check 2)
 * and, after a barrier, that the LR/SC counter holds the sum of both cores' increments
 * (check 3). Results: word 0 the takes, words 1 to 4 the takes of sources 1, 2, 3, 5, word 5
 * the LR/SC increments. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define NPULSE 30
#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_MODE 0x040
#define R_MER 0x050
#define R_PRIO 0x080
#define HVEC 0x00000100
#define CSR_MNSTATUS 0x744
#define SPIN 40000

  .globl cl_pin_src
  .set cl_pin_src, 0x2E
  .globl cl_pin_n
  .set cl_pin_n, NPULSE

  .text
  .globl main
main:
  CL_INIT
  cl_handler_to_itcm HVEC
  li t1, IRQ_BASE
  li t0, 0x403210           /* source 1: 1, 2: 2, 3: 3, 5: 4 */
  sw t0, R_PRIO(t1)
  li t0, 0x2E
  sw t0, R_MODE(t1)
  sw t0, R_ENABLE(t1)
  li t0, 3
  sw t0, R_MER(t1)
  li t0, 0x800
  csrw mie, t0
  csrsi CSR_MNSTATUS, 8
  csrsi mstatus, 8
  la s4, shared_cnt
  la s3, lrsc_cnt
  la s5, line0
  la s6, line1
  beqz s11, 2f
  la s5, line1
  la s6, line0
2:
  li s7, 1
  CL_BARRIER(s7)
  la t0, cl_pin_ready
  li t1, 1
  sw t1, 0(t0)
  li s9, SPIN
  li s8, 0                  /* LR/SC increments */
loop:
  li t0, 1
  amoadd.w zero, t0, (s4)
3:
  lr.w t0, (s3)
  addi t0, t0, 1
  sc.w t1, t0, (s3)
  bnez t1, 3b
  addi s8, s8, 1
  lw t0, 0(s6)
  addi gp, gp, 1
  slli t0, s11, 31
  or t0, t0, gp
  sw t0, 0(s5)
  CL_DELAY(15)
  la t0, pin_total
  lw t0, 0(t0)
  li t1, NPULSE
  bge t0, t1, done
  addi s9, s9, -1
  bnez s9, loop
  FAIL(1)
done:
  csrci mstatus, 8
  la t0, pin_bad
  lw t1, 0(t0)
  beqz t1, 4f
  FAIL(2)
4:
  la t0, pin_total
  lw t1, 0(t0)
  RESULT(0, t1)
  la t0, pin_cnt
  lw t1, 4(t0)
  RESULT(1, t1)
  lw t1, 8(t0)
  RESULT(2, t1)
  lw t1, 12(t0)
  RESULT(3, t1)
  lw t1, 20(t0)
  RESULT(4, t1)
  RESULT(5, s8)
  /* publish this core's increments, then the counter must be the sum */
  la t0, incs
  slli t1, s11, 2
  add t0, t0, t1
  sw s8, 0(t0)
  li s7, 2
  CL_BARRIER(s7)
  la t0, incs
  lw t1, 0(t0)
  lw t2, 4(t0)
  add t1, t1, t2
  lw t2, 0(s3)
  beq t1, t2, 5f
  FAIL(3)
5:
  PASS

/* The handler, copied to HVEC: absolute addresses only, registers a2 to a5. */
  .option push
  .option norelax
  .option norvc
  .balign 4
h_start:
  csrr a2, mcause
  li a3, 0x80000010
  sub a2, a2, a3            /* source number */
  li a3, 0x2E
  srl a3, a3, a2
  andi a3, a3, 1
  bnez a3, h_ok
  lui a3, %hi(pin_bad)
  sw a2, %lo(pin_bad)(a3)
  li a2, 0
h_ok:
  slli a2, a2, 2
  lui a3, %hi(pin_cnt)
  addi a3, a3, %lo(pin_cnt)
  add a3, a3, a2
  lw a4, 0(a3)
  addi a4, a4, 1
  sw a4, 0(a3)
  lui a3, %hi(pin_total)
  lw a4, %lo(pin_total)(a3)
  addi a4, a4, 1
  sw a4, %lo(pin_total)(a3)
  mret
  .balign 4
h_end:
  .option pop

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(shared_cnt)
  CL_LINE(lrsc_cnt)
  CL_LINE(line0)
  CL_LINE(line1)
  CL_LINE(incs)

  .bss
  .balign 4
  .globl cl_pin_ready
cl_pin_ready:
  .space 4
pin_total:
  .space 4
pin_bad:
  .space 4
pin_cnt:
  .space 128
