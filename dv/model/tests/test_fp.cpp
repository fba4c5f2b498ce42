// test_fp.cpp: RV32F arithmetic of the reference model (ib_ref_fp). Part 1: vectors worked out
// by hand from the RISC-V unprivileged ISA, chapter "F" Standard Extension (version 2.2), and
// IEEE 754-2008 (rounding 4.3, exceptions 7, exact zero sums 6.3). Part 2: a cross-check against
// the host's IEEE 754 arithmetic for the four rounding modes the host has (RNE, RTZ, RDN, RUP;
// the host has no RMM): FADD, FSUB, FMUL, FDIV, FSQRT, FMADD and FCVT.S.W values, and the flags
// of every one but FMADD (the host's fmaf is a library routine whose flags are not IEEE's);
// FCVT.W.S and FCVT.WU.S from the host's rounding to integral and the chapter's range rules.
// The host is used only here, never by the model.
#include <cfenv>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "ib_ref_fp.h"
#include "ib_ref_test.h"

namespace ibtest {

namespace {

using namespace ibfp;

struct FpVec {
  unsigned op;
  unsigned rm;
  uint32_t a, b, c;
  uint32_t value;
  uint32_t flags;
  const char* what;
};

// Shorthands: 1.0, 2.0, 0.5, +inf, canonical NaN, a signalling and a quiet NaN with payload.
constexpr uint32_t kOne = 0x3f800000u;
constexpr uint32_t kTwo = 0x40000000u;
constexpr uint32_t kHalf = 0x3f000000u;
constexpr uint32_t kPInf = 0x7f800000u;
constexpr uint32_t kNInf = 0xff800000u;
constexpr uint32_t kSnan = 0x7f800001u;
constexpr uint32_t kQnan = 0x7fc00001u;
constexpr uint32_t kNan = 0x7fc00000u;
constexpr uint32_t kNz = 0x80000000u;
constexpr uint32_t kMax = 0x7f7fffffu;
constexpr uint32_t kMinN = 0x00800000u;

const FpVec kVecs[] = {
    // Rounding of 1 + 2^-24 (a tie at 24 bits) and of 1 + 2^-23 + 2^-24 in every mode.
    {kFadd, kRne, kOne, kOne, 0, kTwo, 0, "1+1"},
    {kFadd, kRne, kOne, 0x33800000u, 0, 0x3f800000u, kNx, "tie to even (down)"},
    {kFadd, kRmm, kOne, 0x33800000u, 0, 0x3f800001u, kNx, "tie away"},
    {kFadd, kRup, kOne, 0x33800000u, 0, 0x3f800001u, kNx, "tie RUP"},
    {kFadd, kRtz, kOne, 0x33800000u, 0, 0x3f800000u, kNx, "tie RTZ"},
    {kFadd, kRdn, kOne, 0x33800000u, 0, 0x3f800000u, kNx, "tie RDN"},
    {kFadd, kRne, 0x3f800001u, 0x33800000u, 0, 0x3f800002u, kNx, "tie to even (up)"},
    {kFadd, kRdn, 0xbf800000u, 0xb3800000u, 0, 0xbf800001u, kNx, "negative tie RDN"},
    {kFadd, kRup, 0xbf800000u, 0xb3800000u, 0, 0xbf800000u, kNx, "negative tie RUP"},
    // Exact zero sums (IEEE 754-2008 6.3)
    {kFsub, kRne, 0, 0, 0, 0, 0, "+0 - +0 RNE"},
    {kFsub, kRdn, 0, 0, 0, kNz, 0, "+0 - +0 RDN"},
    {kFadd, kRne, kOne, 0xbf800000u, 0, 0, 0, "1 + -1 RNE"},
    {kFadd, kRdn, kOne, 0xbf800000u, 0, kNz, 0, "1 + -1 RDN"},
    {kFadd, kRup, kNz, kNz, 0, kNz, 0, "-0 + -0"},
    {kFmadd, kRne, 0, 0xbf800000u, 0, 0, 0, "(+0 * -1) + +0 RNE"},
    {kFmadd, kRdn, 0, 0xbf800000u, 0, kNz, 0, "(+0 * -1) + +0 RDN"},
    {kFmadd, kRne, kNz, kOne, kNz, kNz, 0, "(-0 * 1) + -0"},
    {kFmadd, kRne, 0x3fc00000u, kTwo, 0xc0400000u, 0, 0, "1.5*2 - 3 RNE"},
    {kFmadd, kRdn, 0x3fc00000u, kTwo, 0xc0400000u, kNz, 0, "1.5*2 - 3 RDN"},
    {kFnmadd, kRne, 0, kOne, 0, kNz, 0, "-(0*1) - 0"},
    {kFmul, kRdn, 0, kOne, 0, 0, 0, "FMUL +0 RDN keeps +0"},
    {kFmul, kRne, kNz, kOne, 0, kNz, 0, "FMUL -0"},
    // Overflow: infinity or the largest finite number by mode and sign
    {kFmul, kRne, kMax, kTwo, 0, kPInf, kOf | kNx, "overflow RNE"},
    {kFmul, kRmm, kMax, kTwo, 0, kPInf, kOf | kNx, "overflow RMM"},
    {kFmul, kRtz, kMax, kTwo, 0, kMax, kOf | kNx, "overflow RTZ"},
    {kFmul, kRdn, kMax, kTwo, 0, kMax, kOf | kNx, "overflow RDN +"},
    {kFmul, kRup, kMax, kTwo, 0, kPInf, kOf | kNx, "overflow RUP +"},
    {kFmul, kRdn, 0xff7fffffu, kTwo, 0, kNInf, kOf | kNx, "overflow RDN -"},
    {kFmul, kRup, 0xff7fffffu, kTwo, 0, 0xff7fffffu, kOf | kNx, "overflow RUP -"},
    {kFadd, kRne, kMax, kMax, 0, kPInf, kOf | kNx, "max + max"},
    {kFadd, kRne, kMax, 0x73000000u, 0, kPInf, kOf | kNx, "max + half ulp (tie, max is odd)"},
    {kFadd, kRtz, kMax, 0x73000000u, 0, kMax, kNx, "max + half ulp RTZ"},
    {kFadd, kRne, kMax, 0x72800000u, 0, kMax, kNx, "max + quarter ulp"},
    {kFadd, kRmm, kMax, 0x73000000u, 0, kPInf, kOf | kNx, "max + half ulp RMM"},
    // Underflow with tininess after rounding
    {kFmul, kRne, 0x3f7fffffu, kMinN, 0, kMinN, kUf | kNx, "2^-126(1-2^-24) RNE"},
    {kFmul, kRtz, 0x3f7fffffu, kMinN, 0, 0x007fffffu, kUf | kNx, "2^-126(1-2^-24) RTZ"},
    {kFmul, kRup, 0x3f7fffffu, kMinN, 0, kMinN, kUf | kNx, "2^-126(1-2^-24) RUP"},
    {kFmadd, kRne, 0x99800000u, 0x1a000000u, kMinN, kMinN, kNx, "2^-126(1-2^-25) RNE"},
    {kFmadd, kRtz, 0x99800000u, 0x1a000000u, kMinN, 0x007fffffu, kUf | kNx,
     "2^-126(1-2^-25) RTZ"},
    {kFmadd, kRup, 0x99800000u, 0x1a000000u, kMinN, kMinN, kNx, "2^-126(1-2^-25) RUP"},
    {kFmul, kRne, kMinN, kHalf, 0, 0x00400000u, 0, "exact subnormal: no UF"},
    {kFmul, kRne, 0x00000001u, kHalf, 0, 0, kUf | kNx, "2^-150 RNE"},
    {kFmul, kRmm, 0x00000001u, kHalf, 0, 0x00000001u, kUf | kNx, "2^-150 RMM"},
    {kFmul, kRup, 0x00000001u, kHalf, 0, 0x00000001u, kUf | kNx, "2^-150 RUP"},
    {kFmul, kRdn, 0x80000001u, kHalf, 0, 0x80000001u, kUf | kNx, "-2^-150 RDN"},
    {kFmul, kRne, 0x00000001u, 0x3f400000u, 0, 0x00000001u, kUf | kNx, "0.75 * 2^-149"},
    {kFadd, kRne, 0x00000001u, 0x00000001u, 0, 0x00000002u, 0, "subnormal sum exact"},
    {kFsub, kRne, kMinN, 0x00000001u, 0, 0x007fffffu, 0, "least normal - least subnormal"},
    {kFmul, kRne, 0x00400000u, 0x4b000000u, 0, 0x0b800000u, 0, "subnormal input 2^-127 * 2^23"},
    // NaNs and invalid operations
    {kFmadd, kRne, 0, kPInf, kQnan, kNan, kNv, "0 * inf + qNaN"},
    {kFmadd, kRne, kPInf, 0, 0, kNan, kNv, "inf * 0 + 0"},
    {kFmadd, kRne, kOne, kOne, kSnan, kNan, kNv, "1 * 1 + sNaN"},
    {kFmadd, kRne, kOne, kOne, kQnan, kNan, 0, "1 * 1 + qNaN"},
    {kFmadd, kRne, kPInf, kOne, kNInf, kNan, kNv, "inf - inf"},
    {kFmsub, kRne, kPInf, kOne, kPInf, kNan, kNv, "FMSUB inf - inf"},
    {kFmadd, kRne, kPInf, kOne, kPInf, kPInf, 0, "inf + inf"},
    {kFnmsub, kRne, kPInf, kOne, kOne, kNInf, 0, "-(inf*1) + 1"},
    {kFadd, kRne, kQnan, kOne, 0, kNan, 0, "qNaN + 1"},
    {kFsub, kRne, kPInf, kPInf, 0, kNan, kNv, "inf - inf (FSUB)"},
    {kFmul, kRne, kNz, kNInf, 0, kNan, kNv, "-0 * -inf"},
    // Division and square root
    {kFdiv, kRne, kOne, 0, 0, kPInf, kDz, "1/0"},
    {kFdiv, kRne, 0xbf800000u, 0, 0, kNInf, kDz, "-1/+0"},
    {kFdiv, kRne, kOne, kNz, 0, kNInf, kDz, "1/-0"},
    {kFdiv, kRne, 0, 0, 0, kNan, kNv, "0/0"},
    {kFdiv, kRne, kPInf, kNInf, 0, kNan, kNv, "inf/inf"},
    {kFdiv, kRne, kPInf, 0, 0, kPInf, 0, "inf/0 (no DZ)"},
    {kFdiv, kRne, kOne, kNInf, 0, kNz, 0, "1/-inf"},
    {kFdiv, kRne, kOne, 0x40400000u, 0, 0x3eaaaaabu, kNx, "1/3 RNE"},
    {kFdiv, kRtz, kOne, 0x40400000u, 0, 0x3eaaaaaau, kNx, "1/3 RTZ"},
    {kFdiv, kRne, kSnan, kOne, 0, kNan, kNv, "sNaN/1"},
    {kFdiv, kRne, kMinN, 0x4b000000u, 0, 0x00000001u, 0, "2^-126 / 2^23 exact"},
    {kFdiv, kRne, kMax, kHalf, 0, kPInf, kOf | kNx, "max / 0.5"},
    {kFsqrt, kRne, 0x40800000u, 0, 0, kTwo, 0, "sqrt 4"},
    {kFsqrt, kRne, kTwo, 0, 0, 0x3fb504f3u, kNx, "sqrt 2 RNE"},
    {kFsqrt, kRup, kTwo, 0, 0, 0x3fb504f4u, kNx, "sqrt 2 RUP"},
    {kFsqrt, kRne, 0xbf800000u, 0, 0, kNan, kNv, "sqrt -1"},
    {kFsqrt, kRne, kNz, 0, 0, kNz, 0, "sqrt -0"},
    {kFsqrt, kRne, kPInf, 0, 0, kPInf, 0, "sqrt inf"},
    {kFsqrt, kRne, kNInf, 0, 0, kNan, kNv, "sqrt -inf"},
    {kFsqrt, kRne, kQnan, 0, 0, kNan, 0, "sqrt qNaN"},
    {kFsqrt, kRne, 0x01800000u, 0, 0, 0x20800000u, 0, "sqrt 2^-124 = 2^-62"},
    {kFsqrt, kRne, 0x00000020u, 0, 0, 0x1b800000u, 0, "sqrt of subnormal 2^-144 = 2^-72"},
    // Minimum and maximum (version 2.2: minimumNumber / maximumNumber)
    {kFmin, kRne, 0, kNz, 0, kNz, 0, "min(+0,-0)"},
    {kFmax, kRne, kNz, 0, 0, 0, 0, "max(-0,+0)"},
    {kFmin, kRne, kQnan, kOne, 0, kOne, 0, "min(qNaN,1)"},
    {kFmin, kRne, kSnan, kOne, 0, kOne, kNv, "min(sNaN,1)"},
    {kFmax, kRne, kOne, kSnan, 0, kOne, kNv, "max(1,sNaN)"},
    {kFmin, kRne, kQnan, kQnan, 0, kNan, 0, "min(qNaN,qNaN)"},
    {kFmax, kRne, kSnan, kQnan, 0, kNan, kNv, "max(sNaN,qNaN)"},
    {kFmin, kRne, 0xbf800000u, kOne, 0, 0xbf800000u, 0, "min(-1,1)"},
    {kFmax, kRne, kNInf, 0xff7fffffu, 0, 0xff7fffffu, 0, "max(-inf,-max)"},
    // Compares: FEQ quiet, FLT/FLE signalling
    {kFeq, kRne, kQnan, kOne, 0, 0, 0, "feq qNaN"},
    {kFeq, kRne, kSnan, kOne, 0, 0, kNv, "feq sNaN"},
    {kFlt, kRne, kQnan, kOne, 0, 0, kNv, "flt qNaN"},
    {kFle, kRne, kOne, kQnan, 0, 0, kNv, "fle qNaN"},
    {kFeq, kRne, kNz, 0, 0, 1, 0, "feq -0 +0"},
    {kFlt, kRne, kNz, 0, 0, 0, 0, "flt -0 +0"},
    {kFle, kRne, kNz, 0, 0, 1, 0, "fle -0 +0"},
    {kFlt, kRne, 0xbf800000u, 0x00000001u, 0, 1, 0, "flt -1 < least subnormal"},
    {kFle, kRne, kPInf, kPInf, 0, 1, 0, "fle inf inf"},
    {kFlt, kRne, kPInf, kPInf, 0, 0, 0, "flt inf inf"},
    // Classification
    {kFclass, kRne, kNInf, 0, 0, 1u << 0, 0, "class -inf"},
    {kFclass, kRne, 0xbf800000u, 0, 0, 1u << 1, 0, "class -normal"},
    {kFclass, kRne, 0x80000001u, 0, 0, 1u << 2, 0, "class -subnormal"},
    {kFclass, kRne, kNz, 0, 0, 1u << 3, 0, "class -0"},
    {kFclass, kRne, 0, 0, 0, 1u << 4, 0, "class +0"},
    {kFclass, kRne, 0x007fffffu, 0, 0, 1u << 5, 0, "class +subnormal"},
    {kFclass, kRne, kMax, 0, 0, 1u << 6, 0, "class +normal"},
    {kFclass, kRne, kPInf, 0, 0, 1u << 7, 0, "class +inf"},
    {kFclass, kRne, 0xffbfffffu, 0, 0, 1u << 8, 0, "class sNaN"},
    {kFclass, kRne, 0xffc00000u, 0, 0, 1u << 9, 0, "class qNaN"},
    // Sign injection and moves: bit patterns, no flags, NaNs unchanged
    {kFsgnjn, kRne, kSnan, 0, 0, 0xff800001u, 0, "fsgnjn sNaN"},
    {kFsgnj, kRne, 0x40490fdbu, kNz, 0, 0xc0490fdbu, 0, "fsgnj"},
    {kFsgnjx, kRne, 0xc0490fdbu, kNz, 0, 0x40490fdbu, 0, "fsgnjx"},
    {kFmvXW, kRne, kSnan, 0, 0, kSnan, 0, "fmv.x.w sNaN"},
    {kFmvWX, kRne, 0xffc00001u, 0, 0, 0xffc00001u, 0, "fmv.w.x NaN pattern"},
    // Conversions to integer: rounding, saturation and NV per the chapter's table
    {kFcvtWS, kRne, 0x40200000u, 0, 0, 2, kNx, "2.5 RNE"},
    {kFcvtWS, kRmm, 0x40200000u, 0, 0, 3, kNx, "2.5 RMM"},
    {kFcvtWS, kRne, 0xc0200000u, 0, 0, 0xfffffffeu, kNx, "-2.5 RNE"},
    {kFcvtWS, kRdn, 0xc0200000u, 0, 0, 0xfffffffdu, kNx, "-2.5 RDN"},
    {kFcvtWS, kRup, 0xc0200000u, 0, 0, 0xfffffffeu, kNx, "-2.5 RUP"},
    {kFcvtWS, kRtz, 0x3f7fffffu, 0, 0, 0, kNx, "0.99 RTZ"},
    {kFcvtWS, kRne, 0x4f000000u, 0, 0, 0x7fffffffu, kNv, "2^31"},
    {kFcvtWS, kRne, 0xcf000000u, 0, 0, 0x80000000u, 0, "-2^31 exact"},
    {kFcvtWS, kRne, 0x4effffffu, 0, 0, 0x7fffff80u, 0, "largest float below 2^31"},
    {kFcvtWS, kRne, kQnan, 0, 0, 0x7fffffffu, kNv, "W NaN"},
    {kFcvtWS, kRne, kNInf, 0, 0, 0x80000000u, kNv, "W -inf"},
    {kFcvtWS, kRne, kPInf, 0, 0, 0x7fffffffu, kNv, "W +inf"},
    {kFcvtWS, kRne, 0x00000001u, 0, 0, 0, kNx, "W least subnormal"},
    {kFcvtWS, kRdn, 0x80000001u, 0, 0, 0xffffffffu, kNx, "W -least subnormal RDN"},
    {kFcvtWuS, kRne, 0xbf000000u, 0, 0, 0, kNx, "WU -0.5 RNE rounds to 0"},
    {kFcvtWuS, kRdn, 0xbf000000u, 0, 0, 0, kNv, "WU -0.5 RDN rounds to -1"},
    {kFcvtWuS, kRne, 0xbf800000u, 0, 0, 0, kNv, "WU -1"},
    {kFcvtWuS, kRne, 0x4f800000u, 0, 0, 0xffffffffu, kNv, "WU 2^32"},
    {kFcvtWuS, kRne, 0x4f7fffffu, 0, 0, 0xffffff00u, 0, "WU largest below 2^32"},
    {kFcvtWuS, kRne, kSnan, 0, 0, 0xffffffffu, kNv, "WU NaN"},
    {kFcvtWuS, kRne, kPInf, 0, 0, 0xffffffffu, kNv, "WU +inf"},
    {kFcvtWuS, kRne, kNInf, 0, 0, 0, kNv, "WU -inf"},
    {kFcvtWuS, kRne, kNz, 0, 0, 0, 0, "WU -0"},
    // Conversions from integer
    {kFcvtSW, kRne, 0x01000001u, 0, 0, 0x4b800000u, kNx, "2^24+1 RNE"},
    {kFcvtSW, kRup, 0x01000001u, 0, 0, 0x4b800001u, kNx, "2^24+1 RUP"},
    {kFcvtSW, kRmm, 0x01000001u, 0, 0, 0x4b800001u, kNx, "2^24+1 RMM"},
    {kFcvtSW, kRne, 0x01000003u, 0, 0, 0x4b800002u, kNx, "2^24+3 RNE"},
    {kFcvtSW, kRne, 0x80000000u, 0, 0, 0xcf000000u, 0, "-2^31"},
    {kFcvtSW, kRne, 0xffffffffu, 0, 0, 0xbf800000u, 0, "-1"},
    {kFcvtSW, kRne, 0, 0, 0, 0, 0, "0"},
    {kFcvtSWu, kRne, 0xffffffffu, 0, 0, 0x4f800000u, kNx, "2^32-1 RNE"},
    {kFcvtSWu, kRtz, 0xffffffffu, 0, 0, 0x4f7fffffu, kNx, "2^32-1 RTZ"},
};

void check_vec(const FpVec& v) {
  Vec t(std::string(fp_op_name(v.op)) + " " + v.what);
  const FpResult r = fp_exec(v.op, v.rm, v.a, v.b, v.c);
  t.eq("value", r.value, v.value);
  t.eq("flags", r.flags, v.flags);
}

// Operand patterns for the cross-check: special values, boundaries and random bits.
uint64_t g_lcg = 0x1234567887654321ull;
uint32_t rnd32() {
  g_lcg = g_lcg * 6364136223846793005ull + 1442695040888963407ull;
  return static_cast<uint32_t>(g_lcg >> 32);
}

uint32_t pick_operand() {
  static const uint32_t kSpecial[] = {0x00000000u, 0x00000001u, 0x007fffffu, 0x00800000u,
                                      0x00800001u, 0x3f800000u, 0x3f7fffffu, 0x3f800001u,
                                      0x7f7fffffu, 0x7f7ffffeu, 0x7f800000u, 0x7fc00000u,
                                      0x7f800001u, 0x33800000u, 0x34000000u, 0x0c000000u};
  const uint32_t sel = rnd32() & 15u;
  const uint32_t s = rnd32() & 0x80000000u;
  switch (sel) {
    case 0:
    case 1:
      return s | kSpecial[rnd32() & 15u];
    case 2:  // subnormal
      return s | (rnd32() & 0x007fffffu);
    case 3:  // near the least normal exponent
      return s | ((rnd32() & 0x01ffffffu));
    case 4:  // near overflow
      return s | 0x7e000000u | (rnd32() & 0x01ffffffu);
    case 5:  // short significand (exact results, ties)
      return s | ((rnd32() & 0x7f800000u) | (rnd32() & 0x00700000u));
    default:
      return rnd32();
  }
}

uint32_t f2u(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}
float u2f(uint32_t u) {
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}

uint32_t host_flags() {
  uint32_t f = 0;
  if (std::fetestexcept(FE_INEXACT)) f |= kNx;
  if (std::fetestexcept(FE_UNDERFLOW)) f |= kUf;
  if (std::fetestexcept(FE_OVERFLOW)) f |= kOf;
  if (std::fetestexcept(FE_DIVBYZERO)) f |= kDz;
  if (std::fetestexcept(FE_INVALID)) f |= kNv;
  return f;
}

// One host operation under the current rounding mode.
uint32_t host_exec(unsigned op, uint32_t a, uint32_t b, uint32_t c) {
  volatile float fa = u2f(a);
  volatile float fb = u2f(b);
  volatile float fc = u2f(c);
  volatile float res = 0.0f;
  volatile int32_t ia = static_cast<int32_t>(a);
  switch (op) {
    case kFadd:
      res = fa + fb;
      break;
    case kFsub:
      res = fa - fb;
      break;
    case kFmul:
      res = fa * fb;
      break;
    case kFdiv:
      res = fa / fb;
      break;
    case kFsqrt:
      res = std::sqrt(static_cast<float>(fa));
      break;
    case kFmadd:
      res = std::fmaf(fa, fb, fc);
      break;
    default:  // kFcvtSW
      res = static_cast<float>(ia);
      break;
  }
  return f2u(res);
}

// FCVT.W[U].S from the host's rounding to an integral value in the current mode (FE_INEXACT
// when inexact) and the range rules of the F chapter's conversion table.
uint32_t host_cvt_to_int(uint32_t a, bool uns, uint32_t* flags) {
  const float x = u2f(a);
  *flags = 0;
  if (std::isnan(x)) {
    *flags = kNv;
    return uns ? 0xffffffffu : 0x7fffffffu;
  }
  // Rounding to integral in the current mode: below 2^23, x + 2^23 - 2^23 with the sign of x
  // (the addition rounds, the subtraction is exact); at or above 2^23 x is an integer.
  std::feclearexcept(FE_ALL_EXCEPT);
  volatile float vx = x;
  volatile float r = vx;
  if (std::fabs(x) < 8388608.0f) {
    volatile float c = (x < 0.0f) ? -8388608.0f : 8388608.0f;
    volatile float t = vx + c;
    r = t - c;
  }
  const bool inexact = std::fetestexcept(FE_INEXACT) != 0;
  if (uns) {
    if (r < 0.0f) {
      *flags = kNv;
      return 0;
    }
    if (r >= 4294967296.0f) {
      *flags = kNv;
      return 0xffffffffu;
    }
    *flags = inexact ? kNx : 0u;
    return static_cast<uint32_t>(static_cast<double>(r));
  }
  if (r >= 2147483648.0f) {
    *flags = kNv;
    return 0x7fffffffu;
  }
  if (r < -2147483648.0f) {
    *flags = kNv;
    return 0x80000000u;
  }
  *flags = inexact ? kNx : 0u;
  return static_cast<uint32_t>(static_cast<int32_t>(static_cast<double>(r)));
}

void cross_check_host() {
  static const unsigned kOps[] = {kFadd, kFsub, kFmul, kFdiv, kFsqrt, kFmadd, kFcvtSW};
  static const int kHostRm[] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};
  const int saved = std::fegetround();
  unsigned long checked = 0;
  unsigned long bad = 0;
  for (unsigned rm = 0; rm < 4; ++rm) {
    for (unsigned op : kOps) {
      for (int i = 0; i < 40000; ++i) {
        const uint32_t a = (op == kFcvtSW) ? rnd32() >> (rnd32() & 31u) : pick_operand();
        const uint32_t b = pick_operand();
        const uint32_t c = pick_operand();
        std::fesetround(kHostRm[rm]);
        std::feclearexcept(FE_ALL_EXCEPT);
        uint32_t hv = host_exec(op, a, b, c);
        const uint32_t hf = host_flags();
        std::fesetround(saved);
        const FpResult m = fp_exec(op, rm, a, b, c);
        if ((hv & 0x7fffffffu) > 0x7f800000u) hv = kCanonNan;  // host NaNs are not canonical
        const bool flags_ok = (op == kFmadd) || (m.flags == hf);
        ++checked;
        if (m.value != hv || !flags_ok) {
          if (++bad <= 10) {
            std::printf("host mismatch %s rm %u a %08x b %08x c %08x: model %08x/%02x host "
                        "%08x/%02x\n",
                        fp_op_name(op), rm, a, b, c, m.value, m.flags, hv, hf);
          }
        }
      }
    }
  }
  for (unsigned rm = 0; rm < 4; ++rm) {
    for (unsigned op : {static_cast<unsigned>(kFcvtWS), static_cast<unsigned>(kFcvtWuS)}) {
      for (int i = 0; i < 40000; ++i) {
        uint32_t a = pick_operand();
        if (i & 1) a = (a & 0x807fffffu) | ((118u + (rnd32() % 42u)) << 23);  // 2^-9 .. 2^32
        std::fesetround(kHostRm[rm]);
        uint32_t hf = 0;
        const uint32_t hv = host_cvt_to_int(a, op == kFcvtWuS, &hf);
        std::fesetround(saved);
        const FpResult m = fp_exec(op, rm, a, 0, 0);
        ++checked;
        if (m.value != hv || m.flags != hf) {
          if (++bad <= 10) {
            std::printf("host mismatch %s rm %u a %08x: model %08x/%02x host %08x/%02x\n",
                        fp_op_name(op), rm, a, m.value, m.flags, hv, hf);
          }
        }
      }
    }
  }
  Vec t("host cross-check (" + std::to_string(checked) + " operations)");
  t.eq("mismatches", bad, 0);
}

}  // namespace

void check_tie(unsigned op, unsigned rm, uint32_t a, uint32_t b, bool tie, const char* what) {
  Vec t(std::string("tie indicator ") + what);
  fp_exec(op, rm, a, b, 0);
  t.eq("tie", fp_last_tie(), tie);
}

void test_fp() {
  begin_group("fp");
  for (const FpVec& v : kVecs) check_vec(v);
  check_tie(kFadd, kRne, kOne, 0x33800000u, true, "1 + 2^-24");
  check_tie(kFadd, kRne, kOne, 0x33000000u, false, "1 + 2^-25");
  check_tie(kFadd, kRne, kOne, kOne, false, "1 + 1");
  check_tie(kFmul, kRne, 0x3f7fffffu, kMinN, true, "subnormal position");
  check_tie(kFcvtWS, kRne, 0x40200000u, 0, true, "2.5 to integer");
  check_tie(kFcvtWS, kRne, 0x4f000000u, 0, false, "2^31 (out of range)");
  check_tie(kFsgnj, kRne, kOne, 0x33800000u, false, "after a non-rounding operation");
  cross_check_host();
}

}  // namespace ibtest
