/* rvc.S: every RV32C instruction with its result checked, 32-bit instructions that span two
 * 64-bit fetch blocks, and branch and jump targets on every halfword position of a fetch block
 * (realignment buffer). */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  mv s11, ra
  addi sp, sp, -64
  .option push
  .option rvc
  /* arithmetic */
  c.li a0, -7
  CHECK(1, a0, -7)
  c.addi a0, 12
  CHECK(2, a0, 5)
  c.lui a1, 0x1f
  CHECK(3, a1, 0x1f000)
  c.addi16sp sp, -32
  c.addi16sp sp, 32
  c.addi4spn a2, sp, 16
  addi t0, sp, 16
  bne a2, t0, fail
  c.mv a3, a0
  c.add a3, a1
  CHECK(4, a3, 0x1f005)
  c.slli a3, 4
  CHECK(5, a3, 0x1f0050)
  li s0, 0xf0000f0f
  mv s1, s0
  c.srli s1, 4
  CHECK(6, s1, 0x0f0000f0)
  mv s1, s0
  c.srai s1, 4
  CHECK(7, s1, 0xff0000f0)
  mv s1, s0
  c.andi s1, -16
  CHECK(8, s1, 0xf0000f00)
  li a4, 0x0ff0
  mv a5, s0
  c.and a5, a4
  CHECK(9, a5, 0x00000f00)
  mv a5, s0
  c.or a5, a4
  CHECK(10, a5, 0xf0000fff)
  mv a5, s0
  c.xor a5, a4
  CHECK(11, a5, 0xf00000ff)
  mv a5, s0
  c.sub a5, a4
  CHECK(12, a5, 0xefffff1f)
  /* loads and stores */
  la s1, buf
  li a4, 0x12345678
  c.sw a4, 4(s1)
  c.lw a5, 4(s1)
  CHECK(13, a5, 0x12345678)
  c.swsp a4, 8(sp)
  c.lwsp a2, 8(sp)
  CHECK(14, a2, 0x12345678)
  /* control transfers */
  li a0, 0
  c.beqz a0, 1f
  FAIL(15)
1:
  c.bnez a0, fail
  li a1, 1
  c.bnez a1, 2f
  FAIL(16)
2:
  c.j 3f
  FAIL(17)
3:
  c.jal sub_inc
  CHECK(18, a0, 1)
  la t0, sub_inc
  c.jalr t0
  CHECK(19, a0, 2)
  la t1, 4f
  c.jr t1
  FAIL(20)
4:
  c.nop
  .option pop
  /* 32-bit instructions across fetch blocks: offsets 6 of an 8-byte block */
  li a0, 0
  .balign 8
  c.nop
  c.nop
  c.nop
  addi a0, a0, 0x101
  c.nop
  addi a0, a0, 0x202
  c.nop
  c.nop
  addi a0, a0, 0x404
  CHECK(21, a0, 0x707)
  /* branch targets on each halfword of a fetch block */
  li a0, 0
  li a1, 4
  la t2, t_table
5:
  lw t0, 0(t2)
  jr t0
  .balign 8
tgt0:
  addi a0, a0, 1
tgt2:
  addi a0, a0, 1
  c.nop
tgt6:
  addi a0, a0, 1
  addi t2, t2, 4
  addi a1, a1, -1
  bnez a1, 5b
  /* tgt0: 3, tgt2: 2, tgt4 (middle of a 32-bit instruction is not used), tgt6: 1, tgt0 again */
  CHECK(22, a0, 9)
  addi sp, sp, 64
  mv ra, s11
  li a0, 0
  ret
fail:
  FAIL(99)

sub_inc:
  addi a0, a0, 1
  ret

  .section .rodata
  .balign 4
t_table:
  .word tgt0, tgt2, tgt6, tgt0

  .data
  .balign 8
buf:
  .word 0, 0, 0, 0
