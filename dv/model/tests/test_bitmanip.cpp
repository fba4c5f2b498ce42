// test_bitmanip.cpp: Zba, Zbb, Zbs, Zbkb and Zicond (RISC-V Unprivileged specification,
// bit-manipulation chapter and Zicond chapter; Zbkb from the scalar cryptography chapter).
#include "ib_ref_test.h"

namespace ibtest {

namespace {

inline uint32_t op(uint32_t f7, uint32_t f3) { return R(f7, 2, 1, f3, 3, OP); }
inline uint32_t opi(uint32_t imm12, uint32_t f3) {
  return I(static_cast<int32_t>(imm12), 1, f3, 3, OPIMM);
}

void zba() {
  alu_vec("sh1add", op(0x10, 2), 3, 0x100, 0x106);
  alu_vec("sh2add", op(0x10, 4), 3, 0x100, 0x10c);
  alu_vec("sh3add", op(0x10, 6), 3, 0x100, 0x118);
  alu_vec("sh3add shifts out", op(0x10, 6), 0x20000000u, 1, 1);
}

void zbb() {
  alu_vec("andn", op(0x20, 7), 0xff00ff00u, 0x0f0f0f0fu, 0xf000f000u);
  alu_vec("orn", op(0x20, 6), 0, 0xffff0000u, 0x0000ffffu);
  alu_vec("xnor complements", op(0x20, 4), 0xaaaaaaaau, 0x55555555u, 0);
  alu_vec("xnor equal", op(0x20, 4), 0x12345678u, 0x12345678u, 0xffffffffu);
  alu_vec("clz 0x00f00000", opi(0x600, 1), 0x00f00000u, 0, 8);
  alu_vec("clz 0", opi(0x600, 1), 0, 0, 32);
  alu_vec("clz 0x80000000", opi(0x600, 1), 0x80000000u, 0, 0);
  alu_vec("clz 1", opi(0x600, 1), 1, 0, 31);
  alu_vec("ctz 0x00f00000", opi(0x601, 1), 0x00f00000u, 0, 20);
  alu_vec("ctz 0", opi(0x601, 1), 0, 0, 32);
  alu_vec("cpop 0x00f00000", opi(0x602, 1), 0x00f00000u, 0, 4);
  alu_vec("cpop all ones", opi(0x602, 1), 0xffffffffu, 0, 32);
  alu_vec("sext.b 0x80", opi(0x604, 1), 0x80, 0, 0xffffff80u);
  alu_vec("sext.b 0x1234567f", opi(0x604, 1), 0x1234567fu, 0, 0x7f);
  alu_vec("sext.h 0x8000", opi(0x605, 1), 0x8000, 0, 0xffff8000u);
  alu_vec("sext.h 0x12347fff", opi(0x605, 1), 0x12347fffu, 0, 0x7fff);
  alu_vec("zext.h (pack rs2=x0)", R(0x04, 0, 1, 4, 3, OP), 0x1234abcdu, 0x5555u, 0xabcd);
  alu_vec("min -1,1", op(0x05, 4), 0xffffffffu, 1, 0xffffffffu);
  alu_vec("minu -1,1", op(0x05, 5), 0xffffffffu, 1, 1);
  alu_vec("max -1,1", op(0x05, 6), 0xffffffffu, 1, 1);
  alu_vec("maxu -1,1", op(0x05, 7), 0xffffffffu, 1, 0xffffffffu);
  alu_vec("min INT_MIN,INT_MAX", op(0x05, 4), 0x80000000u, 0x7fffffffu, 0x80000000u);
  alu_vec("rol 0x80000001 by 1", op(0x30, 1), 0x80000001u, 1, 3);
  alu_vec("rol by 36 uses rs2[4:0]", op(0x30, 1), 0x12345678u, 36, 0x23456781u);
  alu_vec("ror 3 by 1", op(0x30, 5), 3, 1, 0x80000001u);
  alu_vec("ror by 0", op(0x30, 5), 0x12345678u, 0, 0x12345678u);
  alu_vec("rori 4", opi(0x600 | 4, 5), 0x12345678u, 0, 0x81234567u);
  alu_vec("rori 31", opi(0x600 | 31, 5), 1, 0, 2);
  alu_vec("orc.b", opi(0x287, 5), 0x00010200u, 0, 0x00ffff00u);
  alu_vec("orc.b ends", opi(0x287, 5), 0x80000001u, 0, 0xff0000ffu);
  alu_vec("rev8", opi(0x698, 5), 0x01020304u, 0, 0x04030201u);
}

void zbs() {
  alu_vec("bset 31", op(0x14, 1), 0, 31, 0x80000000u);
  alu_vec("bset index mod 32", op(0x14, 1), 0, 33, 2);
  alu_vec("bclr 0", op(0x24, 1), 0xffffffffu, 0, 0xfffffffeu);
  alu_vec("binv clears", op(0x34, 1), 0x10, 4, 0);
  alu_vec("binv sets", op(0x34, 1), 0, 7, 0x80);
  alu_vec("bext set bit", op(0x24, 5), 0x10, 4, 1);
  alu_vec("bext clear bit", op(0x24, 5), 0x10, 3, 0);
  alu_vec("bseti 5", opi(0x280 | 5, 1), 0, 0, 0x20);
  alu_vec("bclri 31", opi(0x480 | 31, 1), 0xffffffffu, 0, 0x7fffffffu);
  alu_vec("binvi 1", opi(0x680 | 1, 1), 3, 0, 1);
  alu_vec("bexti 31", opi(0x480 | 31, 5), 0x80000000u, 0, 1);
  alu_vec("bexti 4 of all ones is 1", opi(0x480 | 4, 5), 0xffffffffu, 0, 1);
  alu_vec("bext 4 of all ones is 1", op(0x24, 5), 0xffffffffu, 4, 1);
  {
    Vec v("bseti with shamt[5] set is illegal");
    Cpu c;
    const uint32_t insn = opi(0x2a0, 1);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
}

void zbkb() {
  alu_vec("pack", op(0x04, 4), 0x1234abcdu, 0x5678ef01u, 0xef01abcdu);
  alu_vec("packh", op(0x04, 7), 0x1234abcdu, 0x5678ef01u, 0x01cd);
  alu_vec("brev8", opi(0x687, 5), 0x01020408u, 0, 0x80402010u);
  alu_vec("brev8 nibbles", opi(0x687, 5), 0xf0000001u, 0, 0x0f000080u);
  alu_vec("zip low half", opi(0x08f, 1), 0x0000ffffu, 0, 0x55555555u);
  alu_vec("zip high half", opi(0x08f, 1), 0xffff0000u, 0, 0xaaaaaaaau);
  alu_vec("zip low byte", opi(0x08f, 1), 0x000000ffu, 0, 0x00005555u);
  alu_vec("zip bit 0 and 16", opi(0x08f, 1), 0x00010001u, 0, 3);
  alu_vec("unzip even bits", opi(0x08f, 5), 0x55555555u, 0, 0x0000ffffu);
  alu_vec("unzip odd bits", opi(0x08f, 5), 0xaaaaaaaau, 0, 0xffff0000u);
  alu_vec("unzip nibble", opi(0x08f, 5), 0x0000000fu, 0, 0x00030003u);
  {
    Vec v("xperm8 (Zbkx) is illegal");
    Cpu c;
    const uint32_t insn = op(0x14, 4);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
  {
    Vec v("clmul (Zbc) is illegal");
    Cpu c;
    const uint32_t insn = op(0x05, 1);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
}

void zicond() {
  alu_vec("czero.eqz zero condition", op(0x07, 5), 5, 0, 0);
  alu_vec("czero.eqz non-zero condition", op(0x07, 5), 5, 7, 5);
  alu_vec("czero.nez zero condition", op(0x07, 7), 5, 0, 5);
  alu_vec("czero.nez non-zero condition", op(0x07, 7), 5, 7, 0);
}

}  // namespace

void test_bitmanip() {
  begin_group("bitmanip");
  zba();
  zbb();
  zbs();
  zbkb();
  zicond();
}

}  // namespace ibtest
