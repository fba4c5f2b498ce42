// ib_ref_fp.h: RV32F arithmetic of the reference model (single precision, bit-exact).
// Written from "The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA", chapter "F"
// Standard Extension, version 2.2, and IEEE 754-2008 clauses 4 to 7, in integer arithmetic only
// (no host floating point): the five rounding modes, the accrued flags {NV, DZ, OF, UF, NX},
// subnormal inputs and outputs, tininess detected after rounding, the canonical NaN.
// Operation codes are the FP unit's (ib_fpu_pkg::ib_fpu_op_e); rounding modes the rm field.
#ifndef IB_REF_FP_H
#define IB_REF_FP_H

#include <cstdint>

namespace ibfp {

enum Op : unsigned {
  kFmadd = 0,
  kFmsub = 1,
  kFnmsub = 2,
  kFnmadd = 3,
  kFadd = 4,
  kFsub = 5,
  kFmul = 6,
  kFdiv = 7,
  kFsqrt = 8,
  kFsgnj = 9,
  kFsgnjn = 10,
  kFsgnjx = 11,
  kFmin = 12,
  kFmax = 13,
  kFeq = 14,
  kFlt = 15,
  kFle = 16,
  kFclass = 17,
  kFmvXW = 18,
  kFmvWX = 19,
  kFcvtWS = 20,
  kFcvtWuS = 21,
  kFcvtSW = 22,
  kFcvtSWu = 23,
  kNumOps = 24
};

enum Rm : unsigned { kRne = 0, kRtz = 1, kRdn = 2, kRup = 3, kRmm = 4 };

// fflags bits
constexpr uint32_t kNx = 1u;
constexpr uint32_t kUf = 2u;
constexpr uint32_t kOf = 4u;
constexpr uint32_t kDz = 8u;
constexpr uint32_t kNv = 16u;

constexpr uint32_t kCanonNan = 0x7fc00000u;

struct FpResult {
  uint32_t value = 0;  // FP bit pattern, or the integer for an integer destination
  uint32_t flags = 0;  // {NV, DZ, OF, UF, NX}
  bool dst_int = false;
};

// One operation: a, b, c as in the FP unit's request (a is the integer source of FMV.W.X and
// FCVT.S.W[U]). rm must be one of the five modes for the operations that round.
FpResult fp_exec(unsigned op, unsigned rm, uint32_t a, uint32_t b, uint32_t c);

// Operand classes (FCLASS bit numbers 0..9)
unsigned fp_class_bit(uint32_t x);

const char* fp_op_name(unsigned op);

// The delivered result of the last fp_exec was rounded from an exact value halfway between two
// neighbours (for coverage).
bool fp_last_tie();

}  // namespace ibfp

#endif  // IB_REF_FP_H
