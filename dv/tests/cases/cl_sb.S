/* cl_sb.S: store buffering, load buffering and 2+2W between the cores (RVWMO litmus tests SB,
 * LB and 2+2W), K rounds per phase, each round between two barriers. Round i of phase p stores
 * v = (p << 20) | (slot << 16) | i (slot: which store of the test), so every stored value is
 * unique. Each core stores what it read, tagged with the round in bits 31:24, to its result
 * line; core 0 judges the round after the second barrier.
 *   phase 1 SB with fence rw,rw: core 0 x = v; fence; r0 = y. core 1 y = v; fence; r1 = x.
 *           Forbidden: neither load saw this round's store (check 1).
 *   phase 2 SB without fence: the forbidden-with-fence outcome is allowed; counted (result 0).
 *   phase 3 LB with fence r,w: core 0 r0 = x; fence; y = v. core 1 r1 = y; fence; x = v.
 *           Forbidden: both loads saw this round's store (check 2).
 *   phase 4 2+2W with fence w,w: core 0 x = v0; fence; y = v1. core 1 y = v2; fence; x = v3;
 *           after the barrier core 0 reads x and y. Forbidden: x = v0 and y = v2 (check 3).
 * Check 4: a value read that no store of this round or an earlier one wrote. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define K 24

  .text
  .globl main
main:
  CL_INIT
  la s0, lt_x
  la s1, lt_y
  la s2, lt_r0
  la s7, lt_r1
  li s6, 0   /* relaxed outcomes of phase 2 */
  li s8, 0   /* barrier number */
  li s3, 1
phase:
  li s4, 1
round:
  addi s8, s8, 1
  CL_BARRIER(s8)
  slli s5, s3, 20
  or s5, s5, s4
  slli t0, s11, 16
  or s5, s5, t0      /* v of this core: slot = role */
  CL_DELAY(7)
  li t0, 3
  beq s3, t0, lb
  li t0, 4
  beq s3, t0, w22
  /* SB: core 0 stores x, loads y; core 1 stores y, loads x */
  mv a1, s0
  mv a2, s1
  beqz s11, 1f
  mv a1, s1
  mv a2, s0
1:
  sw s5, 0(a1)
  li t0, 1
  bne s3, t0, 2f
  fence rw, rw
2:
  lw a3, 0(a2)
  j report
lb:
  /* LB: core 0 loads x, stores y; core 1 loads y, stores x */
  mv a1, s0
  mv a2, s1
  beqz s11, 3f
  mv a1, s1
  mv a2, s0
3:
  lw a3, 0(a1)
  fence r, w
  sw s5, 0(a2)
  j report
w22:
  /* 2+2W: core 0 x = v0, y = v1; core 1 y = v2, x = v3 (slots 0 1, 2 3) */
  slli t0, s11, 17
  slli t1, s11, 16
  xor s5, s5, t1
  or s5, s5, t0      /* slot 2 * role */
  li t1, 1 << 16
  or t1, s5, t1      /* slot 2 * role + 1 */
  mv a1, s0
  mv a2, s1
  beqz s11, 4f
  mv a1, s1
  mv a2, s0
4:
  sw s5, 0(a1)
  fence w, w
  sw t1, 0(a2)
  mv a3, s5
report:
  slli t0, s4, 24
  or t0, t0, a3
  mv t1, s2
  beqz s11, 5f
  mv t1, s7
5:
  sw t0, 0(t1)
  addi s8, s8, 1
  CL_BARRIER(s8)
  bnez s11, next
  /* core 0 judges the round */
  lw a4, 0(s2)
  lw a5, 0(s7)
  srli t0, a4, 24
  srli t1, a5, 24
  bne t0, s4, fail4
  bne t1, s4, fail4
  slli a4, a4, 8
  srli a4, a4, 8
  slli a5, a5, 8
  srli a5, a5, 8
  /* this round's stores: core 0's v0 (slot 0) and core 1's v1 (slot 1) */
  slli t2, s3, 20
  or t2, t2, s4      /* slot 0 */
  li t0, 1 << 16
  or t3, t2, t0      /* slot 1 */
  li t0, 4
  beq s3, t0, judge22
  /* a4 = r0 (core 0's load: y, or x in LB), a5 = r1 */
  li t0, 3
  beq s3, t0, judgelb
  /* SB: r0 reads y (core 1's slot 1 value this round), r1 reads x (core 0's slot 0) */
  beq a4, t3, next
  beq a5, t2, next
  li t0, 1
  bne s3, t0, 6f
  FAIL(1)
6:
  addi s6, s6, 1
  j next
judgelb:
  /* LB: r0 reads x (core 1's store this round: slot 1), r1 reads y (core 0's: slot 0) */
  bne a4, t3, next
  bne a5, t2, next
  FAIL(2)
judge22:
  lw a4, 0(s0)
  lw a5, 0(s1)
  li t0, 2 << 16
  or t4, t2, t0      /* slot 2: core 1's y = v2 */
  bne a4, t2, next   /* x = v0 */
  bne a5, t4, next   /* y = v2 */
  FAIL(3)
fail4:
  FAIL(4)
next:
  addi s4, s4, 1
  li t0, K
  ble s4, t0, round
  addi s3, s3, 1
  li t0, 4
  ble s3, t0, phase
  RESULT(0, s6)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(lt_x)
  CL_LINE(lt_y)
  CL_LINE(lt_r0)
  CL_LINE(lt_r1)
