/* cl_sb_miss.S: store buffering with fence rw,rw between the cores (RVWMO litmus test SB), each
 * core's store merged into the refill of a load miss. Both cores run the rounds from their own
 * ITCM (the kernel is copied there first), so that only the data side meets AXI memory. X is
 * core 0's line, Y core 1's, C the barrier word, at line offsets 0x00, 0x40 and 0x80 of the
 * shared data. Round r (1 to NR1 + NR2) of each core (own line: the one it stores r to):
 *   stores r to word 2 of the other core's line (the other core's copy of it goes),
 *   adds 1 to C (amoadd.w) and loads C until it is at least 2r,
 *   waits: in phase 1 (NR1 rounds) 0 to 31 loop turns (CL_DELAY: random per core and
 *   round); in phase 2 (NR2 rounds) the core that added last (it leaves the barrier first,
 *   about 30 cycles before the other) waits LATE_TURNS turns more, then each waits 0 to 7,
 *   so that the two cores' next steps fall close together,
 *   loads word 1 of its own line (a miss: the other core wrote word 2),
 *   stores r to word 0 of its own line (it joins the refill of that miss),
 *   fence rw, rw,
 *   loads word 0 of the other core's line and keeps the value in its DTCM.
 * Forbidden: in a round neither load returned r (check 1). After the rounds core 1 publishes
 * per round whether its load returned r (tagged with the round in bits 31:16; check 2), and
 * core 0 judges each round. Result words of core 0: rounds in which both loads returned r, in
 * phase 1 (word 0) and in phase 2 (word 1). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#ifndef NR1
#define NR1 200            /* rounds of phase 1 */
#endif
#ifndef NR2
#define NR2 40             /* rounds of phase 2 */
#endif
#define NR (NR1 + NR2)
#define KERNEL_ORG 0x0       /* ITCM */
#define KERNEL_PAD 128       /* zero words behind the copy (fetch runs ahead of the ret) */
#define LATE_TURNS 15        /* about 30 cycles */

  .text
  .globl main
main:
  CL_INIT
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  la s0, sb_x
  la s1, sb_y
  beqz s11, 3f
  mv s0, s1
  la s1, sb_x
3:
  la s2, cl_barrier
  la a0, sb_val
  li s3, 1
  li s4, NR1
  li s5, 0
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  li s4, NR
  li s5, 1
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  /* after the rounds: core 1 publishes its outcomes, core 0 judges */
  li s8, NR + 1
  bnez s11, 5f
  CL_BARRIER(s8)
  fence r, r
  la a0, sb_val
  la a1, sb_res1
  li s3, 1
  li s6, 0
  li s7, 0
4:
  lw a2, 0(a0)       /* core 0's load of Y */
  lw a3, 0(a1)       /* core 1's outcome: (r << 16) | 1 (read r) or 2 */
  srli t0, a3, 16
  bne t0, s3, fail2
  andi a3, a3, 3
  beq a2, s3, 6f
  li t0, 1
  beq a3, t0, 7f
  FAIL(1)
6:
  li t0, 1
  bne a3, t0, 7f
  addi s6, s6, 1
  li t0, NR1
  bgt s3, t0, 7f
  addi s7, s7, 1
7:
  addi a0, a0, 4
  addi a1, a1, 4
  addi s3, s3, 1
  li t0, NR
  ble s3, t0, 4b
  sub s6, s6, s7
  RESULT(0, s7)
  RESULT(1, s6)
  PASS
5:
  la a0, sb_val
  la a1, sb_res1
  li s3, 1
8:
  lw a2, 0(a0)
  slli t0, s3, 16
  ori t0, t0, 2
  bne a2, s3, 10f
  xori t0, t0, 3     /* 2 -> 1: this round's value */
10:
  sw t0, 0(a1)
  addi a0, a0, 4
  addi a1, a1, 4
  addi s3, s3, 1
  li t0, NR
  ble s3, t0, 8b
  fence rw, rw
  CL_BARRIER(s8)
  PASS
fail2:
  FAIL(2)

/* The rounds, run from the ITCM: position-independent (no auipc), addresses in registers.
 * s0 own line, s1 the other core's line, s2 C, a0 the value array (DTCM), s3 the first round,
 * s4 the last, s5 the phase (0: 1, 1: 2); returns by ra. */
  .balign 8
k_begin:
k_round:
  sw s3, 8(s1)
  li t4, 1
  amoadd.w t5, t4, (s2)
  slli t4, s3, 1
9:
  lw t6, 0(s2)
  blt t6, t4, 9b
  bnez s5, 10f
  CL_DELAY(31)
  j 12f
10:
  addi t4, t4, -1
  bne t5, t4, 11f    /* not the last to add */
  li t6, LATE_TURNS
13:
  addi t6, t6, -1
  bgez t6, 13b
11:
  CL_DELAY(7)
12:
  lw t0, 4(s0)
  sw s3, 0(s0)
  fence rw, rw
  lw a3, 0(s1)
  sw a3, 0(a0)
  addi a0, a0, 4
  addi s3, s3, 1
  ble s3, s4, k_round
  ret
  .balign 4
k_end:

  .bss
  .balign 4
sb_val:
  .space 4 * NR

  .section .shared, "aw", @progbits
  CL_LINE(sb_x)
  CL_LINE(sb_pad0)
  CL_LINE(sb_y)
  CL_LINE(sb_pad1)
  CL_SHARED_BARRIER
  .balign 32
sb_res1:
  .space 4 * NR
