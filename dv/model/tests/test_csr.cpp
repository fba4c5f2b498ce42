// test_csr.cpp: Zicsr instructions and the CSRs of architecture section 7 (RISC-V Privileged
// specification: CSR address conventions, machine-level CSRs, counters, PMP, Smrnmi).
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kRw = 1, kRs = 2, kRc = 3, kRwi = 5, kRsi = 6, kRci = 7;

// csrrs x3, csr, x0
StepOut csrr(Cpu& c, uint32_t csr, const StepIn& in = StepIn()) {
  return c.exec32(CSR(kRs, csr, X0, X3), in);
}
// csrrw x0, csr, x1 with x1 = val
StepOut csrw(Cpu& c, uint32_t csr, uint32_t val) {
  c.m.set_reg(1, val);
  return c.exec32(CSR(kRw, csr, RA, X0));
}
// Writes val and reads the CSR back; returns the value read (0xdeadbeef on a trap).
uint32_t write_read(Cpu& c, uint32_t csr, uint32_t val) {
  if (csrw(c, csr, val).rec.kind != ibref::kRetInsn) return 0xdeadbeefu;
  StepOut o = csrr(c, csr);
  return o.rec.kind == ibref::kRetInsn ? c.m.reg(3) : 0xdeadbeefu;
}

void wr_vec(const char* name, uint32_t csr, uint32_t val, uint32_t exp, int cfg = 0) {
  Vec v(name);
  Cpu c(cfg);
  v.eq("read back", write_read(c, csr, val), exp);
}

void illegal_vec(const char* name, uint32_t insn, uint32_t priv = ibref::kPrivM) {
  Vec v(name);
  Cpu c;
  if (priv == ibref::kPrivU) {
    // mret from M with MPP = U (reset value) enters U-mode at mepc = 0x40
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
  }
  v.eq("priv", c.m.priv(), priv);
  exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
}

// Enters U-mode at pc 0x40 with mcounteren = en.
void to_user(Cpu& c, uint32_t en) {
  c.open_pmp();
  csrw(c, 0x306, en);
  csrw(c, 0x341, 0x40);
  c.exec32(kMret);
}

void machine_info() {
  {
    Vec v("misa reads MXL=1, A C I M U (channel) and F (ftl)");
    Cpu c;
    csrr(c, 0x301);
    v.eq("misa ftl", c.m.reg(3), 0x40101125u);
    Cpu ch(1);
    csrr(ch, 0x301);
    v.eq("misa channel", ch.m.reg(3), 0x40101105u);
  }
  wr_vec("misa writes are ignored", 0x301, 0, 0x40101125u);
  wr_vec("misa writes are ignored (channel)", 0x301, 0, 0x40101105u, 1);
  {
    Vec v("mvendorid, marchid, mimpid, mhartid, mconfigptr");
    Cpu c;
    c.m.reset(0, 3);
    csrr(c, 0xf11);
    v.eq("mvendorid", c.m.reg(3), 0);
    csrr(c, 0xf12);
    v.eq("marchid", c.m.reg(3), 0);
    csrr(c, 0xf13);
    v.eq("mimpid", c.m.reg(3), 1);
    csrr(c, 0xf14);
    v.eq("mhartid", c.m.reg(3), 3);
    csrr(c, 0xf15);
    v.eq("mconfigptr", c.m.reg(3), 0);
  }
  illegal_vec("csrrw to read-only mvendorid", CSR(kRw, 0xf11, RA, X3));
  illegal_vec("csrrw x0 to read-only mhartid", CSR(kRw, 0xf14, RA, X0));
  illegal_vec("csrrsi with uimm != 0 to read-only mimpid", CSR(kRsi, 0xf13, 1, X3));
  {
    Vec v("csrrsi with uimm 0 on read-only mimpid only reads");
    Cpu c;
    StepOut o = c.exec32(CSR(kRsi, 0xf13, 0, X3));
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("x3", c.m.reg(3), 1);
  }
}

void trap_csrs() {
  wr_vec("mstatus implements MIE MPIE MPP MPRV TW (channel)", 0x300, 0xffffffffu, 0x00221888u,
         1);
  wr_vec("mstatus implements MIE MPIE MPP MPRV TW FS, SD (ftl)", 0x300, 0xffffffffu,
         0x80227888u);
  wr_vec("mstatus.MPP = 1 is legalized to U", 0x300, 0x00000800u, 0);
  wr_vec("mstatus.MPP = 2 is legalized to U", 0x300, 0x00001000u, 0);
  wr_vec("mstatush reads zero", 0x310, 0xffffffffu, 0);
  wr_vec("mtvec clears bit 1", 0x305, 0x00000203u, 0x00000201u);
  wr_vec("mtvec vectored", 0x305, 0x00001001u, 0x00001001u);
  wr_vec("mepc clears bit 0", 0x341, 0x00000123u, 0x00000122u);
  wr_vec("mie has MSIE MTIE MEIE", 0x304, 0xffffffffu, 0x888u);
  wr_vec("mscratch holds 32 bits", 0x340, 0xa5a55a5au, 0xa5a55a5au);
  wr_vec("mcause holds 32 bits", 0x342, 0x8000001fu, 0x8000001fu);
  wr_vec("mtval holds 32 bits", 0x343, 0x12345678u, 0x12345678u);
  wr_vec("menvcfg keeps CBIE and CBCFE only", 0x30a, 0xffffffffu, 0x70u);
  wr_vec("menvcfgh reads zero", 0x31a, 0xffffffffu, 0);
  wr_vec("mcachectl keeps its enables", 0x7c0, 0xffffffffu, 0x3u);
  wr_vec("micinval reads zero", 0x7c1, 0x1000u, 0);
  {
    Vec v("mip reflects the inputs, writes ignored");
    Cpu c;
    c.m.set_irq(0x80, 0, 0);
    v.eq("mip", write_read(c, 0x344, 0xffffffffu), 0x80);
  }
  {
    Vec v("mtvec resets to MtvecReset");
    Cpu c;
    csrr(c, 0x305);
    v.eq("mtvec", c.m.reg(3), 0x100);
  }
  {
    Vec v("csrrw swaps");
    Cpu c;
    csrw(c, 0x340, 5);
    c.m.set_reg(1, 7);
    c.exec32(CSR(kRw, 0x340, RA, X3));
    v.eq("old", c.m.reg(3), 5);
    v.eq("new", c.csr(0x340), 7);
  }
  {
    Vec v("csrrs and csrrc");
    Cpu c;
    csrw(c, 0x340, 0xf0);
    c.m.set_reg(1, 0x0f);
    c.exec32(CSR(kRs, 0x340, RA, X3));
    v.eq("rs old", c.m.reg(3), 0xf0);
    v.eq("rs new", c.csr(0x340), 0xff);
    c.m.set_reg(1, 0xf0);
    c.exec32(CSR(kRc, 0x340, RA, X3));
    v.eq("rc old", c.m.reg(3), 0xff);
    v.eq("rc new", c.csr(0x340), 0x0f);
  }
  {
    Vec v("csrrwi, csrrsi, csrrci");
    Cpu c;
    c.exec32(CSR(kRwi, 0x340, 0x1f, X0));
    v.eq("rwi", c.csr(0x340), 0x1f);
    c.exec32(CSR(kRci, 0x340, 0x03, X3));
    v.eq("rci old", c.m.reg(3), 0x1f);
    v.eq("rci", c.csr(0x340), 0x1c);
    c.exec32(CSR(kRsi, 0x340, 0x01, X3));
    v.eq("rsi", c.csr(0x340), 0x1d);
  }
}

void existence_and_privilege() {
  illegal_vec("tselect is not implemented", CSR(kRs, 0x7a0, X0, X3));
  illegal_vec("satp is not implemented", CSR(kRs, 0x180, X0, X3));
  illegal_vec("stvec is not implemented", CSR(kRs, 0x105, X0, X3));
  illegal_vec("0xb01 (no mtime CSR)", CSR(kRs, 0xb01, X0, X3));
  illegal_vec("mhpmevent3h (no Sscofpmf)", CSR(kRs, 0x723, X0, X3));
  illegal_vec("dcsr (debug mode only)", CSR(kRs, 0x7b0, X0, X3));
  illegal_vec("mstatus from U-mode", CSR(kRs, 0x300, X0, X3), ibref::kPrivU);
  illegal_vec("mcachectl from U-mode", CSR(kRs, 0x7c0, X0, X3), ibref::kPrivU);
  illegal_vec("cycle from U-mode with mcounteren.CY = 0", CSR(kRs, 0xc00, X0, X3),
              ibref::kPrivU);
  illegal_vec("time from U-mode with mcounteren.TM = 0", CSR(kRs, 0xc01, X0, X3),
              ibref::kPrivU);
  illegal_vec("cycle is read-only", CSR(kRw, 0xc00, RA, X3));
  {
    Vec v("instret from U-mode with mcounteren.IR = 1");
    Cpu c;
    to_user(c, 4);  // 3 instructions retired
    StepOut o = csrr(c, 0xc02);
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("priv", o.rec.priv, ibref::kPrivU);
    v.eq("instret", c.m.reg(3), 3);
  }
  {
    Vec v("hpmcounter3 from U-mode with mcounteren bit 3");
    Cpu c;
    to_user(c, 8);
    v.eq("kind", csrr(c, 0xc03).rec.kind, ibref::kRetInsn);
    v.eq("kind hpm4", csrr(c, 0xc04).rec.kind, ibref::kRetExc);
  }
  wr_vec("mcounteren implements CY TM IR HPM3..10", 0x306, 0xffffffffu, 0x7ffu);
  wr_vec("mcountinhibit implements CY IR HPM3..10", 0x320, 0xffffffffu, 0x7fdu);
  wr_vec("mhpmevent3 takes 14", 0x323, 14, 14);
  wr_vec("mhpmevent3 takes 15 (I-cache fill wait)", 0x323, 15, 15);
  wr_vec("mhpmevent3 stores bits 4:0", 0x323, 0xffffffffu, 0x1f);
  wr_vec("mhpmevent10 takes 3", 0x32a, 3, 3);
  wr_vec("mhpmevent11 is read-only zero", 0x32b, 5, 0);
  wr_vec("mhpmcounter11 is read-only zero", 0xb0b, 5, 0);
}

void counters() {
  {
    Vec v("minstret counts retired instructions");
    Cpu c;
    c.exec32(kNop);
    c.exec32(kNop);
    c.exec32(kNop);
    csrr(c, 0xb02);
    v.eq("minstret", c.m.reg(3), 3);
    csrr(c, 0xc02);
    v.eq("instret", c.m.reg(3), 4);
  }
  {
    Vec v("an illegal instruction does not retire");
    Cpu c;
    c.exec32(0xffffffffu);  // traps to mtvec = 0x100
    v.eq("pc", c.m.pc(), 0x100);
    csrr(c, 0xb02);
    v.eq("minstret", c.m.reg(3), 0);
    v.eq("retired", c.m.retired(), 1);
  }
  {
    Vec v("ecall is not counted");
    Cpu c;
    csrw(c, 0x305, 0x8);  // 1 retired; mtvec = 8
    c.exec32(kEcall);     // at pc 4, traps to 8
    csrr(c, 0xb02);
    v.eq("minstret", c.m.reg(3), 1);
  }
  {
    Vec v("minstret write is seen by the next instruction");
    Cpu c;
    csrw(c, 0xb02, 100);
    csrr(c, 0xb02);
    v.eq("minstret", c.m.reg(3), 100);
    csrw(c, 0xb82, 7);
    csrr(c, 0xb82);
    v.eq("minstreth", c.m.reg(3), 7);
  }
  {
    Vec v("mcountinhibit.IR stops minstret");
    Cpu c;
    csrw(c, 0x320, 4);  // counted (inhibit applies after it)
    c.exec32(kNop);
    c.exec32(kNop);
    csrr(c, 0xb02);
    v.eq("minstret", c.m.reg(3), 1);
  }
  {
    Vec v("mcycle read takes the DUT value");
    Cpu c;
    StepIn in;
    in.dut_rd_valid = true;
    in.dut_rd = 500;
    StepOut o = csrr(c, 0xb00, in);
    v.eq("x3", c.m.reg(3), 500);
    v.truth("no lower-bound violation", !o.rd_lower_bound);
    in.dut_rd = 400;
    o = csrr(c, 0xb00, in);
    v.truth("backwards read flagged", o.rd_lower_bound);
    v.eq("expected lower bound", o.rec.rd_wdata, 500);
  }
  {
    Vec v("stopped mhpmcounter3 (event 0) is exact");
    Cpu c;
    csrw(c, 0xb03, 77);
    StepIn in;
    in.dut_rd_valid = true;
    in.dut_rd = 78;
    StepOut o = csrr(c, 0xb03, in);
    v.eq("expected exact", o.rec.rd_wdata, 77);
  }
  {
    Vec v("mhpmcounter4 with selector 16 counts nothing (exact)");
    Cpu c;
    csrw(c, 0x324, 16);
    csrw(c, 0xb04, 9);
    StepIn in;
    in.dut_rd_valid = true;
    in.dut_rd = 10;
    v.eq("expected exact", csrr(c, 0xb04, in).rec.rd_wdata, 9);
  }
  {
    Vec v("mhpmcounter4 with selector 1 (cycles) takes the DUT value");
    Cpu c;
    csrw(c, 0x324, 1);
    csrw(c, 0xb04, 9);
    StepIn in;
    in.dut_rd_valid = true;
    in.dut_rd = 12;
    v.eq("DUT value", csrr(c, 0xb04, in).rec.rd_wdata, 12);
  }
  {
    Vec v("inhibited mcycle is exact after one read");
    Cpu c;
    csrw(c, 0x320, 1);
    StepIn in;
    in.dut_rd_valid = true;
    in.dut_rd = 1000;
    StepOut o1 = csrr(c, 0xb00, in);
    in.dut_rd = 1001;
    StepOut o2 = csrr(c, 0xb00, in);
    v.eq("first read taken", o1.rec.rd_wdata, 1000);
    v.eq("second read exact", o2.rec.rd_wdata, 1000);
  }
}

void pmp_storage() {
  wr_vec("pmpcfg0 clears W without R", 0x3a0, 0x00000002u, 0);
  wr_vec("pmpcfg0 keeps R W X A", 0x3a0, 0x1f1f1f1fu, 0x1f1f1f1fu);
  wr_vec("pmpcfg0 reserved bits 6:5 read zero", 0x3a0, 0x00000061u, 0x01u);
  wr_vec("pmpaddr15 holds 32 bits (ftl)", 0x3bf, 0xffffffffu, 0xffffffffu);
  wr_vec("pmpaddr16 reads zero (ftl)", 0x3c0, 0xffffffffu, 0);
  wr_vec("pmpaddr63 exists", 0x3ef, 0x1234u, 0);
  wr_vec("pmpcfg1 reads zero (channel)", 0x3a1, 0x0f0f0f0fu, 0, 1);
  wr_vec("pmpaddr4 reads zero (channel)", 0x3b4, 0x1234u, 0, 1);
  wr_vec("pmpaddr3 holds (channel)", 0x3b3, 0x1234u, 0x1234u, 1);
  {
    Vec v("locked pmp entry ignores writes");
    Cpu c;
    csrw(c, 0x3b0, 0x100);
    csrw(c, 0x3a0, 0x81);
    csrw(c, 0x3a0, 0x00);
    csrw(c, 0x3b0, 0x200);
    v.eq("pmpcfg0", c.csr(0x3a0), 0x81);
    v.eq("pmpaddr0", c.csr(0x3b0), 0x100);
  }
  {
    Vec v("locked TOR entry 1 locks pmpaddr0");
    Cpu c;
    csrw(c, 0x3b0, 0x100);
    csrw(c, 0x3a0, 0x8900);
    csrw(c, 0x3b0, 0x200);
    v.eq("pmpaddr0", c.csr(0x3b0), 0x100);
  }
}

void smrnmi_csrs() {
  {
    Vec v("mnstatus.NMIE resets to 0, is set by software and cannot be cleared");
    Cpu c;
    v.eq("reset", c.csr(0x744), 0);
    csrw(c, 0x744, 0x8);
    v.eq("set", c.csr(0x744), 0x8);
    csrw(c, 0x744, 0x0);
    v.eq("not cleared", c.csr(0x744), 0x8);
  }
  wr_vec("mnstatus.MNPP holds M", 0x744, 0x1800u, 0x1800u);
  wr_vec("mnstatus.MNPP = 1 is legalized to U", 0x744, 0x0800u, 0);
  wr_vec("mnepc clears bit 0", 0x741, 0x101u, 0x100u);
  wr_vec("mnscratch holds 32 bits", 0x740, 0xfeedfaceu, 0xfeedfaceu);
  wr_vec("mncause holds 32 bits", 0x742, 0x80000003u, 0x80000003u);
}

}  // namespace

void test_csr() {
  begin_group("csr");
  machine_info();
  trap_csrs();
  existence_and_privilege();
  counters();
  pmp_storage();
  smrnmi_csrs();
}

}  // namespace ibtest
