/* isa_alu.S: RV32IM, Zba, Zbb, Zbs, Zbkb and Zicond register and immediate operations on fixed
 * operands (s0 = 0x8badf00d, s1 = 0x1234567f, s2 = 7), each checked against the value given by
 * the instruction's definition in the RISC-V specifications, including division by zero and
 * signed overflow. */
#include "ib_tb_asm.h"

  .text
  .globl main
main:
  li s0, 0x8badf00d
  li s1, 0x1234567f
  li s2, 7
  add a0, s0, s1
  CHECK(1, a0, 0x9de2468c)
  sub a0, s0, s1
  CHECK(2, a0, 0x7979998e)
  sll a0, s0, s2
  CHECK(3, a0, 0xd6f80680)
  slt a0, s0, s1
  CHECK(4, a0, 0x00000001)
  sltu a0, s0, s1
  CHECK(5, a0, 0x00000000)
  xor a0, s0, s1
  CHECK(6, a0, 0x9999a672)
  srl a0, s0, s2
  CHECK(7, a0, 0x01175be0)
  sra a0, s0, s2
  CHECK(8, a0, 0xff175be0)
  or a0, s0, s1
  CHECK(9, a0, 0x9bbdf67f)
  and a0, s0, s1
  CHECK(10, a0, 0x0224500d)
  sh1add a0, s0, s1
  CHECK(11, a0, 0x29903699)
  sh2add a0, s0, s1
  CHECK(12, a0, 0x40ec16b3)
  sh3add a0, s0, s1
  CHECK(13, a0, 0x6fa3d6e7)
  andn a0, s0, s1
  CHECK(14, a0, 0x8989a000)
  orn a0, s0, s1
  CHECK(15, a0, 0xefeff98d)
  xnor a0, s0, s1
  CHECK(16, a0, 0x6666598d)
  max a0, s0, s1
  CHECK(17, a0, 0x1234567f)
  maxu a0, s0, s1
  CHECK(18, a0, 0x8badf00d)
  min a0, s0, s1
  CHECK(19, a0, 0x8badf00d)
  minu a0, s0, s1
  CHECK(20, a0, 0x1234567f)
  rol a0, s0, s1
  CHECK(21, a0, 0xc5d6f806)
  ror a0, s0, s1
  CHECK(22, a0, 0x175be01b)
  bclr a0, s0, s2
  CHECK(23, a0, 0x8badf00d)
  bext a0, s0, s2
  CHECK(24, a0, 0x00000000)
  binv a0, s0, s2
  CHECK(25, a0, 0x8badf08d)
  bset a0, s0, s2
  CHECK(26, a0, 0x8badf08d)
  pack a0, s0, s1
  CHECK(27, a0, 0x567ff00d)
  packh a0, s0, s1
  CHECK(28, a0, 0x00007f0d)
  czero.eqz a0, s0, zero
  CHECK(29, a0, 0x00000000)
  czero.eqz a0, s0, s1
  CHECK(30, a0, 0x8badf00d)
  czero.nez a0, s0, zero
  CHECK(31, a0, 0x8badf00d)
  czero.nez a0, s0, s1
  CHECK(32, a0, 0x00000000)
  mul a0, s0, s1
  CHECK(33, a0, 0x66927473)
  mulh a0, s0, s1
  CHECK(34, a0, 0xf7ba72e8)
  mulhsu a0, s0, s1
  CHECK(35, a0, 0xf7ba72e8)
  mulhu a0, s0, s1
  CHECK(36, a0, 0x09eec967)
  div a0, s0, s1
  CHECK(37, a0, 0xfffffffa)
  divu a0, s0, s1
  CHECK(38, a0, 0x00000007)
  rem a0, s0, s1
  CHECK(39, a0, 0xf8e7f707)
  remu a0, s0, s1
  CHECK(40, a0, 0x0c3f9294)
  div a0, s0, zero
  CHECK(41, a0, 0xffffffff)
  divu a0, s0, zero
  CHECK(42, a0, 0xffffffff)
  rem a0, s0, zero
  CHECK(43, a0, 0x8badf00d)
  remu a0, s0, zero
  CHECK(44, a0, 0x8badf00d)
  li t1, 0x80000000
  li t2, 0xffffffff
  div a0, t1, t2
  CHECK(45, a0, 0x80000000)
  li t1, 0x80000000
  li t2, 0xffffffff
  rem a0, t1, t2
  CHECK(46, a0, 0x00000000)
  clz a0, s0
  CHECK(47, a0, 0x00000000)
  clz a0, zero
  CHECK(48, a0, 0x00000020)
  ctz a0, s0
  CHECK(49, a0, 0x00000000)
  ctz a0, zero
  CHECK(50, a0, 0x00000020)
  cpop a0, s0
  CHECK(51, a0, 0x00000010)
  sext.b a0, s0
  CHECK(52, a0, 0x0000000d)
  sext.h a0, s0
  CHECK(53, a0, 0xfffff00d)
  zext.h a0, s0
  CHECK(54, a0, 0x0000f00d)
  li t1, 0x00ff0100
  orc.b a0, t1
  CHECK(55, a0, 0x00ffff00)
  rev8 a0, s0
  CHECK(56, a0, 0x0df0ad8b)
  brev8 a0, s0
  CHECK(57, a0, 0xd1b50fb0)
  zip a0, s0
  CHECK(58, a0, 0xd58a88f3)
  unzip a0, s0
  CHECK(59, a0, 0xbec213c3)
  addi a0, s0, -2048
  CHECK(60, a0, 0x8bade80d)
  slti a0, s0, 5
  CHECK(61, a0, 0x00000001)
  sltiu a0, s0, -1
  CHECK(62, a0, 0x00000001)
  xori a0, s0, 1365
  CHECK(63, a0, 0x8badf558)
  ori a0, s0, -16
  CHECK(64, a0, 0xfffffffd)
  andi a0, s0, 2032
  CHECK(65, a0, 0x00000000)
  slli a0, s0, 31
  CHECK(66, a0, 0x80000000)
  srli a0, s0, 31
  CHECK(67, a0, 0x00000001)
  srai a0, s0, 31
  CHECK(68, a0, 0xffffffff)
  rori a0, s0, 13
  CHECK(69, a0, 0x806c5d6f)
  bclri a0, s0, 31
  CHECK(70, a0, 0x0badf00d)
  bexti a0, s0, 2
  CHECK(71, a0, 0x00000001)
  binvi a0, s0, 0
  CHECK(72, a0, 0x8badf00c)
  bseti a0, s0, 30
  CHECK(73, a0, 0xcbadf00d)
  li a0, 0
  ret
