/* dc_fill.S: loads to a line being filled, run by the dc_fill test with the data master's memory
 * model at a fixed read latency. Each pair is a load miss A and, right behind it, a load B of the
 * same line (its own line per pair, lines at FB + 0x40 i, not cached before), by case:
 *   0  A word 0, B word 7: B's beat is the last of the WRAP burst (B comes before its word)
 *   1  A word 0, B the first word of beat 1 (its word arrives right after the critical one)
 *   2  A word 4, B word 0: the burst starts at A's beat and wraps to B's
 *   3  A word 0, B word 7 after two independent ALU instructions
 * Each case runs on four lines. After each pair a fence and a delay let the fill complete. The
 * scoreboard checks the loaded values; the test measures the cycles between A and B. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define FB (DC_BASE + 0x7000)
#ifdef IB_TB_SMALL_TCM
#define BEAT1 4
#else
#define BEAT1 8
#endif

  .macro delay
  li t0, 60
1:
  addi t0, t0, -1
  bnez t0, 1b
  .endm

  .macro pair i, a, b, gap
  li s0, FB + 0x40 * \i
  lw a0, \a(s0)
  .rept \gap
  addi t1, t1, 1
  .endr
  lw a1, \b(s0)
  fence
  delay
  .endm

  .text
  .globl main
main:
  pair 0, 0, 28, 0
  pair 1, 0, 28, 0
  pair 2, 0, 28, 0
  pair 3, 0, 28, 0
  pair 4, 0, BEAT1, 0
  pair 5, 0, BEAT1, 0
  pair 6, 0, BEAT1, 0
  pair 7, 0, BEAT1, 0
  pair 8, 16, 0, 0
  pair 9, 16, 0, 0
  pair 10, 16, 0, 0
  pair 11, 16, 0, 0
  pair 12, 0, 28, 2
  pair 13, 0, 28, 2
  pair 14, 0, 28, 2
  pair 15, 0, 28, 2
  li a0, 0
  ret
