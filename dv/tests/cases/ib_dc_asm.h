/* ib_dc_asm.h: macros of the D-cache test programs (with ib_tb_asm.h).
 *   DC_WAY, DC_WAYS       bytes of one D-cache way and the number of ways of the configuration
 *   DC_BASE               AXI-memory area of the programs (the test initializes it: the word at
 *                         DC_BASE + o holds 0x50000000 + o)
 *   SYNC(n)               stores n to dc_sync, then waits until the test writes n to dc_ack
 *                         (uses t3, t4, t5)
 *   FILL(b, tag)          stores tag + k to word k (0..7) of the 32-byte block at register b
 *                         (uses t3)
 *   VERIFY(n, b, tag)     loads the eight words of the block at b and checks tag + k (uses t3)
 *   VERIFY_INIT(n, b, o)  checks that the block at b (offset o from DC_BASE) holds its initial
 *                         words
 *   WHOLE(op)             mcachectl operation op (2 clean, 3 invalidate, 4 flush) with both
 *                         caches enabled, then polls DC_BUSY until the walk is done (uses t3)
 *   DC_TRAP_LOG           trap_vector that logs mcause and mtval of each trap in trap_log
 *                         (count, then one pair per trap) and skips the 4-byte instruction
 *   EXPECT_TRAP(n, c, r)  the next trap (s11 counts the traps checked, cleared by the program)
 *                         has been taken with cause c and mtval equal to register r; else
 *                         exit code n (uses a5, a6, a7, a0)
 *   EXPECT_NO_TRAP(n)     no trap since the last one checked; else exit code n
 *   DC_TRAP_LOG_DATA      the log (16 traps)
 *   LOAD_FAULT(n, b, off) a1 = b + off, a load from it must take a load access fault
 *   AMO_FAULT(n, b, off)  a1 = b + off, an amoadd.w of 1 to it must take a store/AMO access
 *                         fault
 *   LOAD_LATER_BEAT(n, b, off, off2, v)  a1 = b + off, a load from it returns v without a trap
 *                         (checks n, n + 1), then a load at a1 + off2 returns v + off2 (n + 2)
 *   dc_dirty_ways base, tag  (assembler macro) stores tag + j to words 0 and 7 of the line at
 *                         base + j * DC_WAY for each way j (uses a0..a3)
 *   nc_region0 base       (assembler macro) memory attribute region 0 over the 4 KiB at base
 *                         (non-cacheable): FENCE, whole D-cache flush, CFG = 0, BASE, CFG,
 *                         FENCE.I (uses t3, t4) */
#ifndef IB_DC_ASM_H
#define IB_DC_ASM_H

#ifdef IB_TB_SMALL_TCM
#define DC_WAY 0x800
#define DC_WAYS 2
#else
#define DC_WAY 0x2000
#define DC_WAYS 4
#endif
#define DC_BASE 0x81000000

#define SYNC(n)    \
  li t4, n;        \
  la t5, dc_sync;  \
  sw t4, 0(t5);    \
98:                \
  lw t3, 8(t5);    \
  bne t3, t4, 98b

#define FILL(b, tag)  \
  li t3, tag;         \
  sw t3, 0(b);        \
  addi t3, t3, 1;     \
  sw t3, 4(b);        \
  addi t3, t3, 1;     \
  sw t3, 8(b);        \
  addi t3, t3, 1;     \
  sw t3, 12(b);       \
  addi t3, t3, 1;     \
  sw t3, 16(b);       \
  addi t3, t3, 1;     \
  sw t3, 20(b);       \
  addi t3, t3, 1;     \
  sw t3, 24(b);       \
  addi t3, t3, 1;     \
  sw t3, 28(b)

#define VERIFY_WORD(n, b, k, v) \
  lw t3, (4 * (k))(b);          \
  CHECK(n, t3, (v))

#define VERIFY(n, b, tag)            \
  VERIFY_WORD(n, b, 0, (tag));       \
  VERIFY_WORD(n, b, 1, (tag) + 1);   \
  VERIFY_WORD(n, b, 2, (tag) + 2);   \
  VERIFY_WORD(n, b, 3, (tag) + 3);   \
  VERIFY_WORD(n, b, 4, (tag) + 4);   \
  VERIFY_WORD(n, b, 5, (tag) + 5);   \
  VERIFY_WORD(n, b, 6, (tag) + 6);   \
  VERIFY_WORD(n, b, 7, (tag) + 7)

#define VERIFY_INIT(n, b, o)          \
  VERIFY_WORD(n, b, 0, 0x50000000 + (o));      \
  VERIFY_WORD(n, b, 1, 0x50000004 + (o));      \
  VERIFY_WORD(n, b, 2, 0x50000008 + (o));      \
  VERIFY_WORD(n, b, 3, 0x5000000c + (o));      \
  VERIFY_WORD(n, b, 4, 0x50000010 + (o));      \
  VERIFY_WORD(n, b, 5, 0x50000014 + (o));      \
  VERIFY_WORD(n, b, 6, 0x50000018 + (o));      \
  VERIFY_WORD(n, b, 7, 0x5000001c + (o))

#define WHOLE(op)                  \
  li t3, ((op) << 4) | 3;          \
  csrw 0x7c0, t3;                  \
95:                                \
  csrr t3, 0x7c0;                  \
  andi t3, t3, 0x200;              \
  bnez t3, 95b

#define DC_TRAP_LOG    \
  .text;               \
  .globl trap_vector;  \
  .balign 4;           \
trap_vector:           \
  la t0, trap_log;     \
  lw t1, 0(t0);        \
  slli t2, t1, 3;      \
  add t2, t0, t2;      \
  csrr t3, mcause;     \
  sw t3, 4(t2);        \
  csrr t3, mtval;      \
  sw t3, 8(t2);        \
  addi t1, t1, 1;      \
  sw t1, 0(t0);        \
  csrr t0, mepc;       \
  addi t0, t0, 4;      \
  csrw mepc, t0;       \
  mret

#define EXPECT_TRAP(n, c, r) \
  la a5, trap_log;           \
  lw a6, 0(a5);              \
  addi s11, s11, 1;          \
  li a0, n;                  \
  bne a6, s11, tb_exit;      \
  slli a6, a6, 3;            \
  add a5, a5, a6;            \
  lw a6, -4(a5);             \
  li a7, c;                  \
  bne a6, a7, tb_exit;       \
  lw a6, 0(a5);              \
  bne a6, r, tb_exit

#define EXPECT_NO_TRAP(n)    \
  la a5, trap_log;           \
  lw a6, 0(a5);              \
  li a0, n;                  \
  bne a6, s11, tb_exit

#define DC_TRAP_LOG_DATA \
  .data;                 \
  .balign 4;             \
trap_log:                \
  .space 8 * 16 + 4

#define LOAD_FAULT(n, b, off) \
  addi a1, b, off;            \
  lw t0, 0(a1);               \
  EXPECT_TRAP(n, 5, a1)

#define AMO_FAULT(n, b, off) \
  addi a1, b, off;           \
  li t1, 1;                  \
  amoadd.w t0, t1, (a1);     \
  EXPECT_TRAP(n, 7, a1)

#define LOAD_LATER_BEAT(n, b, off, off2, v) \
  addi a1, b, off;                          \
  lw t0, 0(a1);                             \
  EXPECT_NO_TRAP(n);                        \
  CHECK((n) + 1, t0, (v));                  \
  lw t0, off2(a1);                          \
  CHECK((n) + 2, t0, (v) + (off2))

#ifdef __ASSEMBLER__
  .macro dc_dirty_ways base, tag
  li a0, \base
  li a1, DC_WAY
  li a2, DC_WAYS
  li a3, \tag
1:
  sw a3, 0(a0)
  sw a3, 28(a0)
  add a0, a0, a1
  addi a3, a3, 1
  addi a2, a2, -1
  bnez a2, 1b
  .endm
#endif

/* Memory attribute regions: BASE and CFG of region 0, CFG of a 4 KiB region enabled. */
#define PMA_BASE0 0x20005100
#define PMA_CFG0 0x20005104
#define PMA_4K_EN ((12 << 8) | 1)

  .macro nc_region0 base
  fence
  WHOLE(4)
  li t3, PMA_CFG0
  sw zero, 0(t3)
  li t3, PMA_BASE0
  li t4, \base
  sw t4, 0(t3)
  li t3, PMA_CFG0
  li t4, PMA_4K_EN
  sw t4, 0(t3)
  fence.i
  .endm

/* The synchronization words (in DTCM): dc_sync and, in its own 64-bit word, dc_ack. */
#define DC_SYNC_DATA \
  .data;             \
  .balign 8;         \
  .globl dc_sync;    \
dc_sync:             \
  .word 0, 0;        \
  .globl dc_ack;     \
dc_ack:              \
  .word 0, 0

#endif
