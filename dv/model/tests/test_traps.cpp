// test_traps.cpp: exceptions, MRET, MNRET, WFI, interrupts and NMIs (RISC-V Privileged
// specification: trap entry, mtvec modes, MRET; Smrnmi chapter; architecture section 7 for the
// interrupt causes of the interrupt controller, 16 + source number).
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kRw = 1;

StepOut csrw(Cpu& c, uint32_t csr, uint32_t val) {
  c.m.set_reg(1, val);
  return c.exec32(CSR(kRw, csr, RA, X0));
}

// M-mode with mtvec = tvec, MIE = 1, mie = ie and mnstatus.NMIE = 1; pc after setup is 16.
void arm(Cpu& c, uint32_t tvec, uint32_t ie) {
  csrw(c, 0x305, tvec);
  csrw(c, 0x304, ie);
  csrw(c, 0x744, 0x8);
  csrw(c, 0x300, 0x8);
}

void exceptions() {
  {
    Vec v("ecall from M");
    Cpu c;
    c.m.reset(0x20, 0);
    csrw(c, 0x300, 0x8);  // MIE = 1
    StepOut o = c.exec32(kEcall);
    exc_vec(v, o, ibref::kExcEcallM, 0);
    v.eq("next_pc", o.rec.next_pc, 0x100);
    v.eq("mepc", c.csr(0x341), 0x24);
    v.eq("mcause", c.csr(0x342), 11);
    v.eq("mstatus MPP=M MPIE=1 MIE=0", c.csr(0x300), 0x1880);
  }
  {
    Vec v("ecall from U");
    Cpu c;
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
    StepOut o = c.exec32(kEcall);
    exc_vec(v, o, ibref::kExcEcallU, 0);
    v.eq("priv after", c.m.priv(), ibref::kPrivM);
    v.eq("mstatus MPP=U", c.csr(0x300) & 0x1800u, 0);
  }
  {
    Vec v("ebreak: mtval = pc");
    Cpu c;
    c.m.reset(0x44, 0);
    exc_vec(v, c.exec32(kEbreak), ibref::kExcBreakpoint, 0x44);
  }
  {
    Vec v("exceptions go to the base in vectored mode");
    Cpu c;
    csrw(c, 0x305, 0x1001);
    StepOut o = c.exec32(kEcall);
    v.eq("next_pc", o.rec.next_pc, 0x1000);
  }
  {
    Vec v("illegal instruction: mtval = the instruction");
    Cpu c;
    exc_vec(v, c.exec32(0x0000007fu), ibref::kExcIllegal, 0x7f);
    v.eq("mtval", c.csr(0x343), 0x7f);
  }
  {
    Vec v("fetch outside ITCM: instruction access fault");
    Cpu c;
    c.m.reset(kDtcm, 0);
    c.m.mem_write32(kDtcm, kNop);
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcInsnAccess, kDtcm);
    v.truth("fetch_fault", o.fetch_fault);
  }
  {
    Vec v("32-bit instruction across the ITCM end: mtval = pc + 2");
    Cpu c;
    c.m.reset(0x1fffe, 0);
    c.put16(0x1fffe, 0x0013);  // low half of addi x0, x0, 0
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcInsnAccess, 0x20000);
  }
  {
    Vec v("compressed instruction at the ITCM end executes");
    Cpu c;
    c.m.reset(0x1fffe, 0);
    c.put16(0x1fffe, 0x0001);
    StepOut o = c.m.step();
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("next_pc", o.rec.next_pc, 0x20000);
  }
  {
    Vec v("fetch from AXI memory once enabled");
    Cpu c;
    using ibref::region_bit;
    c.m.set_regions(region_bit(ibref::kRegionItcm) | region_bit(ibref::kRegionAxiMem),
                    region_bit(ibref::kRegionDtcm));
    c.m.reset(kAxiMem, 0);
    c.m.mem_write32(kAxiMem, kNop);
    v.eq("kind", c.m.step().rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("fetch from AXI memory by default (I-cache)");
    Cpu c;
    c.m.reset(kAxiMem + 0x100, 0);
    c.m.mem_write32(kAxiMem + 0x100, kNop);
    StepOut o = c.m.step();
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("next_pc", o.rec.next_pc, kAxiMem + 0x104);
  }
  {
    Vec v("fetch from the AXI device region by default (uncached)");
    Cpu c(1);
    c.m.reset(0x60000000u, 0);
    c.m.mem_write32(0x60000000u, kNop);
    StepOut o = c.m.step();
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("insn", o.rec.insn, kNop);
  }
  {
    Vec v("32-bit instruction across the AXI device and AXI memory regions executes");
    Cpu c;
    c.m.reset(0x7ffffffeu, 0);
    c.put16(0x7ffffffeu, 0x0013);
    c.put16(0x80000000u, 0x0000);
    StepOut o = c.m.step();
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("next_pc", o.rec.next_pc, 0x80000002u);
  }
  {
    Vec v("fetch from the peripheral port and the core-local registers faults");
    Cpu c;
    c.m.reset(0x40000000u, 0);
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, 0x40000000u);
    c.m.reset(0x20000000u, 0);
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, 0x20000000u);
  }
  {
    Vec v("fetch from AXI memory refused after set_regions without it");
    Cpu c;
    using ibref::region_bit;
    c.m.set_regions(region_bit(ibref::kRegionItcm), region_bit(ibref::kRegionDtcm));
    c.m.reset(kAxiMem, 0);
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, kAxiMem);
  }
  {
    Vec v("fetch from the channel ITCM end (8 KiB)");
    Cpu c(1);
    c.m.reset(0x2000, 0);
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, 0x2000);
  }
}

void returns_and_wfi() {
  {
    Vec v("mret to U restores MIE from MPIE, sets MPIE, MPP = U, clears MPRV");
    Cpu c;
    csrw(c, 0x341, 0x200);
    csrw(c, 0x300, 0x00020080u);  // MPRV, MPIE, MPP = U
    StepOut o = c.exec32(kMret);
    v.eq("next_pc", o.rec.next_pc, 0x200);
    v.eq("priv", c.m.priv(), ibref::kPrivU);
    v.eq("mstatus", c.csr(0x300), 0x88);
  }
  {
    Vec v("mret to M keeps MPRV");
    Cpu c;
    csrw(c, 0x341, 0x200);
    csrw(c, 0x300, 0x00021800u);
    c.exec32(kMret);
    v.eq("priv", c.m.priv(), ibref::kPrivM);
    v.eq("mstatus", c.csr(0x300), 0x00020080u);
  }
  {
    Vec v("mret in U is illegal");
    Cpu c;
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
    exc_vec(v, c.exec32(kMret), ibref::kExcIllegal, kMret);
  }
  {
    Vec v("mnret in U is illegal");
    Cpu c;
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
    exc_vec(v, c.exec32(kMnret), ibref::kExcIllegal, kMnret);
  }
  {
    Vec v("mnret returns to mnepc in MNPP and sets NMIE");
    Cpu c;
    csrw(c, 0x741, 0x300);
    StepOut o = c.exec32(kMnret);  // MNPP = U after reset
    v.eq("next_pc", o.rec.next_pc, 0x300);
    v.eq("priv", c.m.priv(), ibref::kPrivU);
    v.eq("mnstatus", c.csr(0x744), 0x8);
  }
  {
    Vec v("wfi in M retires as a no-op");
    Cpu c;
    StepOut o = c.exec32(kWfi);
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("next_pc", o.rec.next_pc, 4);
  }
  {
    Vec v("wfi in U with TW = 0 retires");
    Cpu c;
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
    v.eq("kind", c.exec32(kWfi).rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("wfi in U with TW = 1 is illegal");
    Cpu c;
    c.open_pmp();
    csrw(c, 0x341, 0x40);
    csrw(c, 0x300, 0x00200000u);
    c.exec32(kMret);
    exc_vec(v, c.exec32(kWfi), ibref::kExcIllegal, kWfi);
  }
}

void interrupts() {
  {
    Vec v("timer interrupt, vectored: base + 4 * 7");
    Cpu c;
    arm(c, 0x1001, 0x80);
    c.m.set_irq(0x80, 0, 0);
    bool ok = false;
    Retire r = c.m.interrupt(7, false, &ok);
    v.truth("accepted", ok);
    v.eq("next_pc", r.next_pc, 0x101c);
    v.eq("mcause", c.csr(0x342), 0x80000007u);
    v.eq("mepc", c.csr(0x341), 16);
    v.eq("mstatus MPIE MPP", c.csr(0x300), 0x1880);
  }
  {
    Vec v("software interrupt, direct mode: base");
    Cpu c;
    arm(c, 0x1000, 0x8);
    c.m.set_irq(0x8, 0, 0);
    bool ok = false;
    Retire r = c.m.interrupt(3, false, &ok);
    v.truth("accepted", ok);
    v.eq("next_pc", r.next_pc, 0x1000);
  }
  {
    Vec v("external source 5: cause 21, vector base + 84");
    Cpu c;
    arm(c, 0x1001, 0x800);
    c.m.set_irq(0x800, 5, 0);
    bool ok = false;
    Retire r = c.m.interrupt(21, false, &ok);
    v.truth("accepted", ok);
    v.eq("next_pc", r.next_pc, 0x1054);
    v.eq("mcause", c.csr(0x342), 0x80000015u);
  }
  {
    Vec v("external cause must match the presented source");
    Cpu c;
    arm(c, 0x1001, 0x800);
    c.m.set_irq(0x800, 5, 0);
    bool ok = true;
    c.m.interrupt(22, false, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("interrupt with mstatus.MIE = 0 in M is rejected");
    Cpu c;
    arm(c, 0x1000, 0x80);
    csrw(c, 0x300, 0);
    c.m.set_irq(0x80, 0, 0);
    bool ok = true;
    c.m.interrupt(7, false, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("interrupt in U is enabled with mstatus.MIE = 0");
    Cpu c;
    csrw(c, 0x304, 0x80);
    csrw(c, 0x744, 0x8);
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);
    c.m.set_irq(0x80, 0, 0);
    bool ok = false;
    c.m.interrupt(7, false, &ok);
    v.truth("accepted", ok);
    v.eq("mstatus MPP = U", c.csr(0x300) & 0x1800u, 0);
  }
  {
    Vec v("interrupt with mnstatus.NMIE = 0 (reset) is rejected");
    Cpu c;
    csrw(c, 0x304, 0x80);
    csrw(c, 0x300, 0x8);
    c.m.set_irq(0x80, 0, 0);
    bool ok = true;
    c.m.interrupt(7, false, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("interrupt not enabled in mie is rejected");
    Cpu c;
    arm(c, 0x1000, 0x8);
    c.m.set_irq(0x80, 0, 0);
    bool ok = true;
    c.m.interrupt(7, false, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("interrupt not pending is rejected");
    Cpu c;
    arm(c, 0x1000, 0x80);
    bool ok = true;
    c.m.interrupt(7, false, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("NMI: mnepc, mncause, MNPP, NMIE = 0, NmiVector");
    Cpu c;
    csrw(c, 0x744, 0x8);
    csrw(c, 0x341, 0x40);
    c.exec32(kMret);  // U-mode at 0x40
    c.m.set_irq(0, 0, 1);
    bool ok = false;
    Retire r = c.m.interrupt(0x80000000u, true, &ok);
    v.truth("accepted", ok);
    v.eq("next_pc", r.next_pc, 0x80);
    v.eq("mnepc", c.csr(0x741), 0x40);
    v.eq("mncause", c.csr(0x742), 0x80000000u);
    v.eq("mnstatus MNPP = U, NMIE = 0", c.csr(0x744), 0);
    v.eq("priv", c.m.priv(), ibref::kPrivM);
  }
  {
    Vec v("NMI without an NMI request is rejected");
    Cpu c;
    csrw(c, 0x744, 0x8);
    bool ok = true;
    c.m.interrupt(0x80000000u, true, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("NMI with NMIE = 0 is rejected");
    Cpu c;
    c.m.set_irq(0, 0, 1);
    bool ok = true;
    c.m.interrupt(0x80000000u, true, &ok);
    v.truth("rejected", !ok);
  }
  {
    Vec v("exception in the NMI handler goes to mtvec and keeps NMIE = 0");
    Cpu c;
    csrw(c, 0x744, 0x8);
    c.m.set_irq(0, 0, 1);
    c.m.interrupt(0x80000000u, true);
    c.m.set_irq(0, 0, 0);
    c.m.mem_write32(0x80, kEcall);
    StepOut o = c.m.step();
    v.eq("next_pc", o.rec.next_pc, 0x100);
    v.eq("mepc", c.csr(0x341), 0x80);
    v.eq("mnstatus", c.csr(0x744), 0x1800);
  }
}

}  // namespace

void test_traps() {
  begin_group("traps");
  exceptions();
  returns_and_wfi();
  interrupts();
}

}  // namespace ibtest
