// test_fexec.cpp: RV32F at the instruction level (ib_ref_fexec.cpp, FLW/FSW, fcsr, mstatus.FS),
// from "The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA", chapter "F" Standard
// Extension (version 2.2: encodings, fcsr, rounding-mode field, NaN and conversion rules), its
// compressed-instruction chapter (C.FLW, C.FSW, C.FLWSP, C.FSWSP), the Privileged specification
// (mstatus.FS and SD, misa) and the architecture's floating-point section (FS = Off and a
// reserved rm are illegal; Dirty rules; the retirement record's FP fields). Values are worked out
// by hand; encodings come from the encoders below.
#include <cstdint>

#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kOpFp = 0x53, kLoadFp = 0x07, kStoreFp = 0x27, kMadd = 0x43;
constexpr uint32_t kFsInitial = 1u << 13;
constexpr uint32_t kFsDirty = 3u << 13;
constexpr uint32_t kSd = 1u << 31;
constexpr uint32_t kDyn = 7;
// Single-precision values
constexpr uint32_t kF1 = 0x3f800000u, kF2 = 0x40000000u, kF3 = 0x40400000u,
                   kF4 = 0x40800000u, kF7 = 0x40e00000u, kF2p5 = 0x40200000u,
                   kSnan = 0x7f800001u, kQnan = 0x7fc00000u, kPinf = 0x7f800000u,
                   kNegZero = 0x80000000u;
constexpr uint32_t kNV = 16, kDZ = 8, kNX = 1;

// OP-FP: funct7, rs2, rs1, rm / funct3, rd.
inline uint32_t fop(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t rm, uint32_t rd) {
  return R(f7, rs2, rs1, rm, rd, kOpFp);
}
// R4 format: rs3, fmt, rs2, rs1, rm, rd, opcode.
inline uint32_t r4(uint32_t op, uint32_t rs3, uint32_t fmt, uint32_t rs2, uint32_t rs1,
                   uint32_t rm, uint32_t rd) {
  return (rs3 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | op;
}
inline uint32_t flw(uint32_t frd, int32_t imm, uint32_t rs1) {
  return I(imm, rs1, 2, frd, kLoadFp);
}
inline uint32_t fsw(uint32_t frs2, int32_t imm, uint32_t rs1) {
  return (S(imm, frs2, rs1, 2) & ~0x7fu) | kStoreFp;
}
inline uint32_t csrrw(uint32_t csr, uint32_t rs1, uint32_t rd) { return CSR(1, csr, rs1, rd); }
inline uint32_t csrrs(uint32_t csr, uint32_t rs1, uint32_t rd) { return CSR(2, csr, rs1, rd); }

// A model (ftl) with mstatus.FS = Initial and f1 = a, f2 = b, f3 = c.
void fp_cpu(Cpu& c, uint32_t a = 0, uint32_t b = 0, uint32_t cc = 0) {
  c.m.csr_poke(0x300, kFsInitial);
  c.m.set_freg(1, a);
  c.m.set_freg(2, b);
  c.m.set_freg(3, cc);
}

// One FP-destination op: f4 = op(f1, f2, f3); the completion record the model owes.
void fp_dst_vec(const char* name, uint32_t insn, uint32_t a, uint32_t b, uint32_t cc,
                uint32_t exp, uint32_t flags, uint32_t frm = 0) {
  Vec v(name);
  Cpu c;
  fp_cpu(c, a, b, cc);
  c.m.csr_poke(0x002, frm);
  c.m.csr_poke(0x300, kFsInitial);  // the frm write made FS Dirty
  StepOut o = c.exec32(insn);
  v.eq("kind", o.rec.kind, ibref::kRetInsn);
  v.eq("fp_late", o.rec.fp_late, 1);
  v.eq("rd_we", o.rec.rd_we, 0);
  v.eq("frd_we", o.rec.frd_we, 0);
  v.eq("rec fflags", o.rec.fflags, 0);
  ibref::FpDone d;
  v.truth("owes a completion record", c.m.last_fp_done(&d));
  v.eq("done frd", d.frd, 4);
  v.eq("done value", d.value, exp);
  v.eq("done flags", d.flags, flags);
  v.eq("f4", c.m.freg(4), exp);
  v.eq("fflags accrued", c.csr(0x001), flags);
  v.eq("FS Dirty, SD", c.csr(0x300) & (kSd | kFsDirty), kSd | kFsDirty);
  v.eq("next_pc", o.rec.next_pc, 4);
}

// One integer-destination op: x3 = op(f1, f2) with its flags in the retirement record.
void fp_int_vec(const char* name, uint32_t insn, uint32_t a, uint32_t b, uint32_t exp,
                uint32_t flags, uint32_t frm = 0) {
  Vec v(name);
  Cpu c;
  fp_cpu(c, a, b);
  c.m.csr_poke(0x002, frm);
  c.m.csr_poke(0x300, kFsInitial);
  StepOut o = c.exec32(insn);
  v.eq("kind", o.rec.kind, ibref::kRetInsn);
  v.eq("fp_late", o.rec.fp_late, 0);
  v.eq("rd_we", o.rec.rd_we, 1);
  v.eq("rd", o.rec.rd, 3);
  v.eq("rd_wdata", o.rec.rd_wdata, exp);
  v.eq("rec fflags", o.rec.fflags, flags);
  ibref::FpDone d;
  v.truth("owes no completion record", !c.m.last_fp_done(&d));
  v.eq("fflags accrued", c.csr(0x001), flags);
  // An op that raises no flag writes neither an FP register nor fcsr: FS stays Initial.
  v.eq("FS", c.csr(0x300) & (kSd | kFsDirty), flags != 0 ? (kSd | kFsDirty) : kFsInitial);
}

void illegal(const char* name, uint32_t insn, bool fs_on = true, int cfg = 0) {
  Vec v(name);
  Cpu c(cfg);
  if (fs_on) c.m.csr_poke(0x300, kFsInitial);
  StepOut o = c.exec32(insn);
  exc_vec(v, o, ibref::kExcIllegal, insn);
  v.eq("fp_late", o.rec.fp_late, 0);
  v.eq("frd_we", o.rec.frd_we, 0);
}

void arithmetic() {
  fp_dst_vec("fadd.s 1 + 2 = 3", fop(0x00, 2, 1, 0, 4), kF1, kF2, 0, kF3, 0);
  fp_dst_vec("fsub.s 3 - 1 = 2", fop(0x04, 2, 1, 0, 4), kF3, kF1, 0, kF2, 0);
  fp_dst_vec("fmul.s 2 * 2 = 4", fop(0x08, 2, 1, 0, 4), kF2, kF2, 0, kF4, 0);
  // 1/3 = 0x3eaaaaaa.aaa...: RNE rounds up (guard 1, sticky 1), RTZ truncates; NX either way.
  fp_dst_vec("fdiv.s 1 / 3 RNE", fop(0x0c, 2, 1, 0, 4), kF1, kF3, 0, 0x3eaaaaabu, kNX);
  fp_dst_vec("fdiv.s 1 / 3 RTZ", fop(0x0c, 2, 1, 1, 4), kF1, kF3, 0, 0x3eaaaaaau, kNX);
  fp_dst_vec("fdiv.s 1 / 3 DYN with frm = RDN", fop(0x0c, 2, 1, kDyn, 4), kF1, kF3, 0,
             0x3eaaaaaau, kNX, 2);
  fp_dst_vec("fdiv.s 1 / 3 DYN with frm = RUP", fop(0x0c, 2, 1, kDyn, 4), kF1, kF3, 0,
             0x3eaaaaabu, kNX, 3);
  fp_dst_vec("fdiv.s 1 / 0 = +inf, DZ", fop(0x0c, 2, 1, 0, 4), kF1, 0, 0, kPinf, kDZ);
  fp_dst_vec("fsqrt.s 4 = 2", fop(0x2c, 0, 1, 0, 4), kF4, 0, 0, kF2, 0);
  fp_dst_vec("fsqrt.s -1 = canonical NaN, NV", fop(0x2c, 0, 1, 0, 4), 0xbf800000u, 0, 0, kQnan,
             kNV);
  fp_dst_vec("fmadd.s 2 * 3 + 1 = 7", r4(kMadd, 3, 0, 2, 1, 0, 4), kF2, kF3, kF1, kF7, 0);
  fp_dst_vec("fmsub.s 2 * 3 - 1 = 5", r4(0x47, 3, 0, 2, 1, 0, 4), kF2, kF3, kF1, 0x40a00000u, 0);
  fp_dst_vec("fnmsub.s -(2 * 3) + 1 = -5", r4(0x4b, 3, 0, 2, 1, 0, 4), kF2, kF3, kF1,
             0xc0a00000u, 0);
  fp_dst_vec("fnmadd.s -(2 * 3) - 1 = -7", r4(0x4f, 3, 0, 2, 1, 0, 4), kF2, kF3, kF1,
             0xc0e00000u, 0);
  fp_dst_vec("fadd.s sNaN + 1 = canonical NaN, NV", fop(0x00, 2, 1, 0, 4), kSnan, kF1, 0, kQnan,
             kNV);
  fp_dst_vec("fsgnjn.s 2, 2 = -2 (no flags)", fop(0x10, 2, 1, 1, 4), kF2, kF2, 0, 0xc0000000u, 0);
  fp_dst_vec("fsgnjx.s -2, -1 = 2", fop(0x10, 2, 1, 2, 4), 0xc0000000u, 0xbf800000u, 0, kF2, 0);
  fp_dst_vec("fsgnj.s keeps a signalling NaN's bits", fop(0x10, 2, 1, 0, 4), kSnan, kF1, 0,
             kSnan, 0);
  fp_dst_vec("fmin.s -0, +0 = -0", fop(0x14, 2, 1, 0, 4), kNegZero, 0, 0, kNegZero, 0);
  fp_dst_vec("fmax.s qNaN, 1 = 1", fop(0x14, 2, 1, 1, 4), kQnan, kF1, 0, kF1, 0);
  fp_dst_vec("fmax.s sNaN, 1 = 1, NV", fop(0x14, 2, 1, 1, 4), kSnan, kF1, 0, kF1, kNV);
}

void integer_results() {
  fp_int_vec("feq.s 1, 1 = 1", fop(0x50, 2, 1, 2, 3), kF1, kF1, 1, 0);
  fp_int_vec("feq.s qNaN, 1 = 0, no flag", fop(0x50, 2, 1, 2, 3), kQnan, kF1, 0, 0);
  fp_int_vec("feq.s sNaN, 1 = 0, NV", fop(0x50, 2, 1, 2, 3), kSnan, kF1, 0, kNV);
  fp_int_vec("flt.s qNaN, 1 = 0, NV", fop(0x50, 2, 1, 1, 3), kQnan, kF1, 0, kNV);
  fp_int_vec("flt.s 1, 2 = 1", fop(0x50, 2, 1, 1, 3), kF1, kF2, 1, 0);
  fp_int_vec("fle.s -0, +0 = 1", fop(0x50, 2, 1, 0, 3), kNegZero, 0, 1, 0);
  fp_int_vec("fclass.s +inf = bit 7", fop(0x70, 0, 1, 1, 3), kPinf, 0, 0x80u, 0);
  fp_int_vec("fclass.s sNaN = bit 8", fop(0x70, 0, 1, 1, 3), kSnan, 0, 0x100u, 0);
  fp_int_vec("fmv.x.w keeps the bits", fop(0x70, 0, 1, 0, 3), 0xdeadbeefu, 0, 0xdeadbeefu, 0);
  fp_int_vec("fcvt.w.s 2.5 RNE = 2, NX", fop(0x60, 0, 1, 0, 3), kF2p5, 0, 2, kNX);
  fp_int_vec("fcvt.w.s 2.5 RMM = 3, NX", fop(0x60, 0, 1, 4, 3), kF2p5, 0, 3, kNX);
  fp_int_vec("fcvt.w.s 2.5 DYN with frm = RUP: 3", fop(0x60, 0, 1, kDyn, 3), kF2p5, 0, 3, kNX,
             3);
  fp_int_vec("fcvt.w.s -2.5 DYN with frm = RTZ: -2", fop(0x60, 0, 1, kDyn, 3), 0xc0200000u, 0,
             0xfffffffeu, kNX, 1);
  fp_int_vec("fcvt.w.s NaN = 2^31 - 1, NV", fop(0x60, 0, 1, 0, 3), kQnan, 0, 0x7fffffffu, kNV);
  fp_int_vec("fcvt.wu.s -1 = 0, NV", fop(0x60, 1, 1, 0, 3), 0xbf800000u, 0, 0, kNV);
  fp_int_vec("fcvt.wu.s 3 = 3", fop(0x60, 1, 1, 0, 3), kF3, 0, 3, 0);
  {
    Vec v("fcvt.w.s to x0: no register write, flags accrue");
    Cpu c;
    fp_cpu(c, kF2p5);
    StepOut o = c.exec32(fop(0x60, 0, 1, 0, 0));
    v.eq("rd_we", o.rec.rd_we, 0);
    v.eq("rec fflags", o.rec.fflags, kNX);
    v.eq("fflags", c.csr(0x001), kNX);
  }
  {
    Vec v("fmv.w.x and fcvt.s.w take an integer source");
    Cpu c;
    fp_cpu(c);
    c.m.set_reg(5, 0xffffffffu);
    StepOut o = c.exec32(fop(0x78, 0, 5, 0, 6));
    v.eq("fmv.w.x fp_late", o.rec.fp_late, 1);
    v.eq("f6", c.m.freg(6), 0xffffffffu);
    o = c.exec32(fop(0x68, 0, 5, 0, 7));
    v.eq("fcvt.s.w -1 fp_late", o.rec.fp_late, 1);
    v.eq("f7", c.m.freg(7), 0xbf800000u);
    o = c.exec32(fop(0x68, 1, 5, 0, 8));
    // 2^32 - 1 rounds to 2^32 (RNE): 0x4f800000, inexact
    v.eq("fcvt.s.wu 2^32 - 1", c.m.freg(8), 0x4f800000u);
    v.eq("fflags NX", c.csr(0x001), kNX);
  }
}

void legality() {
  illegal("fadd.s with mstatus.FS = Off", fop(0x00, 2, 1, 0, 4), false);
  illegal("feq.s with mstatus.FS = Off", fop(0x50, 2, 1, 2, 3), false);
  illegal("flw with mstatus.FS = Off", flw(1, 0, 0), false);
  illegal("fsw with mstatus.FS = Off", fsw(1, 0, 0), false);
  illegal("csrr fflags with mstatus.FS = Off", csrrs(0x001, 0, 3), false);
  illegal("csrw frm with mstatus.FS = Off", csrrw(0x002, 5, 0), false);
  illegal("csrr fcsr with mstatus.FS = Off", csrrs(0x003, 0, 3), false);
  illegal("fadd.s rm = 101 (reserved)", fop(0x00, 2, 1, 5, 4));
  illegal("fadd.s rm = 110 (reserved)", fop(0x00, 2, 1, 6, 4));
  illegal("fcvt.w.s rm = 101 (reserved)", fop(0x60, 0, 1, 5, 3));
  illegal("fmadd.s fmt = D", r4(kMadd, 3, 1, 2, 1, 0, 4));
  illegal("fsqrt.s rs2 != 0", fop(0x2c, 1, 1, 0, 4));
  illegal("fsgnj funct3 = 3", fop(0x10, 2, 1, 3, 4));
  illegal("fmin funct3 = 2", fop(0x14, 2, 1, 2, 4));
  illegal("feq funct3 = 3", fop(0x50, 2, 1, 3, 3));
  illegal("fclass funct3 = 2", fop(0x70, 0, 1, 2, 3));
  illegal("fmv.w.x funct3 = 1", fop(0x78, 0, 1, 1, 3));
  illegal("fcvt.w.s rs2 = 2", fop(0x60, 2, 1, 0, 3));
  illegal("fadd.d (no D)", fop(0x01, 2, 1, 0, 4));
  illegal("fld (no D)", I(0, 0, 3, 1, kLoadFp));
  illegal("fsd (no D)", (S(0, 1, 0, 3) & ~0x7fu) | kStoreFp);
  {
    Vec v("DYN with frm = 101..111 is illegal (instructions that round)");
    for (uint32_t frm = 5; frm <= 7; ++frm) {
      Cpu c;
      fp_cpu(c, kF1, kF1);
      c.m.csr_poke(0x002, frm);
      StepOut o = c.exec32(fop(0x00, 2, 1, kDyn, 4));
      v.eq("cause", o.rec.cause, ibref::kExcIllegal);
      // an op that does not round ignores frm
      o = c.exec32(fop(0x10, 2, 1, 0, 4));
      v.eq("fsgnj kind", o.rec.kind, ibref::kRetInsn);
    }
  }
  illegal("fadd.s in channel (no FP unit)", fop(0x00, 2, 1, 0, 4), true, 1);
  illegal("flw in channel", flw(1, 0, 0), true, 1);
  illegal("csrr fcsr in channel", csrrs(0x003, 0, 3), true, 1);
  {
    Vec v("channel: mstatus.FS is not writable, misa.F clear, C.FLW illegal");
    Cpu c(1);
    c.m.csr_poke(0x300, kFsDirty);
    v.eq("mstatus", c.csr(0x300), 0);
    v.eq("misa.F", c.csr(0x301) & 0x20u, 0);
    StepOut o = c.exec16(0x6000);
    exc_vec(v, o, ibref::kExcIllegal, 0x6000);
  }
}

void loads_stores_csrs() {
  {
    Vec v("flw from DTCM: frd fields, FS Clean becomes Dirty; fsw stores the FP register");
    Cpu c;
    c.m.csr_poke(0x300, 2u << 13);  // Clean
    c.m.mem_write32(kDtcm + 8, 0x40490fdbu);
    c.m.set_reg(5, kDtcm);
    StepOut o = c.exec32(flw(0, 8, 5));  // f0 is a register like any other
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("frd_we", o.rec.frd_we, 1);
    v.eq("frd", o.rec.frd, 0);
    v.eq("frd_wdata", o.rec.frd_wdata, 0x40490fdbu);
    v.eq("rd_we", o.rec.rd_we, 0);
    v.eq("fp_late", o.rec.fp_late, 0);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 8);
    v.eq("mem_rdata", o.rec.mem_rdata, 0x40490fdbu);
    v.eq("f0", c.m.freg(0), 0x40490fdbu);
    v.eq("FS Dirty, SD", c.csr(0x300), kSd | kFsDirty);
    c.m.csr_poke(0x300, 2u << 13);
    o = c.exec32(fsw(0, 12, 5));
    v.eq("fsw mem_we", o.rec.mem_we, 1);
    v.eq("fsw mem_wdata", o.rec.mem_wdata, 0x40490fdbu);
    v.eq("memory", c.m.mem_read32(kDtcm + 12), 0x40490fdbu);
    v.eq("fsw leaves FS Clean", c.csr(0x300), 2u << 13);
  }
  {
    Vec v("flw misaligned: load address misaligned, f register unchanged");
    Cpu c;
    fp_cpu(c);
    c.m.set_reg(5, kDtcm + 2);
    c.m.set_freg(9, 0x1234u);
    StepOut o = c.exec32(flw(9, 0, 5));
    exc_vec(v, o, ibref::kExcLoadMisaligned, kDtcm + 2);
    v.eq("frd_we", o.rec.frd_we, 0);
    v.eq("f9", c.m.freg(9), 0x1234u);
  }
  {
    Vec v("c.flw, c.fsw, c.flwsp, c.fswsp");
    Cpu c;
    fp_cpu(c);
    c.m.set_reg(8, kDtcm);  // rs1' = x8
    c.m.set_reg(2, kDtcm + 0x40);  // sp
    c.m.mem_write32(kDtcm + 4, 0x11111111u);
    c.m.mem_write32(kDtcm + 0x48, 0x22222222u);
    // c.flw f9, 4(x8): 011 uimm[5:3]=000 rs1'=000 uimm[2]=1 uimm[6]=0 rd'=001 00
    StepOut o = c.exec16(0x6044);
    v.eq("c.flw frd", o.rec.frd, 9);
    v.eq("c.flw value", c.m.freg(9), 0x11111111u);
    v.eq("c.flw next_pc", o.rec.next_pc, 2);
    // c.fsw f9, 8(x8): 111 uimm[5:3]=001 rs1'=000 uimm[2]=0 uimm[6]=0 rs2'=001 00
    o = c.exec16(0xe404);
    v.eq("c.fsw addr", o.rec.mem_addr, kDtcm + 8);
    v.eq("c.fsw data", c.m.mem_read32(kDtcm + 8), 0x11111111u);
    // c.flwsp f20, 8(sp): 011 uimm[5]=0 rd=10100 uimm[4:2]=010 uimm[7:6]=00 10
    o = c.exec16(0x6a22);
    v.eq("c.flwsp frd", o.rec.frd, 20);
    v.eq("c.flwsp value", c.m.freg(20), 0x22222222u);
    // c.fswsp f20, 12(sp): 111 uimm[5:2]=0011 uimm[7:6]=00 rs2=10100 10
    o = c.exec16(0xe652);
    v.eq("c.fswsp addr", o.rec.mem_addr, kDtcm + 0x4c);
    v.eq("c.fswsp data", c.m.mem_read32(kDtcm + 0x4c), 0x22222222u);
  }
  {
    Vec v("fcsr = frm << 5 | fflags; writes make FS Dirty; reads do not");
    Cpu c;
    fp_cpu(c);
    c.m.set_reg(5, 0xffffffffu);
    StepOut o = c.exec32(csrrs(0x003, 0, 3));  // csrr x3, fcsr
    v.eq("fcsr reset", o.rec.rd_wdata, 0);
    v.eq("read leaves FS Initial", c.csr(0x300), kFsInitial);
    c.exec32(csrrw(0x003, 5, 0));  // fcsr = all ones: frm 7, fflags 1f, bits 31:8 read 0
    v.eq("fcsr", c.csr(0x003), 0xffu);
    v.eq("frm", c.csr(0x002), 7);
    v.eq("fflags", c.csr(0x001), 0x1fu);
    v.eq("FS Dirty", c.csr(0x300), kSd | kFsDirty);
    c.m.set_reg(5, 0x21u);
    c.exec32(csrrw(0x002, 5, 0));  // frm = 1 (bits above 2:0 dropped)
    v.eq("frm 1", c.csr(0x002), 1);
    c.exec32(csrrw(0x001, 5, 0));  // fflags = 1 (bit 5 dropped)
    v.eq("fcsr after", c.csr(0x003), 0x21u);
    c.m.set_reg(5, 0x2000u);  // csrrc mstatus: FS = Off makes the FP state inaccessible
    c.exec32(CSR(3, 0x300, 5, 0));
    c.m.csr_poke(0x300, 0);
    o = c.exec32(csrrs(0x001, 0, 3));
    v.eq("fflags after FS Off", o.rec.cause, ibref::kExcIllegal);
  }
}

void checking() {
  // The DUT's records against the model: a missing fp_late, a wrong FLW value, wrong flags.
  auto setup = [](Cpu& c) {
    fp_cpu(c, kF1, kF3);
    c.put32(0, fop(0x0c, 2, 1, 0, 4));  // fdiv.s f4, f1, f3
  };
  {
    Vec v("check: a correct fdiv record matches and owes 1/3 with NX");
    Cpu a, b;
    setup(a);
    setup(b);
    Retire r = a.m.step().rec;
    r.fp_tag = 5;
    v.eq("check", b.m.check(r, false, 0), 0);
    ibref::FpDone d;
    v.truth("owes", b.m.last_fp_done(&d));
    v.eq("value", d.value, 0x3eaaaaabu);
    v.eq("flags", d.flags, kNX);
  }
  {
    Vec v("check: fdiv retired without fp_late is a mismatch");
    Cpu a, b;
    setup(a);
    setup(b);
    Retire r = a.m.step().rec;
    r.fp_late = 0;
    v.truth("mismatch", b.m.check(r, false, 0) != 0);
  }
  {
    Vec v("check: fp_late op reporting rd_we is a mismatch");
    Cpu a, b;
    setup(a);
    setup(b);
    Retire r = a.m.step().rec;
    r.rd_we = 1;
    r.rd = 4;
    v.truth("mismatch", b.m.check(r, false, 0) != 0);
  }
  {
    Vec v("check: flw with a wrong value, feq with wrong flags are mismatches");
    Cpu a, b;
    for (Cpu* c : {&a, &b}) {
      fp_cpu(*c, kSnan, kF1);
      c->m.mem_write32(kDtcm, 0x3f000000u);
      c->m.set_reg(5, kDtcm);
      c->put32(0, flw(7, 0, 5));
      c->put32(4, fop(0x50, 2, 1, 2, 3));
    }
    Retire r = a.m.step().rec;
    r.frd_wdata ^= 1;
    v.truth("flw mismatch", b.m.check(r, false, 0) != 0);
    v.eq("model follows the DUT's value", b.m.freg(7), 0x3f000001u);
    r = a.m.step().rec;
    v.eq("feq flags NV", r.fflags, kNV);
    r.fflags = 0;
    v.truth("feq mismatch", b.m.check(r, false, 0) != 0);
  }
}

void debug_access() {
  {
    Vec v("abstract FP register and fcsr access: ERR 3 with FS Off; a write makes FS Dirty");
    Cpu c;
    uint32_t val = 0;
    v.eq("write with FS Off", c.m.dbg_write_fpr(3, 0x1234u), ibref::kAbsErrException);
    v.eq("read with FS Off", c.m.dbg_read_fpr(3, &val), ibref::kAbsErrException);
    v.eq("fcsr write with FS Off", c.m.dbg_csr_write(0x003, 0x21u), ibref::kAbsErrException);
    v.eq("f3 unchanged", c.m.freg(3), 0);
    c.m.csr_poke(0x300, kFsInitial);
    v.eq("write", c.m.dbg_write_fpr(3, 0x1234u), ibref::kAbsErrNone);
    v.eq("read", c.m.dbg_read_fpr(3, &val), ibref::kAbsErrNone);
    v.eq("value", val, 0x1234u);
    v.eq("FS Dirty", c.csr(0x300), kSd | kFsDirty);
    v.eq("fcsr write", c.m.dbg_csr_write(0x003, 0x21u), ibref::kAbsErrNone);
    v.eq("frm", c.csr(0x002), 1);
    // the next instruction sees the debugger's value
    StepOut o = c.exec32(fop(0x70, 0, 3, 0, 5));  // fmv.x.w x5, f3
    v.eq("fmv.x.w", o.rec.rd_wdata, 0x1234u);
  }
  {
    Vec v("channel: abstract FP register access is an error");
    Cpu c(1);
    uint32_t val = 0;
    v.eq("write", c.m.dbg_write_fpr(1, 5), ibref::kAbsErrException);
    v.eq("read", c.m.dbg_read_fpr(1, &val), ibref::kAbsErrException);
  }
}

}  // namespace

void test_fexec() {
  begin_group("fexec");
  arithmetic();
  integer_results();
  legality();
  loads_stores_csrs();
  checking();
  debug_access();
}

}  // namespace ibtest
