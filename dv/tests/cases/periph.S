/* periph.S: device accesses on the peripheral port (base 0x4000_0000): word, halfword and byte
 * writes to the testbench's register file read back as words, back-to-back device accesses, a
 * device load right after a DTCM store, and accesses to the testbench's error window
 * (0x4f00_0000), which must give precise load and store access faults with mtval = address. The
 * testbench answers with random latency (late responses). */
#include "ib_tb_asm.h"

#define PERIPH 0x40000000
#define ERRWIN 0x4f000000

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .globl main
main:
  li s0, PERIPH
  li t1, 0x01234567
  sw t1, 0(s0)
  lw t0, 0(s0)
  CHECK(1, t0, 0x01234567)
  li t1, 0xabcd
  sh t1, 2(s0)
  lw t0, 0(s0)
  CHECK(2, t0, 0xabcd4567)
  li t1, 0xee
  sb t1, 1(s0)
  lw t0, 0(s0)
  CHECK(3, t0, 0xabcdee67)
  lbu t0, 3(s0)
  CHECK(4, t0, 0xab)
  lh t0, 2(s0)
  CHECK(5, t0, 0xffffabcd)
  /* back-to-back writes and reads of different registers */
  li t1, 11
  li t2, 22
  sw t1, 4(s0)
  sw t2, 8(s0)
  lw t0, 4(s0)
  lw t3, 8(s0)
  add t0, t0, t3
  CHECK(6, t0, 33)
  /* device load after a DTCM store */
  la s1, buf
  sw t1, 0(s1)
  lw t0, 8(s0)
  CHECK(7, t0, 22)
  lw t0, 0(s1)
  CHECK(8, t0, 11)
  /* error window: precise access faults */
  li s2, ERRWIN
  lw t0, 16(s2)
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(9, t4, 1)
  lw t4, 4(t5)
  CHECK(10, t4, 5)
  lw t4, 8(t5)
  CHECK(11, t4, ERRWIN + 16)
  sw t1, 20(s2)
  la t5, trap_rec
  lw t4, 0(t5)
  CHECK(12, t4, 2)
  lw t4, 4(t5)
  CHECK(13, t4, 7)
  lw t4, 8(t5)
  CHECK(14, t4, ERRWIN + 20)
  /* the port still works afterwards */
  lw t0, 4(s0)
  CHECK(15, t0, 11)
  li a0, 0
  ret

  .data
  .balign 8
buf:
  .word 0, 0
trap_rec:
  .word 0, 0, 0
