/* cl_amo_prog.S: forward progress of AMOs and LR/SC loops whose lines the other core's snoops
 * take. Both cores run N turns from their own ITCM (the kernel is copied there first), so that
 * only the data side meets AXI memory. A turn of each core:
 *   amoadd.w of 1 to SAME (one word both cores add to: each AMO's refill or upgrade is the
 *   other core's snoop),
 *   amoadd.w of 1 to the core's word of FSH (words 0 and 4 of one line: false sharing, the
 *   snoops take the line between the two cores' AMOs of different words),
 *   amoadd.w of 1 to the core's own line OWN0 or OWN1 (the lines next to FSH and to each
 *   other: no sharing, the L2 serializes neighbouring lines only through its queues),
 *   an LR.W / SC.W increment of LRSC (retried on a failed SC; the other core's LR and SC of
 *   the same word take the line between them),
 *   a pseudo-random pause of 1 to 4 loop turns (CL_DELAY), so that the cores collide closely;
 * then N2 LR/SC increments of LRSC back to back (phase 2: both cores' LRs and SCs of one word
 * race each other).
 * Each AMO is timed by mcycle (read in ME, the value of WB: the csrr after the AMO reads once
 * the AMO has left ME) and must complete within AMO_BOUND cycles; each LR/SC increment within
 * LRSC_TRIES attempts and LRSC_BOUND cycles. The bounds, from the coherence chapter's ordering
 * rules (one transaction per line in the L2 at a time, one per line and cache) and the L2
 * chapter's hit latency (critical word 7 cycles after the request handshake, 14 from the L1's
 * miss), with the bench's memory (first beat within 24 cycles, a stall of up to 16): a
 * transaction of the line costs at most about 100 cycles (an L2 miss, the snoop of the other
 * core and its answer, the fill and its acknowledge); an AMO that misses waits behind at most
 * one transaction of the other core before its own, and is performed by the lookup after its
 * fill (the way pinned, D-cache chapter): AMO_BOUND allows six transactions. An LR/SC increment
 * fails only when the other core's access of the word came between the LR and the SC, which
 * the other core's next turn (at least three AMOs and a pause) cannot repeat at every attempt:
 * LRSC_TRIES 16 attempts, LRSC_BOUND 16 * 150 cycles. A kernel check that fails returns its
 * code in a0 (1 to 3: the AMO of SAME, FSH, OWN over AMO_BOUND; 4, 6: LR/SC attempts in phase 1,
 * 2; 5, 7: LR/SC cycles), the turn left in a1 (result word 4). After a barrier each core checks
 * SAME = 2 N, both FSH words, its OWN word = N and LRSC = 2 (N + N2) (checks 6 to 10). Results:
 * word 0 the worst AMO (cycles), word 1 the worst LR/SC increment (cycles), word 2 the most
 * attempts of one increment, words 3 and 5 the failed SCs of phases 1 and 2. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define N 300
#define N2 200
#define AMO_BOUND 600
#define LRSC_TRIES 16
#define LRSC_BOUND 2400
#define KERNEL_ORG 0x0       /* ITCM */
#define KERNEL_PAD 128       /* zero words behind the copy (fetch runs ahead of the ret) */

  .text
  .globl main
main:
  CL_INIT
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  la s0, ap_same
  la s1, ap_fsh
  slli t0, s11, 4
  add s1, s1, t0
  la s2, ap_own0
  slli t0, s11, 5
  add s2, s2, t0
  la s3, ap_lrsc
  li s4, N
  li s5, 0
  li s6, 0
  li s7, 0
  li s8, 0
  li s9, 0
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  RESULT(0, s5)
  RESULT(1, s6)
  RESULT(2, s7)
  RESULT(3, s8)
  RESULT(5, s9)
  beqz a0, 1f
  RESULT(4, a1)
  j tb_exit
1:
  li s9, 1
  CL_BARRIER(s9)
  lw t0, 0(s0)
  CHECK(6, t0, 2 * N)
  la t1, ap_fsh
  lw t0, 0(t1)
  CHECK(7, t0, N)
  lw t0, 16(t1)
  CHECK(8, t0, N)
  lw t0, 0(s2)
  CHECK(9, t0, N)
  lw t0, 0(s3)
  CHECK(10, t0, 2 * (N + N2))
  PASS

/* The turns, run from the ITCM: position-independent (no auipc), addresses in registers.
 * s0 SAME, s1 the core's FSH word, s2 its OWN word, s3 LRSC, s4 the turns; s5 .. s9 the
 * results (worst AMO, worst LR/SC, most attempts, failed SCs of phases 1 and 2); a0 the code,
 * a1 the turn left; returns by ra. */
  .macro k_amo addr, code
  csrr t1, mcycle
  amoadd.w t2, a3, (\addr)
  csrr t3, mcycle
  sub t3, t3, t1
  bgeu s5, t3, 71f
  mv s5, t3
71:
  bltu t3, a4, 72f
  li a0, \code
  mv a1, s4
  ret
72:
  .endm

  .balign 8
k_begin:
  li a0, 0
  li a3, 1
  li a4, AMO_BOUND
k_turn:
  k_amo s0, 1
  k_amo s1, 2
  k_amo s2, 3
  csrr t1, mcycle
  li t5, 0
73:
  addi t5, t5, 1
  lr.w t2, (s3)
  addi t2, t2, 1
  sc.w t4, t2, (s3)
  beqz t4, 74f
  addi s8, s8, 1
  li t4, LRSC_TRIES
  bltu t5, t4, 73b
  li a0, 4
  mv a1, s4
  ret
74:
  csrr t3, mcycle
  sub t3, t3, t1
  bgeu s6, t3, 75f
  mv s6, t3
75:
  bgeu s7, t5, 76f
  mv s7, t5
76:
  li t4, LRSC_BOUND
  bltu t3, t4, 77f
  li a0, 5
  mv a1, s4
  ret
77:
  CL_DELAY(3)
  addi s4, s4, -1
  bnez s4, k_turn
  /* phase 2: LR/SC increments only, back to back */
  li s4, N2
k_tight:
  csrr t1, mcycle
  li t5, 0
81:
  addi t5, t5, 1
  lr.w t2, (s3)
  addi t2, t2, 1
  sc.w t4, t2, (s3)
  beqz t4, 82f
  addi s9, s9, 1
  li t4, LRSC_TRIES
  bltu t5, t4, 81b
  li a0, 6
  mv a1, s4
  ret
82:
  csrr t3, mcycle
  sub t3, t3, t1
  bgeu s6, t3, 83f
  mv s6, t3
83:
  bgeu s7, t5, 84f
  mv s7, t5
84:
  li t4, LRSC_BOUND
  bltu t3, t4, 85f
  li a0, 7
  mv a1, s4
  ret
85:
  addi s4, s4, -1
  bnez s4, k_tight
  ret
  .balign 4
k_end:

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(ap_same)
  CL_LINE(ap_fsh)
  CL_LINE(ap_own0)
  CL_LINE(ap_own1)
  CL_LINE(ap_lrsc)
