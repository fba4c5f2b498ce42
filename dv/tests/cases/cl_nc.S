/* cl_nc.S: non-cacheable and device accesses of both cores mixed with cacheable ones. Each core
 * marks the 4 KiB block NC_BASE non-cacheable with its memory attribute region 0 (registers
 * chapter, memory attributes: the software sequence, on a block no cache holds yet) and sets
 * EXCL_RETRY to 255. The block's first half is core 0's, the next quarter core 1's, the last
 * quarter shared (the bench checks that core c's NoSnoop ID never reaches the other's part and
 * that no line transfer reaches the block: symbols cl_nc_base, cl_nc_size).
 *   phase 1: each core stores unique words to its part (word, halfword and byte stores) and
 *     reads them back (check 1), while storing to and loading from a cacheable shared line;
 *   phase 2: message passing on the shared quarter: core 0 writes data then (fence w,w) flag
 *     there, core 1 polls the flag with uncached loads, reads the data after fence r,r (check 2)
 *     and answers through a cacheable line that core 0 polls; K rounds;
 *   phase 3: both cores amoadd.w a non-cacheable counter (AXI exclusive accesses) and a
 *     cacheable one, N times each; after a barrier both counters must be 2N (checks 3, 4);
 *   phase 4: device stores and loads of the AXI device region (each core its own words;
 *     check 5).
 * Results: word 0 the uncached polls of phase 2 (core 1). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define NC_BASE 0x80200000
#define NC_SIZE 0x1000
#define P1_WORDS 32
#define K 24
#define N 24
#define MEM_PAGE 0x20005000
#define EXCL_RETRY 0x004
#define PMA_BASE0 0x100
#define PMA_CFG0 0x104
#define DEV_BASE 0x60000000

  .globl cl_nc_base
  .set cl_nc_base, NC_BASE
  .globl cl_nc_size
  .set cl_nc_size, NC_SIZE

  .text
  .globl main
main:
  CL_INIT
  fence rw, rw
  li t1, MEM_PAGE
  li t0, 255
  sw t0, EXCL_RETRY(t1)
  li t0, NC_BASE
  sw t0, PMA_BASE0(t1)
  li t0, (12 << 8) | 1
  sw t0, PMA_CFG0(t1)
  fence.i
  bnez s11, 0f
  li t0, NC_BASE + 3 * NC_SIZE / 4 + 0x80
  sw zero, 0(t0)            /* the non-cacheable counter of phase 3 */
  fence rw, rw
0:
  li s7, 1
  CL_BARRIER(s7)

  /* phase 1: this core's part: s0 = its base; words i get (core << 28) | (r << 16) | i */
  li s0, NC_BASE
  beqz s11, 1f
  li t0, NC_SIZE / 2
  add s0, s0, t0
1:
  la s5, cline
  slli t0, s11, 2
  add s5, s5, t0            /* this core's word of the cacheable line */
  la s6, cline
  xori t0, s11, 1
  slli t0, t0, 2
  add s6, s6, t0            /* the other core's word */
  li s2, 0                  /* round */
p1_round:
  li s1, 0
p1_store:
  slli t0, s11, 28
  slli t1, s2, 16
  or t0, t0, t1
  or t0, t0, s1
  slli t1, s1, 2
  add t1, t1, s0
  sw t0, 0(t1)
  addi s1, s1, 1
  li t0, P1_WORDS
  blt s1, t0, p1_store
  /* one halfword and one byte store per round, to words of their own (unique values) */
  slli t0, s11, 12
  or t0, t0, s2
  sh t0, 4 * P1_WORDS(s0)
  addi t0, s2, 0x40
  slli t1, s11, 7
  or t0, t0, t1
  sb t0, 4 * P1_WORDS + 8(s0)
  /* cacheable traffic in between */
  addi gp, gp, 1
  slli t0, s11, 31
  or t0, t0, gp
  sw t0, 0(s5)
  lw t0, 0(s6)
  CL_DELAY(7)
  li s1, 0
p1_load:
  slli t0, s11, 28
  slli t1, s2, 16
  or t0, t0, t1
  or t0, t0, s1
  slli t1, s1, 2
  add t1, t1, s0
  lw t2, 0(t1)
  beq t2, t0, 2f
  FAIL(1)
2:
  addi s1, s1, 1
  li t0, P1_WORDS
  blt s1, t0, p1_load
  slli t0, s11, 12
  or t0, t0, s2
  lhu t2, 4 * P1_WORDS(s0)
  beq t2, t0, 3f
  FAIL(1)
3:
  addi t0, s2, 0x40
  slli t1, s11, 7
  or t0, t0, t1
  lbu t2, 4 * P1_WORDS + 8(s0)
  beq t2, t0, 4f
  FAIL(1)
4:
  addi s2, s2, 1
  li t0, 4
  blt s2, t0, p1_round
  li s7, 2
  CL_BARRIER(s7)

  /* phase 2: message passing in the shared quarter (data at +0, flag at +0x40) */
  li s0, NC_BASE + 3 * NC_SIZE / 4
  la s1, ack
  li s2, 1
  li s3, 0                  /* polls */
p2_round:
  bnez s11, p2_core1
  CL_DELAY(15)
  slli t0, s2, 8
  ori t0, t0, 0xA
  sw t0, 0(s0)
  fence w, w
  sw s2, 0x40(s0)
5:
  lw t0, 0(s1)
  bne t0, s2, 5b
  j p2_next
p2_core1:
  lw t0, 0x40(s0)
  addi s3, s3, 1
  bne t0, s2, p2_core1
  fence r, r
  lw t1, 0(s0)
  slli t0, s2, 8
  ori t0, t0, 0xA
  beq t1, t0, 6f
  FAIL(2)
6:
  CL_DELAY(7)
  sw s2, 0(s1)
p2_next:
  addi s2, s2, 1
  li t0, K
  ble s2, t0, p2_round
  RESULT(0, s3)
  li s7, 3
  CL_BARRIER(s7)

  /* phase 3: a non-cacheable and a cacheable AMO counter */
  li s0, NC_BASE + 3 * NC_SIZE / 4 + 0x80
  la s1, ccnt
  li s2, N
7:
  li t0, 1
  amoadd.w zero, t0, (s0)
  CL_DELAY(3)
  amoadd.w zero, t0, (s1)
  CL_DELAY(3)
  addi s2, s2, -1
  bnez s2, 7b
  li s7, 4
  CL_BARRIER(s7)
  lw t0, 0(s0)
  li t1, 2 * N
  beq t0, t1, 8f
  FAIL(3)
8:
  lw t0, 0(s1)
  beq t0, t1, 9f
  FAIL(4)
9:
  /* phase 4: the AXI device region */
  li s0, DEV_BASE
  slli t0, s11, 8
  add s0, s0, t0
  li s1, 0
10:
  slli t0, s11, 24
  or t0, t0, s1
  ori t0, t0, 0x500
  slli t1, s1, 2
  add t1, t1, s0
  sw t0, 0(t1)
  lw t2, 0(t1)
  beq t2, t0, 11f
  FAIL(5)
11:
  addi s1, s1, 1
  li t0, 8
  blt s1, t0, 10b
  li s7, 5
  CL_BARRIER(s7)
  PASS

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(cline)
  CL_LINE(ack)
  CL_LINE(ccnt)
