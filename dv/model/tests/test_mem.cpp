// test_mem.cpp: loads, stores, alignment and access faults, device regions, AMOs, LR/SC with
// the reservation rules of architecture section 5, and Zicbom (RISC-V Unprivileged specification,
// RV32I load/store, "A" chapter; CMO specification).
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kLb = 0, kLh = 1, kLw = 2, kLbu = 4, kLhu = 5;
constexpr uint32_t kLr = 0x02, kSc = 0x03, kSwap = 0x01, kAdd = 0x00, kXor = 0x04, kAnd = 0x0c,
                   kOr = 0x08, kMin = 0x10, kMax = 0x14, kMinu = 0x18, kMaxu = 0x1c;

// Load at x1 = base with offset imm into x3.
StepOut load(Cpu& c, uint32_t f3, uint32_t base, int32_t imm, const StepIn& in = StepIn()) {
  c.m.set_reg(1, base);
  return c.exec32(I(imm, RA, f3, X3, LOAD), in);
}
StepOut store(Cpu& c, uint32_t f3, uint32_t base, int32_t imm, uint32_t data) {
  c.m.set_reg(1, base);
  c.m.set_reg(2, data);
  return c.exec32(S(imm, SP, RA, f3));
}
// AMO with x1 = addr, x2 = operand, rd = x3.
StepOut amo(Cpu& c, uint32_t f5, uint32_t addr, uint32_t operand) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, operand);
  return c.exec32(AMO(f5, f5 == kLr ? 0u : static_cast<uint32_t>(SP), RA, X3));
}

void load_vec(const char* name, uint32_t f3, uint32_t addr, uint32_t exp, uint32_t be) {
  Vec v(name);
  Cpu c;
  c.m.mem_write32(kDtcm, 0x80018000u);
  c.m.mem_write32(kDtcm + 4, 0x12345678u);
  StepOut o = load(c, f3, addr & ~3u, static_cast<int32_t>(addr & 3u));
  v.eq("x3", c.m.reg(3), exp);
  v.eq("mem_valid", o.rec.mem_valid, 1);
  v.eq("mem_we", o.rec.mem_we, 0);
  v.eq("mem_addr", o.rec.mem_addr, addr);
  v.eq("mem_be", o.rec.mem_be, be);
}

void amo_vec(const char* name, uint32_t f5, uint32_t old, uint32_t operand, uint32_t nv) {
  Vec v(name);
  Cpu c;
  c.m.mem_write32(kDtcm + 8, old);
  StepOut o = amo(c, f5, kDtcm + 8, operand);
  v.eq("rd", c.m.reg(3), old);
  v.eq("mem", c.m.mem_read32(kDtcm + 8), nv);
  v.eq("mem_we", o.rec.mem_we, 1);
  v.eq("mem_wdata", o.rec.mem_wdata, nv);
  v.eq("mem_rdata", o.rec.mem_rdata, old);
  v.eq("mem_be", o.rec.mem_be, 0xf);
}

void fault_vec(const char* name, const StepOut& o, uint32_t cause, uint32_t tval) {
  Vec v(name);
  exc_vec(v, o, cause, tval);
  v.eq("mem_valid", o.rec.mem_valid, 0);
}

void loads_stores() {
  load_vec("lb sign-extends", kLb, kDtcm + 1, 0xffffff80u, 0x2);
  load_vec("lbu zero-extends", kLbu, kDtcm + 1, 0x80, 0x2);
  load_vec("lh upper half", kLh, kDtcm + 2, 0xffff8001u, 0xc);
  load_vec("lhu upper half", kLhu, kDtcm + 2, 0x8001, 0xc);
  load_vec("lw", kLw, kDtcm + 4, 0x12345678u, 0xf);
  load_vec("lb lane 3", kLb, kDtcm + 7, 0x12, 0x8);
  {
    Vec v("lw with negative offset");
    Cpu c;
    c.m.mem_write32(kDtcm + 4, 0xa1b2c3d4u);
    StepOut o = load(c, kLw, kDtcm + 8, -4);
    v.eq("x3", c.m.reg(3), 0xa1b2c3d4u);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 4);
  }
  {
    Vec v("sb lane 3: lane-aligned data");
    Cpu c;
    c.m.mem_write32(kDtcm, 0x11111111u);
    StepOut o = store(c, 0, kDtcm, 3, 0x12345678u);
    v.eq("mem", c.m.mem_read32(kDtcm), 0x78111111u);
    v.eq("mem_be", o.rec.mem_be, 0x8);
    v.eq("mem_wdata", o.rec.mem_wdata, 0x78000000u);
    v.eq("mem_addr", o.rec.mem_addr, kDtcm + 3);
  }
  {
    Vec v("sh upper half");
    Cpu c;
    StepOut o = store(c, 1, kDtcm, 2, 0x12345678u);
    v.eq("mem", c.m.mem_read32(kDtcm), 0x56780000u);
    v.eq("mem_be", o.rec.mem_be, 0xc);
    v.eq("mem_wdata", o.rec.mem_wdata, 0x56780000u);
  }
  {
    Vec v("sw to ITCM is allowed");
    Cpu c;
    store(c, 2, 0x1000, 0, 0xdeadbeefu);
    v.eq("mem", c.m.mem_read32(0x1000), 0xdeadbeefu);
    c.m.reset(0x2000, 0);
    c.m.mem_write32(0x1004, 0x5a5a5a5au);
    load(c, kLw, 0x1004, 0);
    v.eq("lw from ITCM", c.m.reg(3), 0x5a5a5a5au);
  }
  {
    Cpu c;
    fault_vec("lh misaligned", load(c, kLh, kDtcm, 1), ibref::kExcLoadMisaligned, kDtcm + 1);
  }
  {
    Cpu c;
    fault_vec("lw misaligned", load(c, kLw, kDtcm, 2), ibref::kExcLoadMisaligned, kDtcm + 2);
  }
  {
    Cpu c;
    fault_vec("sh misaligned", store(c, 1, kDtcm, 3, 0), ibref::kExcStoreMisaligned, kDtcm + 3);
  }
  {
    Cpu c;
    fault_vec("sw misaligned", store(c, 2, kDtcm, 2, 0), ibref::kExcStoreMisaligned, kDtcm + 2);
  }
  {
    Cpu c;
    fault_vec("lw beyond the ITCM", load(c, kLw, 0x00100000u, 0), ibref::kExcLoadAccess,
              0x00100000u);
  }
  {
    Cpu c;
    fault_vec("sw unmapped", store(c, 2, 0x30000000u, 0, 1), ibref::kExcStoreAccess,
              0x30000000u);
  }
  {
    Cpu c;
    fault_vec("misaligned before access fault", load(c, kLw, 0x30000002u, 0),
              ibref::kExcLoadMisaligned, 0x30000002u);
  }
  {
    Cpu c(1);
    fault_vec("lw beyond the channel DTCM (8 KiB)", load(c, kLw, kDtcm + 0x2000, 0),
              ibref::kExcLoadAccess, kDtcm + 0x2000);
  }
  {
    Vec v("lw at the ftl DTCM 8 KiB offset is mapped");
    Cpu c;
    v.eq("kind", load(c, kLw, kDtcm + 0x2000, 0).rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("store fault leaves memory unchanged");
    Cpu c;
    StepOut o = store(c, 2, kDtcm, 1, 0xffffffffu);
    v.eq("kind", o.rec.kind, ibref::kRetExc);
    v.eq("mem", c.m.mem_read32(kDtcm), 0);
  }
}

void devices() {
  {
    Vec v("device load takes the bus-monitor word");
    Cpu c;
    StepIn in;
    in.dev_valid = true;
    in.dev_rdata = 0xdeadbeefu;
    StepOut o = load(c, kLw, kPeriph + 0x10, 0, in);
    v.eq("x3", c.m.reg(3), 0xdeadbeefu);
    v.truth("dev_load", o.dev_load);
  }
  {
    Vec v("device lb extracts its lane");
    Cpu c;
    StepIn in;
    in.dev_valid = true;
    in.dev_rdata = 0x80ffffffu;
    load(c, kLb, kPeriph + 0x13, 0, in);
    v.eq("x3", c.m.reg(3), 0xffffff80u);
  }
  // The core-local register block refuses accesses that are not word aligned, pages without a
  // unit and offsets its interrupt-controller and timer tables do not list (registers chapter).
  {
    Cpu c;
    fault_vec("core-local lb at offset 1 of a word", load(c, kLb, kLocal + 0x1015, 0),
              ibref::kExcLoadAccess, kLocal + 0x1015);
  }
  {
    Cpu c;
    fault_vec("core-local lw past the timer's table", load(c, kLw, kLocal + 0x1018, 0),
              ibref::kExcLoadAccess, kLocal + 0x1018);
  }
  {
    Cpu c;
    fault_vec("core-local lw in a page without a unit", load(c, kLw, kLocal + 0x6000, 0),
              ibref::kExcLoadAccess, kLocal + 0x6000);
  }
  {
    Cpu c;
    fault_vec("core-local sw in a page without a unit", store(c, 2, kLocal + 0xe010, 0, 1u),
              ibref::kExcStoreAccess, kLocal + 0xe010);
  }
  {
    Cpu c(1);
    fault_vec("core-local ENABLE word 1 with 16 sources (channel)",
              load(c, kLw, kLocal + 0x14, 0), ibref::kExcLoadAccess, kLocal + 0x14);
  }
  {
    Vec v("core-local ENABLE word 1 with 64 sources (ftl) and PRESCALE are mapped");
    Cpu c;
    v.eq("ENABLE[63:32]", load(c, kLw, kLocal + 0x14, 0).rec.kind, ibref::kRetInsn);
    v.eq("PRESCALE", load(c, kLw, kLocal + 0x1014, 0).rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("device load without bus-monitor data is flagged");
    Cpu c;
    StepOut o = load(c, kLw, 0x60000000u, 0);
    v.truth("dev_data_missing", o.dev_data_missing);
  }
  {
    Vec v("device store is recorded, not stored");
    Cpu c;
    StepOut o = store(c, 2, kPeriph + 0x20, 0, 0x1234u);
    v.eq("mem", c.m.mem_read32(kPeriph + 0x20), 0);
    v.eq("dev stores", c.m.dev_stores().size(), 1);
    v.eq("dev addr", c.m.dev_stores()[0].addr, kPeriph + 0x20);
    v.eq("dev wdata", c.m.dev_stores()[0].wdata, 0x1234u);
    v.eq("mem_we", o.rec.mem_we, 1);
  }
}

void atomics() {
  amo_vec("amoadd.w", kAdd, 5, 3, 8);
  amo_vec("amoswap.w", kSwap, 5, 3, 3);
  amo_vec("amoxor.w", kXor, 0xff00u, 0x0ff0u, 0xf0f0u);
  amo_vec("amoand.w", kAnd, 0xff00u, 0x0ff0u, 0x0f00u);
  amo_vec("amoor.w", kOr, 0xff00u, 0x0ff0u, 0xfff0u);
  amo_vec("amomin.w signed", kMin, 0xffffffffu, 1, 0xffffffffu);
  amo_vec("amomax.w signed", kMax, 0xffffffffu, 1, 1);
  amo_vec("amominu.w", kMinu, 0xffffffffu, 1, 1);
  amo_vec("amomaxu.w", kMaxu, 0xffffffffu, 1, 0xffffffffu);
  {
    Cpu c;
    fault_vec("amoadd misaligned: store/AMO misaligned", amo(c, kAdd, kDtcm + 2, 1),
              ibref::kExcStoreMisaligned, kDtcm + 2);
  }
  {
    Cpu c;
    fault_vec("amoadd to ITCM: store/AMO access fault", amo(c, kAdd, 0x100, 1),
              ibref::kExcStoreAccess, 0x100);
  }
  {
    Cpu c;
    fault_vec("amoswap to a device: store/AMO access fault", amo(c, kSwap, kPeriph, 1),
              ibref::kExcStoreAccess, kPeriph);
  }
  {
    Cpu c;
    fault_vec("lr misaligned: load misaligned", amo(c, kLr, kDtcm + 1, 0),
              ibref::kExcLoadMisaligned, kDtcm + 1);
  }
  {
    Cpu c;
    fault_vec("lr to ITCM: load access fault", amo(c, kLr, 0x200, 0), ibref::kExcLoadAccess,
              0x200);
  }
  {
    Cpu c;
    fault_vec("sc to ITCM: store/AMO access fault", amo(c, kSc, 0x200, 0),
              ibref::kExcStoreAccess, 0x200);
  }
  {
    Vec v("lr.w with rs2 != 0 is illegal");
    Cpu c;
    const uint32_t insn = AMO(kLr, SP, RA, X3);
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
  {
    Vec v("amoadd.d (width 64) is illegal");
    Cpu c;
    const uint32_t insn = AMO(kAdd, SP, RA, X3) ^ (1u << 12);  // funct3 011
    exc_vec(v, c.exec32(insn), ibref::kExcIllegal, insn);
  }
}

// lr.w x3, (x1); then the event; then sc.w x3, x2, (x1 + sc_off). Returns the SC result.
template <typename F>
uint32_t lr_event_sc(Cpu& c, F event, uint32_t sc_off, StepOut* sc_out = nullptr) {
  c.m.mem_write32(kDtcm + 0x40, 0x11);
  amo(c, kLr, kDtcm + 0x40, 0);
  event(c);
  StepOut o = amo(c, kSc, kDtcm + 0x40 + sc_off, 0x99);
  if (sc_out != nullptr) *sc_out = o;
  return c.m.reg(3);
}

void lrsc() {
  {
    Vec v("lr/sc succeeds");
    Cpu c;
    StepOut o;
    const uint32_t r = lr_event_sc(c, [](Cpu&) {}, 0, &o);
    v.eq("sc result", r, 0);
    v.eq("mem", c.m.mem_read32(kDtcm + 0x40), 0x99);
    v.eq("mem_we", o.rec.mem_we, 1);
    v.eq("mem_wdata", o.rec.mem_wdata, 0x99);
  }
  {
    Vec v("sc without lr fails");
    Cpu c;
    StepOut o = amo(c, kSc, kDtcm + 0x40, 0x99);
    v.eq("sc result", c.m.reg(3), 1);
    v.eq("mem", c.m.mem_read32(kDtcm + 0x40), 0);
    v.eq("mem_valid", o.rec.mem_valid, 0);
  }
  {
    Vec v("lr value and record");
    Cpu c;
    c.m.mem_write32(kDtcm + 0x40, 0xabcd);
    StepOut o = amo(c, kLr, kDtcm + 0x40, 0);
    v.eq("x3", c.m.reg(3), 0xabcd);
    v.eq("mem_we", o.rec.mem_we, 0);
    v.eq("mem_rdata", o.rec.mem_rdata, 0xabcd);
  }
  {
    Vec v("dma write into the granule clears the reservation");
    Cpu c;
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { x.m.dma_write8(kDtcm + 0x5f, 1); }, 0);
    v.eq("sc result", r, 1);
    v.eq("mem", c.m.mem_read32(kDtcm + 0x40), 0x11);
  }
  {
    Vec v("dma write outside the granule keeps the reservation");
    Cpu c;
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { x.m.dma_write8(kDtcm + 0x60, 1); }, 0);
    v.eq("sc result", r, 0);
  }
  {
    Vec v("sc to another word of the granule succeeds");
    Cpu c;
    v.eq("sc result", lr_event_sc(c, [](Cpu&) {}, 0x1c), 0);
    v.eq("mem", c.m.mem_read32(kDtcm + 0x5c), 0x99);
  }
  {
    Vec v("sc to another granule fails");
    Cpu c;
    v.eq("sc result", lr_event_sc(c, [](Cpu&) {}, 0x20), 1);
  }
  {
    Vec v("a trap clears the reservation");
    Cpu c;
    c.m.set_reg(1, 0x08);
    c.exec32(CSR(1, 0x305, RA, X0));  // mtvec = 8: the trap lands on the next instruction
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { x.exec32(kEcall); }, 0);
    v.eq("sc result", r, 1);
  }
  {
    Vec v("mret clears the reservation");
    Cpu c;
    c.m.set_reg(1, 0x1800);
    c.exec32(CSR(1, 0x300, RA, X0));  // pc 0: MPP = M
    c.m.set_reg(1, 0x10);
    c.exec32(CSR(1, 0x341, RA, X0));  // pc 4: mepc = 16
    // lr at 8, mret at 12 returning to 16, sc at 16
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { x.exec32(kMret); }, 0);
    v.eq("priv", c.m.priv(), ibref::kPrivM);
    v.eq("sc result", r, 1);
  }
  {
    Vec v("mnret clears the reservation");
    Cpu c;
    c.m.set_reg(1, 0x1800);
    c.exec32(CSR(1, 0x744, RA, X0));  // pc 0: MNPP = M
    c.m.set_reg(1, 0x10);
    c.exec32(CSR(1, 0x741, RA, X0));  // pc 4: mnepc = 16
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { x.exec32(kMnret); }, 0);
    v.eq("priv", c.m.priv(), ibref::kPrivM);
    v.eq("sc result", r, 1);
  }
  {
    Vec v("sc clears the reservation");
    Cpu c;
    lr_event_sc(c, [](Cpu&) {}, 0);
    amo(c, kSc, kDtcm + 0x40, 0x77);
    v.eq("second sc result", c.m.reg(3), 1);
    v.eq("mem", c.m.mem_read32(kDtcm + 0x40), 0x99);
  }
  {
    Vec v("own store into the granule keeps the reservation");
    Cpu c;
    const uint32_t r = lr_event_sc(c, [](Cpu& x) { store(x, 2, kDtcm + 0x44, 0, 5); }, 0);
    v.eq("sc result", r, 0);
  }
}

void cbo() {
  {
    Vec v("cbo.clean on DTCM retires without a data access");
    Cpu c;
    c.m.set_reg(1, kDtcm + 0x44);
    StepOut o = c.exec32(0x0010a00fu);  // cbo.clean (x1)
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("mem_valid", o.rec.mem_valid, 0);
    v.eq("next_pc", o.rec.next_pc, 4);
  }
  {
    Vec v("cbo.flush on an unmapped address: store access fault, mtval = rs1");
    Cpu c;
    c.m.set_reg(1, 0x30000005u);
    exc_vec(v, c.exec32(0x0020a00fu), ibref::kExcStoreAccess, 0x30000005u);
  }
  {
    Vec v("cbo.inval in U-mode is illegal (menvcfg.CBIE = 0)");
    Cpu c;
    c.open_pmp();
    c.m.set_reg(1, 0x40);
    c.exec32(CSR(1, 0x341, RA, X0));
    c.exec32(kMret);
    c.m.set_reg(1, kDtcm);
    exc_vec(v, c.exec32(0x0000a00fu), ibref::kExcIllegal, 0x0000a00fu);
  }
  {
    Vec v("cbo.zero is not implemented");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    exc_vec(v, c.exec32(0x0040a00fu), ibref::kExcIllegal, 0x0040a00fu);
  }
}

}  // namespace

void test_mem() {
  begin_group("mem");
  loads_stores();
  devices();
  atomics();
  lrsc();
  cbo();
}

}  // namespace ibtest
