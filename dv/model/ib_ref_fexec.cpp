// ib_ref_fexec.cpp: decode and execution of the RV32F computational instructions (FMADD, FMSUB,
// FNMSUB, FNMADD and OP-FP), from "The RISC-V Instruction Set Manual, Volume I: Unprivileged
// ISA", chapter "F" Standard Extension, version 2.2, and the Privileged specification's
// mstatus.FS. FLW and FSW are loads and stores (ib_ref_exec.cpp); the arithmetic is ib_ref_fp.
//
// Rules of this implementation (the architecture's floating-point section):
//  - Without the FP unit, or with mstatus.FS = Off, every F instruction, its compressed forms and
//    every access to fflags, frm and fcsr is an illegal instruction.
//  - A reserved rm (101, 110), or DYN (111) while frm holds 101..111, is illegal for the
//    instructions that round; funct3 of the others selects the operation, and an unused value is
//    illegal. Only fmt = S (00) exists; rs2 of FSQRT, FCLASS and the moves must be 0.
//  - mstatus.FS becomes Dirty when an FP register is written (FLW, every op with an FP
//    destination) or fcsr changes (an op that raises a flag, a CSR write of fflags, frm or fcsr).
//  - An op with an FP destination retires with fp_late (its register write and flags come in a
//    completion record); the model applies its result at retirement and keeps the record it owes
//    (StepOut::fp_done). An op with an integer destination writes rd and reports its flags in the
//    retirement record.
#include "ib_ref.h"
#include "ib_ref_fp.h"
#include "ib_ref_util.h"

namespace ibref {

bool IbRef::fp_on(const ArchState& s) const { return fpu_ && (s.mstatus & kMstatusFs) != 0; }

void IbRef::fp_dirty(ArchState& s) const { s.mstatus |= kMstatusFs; }

bool IbRef::exec_fp(ArchState& s, uint32_t insn, StepOut& o) const {
  using namespace ibfp;
  if (!fp_on(s)) return false;
  const uint32_t opc = insn & 0x7fu;
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t rs1 = bits(insn, 19, 15);
  const uint32_t rs2 = bits(insn, 24, 20);
  const uint32_t f7 = bits(insn, 31, 25);
  unsigned op = kNumOps;
  bool rounds = false;   // funct3 is rm
  bool int_src = false;  // rs1 is an integer register
  if (opc != kOpFp) {
    if (bits(insn, 26, 25) != 0) return false;  // fmt: S only
    op = opc == kOpMadd ? kFmadd : opc == kOpMsub ? kFmsub : opc == kOpNmsub ? kFnmsub : kFnmadd;
    rounds = true;
  } else {
    switch (f7) {
      case 0x00: op = kFadd; rounds = true; break;
      case 0x04: op = kFsub; rounds = true; break;
      case 0x08: op = kFmul; rounds = true; break;
      case 0x0c: op = kFdiv; rounds = true; break;
      case 0x2c:
        if (rs2 != 0) return false;
        op = kFsqrt;
        rounds = true;
        break;
      case 0x10:
        if (f3 > 2) return false;
        op = f3 == 0 ? kFsgnj : f3 == 1 ? kFsgnjn : kFsgnjx;
        break;
      case 0x14:
        if (f3 > 1) return false;
        op = f3 == 0 ? kFmin : kFmax;
        break;
      case 0x50:
        if (f3 > 2) return false;
        op = f3 == 2 ? kFeq : f3 == 1 ? kFlt : kFle;
        break;
      case 0x60:
        if (rs2 > 1) return false;
        op = rs2 == 0 ? kFcvtWS : kFcvtWuS;
        rounds = true;
        break;
      case 0x68:
        if (rs2 > 1) return false;
        op = rs2 == 0 ? kFcvtSW : kFcvtSWu;
        rounds = true;
        int_src = true;
        break;
      case 0x70:
        if (rs2 != 0 || f3 > 1) return false;
        op = f3 == 0 ? kFmvXW : kFclass;
        break;
      case 0x78:
        if (rs2 != 0 || f3 != 0) return false;
        op = kFmvWX;
        int_src = true;
        break;
      default:
        return false;
    }
  }
  unsigned rm = 0;
  if (rounds) {
    rm = f3 == 7 ? s.frm : f3;
    if (rm > kRmm) return false;  // reserved rm, or DYN with a reserved frm
  }
  const uint32_t a = int_src ? s.x[rs1] : s.f[rs1];
  const uint32_t b = s.f[rs2];
  const uint32_t c = s.f[bits(insn, 31, 27)];
  const FpResult r = fp_exec(op, rm, a, b, c);
  o.fp_exec = true;
  o.fp_op = op;
  o.fp_rm = rm;
  o.fp_a = a;
  o.fp_b = b;
  o.fp_c = c;
  s.fflags |= r.flags;
  if (r.flags != 0) fp_dirty(s);
  if (r.dst_int) {
    if (rd != 0) {
      s.x[rd] = r.value;
      o.rec.rd_we = 1;
      o.rec.rd = rd;
      o.rec.rd_wdata = r.value;
    }
    o.rec.fflags = r.flags;
  } else {
    s.f[rd] = r.value;
    fp_dirty(s);
    o.rec.fp_late = 1;
    o.fp_done = true;
    o.done.frd = rd;
    o.done.value = r.value;
    o.done.flags = r.flags;
  }
  return true;
}

void IbRef::set_fpu(bool present) {
  fpu_ = present && cfg_->has_fpu;
  if (!fpu_) s_.mstatus &= ~kMstatusFs;
}

bool IbRef::last_fp_op(unsigned* op, unsigned* rm, uint32_t* a, uint32_t* b, uint32_t* c) const {
  *op = last_fp_op_;
  *rm = last_fp_rm_;
  *a = last_fp_a_;
  *b = last_fp_b_;
  *c = last_fp_c_;
  return last_fp_valid_;
}

uint32_t IbRef::dbg_write_fpr(unsigned idx, uint32_t v) {
  if (!fp_on(s_)) return kAbsErrException;
  s_.f[idx & 31] = v;
  fp_dirty(s_);
  return kAbsErrNone;
}

uint32_t IbRef::dbg_read_fpr(unsigned idx, uint32_t* v) const {
  *v = 0;
  if (!fp_on(s_)) return kAbsErrException;
  *v = s_.f[idx & 31];
  return kAbsErrNone;
}

}  // namespace ibref
