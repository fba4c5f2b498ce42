/* excl_race.S: core stores into two 128-byte windows, race_d in DTCM and race_i in ITCM, while
 * the axi_excl_race test runs exclusive read/write pairs of the AXI slave port into the same
 * windows. Each of ITERS iterations steps a xorshift state and stores a word into race_d, a byte
 * into race_i and a halfword into race_d at offsets taken from it; one iteration in four adds a
 * run of word stores, one per granule of both windows. The program reads neither window (their
 * contents depend on the slave's traffic); it ends with exit code 0. */
#include "ib_tb_asm.h"

#define ITERS 3000

  .text
  .globl main
main:
  la s0, race_d
  la s1, race_i
  li s2, ITERS
  li s3, 0x2545f491
1:
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 17
  xor s3, s3, t0
  slli t0, s3, 5
  xor s3, s3, t0
  andi t1, s3, 0x7c
  add t2, s0, t1
  sw s3, 0(t2)
  srli t3, s3, 8
  andi t3, t3, 0x7f
  add t4, s1, t3
  sb s3, 0(t4)
  srli t3, s3, 16
  andi t3, t3, 0x7e
  add t4, s0, t3
  sh s3, 0(t4)
  andi t5, s3, 0x300
  bnez t5, 2f
  sw s3, 0(s0)
  sw s3, 36(s0)
  sw s3, 72(s0)
  sw s3, 108(s0)
  sw s3, 4(s1)
  sw s3, 40(s1)
  sw s3, 64(s1)
  sw s3, 124(s1)
2:
  addi s2, s2, -1
  bnez s2, 1b
  li a0, 0
  ret

  /* The ITCM window: after the code, never executed. */
  .balign 128
  .globl race_i
race_i:
  .space 128

  .data
  .balign 128
  .globl race_d
race_d:
  .space 128
