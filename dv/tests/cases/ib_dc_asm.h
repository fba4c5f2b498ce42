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
 *                         caches enabled, then polls DC_BUSY until the walk is done (uses t3) */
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
