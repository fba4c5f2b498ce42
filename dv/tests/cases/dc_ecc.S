/* dc_ecc.S: SECDED and tag parity errors in the D-cache, run by the dc_ecc test, which flips
 * bits in the RAM models while the program waits at each SYNC point (lines at DC_BASE + 0x3000
 * + 0x40 i, initialized by the test):
 *   1  clean line L1, one data bit flipped: the load returns the correct word (corrected)
 *   2  clean line L2, two data bits: precise load access fault; the next load refetches
 *   3  dirty line L3 (written by a hit), two data bits in another word: precise load access
 *      fault; the line is kept (not read again)
 *   4  clean line L4, a tag bit: the load misses and refetches the correct word
 *   5  dirty line L5, a tag bit: the line is invalidated and its dirty data lost; the load
 *      reads memory (the test makes the model's copy the memory's)
 *   6  dirty line L6, one data bit in each word of row 0: cbo.clean copies the row into the
 *      write-back buffer, whose two halves report in the same cycle; the program drains the
 *      log first and then reads both records back (source, kind, class, requester, the two
 *      word addresses, one timestamp); memory gets the corrected words
 *   7  dirty line L7 reserved by LR, a tag bit: the next lookup of the set invalidates the line
 *      (fatal, set and way in the event) and clears the reservation, so the SC fails
 * Case 2 runs last. The trap handler logs mcause and mtval and skips the instruction. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EC (DC_BASE + 0x3000)
/* Fault collector log (register map, fault collector page) */
#define FLT_PAGE 0x20002000
#define FLT_LOG_INFO 0x50
#define FLT_LOG_ADDR 0x54
#define FLT_LOG_TIME 0x58
#define FLT_LOG_POP 0x5c
/* LOG_INFO of a write-back copy's single-bit record: valid, requester scrub (4), class
 * corrected, kind single-bit, source D-cache (3); syndrome bits masked */
#define INFO_MASK 0x8000ffff
#define INFO_WB_SINGLE 0x80004003

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  la t0, trap_log
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t2, mcause
  sw t2, 4(t0)
  csrr t2, mtval
  sw t2, 8(t0)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

/* trap count n, last cause c at the address in register r */
#define EXPECT_TRAPS(k, n, c, r) \
  la a5, trap_log;               \
  lw a6, 0(a5);                  \
  li a0, k;                      \
  li a7, n;                      \
  bne a6, a7, tb_exit;           \
  lw a6, 4(a5);                  \
  li a7, c;                      \
  bne a6, a7, tb_exit;           \
  lw a6, 8(a5);                  \
  bne a6, r, tb_exit

  .globl main
main:
  li s0, EC
  /* 1 */
  lw t0, 0(s0)
  SYNC(1)
  lw t0, 0(s0)
  CHECK(1, t0, 0x50003000)
  lw t0, 4(s0)
  CHECK(2, t0, 0x50003004)
  /* 3 */
  addi a1, s0, 0x80
  lw t0, 0(a1)
  li t1, 0x33
  sw t1, 4(a1)
  fence
  SYNC(3)
  lw t0, 0(a1)
  EXPECT_TRAPS(5, 1, 5, a1)
  /* 4 */
  addi a1, s0, 0xc0
  lw t0, 0(a1)
  SYNC(4)
  lw t0, 0(a1)
  CHECK(6, t0, 0x500030c0)
  /* 5 */
  addi a1, s0, 0x100
  lw t0, 0(a1)
  li t1, 0x55
  sw t1, 4(a1)
  fence
  SYNC(5)
  lw t0, 4(a1)
  CHECK(7, t0, 0x50003104)
  /* 6 */
  addi a1, s0, 0x140
  li t1, 0x66
  sw t1, 0(a1)
  li t1, 0x67
  sw t1, 4(a1)
  fence
  li a2, FLT_PAGE
1:
  lw t0, FLT_LOG_INFO(a2)
  bgez t0, 2f
  sw zero, FLT_LOG_POP(a2)
  j 1b
2:
  SYNC(6)
  cbo.clean (a1)
  fence
  li t0, 40
3:
  addi t0, t0, -1
  bnez t0, 3b
  lw t0, FLT_LOG_INFO(a2)
  li t1, INFO_MASK
  and t0, t0, t1
  CHECK(8, t0, INFO_WB_SINGLE)
  lw a3, FLT_LOG_ADDR(a2)
  lw a4, FLT_LOG_TIME(a2)
  sw zero, FLT_LOG_POP(a2)
  lw t0, FLT_LOG_INFO(a2)
  li t1, INFO_MASK
  and t0, t0, t1
  CHECK(9, t0, INFO_WB_SINGLE)
  lw a5, FLT_LOG_ADDR(a2)
  lw a6, FLT_LOG_TIME(a2)
  sw zero, FLT_LOG_POP(a2)
  xor t0, a3, a5
  CHECK(10, t0, 4)
  andi t0, a3, -5
  CHECK(11, t0, EC + 0x140)
  sub t0, a4, a6
  CHECK(12, t0, 0)
  lw t0, 0(a1)
  CHECK(13, t0, 0x66)
  /* 7 */
  addi a1, s0, 0x180
  li t1, 0x77
  sw t1, 4(a1)
  fence
  lr.w t0, (a1)
  SYNC(7)
  lw t0, 8(a1)
  CHECK(14, t0, 0x50003188)
  li t1, 0x78
  sc.w t2, t1, (a1)
  CHECK(15, t2, 1)
  /* 2 */
  addi a1, s0, 0x40
  lw t0, 0(a1)
  SYNC(2)
  lw t0, 0(a1)
  EXPECT_TRAPS(3, 2, 5, a1)
  lw t0, 0(a1)
  CHECK(4, t0, 0x50003040)
  li a0, 0
  ret

  DC_SYNC_DATA
  .balign 4
trap_log:
  .word 0, 0, 0
