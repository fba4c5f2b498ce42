// test_rvc.cpp: every RV32C instruction, the reserved encodings and HINTs (RISC-V Unprivileged
// specification, "C" chapter, RVC instruction listings). The 16-bit words are hand-encoded from
// the instruction formats; the comment gives the assembly.
#include <utility>
#include <vector>

#include "ib_ref_test.h"

namespace ibtest {

namespace {

using Regs = std::vector<std::pair<unsigned, uint32_t>>;

// Executes one compressed instruction at `pc` with the given registers.
StepOut rvc(Cpu& c, uint16_t insn, const Regs& regs, uint32_t pc = 0) {
  c.m.reset(pc, 0);
  for (const auto& r : regs) c.m.set_reg(r.first, r.second);
  return c.exec16(insn);
}

// A compressed ALU-type instruction: checks rd, its value and pc + 2.
void rvc_alu(const char* name, uint16_t insn, const Regs& regs, unsigned rd, uint32_t exp) {
  Vec v(name);
  Cpu c;
  StepOut o = rvc(c, insn, regs);
  v.eq("kind", o.rec.kind, ibref::kRetInsn);
  v.eq("insn", o.rec.insn, insn);
  v.eq("rd", o.rec.rd, rd);
  v.eq("rd_wdata", o.rec.rd_wdata, exp);
  v.eq("reg", c.m.reg(rd), exp);
  v.eq("next_pc", o.rec.next_pc, 2);
}

void rvc_illegal(const char* name, uint16_t insn) {
  Vec v(name);
  Cpu c;
  StepOut o = rvc(c, insn, {});
  exc_vec(v, o, ibref::kExcIllegal, insn);
  v.eq("insn", o.rec.insn, insn);
  v.eq("next_pc", o.rec.next_pc, 0x100);
}

void rvc_hint(const char* name, uint16_t insn) {
  Vec v(name);
  Cpu c;
  StepOut o = rvc(c, insn, {{5, 7}});
  v.eq("kind", o.rec.kind, ibref::kRetInsn);
  v.eq("rd_we", o.rec.rd_we, 0);
  v.eq("next_pc", o.rec.next_pc, 2);
}

void loads_stores() {
  {
    Vec v("c.lw x9, 4(x8)");
    Cpu c;
    c.m.mem_write32(kDtcm + 4, 0xcafef00du);
    StepOut o = rvc(c, 0x4044, {{8, kDtcm}});
    v.eq("x9", c.m.reg(9), 0xcafef00du);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 4);
    v.eq("mem_be", o.rec.mem_be, 0xf);
    v.eq("next_pc", o.rec.next_pc, 2);
  }
  {
    Vec v("c.lw x9, 64(x8)");
    Cpu c;
    c.m.mem_write32(kDtcm + 64, 0x01234567u);
    rvc(c, 0x4024, {{8, kDtcm}});
    v.eq("x9", c.m.reg(9), 0x01234567u);
  }
  {
    Vec v("c.sw x9, 8(x8)");
    Cpu c;
    StepOut o = rvc(c, 0xc404, {{8, kDtcm}, {9, 0x11223344u}});
    v.eq("mem", c.m.mem_read32(kDtcm + 8), 0x11223344u);
    v.eq("mem_we", o.rec.mem_we, 1);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 8);
    v.eq("mem_wdata", o.rec.mem_wdata, 0x11223344u);
  }
  {
    Vec v("c.lwsp x5, 12(sp)");
    Cpu c;
    c.m.mem_write32(kDtcm + 12, 0x55aa55aau);
    StepOut o = rvc(c, 0x42b2, {{2, kDtcm}});
    v.eq("x5", c.m.reg(5), 0x55aa55aau);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 12);
  }
  {
    Vec v("c.swsp x5, 8(sp)");
    Cpu c;
    rvc(c, 0xc416, {{2, kDtcm}, {5, 0xa5a5a5a5u}});
    v.eq("mem", c.m.mem_read32(kDtcm + 8), 0xa5a5a5a5u);
  }
}

void jumps() {
  {
    Vec v("c.jal 16 links pc+2");
    Cpu c;
    StepOut o = rvc(c, 0x2801, {});
    v.eq("x1", c.m.reg(1), 2);
    v.eq("rd", o.rec.rd, 1);
    v.eq("next_pc", o.rec.next_pc, 0x10);
  }
  {
    Vec v("c.j -2");
    Cpu c;
    StepOut o = rvc(c, 0xbffd, {}, 0x100);
    v.eq("next_pc", o.rec.next_pc, 0xfe);
    v.eq("rd_we", o.rec.rd_we, 0);
  }
  {
    Vec v("c.jr x5");
    Cpu c;
    StepOut o = rvc(c, 0x8282, {{5, 0x200}});
    v.eq("next_pc", o.rec.next_pc, 0x200);
    v.eq("rd_we", o.rec.rd_we, 0);
  }
  {
    Vec v("c.jalr x5 links pc+2");
    Cpu c;
    StepOut o = rvc(c, 0x9282, {{5, 0x301}});
    v.eq("next_pc", o.rec.next_pc, 0x300);
    v.eq("x1", c.m.reg(1), 2);
  }
  {
    Vec v("c.beqz x8, 8 taken");
    Cpu c;
    StepOut o = rvc(c, 0xc401, {{8, 0}});
    v.eq("next_pc", o.rec.next_pc, 8);
  }
  {
    Vec v("c.beqz x8, 8 not taken");
    Cpu c;
    StepOut o = rvc(c, 0xc401, {{8, 1}});
    v.eq("next_pc", o.rec.next_pc, 2);
  }
  {
    Vec v("c.bnez x8, -4 taken");
    Cpu c;
    StepOut o = rvc(c, 0xfc75, {{8, 1}}, 0x100);
    v.eq("next_pc", o.rec.next_pc, 0xfc);
  }
  {
    Vec v("c.ebreak: breakpoint, mtval = pc");
    Cpu c;
    StepOut o = rvc(c, 0x9002, {}, 0x40);
    exc_vec(v, o, ibref::kExcBreakpoint, 0x40);
    v.eq("insn", o.rec.insn, 0x9002);
    v.eq("mepc", c.csr(0x341), 0x40);
  }
}

// Immediate fields at their extremes: every immediate bit of every format is set at least once.
void immediates() {
  rvc_alu("c.addi16sp sp, 32", 0x6105, {{2, 0x1000}}, 2, 0x1020);
  rvc_alu("c.addi16sp sp, 496", 0x617d, {{2, 0x1000}}, 2, 0x11f0);
  rvc_alu("c.addi16sp sp, -512", 0x7101, {{2, 0x1000}}, 2, 0x0e00);
  rvc_alu("c.addi4spn x15, sp, 1020", 0x1ffc, {{2, 0x1000}}, 15, 0x13fc);
  rvc_alu("c.andi x15, 31", 0x8bfd, {{15, 0xffffffffu}}, 15, 0x1f);
  rvc_alu("c.addi x5, 31", 0x02fd, {{5, 1}}, 5, 32);
  rvc_alu("c.li x5, 31", 0x42fd, {}, 5, 31);
  rvc_alu("c.lui x5, 0x1f", 0x62fd, {}, 5, 0x1f000);
  rvc_alu("c.lui x5, 0xfffe0", 0x7281, {}, 5, 0xfffe0000u);
  rvc_alu("c.srai x15, 31", 0x87fd, {{15, 0x80000000u}}, 15, 0xffffffffu);
  rvc_alu("c.slli x5, 31", 0x02fe, {{5, 1}}, 5, 0x80000000u);
  {
    Vec v("c.lwsp x5, 252(sp) and c.swsp x5, 252(sp)");
    Cpu c;
    c.m.mem_write32(kDtcm + 252, 0x0badf00du);
    rvc(c, 0x52fe, {{2, kDtcm}});
    v.eq("x5", c.m.reg(5), 0x0badf00du);
    rvc(c, 0xdf96, {{2, kDtcm + 4}, {5, 0x600df00du}});
    v.eq("mem", c.m.mem_read32(kDtcm + 256), 0x600df00du);
  }
  {
    Vec v("c.lw x15, 124(x15) and c.sw x15, 124(x15)");
    Cpu c;
    c.m.mem_write32(kDtcm + 124, 0x13579bdfu);
    rvc(c, 0x5ffc, {{15, kDtcm}});
    v.eq("x15", c.m.reg(15), 0x13579bdfu);
    rvc(c, 0xdffc, {{15, kDtcm}});
    v.eq("mem", c.m.mem_read32(kDtcm + 124), kDtcm);
  }
  struct Jump {
    const char* name;
    uint16_t insn;
    uint32_t pc;
    uint32_t target;
  };
  const Jump jumps[] = {
      {"c.j +2046", 0xaffd, 0x800, 0xffe},
      {"c.j -2048", 0xb001, 0x802, 0x002},
      {"c.jal +0x2aa", 0x246d, 0x804, 0xaae},
      {"c.beqz x15, +254", 0xcffd, 0x806, 0x904},
      {"c.bnez x15, -256", 0xf381, 0x808, 0x708},
      {"c.beqz x9, +0xaa", 0xc4cd, 0x80a, 0x8b4},
  };
  for (const Jump& j : jumps) {
    Vec v(j.name);
    Cpu c;
    const bool bnez = (j.insn >> 13) == 7;
    StepOut o = rvc(c, j.insn, {{15, bnez ? 1u : 0u}, {9, 0}}, j.pc);
    v.eq("next_pc", o.rec.next_pc, j.target);
    if (j.insn == 0x246d) v.eq("ra", c.m.reg(1), j.pc + 2);
  }
}

}  // namespace

void test_rvc() {
  begin_group("rvc");
  immediates();
  begin_group("rvc");
  rvc_alu("c.addi4spn x8, sp, 16", 0x0800, {{2, 0x1000}}, 8, 0x1010);
  {
    Vec v("c.nop");
    Cpu c;
    StepOut o = rvc(c, 0x0001, {});
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("rd_we", o.rec.rd_we, 0);
    v.eq("next_pc", o.rec.next_pc, 2);
  }
  rvc_alu("c.addi x3, -1", 0x11fd, {{3, 5}}, 3, 4);
  rvc_alu("c.li x5, -32", 0x5281, {}, 5, 0xffffffe0u);
  rvc_alu("c.addi16sp sp, -64", 0x7139, {{2, 0x1000}}, 2, 0xfc0);
  rvc_alu("c.addi16sp sp, 16", 0x6141, {{2, 0x1000}}, 2, 0x1010);
  rvc_alu("c.lui x5, 0xfffff", 0x72fd, {}, 5, 0xfffff000u);
  rvc_alu("c.lui x5, 1", 0x6285, {}, 5, 0x1000);
  rvc_alu("c.srli x8, 4", 0x8011, {{8, 0x80000000u}}, 8, 0x08000000u);
  rvc_alu("c.srai x8, 4", 0x8411, {{8, 0x80000000u}}, 8, 0xf8000000u);
  rvc_alu("c.andi x8, -16", 0x9841, {{8, 0x12345678u}}, 8, 0x12345670u);
  rvc_alu("c.sub x8, x9", 0x8c05, {{8, 10}, {9, 3}}, 8, 7);
  rvc_alu("c.xor x8, x9", 0x8c25, {{8, 0xf0}, {9, 0xff}}, 8, 0x0f);
  rvc_alu("c.or x8, x9", 0x8c45, {{8, 0xf0}, {9, 0x0f}}, 8, 0xff);
  rvc_alu("c.and x8, x9", 0x8c65, {{8, 0xf0}, {9, 0x3c}}, 8, 0x30);
  rvc_alu("c.slli x5, 3", 0x028e, {{5, 1}}, 5, 8);
  rvc_alu("c.mv x5, x6", 0x829a, {{6, 0x1234}}, 5, 0x1234);
  rvc_alu("c.add x5, x6", 0x929a, {{5, 1}, {6, 2}}, 5, 3);
  rvc_alu("c.srli x8, 0 (HINT) keeps the value", 0x8001, {{8, 0x87654321u}}, 8, 0x87654321u);
  loads_stores();
  jumps();
  rvc_hint("c.li x0, 5 (HINT)", 0x4015);
  rvc_hint("c.mv x0, x5 (HINT)", 0x8016);
  rvc_illegal("all-zero halfword", 0x0000);
  rvc_illegal("c.addi4spn with zero immediate", 0x0004);
  rvc_illegal("c.addi16sp with zero immediate", 0x6101);
  rvc_illegal("c.lui with zero immediate", 0x6281);
  rvc_illegal("c.lwsp rd = x0", 0x4012);
  rvc_illegal("c.jr rs1 = x0", 0x8002);
  rvc_illegal("c.srli shamt[5] = 1", 0x9005);
  rvc_illegal("c.slli shamt[5] = 1", 0x1286);
  rvc_illegal("quadrant 0 funct3 100", 0x8000);
  rvc_illegal("c.fld", 0x2000);
  rvc_illegal("c.flw (mstatus.FS Off)", 0x6000);
  rvc_illegal("c.fsd", 0xa000);
  rvc_illegal("c.fsw (mstatus.FS Off)", 0xe000);
  rvc_illegal("c.subw (RV64 only)", 0x9c05);
  rvc_illegal("c.fldsp", 0x2002);
  rvc_illegal("c.flwsp (mstatus.FS Off)", 0x6002);
  rvc_illegal("c.fsdsp", 0xa002);
  rvc_illegal("c.fswsp (mstatus.FS Off)", 0xe002);
}

}  // namespace ibtest
