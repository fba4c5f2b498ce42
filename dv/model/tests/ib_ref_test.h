// ib_ref_test.h: harness of the reference-model unit tests. Expected values in the tests are
// worked out by hand from the RISC-V specifications; instruction encodings are built by the
// encoders below (written here, independent of the model) or given as hex words.
#ifndef IB_REF_TEST_H
#define IB_REF_TEST_H

#include <cstdint>
#include <cstdio>
#include <string>

#include "ib_ref.h"

namespace ibtest {

using ibref::IbRef;
using ibref::Retire;
using ibref::StepIn;
using ibref::StepOut;

struct Suite {
  int passed = 0;
  int failed = 0;
  std::string group;
};
extern Suite g_suite;

inline void begin_group(const char* name) { g_suite.group = name; }

// One vector: passes when every expectation inside it held.
class Vec {
 public:
  explicit Vec(std::string name) : name_(std::move(name)) {}
  ~Vec() {
    if (ok_) {
      ++g_suite.passed;
    } else {
      ++g_suite.failed;
      std::printf("FAIL [%s] %s: %s\n", g_suite.group.c_str(), name_.c_str(), why_.c_str());
    }
  }
  void eq(const char* what, uint64_t got, uint64_t exp) {
    if (got != exp) {
      char b[160];
      std::snprintf(b, sizeof b, "%s got 0x%llx expected 0x%llx; ", what,
                    static_cast<unsigned long long>(got), static_cast<unsigned long long>(exp));
      why_ += b;
      ok_ = false;
    }
  }
  void truth(const char* what, bool cond) {
    if (!cond) {
      why_ += std::string(what) + " is false; ";
      ok_ = false;
    }
  }

 private:
  std::string name_;
  std::string why_;
  bool ok_ = true;
};

// Register numbers.
enum : uint32_t { X0 = 0, RA = 1, SP = 2, X3 = 3, X5 = 5, X6 = 6, X7 = 7, X8 = 8, X9 = 9,
                  X10 = 10, X11 = 11, X12 = 12, X15 = 15 };

// Test-side encoders of the base formats (RISC-V Unprivileged specification, base formats).
inline uint32_t R(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t rd,
                  uint32_t op) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}
inline uint32_t I(int32_t imm, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return ((static_cast<uint32_t>(imm) & 0xfffu) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) |
         op;
}
inline uint32_t S(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (((u >> 5) & 0x7fu) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         ((u & 0x1fu) << 7) | 0x23u;
}
inline uint32_t B(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (((u >> 12) & 1u) << 31) | (((u >> 5) & 0x3fu) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (((u >> 1) & 0xfu) << 8) | (((u >> 11) & 1u) << 7) | 0x63u;
}
inline uint32_t U(uint32_t imm20, uint32_t rd, uint32_t op) {
  return (imm20 << 12) | (rd << 7) | op;
}
inline uint32_t J(int32_t imm, uint32_t rd) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (((u >> 20) & 1u) << 31) | (((u >> 1) & 0x3ffu) << 21) | (((u >> 11) & 1u) << 20) |
         (((u >> 12) & 0xffu) << 12) | (rd << 7) | 0x6fu;
}
inline uint32_t CSR(uint32_t f3, uint32_t csr, uint32_t rs1, uint32_t rd) {
  return (csr << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | 0x73u;
}
// AMO: funct5, aq = rl = 0, width W.
inline uint32_t AMO(uint32_t f5, uint32_t rs2, uint32_t rs1, uint32_t rd) {
  return (f5 << 27) | (rs2 << 20) | (rs1 << 15) | (2u << 12) | (rd << 7) | 0x2fu;
}

constexpr uint32_t OP = 0x33, OPIMM = 0x13, LOAD = 0x03, LUI = 0x37, AUIPC = 0x17, JALR = 0x67,
                   SYSTEM = 0x73, MISCMEM = 0x0f;
constexpr uint32_t kEcall = 0x00000073u, kEbreak = 0x00100073u, kMret = 0x30200073u,
                   kMnret = 0x70200073u, kWfi = 0x10500073u, kNop = 0x00000013u;

constexpr uint32_t kDtcm = 0x10000000u;
constexpr uint32_t kLocal = 0x20000000u;
constexpr uint32_t kPeriph = 0x40000000u;
constexpr uint32_t kAxiMem = 0x80000000u;

// A model with the ftl configuration, reset to pc 0 (ITCM).
struct Cpu {
  IbRef m;
  explicit Cpu(int cfg = 0) : m(cfg) { m.reset(0, 0); }
  void put32(uint32_t addr, uint32_t insn) { m.mem_write32(addr, insn); }
  void put16(uint32_t addr, uint16_t c) {
    m.mem_write8(addr, static_cast<uint8_t>(c));
    m.mem_write8(addr + 1, static_cast<uint8_t>(c >> 8));
  }
  // Places a 32-bit instruction at the current pc and executes it.
  StepOut exec32(uint32_t insn, const StepIn& in = StepIn()) {
    put32(m.pc(), insn);
    return m.step(in);
  }
  StepOut exec16(uint16_t c, const StepIn& in = StepIn()) {
    put16(m.pc(), c);
    return m.step(in);
  }
  uint32_t csr(uint32_t addr) {
    uint32_t v = 0xdeadbeefu;
    m.csr_peek(addr, &v);
    return v;
  }
  // PMP entry 0 as TOR over [0, 0xfffffffc) with R, W, X: U-mode may fetch and access memory
  // (without a matching entry U-mode is denied everything).
  void open_pmp() {
    m.csr_poke(0x3b0, 0x3fffffffu);
    m.csr_poke(0x3a0, 0x0fu);
  }
};

// Runs `insn` with x1 = a, x2 = b and returns x3 (the instruction writes x3 from x1, x2).
inline uint32_t run_rr(uint32_t insn, uint32_t a, uint32_t b, StepOut* out = nullptr) {
  Cpu c;
  c.m.set_reg(1, a);
  c.m.set_reg(2, b);
  StepOut o = c.exec32(insn);
  if (out != nullptr) *out = o;
  return c.m.reg(3);
}

// One register-register or register-immediate vector: x3 = f(x1 = a, x2 = b).
inline void alu_vec(const char* name, uint32_t insn, uint32_t a, uint32_t b, uint32_t exp) {
  Vec v(name);
  StepOut o;
  const uint32_t got = run_rr(insn, a, b, &o);
  v.eq("kind", o.rec.kind, ibref::kRetInsn);
  v.eq("x3", got, exp);
  v.eq("rd_we", o.rec.rd_we, 1);
  v.eq("rd", o.rec.rd, 3);
  v.eq("rd_wdata", o.rec.rd_wdata, exp);
  v.eq("next_pc", o.rec.next_pc, 4);
}

// One vector expecting a synchronous exception.
inline void exc_vec(Vec& v, const StepOut& o, uint32_t cause, uint32_t tval) {
  v.eq("kind", o.rec.kind, ibref::kRetExc);
  v.eq("cause", o.rec.cause, cause);
  v.eq("tval", o.rec.tval, tval);
  v.eq("rd_we", o.rec.rd_we, 0);
}

void test_rv32i();
void test_m();
void test_bitmanip();
void test_rvc();
void test_csr();
void test_traps();
void test_mem();
void test_check();
void test_dcache();
void test_pmp();
void test_smepmp();
void test_excl();
void test_debug();
void test_trace();
void test_fp();
void test_fexec();

}  // namespace ibtest

#endif  // IB_REF_TEST_H
