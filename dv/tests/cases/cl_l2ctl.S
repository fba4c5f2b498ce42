/* cl_l2ctl.S: the L2 control registers and the cluster counters (cluster chapter, cluster page;
 * L2 chapter, control, injection and counters). Core 0 runs the steps, core 1 takes part where
 * named and waits at barriers otherwise. A snapshot reads the nine counters in the order
 * ECCFIX, HIT, MISS, BINV, SNOOP, VICTWB, AXIRD, AXIWR, LOOKUP (each counter only grows, so
 * HIT + MISS <= LOOKUP and BINV <= SNOOP hold across the reads: checks 10 to 12 on every
 * snapshot, ECCFIX 0 as nothing is injected). The bench compares every counter read with its own
 * counts (ib_cl_page_chk) and, after each clean or flush by address, memory with the core's
 * model once L2STS.BUSY reads 0 (symbol cl_l2op_memchk).
 *   0. both cores read CL_INFO and CL_CORE (CL_CORE is the role: check 25); core 0 reads CLNMI,
 *      HALTGRP and L2INJ (nothing armed: check 26) and writes and reads L2INJMASK, L2INJMASKH.
 *   1. L2STS.BUSY clears; L2CTRL.EN reads 1 and L2CNTCTL.EN 1 (checks 1, 2: reset values).
 *   2. counters cleared (L2CNTCTL = EN | CLR); core 0 loads L fresh lines and stores to each:
 *      MISS >= L, AXIRD >= L (checks 3, 4).
 *   3. core 1 loads those lines (core 0 holds them Modified): the values (check 5); SNOOP grew
 *      by at least L (check 6).
 *   4. L2CNTCTL = 0: L fresh lines loaded, the nine counters unchanged (check 7); EN again, L
 *      fresh lines: MISS grew by at least L (check 8).
 *   5. L2CNTCTL = CLR without EN: all counters 0 (check 9).
 *   6. line X: stored, flushed by address; twice: cleared counters, a load of X (an L1 hit: MISS
 *      stays 0, check 14), L2OP invalidate of X, cleared counters, a load of X: its value is
 *      the flushed one (check 13) and it missed (MISS >= 1, check 15; the second turn, with the
 *      code in the I-cache). Then twice: a store to X, L2OP clean of X, cleared counters, a load
 *      of X: the new value (check 16), no miss in the second turn (check 17: clean keeps the
 *      line).
 *   7. L2OP flush ALL and at once flush by address: the second write is dropped: L2STS.DROP
 *      (check 18), L2OP reads the flush ALL (check 19); DROP written 1 clears it (check 20).
 *   8. L2CTRL.EN low (the chapter's sequence: both D-caches flushed and off, the L2 flushed,
 *      barriers on a non-cacheable block): L2CTRL reads 0 (check 21); with cleared counters,
 *      uncached stores and loads (check 22) and instruction fills after FENCE.I: LOOKUP stays 0
 *      (check 23), AXIRD grew (check 24); EN again, D-caches on. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define CL_PAGE 0x2000F000
#define L2CTRL 0x080
#define L2OP 0x084
#define L2OPADDR 0x088
#define L2STS 0x08C
#define CNTCTL 0x0C0
#define C_LOOKUP 0x0D0
#define C_HIT 0x0D4
#define C_MISS 0x0D8
#define C_SNOOP 0x0DC
#define C_BINV 0x0E0
#define C_VICTWB 0x0E4
#define C_ECCFIX 0x0E8
#define C_AXIRD 0x0EC
#define C_AXIWR 0x0F0
/* snapshot word order */
#define S_ECCFIX 0
#define S_HIT 4
#define S_MISS 8
#define S_BINV 12
#define S_SNOOP 16
#define S_VICTWB 20
#define S_AXIRD 24
#define S_AXIWR 28
#define S_LOOKUP 32
#define L 16
#define REG_A 0x80400000
#define REG_B 0x80410000
#define REG_C 0x80420000
#define LINE_X 0x80430000
#define REG_E 0x80440000
#define NC_BASE 0x80200000
#define MEM_PAGE 0x20005000

  .globl cl_l2op_memchk
  .set cl_l2op_memchk, 1

/* NC_BARRIER(n): a barrier of both cores on a word of the non-cacheable block (s7 = n). */
#define NC_BARRIER(n)        \
  li s7, n;                  \
  li t5, NC_BASE;            \
  li t4, 1;                  \
  amoadd.w t6, t4, (t5);     \
  slli t4, s7, 1;            \
98:                          \
  lw t6, 0(t5);              \
  blt t6, t4, 98b

  .text
  .globl main
main:
  CL_INIT
  li s0, CL_PAGE
  li t1, MEM_PAGE
  li t0, 255
  sw t0, 4(t1)              /* EXCL_RETRY */
  li t0, NC_BASE
  sw t0, 0x100(t1)          /* PMA region 0: the block of the barriers of step 8 */
  li t0, (12 << 8) | 1
  sw t0, 0x104(t1)
  fence.i
  bnez s11, 0f
  li t0, NC_BASE
  sw zero, 0(t0)
  fence rw, rw
0:
  /* both cores: CL_INFO and CL_CORE (the bench checks both reads), CL_CORE the role */
  lw t0, 0x000(s0)
  lw t0, 0x004(s0)
  bne t0, s11, 1f
  j 2f
1:
  FAIL(25)
2:
  li s7, 1
  CL_BARRIER(s7)
  bnez s11, core1
  /* register reset values and read-back: CLNMI 0, HALTGRP 0, L2INJ nothing armed (check 26);
   * L2INJMASK and L2INJMASKH as written (the bench checks the value, the mask bits) */
  lw t0, 0x0A0(s0)
  lw t0, 0x040(s0)
  lw t0, 0x090(s0)
  andi t0, t0, 3
  CHECK(26, t0, 0)
  li t0, 0x12345678
  sw t0, 0x094(s0)
  lw t0, 0x094(s0)
  li t0, 0x5A
  sw t0, 0x098(s0)
  lw t0, 0x098(s0)
  sw zero, 0x094(s0)
  sw zero, 0x098(s0)

  /* 1 */
  call wait_idle
  lw t0, L2CTRL(s0)
  CHECK(1, t0, 1)
  lw t0, CNTCTL(s0)
  andi t0, t0, 1
  CHECK(2, t0, 1)
  /* 2 */
  li t0, 3
  sw t0, CNTCTL(s0)
  la a0, snap_a
  call snapshot
  li a1, REG_A
  li a2, 0x0A000000
  call touch_store
  la a0, snap_b
  call snapshot
  lw t0, S_MISS(a0)
  li t1, L
  bgeu t0, t1, 1f
  FAIL(3)
1:
  lw t0, S_AXIRD(a0)
  bgeu t0, t1, 2f
  FAIL(4)
2:
  li s7, 2
  CL_BARRIER(s7)
  /* 3: core 1 reads region A */
  li s7, 3
  CL_BARRIER(s7)
  la a0, snap_c
  call snapshot
  la t2, snap_b
  lw t0, S_SNOOP(a0)
  lw t1, S_SNOOP(t2)
  sub t0, t0, t1
  li t1, L
  bgeu t0, t1, 3f
  FAIL(6)
3:
  /* 4 */
  sw zero, CNTCTL(s0)
  la a0, snap_d
  call snapshot
  li a1, REG_B
  call touch
  la a0, snap_e
  call snapshot
  la t2, snap_d
  li t3, 0
4:
  add t0, a0, t3
  lw t0, 0(t0)
  add t1, t2, t3
  lw t1, 0(t1)
  beq t0, t1, 5f
  FAIL(7)
5:
  addi t3, t3, 4
  li t0, 36
  blt t3, t0, 4b
  li t0, 1
  sw t0, CNTCTL(s0)
  li a1, REG_C
  call touch
  la a0, snap_f
  call snapshot
  la t2, snap_e
  lw t0, S_MISS(a0)
  lw t1, S_MISS(t2)
  sub t0, t0, t1
  li t1, L
  bgeu t0, t1, 6f
  FAIL(8)
6:
  /* 5 */
  li t0, 2
  sw t0, CNTCTL(s0)
  la a0, snap_g
  call snapshot
  li t3, 0
7:
  add t0, a0, t3
  lw t0, 0(t0)
  beqz t0, 8f
  FAIL(9)
8:
  addi t3, t3, 4
  li t0, 36
  blt t3, t0, 7b
  li t0, 1
  sw t0, CNTCTL(s0)
  /* 6 */
  li s1, LINE_X
  li t0, 0x0C110001
  sw t0, 0(s1)
  li a1, 2
  call l2op_x
  li s2, 0
x_turn:
  li t0, 3
  sw t0, CNTCTL(s0)
  lw t1, 0(s1)
  lw t0, C_MISS(s0)
  beqz s2, 9f
  CHECK(14, t0, 0)
9:
  li a1, 0
  call l2op_x
  li t0, 3
  sw t0, CNTCTL(s0)
  lw t1, 0(s1)
  lw t0, C_MISS(s0)
  li t2, 0x0C110001
  beq t1, t2, 10f
  FAIL(13)
10:
  beqz s2, 11f
  bnez t0, 11f
  FAIL(15)
11:
  addi s2, s2, 1
  li t0, 2
  blt s2, t0, x_turn
  li s2, 0
c_turn:
  slli t3, s2, 8
  li t0, 0x0C220002
  add t3, t3, t0            /* 0x0C220002, then 0x0C220102 */
  sw t3, 0(s1)
  li a1, 1
  call l2op_x
  li t0, 3
  sw t0, CNTCTL(s0)
  lw t1, 0(s1)
  lw t0, C_MISS(s0)
  beq t1, t3, 12f
  FAIL(16)
12:
  beqz s2, 121f
  CHECK(17, t0, 0)
121:
  addi s2, s2, 1
  li t0, 2
  blt s2, t0, c_turn
  /* 7 */
  li t0, 0x12
  sw t0, L2OP(s0)
  sw s1, L2OPADDR(s0)
  li t0, 0x02
  sw t0, L2OP(s0)
  lw t0, L2STS(s0)
  andi t0, t0, 2
  CHECK(18, t0, 2)
  lw t0, L2OP(s0)
  andi t0, t0, 0x13
  CHECK(19, t0, 0x12)
  call wait_idle
  li t0, 2
  sw t0, L2STS(s0)
  lw t0, L2STS(s0)
  andi t0, t0, 2
  CHECK(20, t0, 0)
  li s7, 4
  CL_BARRIER(s7)
  /* 8 */
  call dc_off
  NC_BARRIER(1)
  li t0, 0x12
  sw t0, L2OP(s0)
  call wait_idle
  sw zero, L2CTRL(s0)
  lw t0, L2CTRL(s0)
  CHECK(21, t0, 0)
  li t0, 3
  sw t0, CNTCTL(s0)
  li s1, REG_E
  li s2, 0
13:
  slli t0, s2, 2
  add t0, t0, s1
  li t1, 0x0E000000
  or t1, t1, s2
  sw t1, 0(t0)
  addi s2, s2, 1
  li t0, 8
  blt s2, t0, 13b
  fence.i
  li s2, 0
14:
  slli t0, s2, 2
  add t0, t0, s1
  lw t0, 0(t0)
  li t1, 0x0E000000
  or t1, t1, s2
  beq t0, t1, 15f
  FAIL(22)
15:
  addi s2, s2, 1
  li t0, 8
  blt s2, t0, 14b
  lw t0, C_LOOKUP(s0)
  CHECK(23, t0, 0)
  lw t0, C_AXIRD(s0)
  bnez t0, 16f
  FAIL(24)
16:
  li t0, 1
  sw t0, L2CTRL(s0)
  NC_BARRIER(2)
  csrsi 0x7c0, 2
  NC_BARRIER(3)
  li s7, 5
  CL_BARRIER(s7)
  PASS

core1:
  li s7, 2
  CL_BARRIER(s7)
  li s1, REG_A
  li s2, 0
20:
  slli t0, s2, 5
  add t0, t0, s1
  lw t0, 0(t0)
  li t1, 0x0A000000
  or t1, t1, s2
  beq t0, t1, 21f
  FAIL(5)
21:
  addi s2, s2, 1
  li t0, L
  blt s2, t0, 20b
  li s7, 3
  CL_BARRIER(s7)
  li s7, 4
  CL_BARRIER(s7)
  call dc_off
  NC_BARRIER(1)
  NC_BARRIER(2)
  csrsi 0x7c0, 2
  NC_BARRIER(3)
  li s7, 5
  CL_BARRIER(s7)
  PASS

/* snapshot(a0): the nine counters into the words at a0; checks 10 to 12 (uses t0, t1). */
snapshot:
  lw t0, C_ECCFIX(s0)
  sw t0, S_ECCFIX(a0)
  lw t0, C_HIT(s0)
  sw t0, S_HIT(a0)
  lw t0, C_MISS(s0)
  sw t0, S_MISS(a0)
  lw t0, C_BINV(s0)
  sw t0, S_BINV(a0)
  lw t0, C_SNOOP(s0)
  sw t0, S_SNOOP(a0)
  lw t0, C_VICTWB(s0)
  sw t0, S_VICTWB(a0)
  lw t0, C_AXIRD(s0)
  sw t0, S_AXIRD(a0)
  lw t0, C_AXIWR(s0)
  sw t0, S_AXIWR(a0)
  lw t0, C_LOOKUP(s0)
  sw t0, S_LOOKUP(a0)
  lw t0, S_ECCFIX(a0)
  beqz t0, 1f
  FAIL(10)
1:
  lw t0, S_HIT(a0)
  lw t1, S_MISS(a0)
  add t0, t0, t1
  lw t1, S_LOOKUP(a0)
  bgeu t1, t0, 2f
  FAIL(11)
2:
  lw t0, S_BINV(a0)
  lw t1, S_SNOOP(a0)
  bgeu t1, t0, 3f
  FAIL(12)
3:
  ret

/* touch_store(a1 base, a2 tag): loads word 0 of L lines from a1 and stores tag | i to it. */
touch_store:
  li t2, 0
1:
  slli t0, t2, 5
  add t0, t0, a1
  lw t1, 0(t0)
  or t1, a2, t2
  sw t1, 0(t0)
  addi t2, t2, 1
  li t1, L
  blt t2, t1, 1b
  ret

/* touch(a1 base): loads word 0 of L lines from a1. */
touch:
  li t2, 0
1:
  slli t0, t2, 5
  add t0, t0, a1
  lw t1, 0(t0)
  addi t2, t2, 1
  li t1, L
  blt t2, t1, 1b
  ret

/* l2op_x(a1 op): the operation on the line at s1, then waits until L2STS.BUSY is clear. */
l2op_x:
  sw s1, L2OPADDR(s0)
  sw a1, L2OP(s0)
wait_idle:
1:
  lw t0, L2STS(s0)
  andi t0, t0, 1
  bnez t0, 1b
  ret

/* dc_off: the whole D-cache flushed (mcachectl OP 4), DC_BUSY polled, then DC_EN cleared. */
dc_off:
  li t0, 0x43
  csrw 0x7c0, t0
1:
  csrr t0, 0x7c0
  srli t0, t0, 9
  andi t0, t0, 1
  bnez t0, 1b
  csrci 0x7c0, 2
  ret

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER

  .bss
  .balign 4
snap_a:
  .space 36
snap_b:
  .space 36
snap_c:
  .space 36
snap_d:
  .space 36
snap_e:
  .space 36
snap_f:
  .space 36
snap_g:
  .space 36
