/* cl_tmsip.S: the cluster timer and MSIP (cluster chapter, cluster page: timer and software
 * interrupts). Each core copies its trap handler into its own ITCM (at HVEC; the handler uses
 * absolute addresses only) and takes it in direct mode.
 *   phase 1 (timer): T rounds per core; in round k the core sets its MTIMECMPc to MTIME + D
 *     (D differs per core and round) and runs coherent traffic (amoadd.w on a shared counter,
 *     loads of the other core's line) until its handler has run k + 1 times; the handler
 *     checks that MTIME >= the compare (check 1: MTIP must not rise early), disarms the compare
 *     (all ones) and counts. A round whose interrupt does not come within a bounded number of
 *     loop turns fails (check 2).
 *   phase 2 (MSIP message passing): messages s = 1 .. 2R in one shared word; odd s are sent by
 *     core 0 to core 1, even s by core 1 to core 0: the sender stores s, then (FENCE) sets the
 *     other core's MSIP; the receiver's handler clears its own MSIP, checks that the message
 *     is the one it expects next (check 3: order and data) and, below 2R, sends the next one.
 *     Core 0 sends s = 1. The main loops run coherent traffic until R messages were received.
 *   phase 3 (core 0, interrupts off): PRESCALE = 3: MTIME counts once per four cycles, measured
 *     against mcycle over a loop of about 150 cycles, in its second turn, run from the I-cache
 *     (check 7); a write of MTIMEH and MTIME sets the time (check 8).
 * At the end each core checks its counts (check 4), that no unexpected trap came (check 5) and
 * the shared counter (check 6). Results: word 0 timer takes, word 1 software takes, word 2 the
 * last message received, word 3 (core 0) the cycles of the PRESCALE measurement. For the bench: cl_take_exp (R software and T timer takes per core)
 * and cl_msip_pingpong (the software takes alternate, core 1 first). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define T 6
#define R 20
#define CL_PAGE 0x2000F000
#define MTIME 0x010
#define CMP 0x020
#define MSIP 0x030
#define HVEC 0x00000100
#define CSR_MNSTATUS 0x744
#define SPIN 20000

  .globl cl_take_exp
  .set cl_take_exp, (T << 16) | R
  .globl cl_msip_pingpong
  .set cl_msip_pingpong, 1

  .text
  .globl main
main:
  CL_INIT
  /* the handler into ITCM */
  cl_handler_to_itcm HVEC
  li s0, CL_PAGE
  slli s1, s11, 3
  add s1, s1, s0           /* s1 + CMP: this core's MTIMECMP */
  slli s2, s11, 2
  add s2, s2, s0           /* s2 + MSIP: this core's MSIP */
  xori t0, s11, 1
  slli t0, t0, 2
  add s3, t0, s0           /* s3 + MSIP: the other core's MSIP */
  la s4, shared_cnt
  la s5, line0
  beqz s11, 2f
  la s5, line1
2:
  la s6, line1             /* the other core's line */
  beqz s11, 3f
  la s6, line0
3:
  li t0, 0x88              /* MTIE, MSIE (MEIE off) */
  csrw mie, t0
  csrsi CSR_MNSTATUS, 8
  csrsi mstatus, 8
  li s7, 1                 /* barrier number */
  CL_BARRIER(s7)

  /* phase 1: timer */
  li s8, 0                 /* round */
tm_round:
  lw t0, MTIME(s0)
  li t1, 300
  li t2, 137
  mul t2, s11, t2
  add t1, t1, t2
  slli t2, s8, 4
  add t1, t1, t2
  add t0, t0, t1
  la t1, tm_cmp
  sw t0, 0(t1)
  sw zero, CMP + 4(s1)
  sw t0, CMP(s1)
  li s9, SPIN
tm_wait:
  call traffic
  la t0, tm_cnt
  lw t0, 0(t0)
  bgt t0, s8, tm_next
  addi s9, s9, -1
  bnez s9, tm_wait
  FAIL(2)
tm_next:
  addi s8, s8, 1
  li t0, T
  blt s8, t0, tm_round
  li s7, 2
  CL_BARRIER(s7)

  /* phase 2: MSIP message passing */
  bnez s11, sw_wait0
  la t0, msg
  li t1, 1
  sw t1, 0(t0)
  fence rw, rw
  li t1, 1
  sw t1, MSIP(s3)
sw_wait0:
  li s9, SPIN
sw_wait:
  call traffic
  la t0, sw_cnt
  lw t0, 0(t0)
  li t1, R
  bge t0, t1, sw_done
  addi s9, s9, -1
  bnez s9, sw_wait
  FAIL(4)
sw_done:
  li s7, 3
  CL_BARRIER(s7)
  csrci mstatus, 8
  /* phase 3 (core 0; interrupts off, both compares all ones): PRESCALE = 3 makes MTIME count
   * once per four cycles (check 7, against mcycle over about 400 cycles); a write of MTIMEH and
   * MTIME sets it (check 8); PRESCALE back to 0 */
  bnez s11, 20f
  li t0, 3
  sw t0, 0x018(s0)
  lw t0, 0x018(s0)
  CHECK(7, t0, 3)
  li s8, 2                  /* twice: the second turn runs from the I-cache */
17:
  csrr t1, mcycle
  lw t2, MTIME(s0)
  li t0, 100
19:
  addi t0, t0, -1
  bnez t0, 19b
  csrr t3, mcycle
  lw t4, MTIME(s0)
  addi s8, s8, -1
  bnez s8, 17b
  sub t3, t3, t1            /* cycles */
  sub t4, t4, t2
  RESULT(3, t3)
  slli t4, t4, 2            /* 4 x mtime counts */
  sub t3, t3, t4
  addi t3, t3, 16
  sltiu t3, t3, 33          /* |cycles - 4 x counts| <= 16 */
  CHECK(7, t3, 1)
  li t0, 1
  sw t0, MTIME + 4(s0)
  li t0, 0x100
  sw t0, MTIME(s0)
  lw t1, MTIME + 4(s0)
  CHECK(8, t1, 1)
  lw t1, MTIME(s0)
  addi t1, t1, -0x100
  sltiu t1, t1, 64
  CHECK(8, t1, 1)
  sw zero, 0x018(s0)
20:
  la t0, tm_cnt
  lw t1, 0(t0)
  RESULT(0, t1)
  li t2, T
  beq t1, t2, 4f
  FAIL(4)
4:
  la t0, sw_cnt
  lw t1, 0(t0)
  RESULT(1, t1)
  li t2, R
  beq t1, t2, 5f
  FAIL(4)
5:
  la t0, h_bad
  lw t1, 0(t0)
  beqz t1, 6f
  lw t1, 4(t0)
  RESULT(3, t1)
  lw t1, 8(t0)
  RESULT(4, t1)
  FAIL(5)
6:
  la t0, h_last
  lw t1, 0(t0)
  RESULT(2, t1)
  lw t1, 0(s4)
  /* both cores added 1 per traffic call: the counter is at least the calls of this core */
  beqz t1, 7f
  PASS
7:
  FAIL(6)

/* traffic: one amoadd.w on the shared counter, a load of the other core's line, a store of a
 * unique value (gp counts them) to this core's line (uses t0, t6; s4 to s6, gp). */
traffic:
  cl_traffic_step
  CL_DELAY(7)
  ret

/* The handler, copied to HVEC: absolute addresses only, registers a2 to a7 (the main program
 * does not use them). */
  .option push
  .option norelax
  .option norvc
  .balign 4
h_start:
  csrr a2, mcause
  li a3, 0x80000007
  beq a2, a3, h_tmr
  li a3, 0x80000003
  beq a2, a3, h_sw
h_bad_entry:
  lui a3, %hi(h_bad)
  addi a3, a3, %lo(h_bad)
  lw a4, 0(a3)
  addi a4, a4, 1
  sw a4, 0(a3)
  sw a2, 4(a3)
  csrr a4, mepc
  sw a4, 8(a3)
  csrci mstatus, 8          /* no further interrupts: the main program's count check fails */
  csrw mie, zero
  mret
h_tmr:
  li a4, CL_PAGE
  lw a5, MTIME(a4)
  lui a3, %hi(tm_cmp)
  lw a6, %lo(tm_cmp)(a3)
  bltu a5, a6, h_early
  csrr a6, mhartid
  andi a6, a6, 1
  slli a6, a6, 3
  add a6, a6, a4
  li a3, -1
  sw a3, CMP + 4(a6)
  sw a3, CMP(a6)
  lui a3, %hi(tm_cnt)
  lw a6, %lo(tm_cnt)(a3)
  addi a6, a6, 1
  sw a6, %lo(tm_cnt)(a3)
  mret
h_early:
  li a2, 0x1001
  j h_bad_entry
h_sw:
  li a4, CL_PAGE
  csrr a7, mhartid
  andi a7, a7, 1
  slli a6, a7, 2
  add a6, a6, a4
  sw zero, MSIP(a6)
  lw a5, MSIP(a6)           /* read back: the clear is performed before the MRET */
  bnez a5, h_early
  /* the message expected: core 1 receives 2n + 1, core 0 2n + 2 (n = messages so far) */
  lui a3, %hi(sw_cnt)
  lw a5, %lo(sw_cnt)(a3)
  slli a5, a5, 1
  addi a5, a5, 2
  sub a5, a5, a7
  lui a3, %hi(msg)
  lw a6, %lo(msg)(a3)
  bne a6, a5, h_order
  lui a3, %hi(h_last)
  sw a6, %lo(h_last)(a3)
  lui a3, %hi(sw_cnt)
  lw a5, %lo(sw_cnt)(a3)
  addi a5, a5, 1
  sw a5, %lo(sw_cnt)(a3)
  /* send the next message unless it was the last */
  li a5, 2 * R
  bge a6, a5, h_sw_end
  addi a6, a6, 1
  lui a3, %hi(msg)
  sw a6, %lo(msg)(a3)
  fence rw, rw
  xori a7, a7, 1
  slli a7, a7, 2
  add a7, a7, a4
  li a5, 1
  sw a5, MSIP(a7)
h_sw_end:
  mret
h_order:
  li a2, 0x3003
  j h_bad_entry
  .balign 4
h_end:
  .option pop

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(shared_cnt)
  CL_LINE(line0)
  CL_LINE(line1)
  CL_LINE(msg)

  .bss
  .balign 4
tm_cnt:
  .space 4
tm_cmp:
  .space 4
sw_cnt:
  .space 4
h_last:
  .space 4
h_bad:
  .space 12
