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
 * Case 2 runs last. The trap handler logs mcause and mtval and skips the instruction. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define EC (DC_BASE + 0x3000)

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
