// test_rv32i.cpp: RV32I base integer instructions (RISC-V Unprivileged specification, RV32I
// chapter). Registers: rd = x3, rs1 = x1, rs2 = x2.
#include "ib_ref_test.h"

namespace ibtest {

namespace {

void control_flow() {
  {
    Vec v("jal forward links pc+4");
    Cpu c;
    StepOut o = c.exec32(J(0x800, RA));
    v.eq("x1", c.m.reg(1), 4);
    v.eq("next_pc", o.rec.next_pc, 0x800);
    v.eq("pc", c.m.pc(), 0x800);
  }
  {
    Vec v("jal backward");
    Cpu c;
    c.m.reset(0x100, 0);
    StepOut o = c.exec32(J(-4, RA));
    v.eq("x1", c.m.reg(1), 0x104);
    v.eq("next_pc", o.rec.next_pc, 0xfc);
  }
  {
    Vec v("jalr clears bit 0 of the target");
    Cpu c;
    c.m.set_reg(1, 0x200);
    StepOut o = c.exec32(I(3, RA, 0, X3, JALR));
    v.eq("next_pc", o.rec.next_pc, 0x202);
    v.eq("x3", c.m.reg(3), 4);
  }
  {
    Vec v("jalr rd == rs1 uses the old rs1");
    Cpu c;
    c.m.set_reg(1, 0x40);
    StepOut o = c.exec32(I(0, RA, 0, RA, JALR));
    v.eq("next_pc", o.rec.next_pc, 0x40);
    v.eq("x1", c.m.reg(1), 4);
  }
  {
    Vec v("jalr funct3 != 0 is illegal");
    Cpu c;
    const uint32_t insn = I(0, RA, 1, X3, JALR);
    StepOut o = c.exec32(insn);
    exc_vec(v, o, ibref::kExcIllegal, insn);
  }
  struct Br {
    const char* name;
    uint32_t f3;
    uint32_t a, b;
    bool taken;
  };
  const Br brs[] = {
      {"beq equal taken", 0, 5, 5, true},
      {"bne equal not taken", 1, 5, 5, false},
      {"blt -1 < 1 taken", 4, 0xffffffffu, 1, true},
      {"bge -1 >= 1 not taken", 5, 0xffffffffu, 1, false},
      {"bltu 1 < 0xffffffff taken", 6, 1, 0xffffffffu, true},
      {"bgeu 0xffffffff >= 1 taken", 7, 0xffffffffu, 1, true},
  };
  for (const Br& br : brs) {
    Vec v(br.name);
    Cpu c;
    c.m.set_reg(1, br.a);
    c.m.set_reg(2, br.b);
    StepOut o = c.exec32(B(16, SP, RA, br.f3));
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("next_pc", o.rec.next_pc, br.taken ? 16 : 4);
    v.eq("rd_we", o.rec.rd_we, 0);
  }
  {
    Vec v("beq negative offset");
    Cpu c;
    c.m.reset(0x100, 0);
    StepOut o = c.exec32(B(-8, X0, X0, 0));
    v.eq("next_pc", o.rec.next_pc, 0xf8);
  }
  {
    Vec v("branch funct3 = 2 is illegal");
    Cpu c;
    const uint32_t insn = B(8, X0, X0, 2);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
}

void upper_and_misc() {
  alu_vec("lui 0x12345", U(0x12345, X3, LUI), 0, 0, 0x12345000u);
  {
    Vec v("auipc 0xfffff at pc 0x100");
    Cpu c;
    c.m.reset(0x100, 0);
    c.exec32(U(0xfffff, X3, AUIPC));
    v.eq("x3", c.m.reg(3), 0xfffff100u);
  }
  {
    Vec v("addi x0 writes nothing");
    Cpu c;
    StepOut o = c.exec32(I(5, X0, 0, X0, OPIMM));
    v.eq("rd_we", o.rec.rd_we, 0);
    v.eq("x0", c.m.reg(0), 0);
  }
  {
    Vec v("fence, fence.tso and fence.i retire as no-ops");
    Cpu c;
    StepOut o1 = c.exec32(0x0ff0000fu);
    StepOut o2 = c.exec32(0x8330000fu);
    StepOut o3 = c.exec32(0x0000100fu);
    v.eq("kind1", o1.rec.kind, ibref::kRetInsn);
    v.eq("kind2", o2.rec.kind, ibref::kRetInsn);
    v.eq("kind3", o3.rec.kind, ibref::kRetInsn);
    v.eq("mem_valid", o1.rec.mem_valid | o2.rec.mem_valid | o3.rec.mem_valid, 0);
    v.eq("pc", c.m.pc(), 12);
  }
  {
    Vec v("all-ones word is illegal");
    Cpu c;
    exc_vec(v, c.exec32(0xffffffffu), ibref::kExcIllegal, 0xffffffffu);
  }
  {
    Vec v("custom-0 opcode is illegal");
    Cpu c;
    exc_vec(v, c.exec32(0x0000000bu), ibref::kExcIllegal, 0x0000000bu);
  }
  {
    Vec v("slli with shamt[5] set is illegal on RV32");
    Cpu c;
    const uint32_t insn = I(0x020, RA, 1, X3, OPIMM);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
  {
    Vec v("sret is illegal (no S-mode)");
    Cpu c;
    exc_vec(v, c.exec32(0x10200073u), ibref::kExcIllegal, 0x10200073u);
  }
}

}  // namespace

void test_rv32i() {
  begin_group("rv32i");
  alu_vec("add 5+7", R(0, 2, 1, 0, 3, OP), 5, 7, 12);
  alu_vec("add wraps", R(0, 2, 1, 0, 3, OP), 0xffffffffu, 1, 0);
  alu_vec("sub 0-1", R(0x20, 2, 1, 0, 3, OP), 0, 1, 0xffffffffu);
  alu_vec("sll uses rs2[4:0]", R(0, 2, 1, 1, 3, OP), 1, 33, 2);
  alu_vec("slt -1 < 1", R(0, 2, 1, 2, 3, OP), 0xffffffffu, 1, 1);
  alu_vec("sltu 0xffffffff < 1", R(0, 2, 1, 3, 3, OP), 0xffffffffu, 1, 0);
  alu_vec("xor", R(0, 2, 1, 4, 3, OP), 0xf0f0f0f0u, 0xff00ff00u, 0x0ff00ff0u);
  alu_vec("srl", R(0, 2, 1, 5, 3, OP), 0x80000000u, 4, 0x08000000u);
  alu_vec("sra", R(0x20, 2, 1, 5, 3, OP), 0x80000000u, 4, 0xf8000000u);
  alu_vec("or", R(0, 2, 1, 6, 3, OP), 0x0f00u, 0x00f0u, 0x0ff0u);
  alu_vec("and", R(0, 2, 1, 7, 3, OP), 0xff00ff00u, 0x0ff00ff0u, 0x0f000f00u);
  alu_vec("addi -1", I(-1, 1, 0, 3, OPIMM), 0, 0, 0xffffffffu);
  alu_vec("addi -2048", I(-2048, 1, 0, 3, OPIMM), 0, 0, 0xfffff800u);
  alu_vec("slti -5 < -4", I(-4, 1, 2, 3, OPIMM), 0xfffffffbu, 0, 1);
  alu_vec("sltiu 5 < 0xffffffff", I(-1, 1, 3, 3, OPIMM), 5, 0, 1);
  alu_vec("xori -1 is not", I(-1, 1, 4, 3, OPIMM), 0x12345678u, 0, 0xedcba987u);
  alu_vec("ori 0x7ff", I(0x7ff, 1, 6, 3, OPIMM), 0x80000000u, 0, 0x800007ffu);
  alu_vec("andi 0xf0", I(0xf0, 1, 7, 3, OPIMM), 0x12345678u, 0, 0x70u);
  alu_vec("slli 31", I(31, 1, 1, 3, OPIMM), 1, 0, 0x80000000u);
  alu_vec("srli 31", I(31, 1, 5, 3, OPIMM), 0x80000000u, 0, 1);
  alu_vec("srai 31", I(0x400 | 31, 1, 5, 3, OPIMM), 0x80000000u, 0, 0xffffffffu);
  control_flow();
  upper_and_misc();
}

}  // namespace ibtest
