/* ic_parity.S: I-cache parity recovery (test ic_parity, code in AXI memory). Each leaf function
 * par<k> (own 64-byte block) is called twice, so that its line is in the cache; then the
 * program marks phase k + 1 (result word 50), on which the test flips one bit of that line's
 * entry in the I-cache RAM model: par0 a tag bit, par1 the valid bit, par2 a data bit of its
 * first instruction, par3 the parity bit of its second word; in phase 5 a tag bit of another way
 * of par0's set (the tags of every way are checked); in phase 6 a tag bit of par0's way and of
 * another way at once (one lookup finds both: two events in one cycle). The next calls must run
 * the right code (the scoreboard checks every instruction; the erring way is invalidated, the
 * line fetched again when it was the one hit). At the end the program drains the fault
 * collector's log: seven I-cache records (one per flipped entry) and no overflow. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#define PAR_ROUND(k, n)  \
  call par##k;           \
  CHECK(n, a0, 10 + k);  \
  call par##k;           \
  CHECK(n, a0, 10 + k);  \
  MARK(k + 1);           \
  DELAY(16);             \
  call par##k;           \
  CHECK(n + 1, a0, 10 + k); \
  call par##k;           \
  CHECK(n + 2, a0, 10 + k)

  .text
  .globl main
main:
  PAR_ROUND(0, 1)
  PAR_ROUND(1, 4)
  PAR_ROUND(2, 7)
  PAR_ROUND(3, 10)
  /* phase 5: a tag bit of another way of par0's set */
  call par0
  CHECK(13, a0, 10)
  MARK(5)
  DELAY(16)
  call par0
  CHECK(14, a0, 10)
  call par0
  CHECK(15, a0, 10)
  /* phase 6: a tag bit of par0's way and of another way of its set at once */
  call par0
  CHECK(16, a0, 10)
  MARK(6)
  DELAY(16)
  call par0
  CHECK(17, a0, 10)
  call par0
  CHECK(18, a0, 10)
  DELAY(16)
  /* the log (fault collector page): count the I-cache records (source 2), pop every record */
  li a2, 0x20002000
  li a3, 0
1:
  lw t0, 0x50(a2)
  bgez t0, 2f
  andi t1, t0, 0xf
  addi t1, t1, -2
  bnez t1, 3f
  addi a3, a3, 1
3:
  sw zero, 0x5c(a2)
  j 1b
2:
  CHECK(19, a3, 7)
  lw t0, 4(a2)
  andi t0, t0, 2
  CHECK(20, t0, 0)
  MARK(9)
  PASS

  IC_TRAP_HANDLER

#define PAR_FN(k)      \
  .balign 64;          \
  .globl par##k;       \
par##k:                \
  addi a0, zero, 10 + k; \
  ret

  .section .text.par, "ax"
  .option push
  .option norvc
  PAR_FN(0)
  PAR_FN(1)
  PAR_FN(2)
  PAR_FN(3)
  .balign 64
  .option pop

  IC_TRAP_DATA
