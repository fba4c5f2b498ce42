// test_m.cpp: M extension (RISC-V Unprivileged specification, "M" chapter), including the
// high-half products of signed and unsigned operands, division by zero (quotient all ones,
// remainder the dividend) and signed overflow (INT_MIN / -1 = INT_MIN, remainder 0).
#include "ib_ref_test.h"

namespace ibtest {

namespace {
constexpr uint32_t kMul = 0, kMulh = 1, kMulhsu = 2, kMulhu = 3, kDiv = 4, kDivu = 5,
                   kRem = 6, kRemu = 7;
inline uint32_t md(uint32_t f3) { return R(1, 2, 1, f3, 3, OP); }
}  // namespace

void test_m() {
  begin_group("m");
  alu_vec("mul 7*6", md(kMul), 7, 6, 42);
  alu_vec("mul -1*-1 low", md(kMul), 0xffffffffu, 0xffffffffu, 1);
  alu_vec("mul 0x80000000*2 low", md(kMul), 0x80000000u, 2, 0);
  alu_vec("mulh min*min", md(kMulh), 0x80000000u, 0x80000000u, 0x40000000u);
  alu_vec("mulh -1*-1", md(kMulh), 0xffffffffu, 0xffffffffu, 0);
  alu_vec("mulh max*max", md(kMulh), 0x7fffffffu, 0x7fffffffu, 0x3fffffffu);
  alu_vec("mulh -1*1", md(kMulh), 0xffffffffu, 1, 0xffffffffu);
  alu_vec("mulhsu -1*0xffffffff", md(kMulhsu), 0xffffffffu, 0xffffffffu, 0xffffffffu);
  alu_vec("mulhsu 2*0xffffffff", md(kMulhsu), 2, 0xffffffffu, 1);
  alu_vec("mulhsu min*0xffffffff", md(kMulhsu), 0x80000000u, 0xffffffffu, 0x80000000u);
  alu_vec("mulhu max*max", md(kMulhu), 0xffffffffu, 0xffffffffu, 0xfffffffeu);
  alu_vec("mulhu 0x80000000*2", md(kMulhu), 0x80000000u, 2, 1);
  alu_vec("div by zero", md(kDiv), 7, 0, 0xffffffffu);
  alu_vec("div -7 by zero", md(kDiv), 0xfffffff9u, 0, 0xffffffffu);
  alu_vec("divu by zero", md(kDivu), 7, 0, 0xffffffffu);
  alu_vec("rem by zero", md(kRem), 7, 0, 7);
  alu_vec("rem -7 by zero", md(kRem), 0xfffffff9u, 0, 0xfffffff9u);
  alu_vec("remu by zero", md(kRemu), 7, 0, 7);
  alu_vec("div overflow", md(kDiv), 0x80000000u, 0xffffffffu, 0x80000000u);
  alu_vec("rem overflow", md(kRem), 0x80000000u, 0xffffffffu, 0);
  alu_vec("div -7/2 truncates", md(kDiv), 0xfffffff9u, 2, 0xfffffffdu);
  alu_vec("rem -7%2 sign of dividend", md(kRem), 0xfffffff9u, 2, 0xffffffffu);
  alu_vec("div 7/-2", md(kDiv), 7, 0xfffffffeu, 0xfffffffdu);
  alu_vec("rem 7%-2", md(kRem), 7, 0xfffffffeu, 1);
  alu_vec("divu 0xfffffffe/2", md(kDivu), 0xfffffffeu, 2, 0x7fffffffu);
  alu_vec("remu 7%3", md(kRemu), 7, 3, 1);
  alu_vec("divu 0x80000000/0xffffffff", md(kDivu), 0x80000000u, 0xffffffffu, 0);
  alu_vec("remu 0x80000000%0xffffffff", md(kRemu), 0x80000000u, 0xffffffffu, 0x80000000u);
}

}  // namespace ibtest
