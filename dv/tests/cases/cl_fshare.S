/* cl_fshare.S: false sharing of one line. Both cores write their own parts of the 32-byte
 * line fs_line N times: core r the words at 4 * r, 8 + 4 * r and 16 + 4 * r, the halfword at
 * 24 + 2 * r and the bytes at 28 + r and 30 + r. Round i stores the words
 * (r << 28) | (slot << 20) | i, the halfword (r << 12) | i and the bytes i, reads its own parts
 * back (they must hold what it stored: checks 1 to 6) and reads the other core's word, halfword
 * and byte (checked by the bench's coherence checker). After a barrier each core checks every
 * part of the line against the other core's and its own last values (checks 7 to 12). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define N 100

#define CMPW(n, off, exp) \
  lw t0, off;             \
  beq t0, exp, 90f;       \
  FAIL(n);                \
90:

#define CMPH(n, off, exp) \
  lhu t0, off;            \
  beq t0, exp, 91f;       \
  FAIL(n);                \
91:

#define CMPB(n, off, exp) \
  lbu t0, off;            \
  beq t0, exp, 92f;       \
  FAIL(n);                \
92:

  .text
  .globl main
main:
  CL_INIT
  la s0, fs_line
  slli t0, s11, 2
  add s1, s0, t0       /* own words */
  slli t0, s11, 1
  addi t0, t0, 24
  add s2, s0, t0       /* own halfword */
  addi s3, s0, 28
  add s3, s3, s11      /* own bytes: 0(s3), 2(s3) */
  xori t1, s11, 1
  slli t0, t1, 2
  add s5, s0, t0       /* other core's words */
  slli t0, t1, 1
  addi t0, t0, 24
  add s6, s0, t0       /* other core's halfword */
  addi s7, s0, 28
  add s7, s7, t1       /* other core's bytes */
  slli s8, s11, 28     /* word tag */
  slli s9, s11, 12     /* halfword tag */
  li s4, 1
loop:
  or a0, s8, s4
  li t0, 1 << 20
  or a1, a0, t0
  li t0, 2 << 20
  or a2, a0, t0
  or a3, s9, s4
  sw a0, 0(s1)
  sb s4, 0(s3)
  sw a1, 8(s1)
  sh a3, 0(s2)
  sw a2, 16(s1)
  sb s4, 2(s3)
  CMPW(1, 0(s1), a0)
  CMPB(2, 0(s3), s4)
  CMPW(3, 8(s1), a1)
  CMPH(4, 0(s2), a3)
  CMPW(5, 16(s1), a2)
  CMPB(6, 2(s3), s4)
  lw t0, 8(s5)
  lhu t0, 0(s6)
  lbu t0, 2(s7)
  CL_DELAY(3)
  addi s4, s4, 1
  li t0, N
  ble s4, t0, loop
  li a7, 1
  CL_BARRIER(a7)
  /* final values: own, then the other core's */
  li s4, N
  or a0, s8, s4
  li t0, 1 << 20
  or a1, a0, t0
  li t0, 2 << 20
  or a2, a0, t0
  or a3, s9, s4
  CMPW(7, 0(s1), a0)
  CMPW(7, 8(s1), a1)
  CMPW(7, 16(s1), a2)
  CMPH(8, 0(s2), a3)
  CMPB(9, 0(s3), s4)
  CMPB(9, 2(s3), s4)
  li t0, 1 << 28
  xor a0, a0, t0
  xor a1, a1, t0
  xor a2, a2, t0
  li t0, 1 << 12
  xor a3, a3, t0
  CMPW(10, 0(s5), a0)
  CMPW(10, 8(s5), a1)
  CMPW(10, 16(s5), a2)
  CMPH(11, 0(s6), a3)
  CMPB(12, 0(s7), s4)
  CMPB(12, 2(s7), s4)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(fs_line)
