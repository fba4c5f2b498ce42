/* region_cross.S: loads and stores whose base register lies in one region and whose address
 * lies in another (LSU chapter, region decode: the EX read is made on the base register's
 * port; an access whose address leaves that region reads again from ME, on the port of its
 * address). Values are checked here and by the scoreboard against the reference model; the
 * traps are counted and each is checked for mcause and mtval. Cases:
 *   1  unmapped base DTCM base - 0x10, offsets +0x7f0 ..: DTCM (stores, then loads of every
 *      size, a byte store followed at once by a load of its word)
 *   2  unmapped base DTCM end + 8, offsets -16 ..: the last DTCM words (stack area, unused)
 *   3  unmapped base ITCM end + 8, offsets -16 ..: the last ITCM words (above the code)
 *   4  AXI-memory base 0xFFFF_FFF8, offsets +8 ..: the first ITCM words (written first with
 *      an ITCM base; in channel the start-up code, which has run)
 *   5  ITCM base 4, offset -8: AXI memory 0xFFFF_FFFC; AXI-device base 0x7FFF_FFF8, offset
 *      +8: AXI memory 0x8000_0000 (through the D-cache)
 *   6  unmapped base 0x1FFF_FFC0, offset +0x80: the interrupt controller's MODE register
 *      (core-local block, a device access), against loads with a core-local base
 *   7  faults: core-local base 0x2000_0008, offset -16 (unmapped: load and store access
 *      faults); DTCM base DTCM end - 4, offset +4 (unmapped); unmapped base DTCM end + 8,
 *      offset -15 (misaligned word load, halfword load and word store in the DTCM), then an
 *      aligned halfword load from that base
 * The handler skips the faulting instruction (every instruction is 4 bytes). Not compared
 * with Spike (its memory map has no core-local block). */
#include "ib_tb_asm.h"

  .option norvc

#ifdef IB_TB_SMALL_TCM
#define ITCM_BYTES 0x2000
#define DTCM_BYTES 0x2000
#else
#define ITCM_BYTES 0x20000
#define DTCM_BYTES 0x20000
#endif
#define ITCM_BASE 0x0
#define DTCM_BASE 0x10000000
#define ITCM_END (ITCM_BASE + ITCM_BYTES)
#define DTCM_END (DTCM_BASE + DTCM_BYTES)
#define IRQ_MODE 0x20000040
#define N_TRAPS 6

/* The last trap's mcause and mtval are c and v (uses t0, t1). */
#define TRAP_CHECK(n, c, v) \
  la t0, trap_rec;          \
  lw t1, 4(t0);             \
  CHECK(n, t1, c);          \
  lw t1, 8(t0);             \
  CHECK(n, t1, v)

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .globl main
main:
  /* the DTCM words of case 1 lie outside the program's data */
  la t0, tohost
  la t1, __bss_end
  li t2, DTCM_BASE + 0x7e0
  bltu t2, t0, 1f
  bgeu t2, t1, 1f
  FAIL(90)
1:
  /* 1: DTCM from a base below it */
  li s0, DTCM_BASE + 0x7e0
  li s1, DTCM_BASE - 0x10
  li t2, 0x11223344
  sw t2, 0x7f0(s1)
  li t2, 0x8899aabb
  sw t2, 4(s0)
  lw t3, 0(s0)
  CHECK(1, t3, 0x11223344)
  lw t3, 0x7f0(s1)
  CHECK(2, t3, 0x11223344)
  lh t3, 0x7f2(s1)
  CHECK(3, t3, 0x1122)
  lbu t3, 0x7f7(s1)
  CHECK(4, t3, 0x88)
  lb t3, 0x7f6(s1)
  CHECK(5, t3, 0xffffff99)
  lhu t3, 0x7f4(s1)
  CHECK(6, t3, 0xaabb)
  li t2, 0xa5
  sb t2, 0x7f1(s1)
  lw t3, 0x7f0(s1)
  CHECK(7, t3, 0x1122a544)
  sh t2, 0x7f6(s1)
  lw t3, 4(s0)
  CHECK(8, t3, 0x00a5aabb)
  /* 2: the last DTCM words from a base above the DTCM */
  li s1, DTCM_END + 8
  li s0, DTCM_END - 8
  li t2, 0xcafe0001
  sw t2, -16(s1)
  li t2, 0xcafe0002
  sw t2, 4(s0)
  lw t3, 0(s0)
  CHECK(9, t3, 0xcafe0001)
  lw t3, -12(s1)
  CHECK(10, t3, 0xcafe0002)
  lhu t3, -10(s1)
  CHECK(11, t3, 0xcafe)
  lb t3, -9(s1)
  CHECK(12, t3, 0xffffffca)
  lw t3, -16(s1)
  addi t3, t3, 1
  CHECK(13, t3, 0xcafe0002)
  /* 3: the last ITCM words from a base above the ITCM */
  li s1, ITCM_END + 8
  li s0, ITCM_END - 8
  li t2, 0x5a5a0003
  sw t2, 0(s0)
  li t2, 0x5a5a0004
  sw t2, -12(s1)
  lw t3, -16(s1)
  CHECK(14, t3, 0x5a5a0003)
  lw t3, 4(s0)
  CHECK(15, t3, 0x5a5a0004)
  lbu t3, -13(s1)
  CHECK(16, t3, 0x5a)
  lh t3, -10(s1)
  CHECK(17, t3, 0x5a5a)
  /* 4: the first ITCM words from a base at the top of AXI memory (stored first with an ITCM
   * base: in channel they hold the start-up code, which has run) */
  li t2, 0x3c3c0007
  sw t2, 0(zero)
  li t2, 0x8e8d8c8b
  sw t2, 4(zero)
  li s1, 0xfffffff8
  lw t3, 8(s1)
  CHECK(18, t3, 0x3c3c0007)
  lhu t3, 14(s1)
  CHECK(19, t3, 0x8e8d)
  lb t3, 13(s1)
  CHECK(20, t3, 0xffffff8c)
  /* 5: AXI memory from an ITCM base and from an AXI-device base */
  li s1, ITCM_BASE + 4
  li s0, 0xfffffff0
  li t2, 0x0bad0005
  sw t2, -8(s1)
  lw t3, 0xc(s0)
  CHECK(21, t3, 0x0bad0005)
  lw t3, -8(s1)
  CHECK(22, t3, 0x0bad0005)
  lbu t3, -5(s1)
  CHECK(23, t3, 0x0b)
  li s1, 0x7ffffff8
  li s0, 0x80000000
  li t2, 0x0bad0006
  sw t2, 8(s1)
  lw t3, 0(s0)
  CHECK(24, t3, 0x0bad0006)
  li t2, 0x77
  sb t2, 0(s0)
  lw t3, 8(s1)
  CHECK(25, t3, 0x0bad0077)
  lh t3, 10(s1)
  CHECK(26, t3, 0x0bad)
  /* 6: a core-local register from an unmapped base below the block */
  li s1, 0x1fffffc0
  li s0, IRQ_MODE
  lw s2, 0(s0)
  li t2, 2
  sw t2, 0x80(s1)
  lw t3, 0x80(s1)
  lw t2, 0(s0)
  sub t3, t3, t2
  CHECK(27, t3, 0)
  sw s2, 0x80(s1)
  lw t3, 0(s0)
  sub t3, t3, s2
  CHECK(28, t3, 0)
  /* 7: faults */
  li s1, 0x20000008
  lw t3, -16(s1)
  TRAP_CHECK(29, 5, 0x1ffffff8)
  sw t3, -16(s1)
  TRAP_CHECK(30, 7, 0x1ffffff8)
  li s1, DTCM_END - 4
  lw t3, 4(s1)
  TRAP_CHECK(31, 5, DTCM_END)
  li s1, DTCM_END + 8
  lw t3, -15(s1)
  TRAP_CHECK(32, 4, DTCM_END - 7)
  lh t3, -15(s1)
  TRAP_CHECK(33, 4, DTCM_END - 7)
  sw t3, -15(s1)
  TRAP_CHECK(34, 6, DTCM_END - 7)
  lhu t3, -14(s1)
  CHECK(35, t3, 0xcafe)
  la t0, trap_rec
  lw t1, 0(t0)
  RESULT(0, t1)
  CHECK(36, t1, N_TRAPS)
  li a0, 0
  ret

  .data
  .balign 8
trap_rec:
  .word 0, 0, 0
