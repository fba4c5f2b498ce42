// test_excl.cpp: memory attributes and AXI exclusive accesses (architecture, "enhanced PMP,
// memory attributes and AXI exclusive accesses"; registers chapter, "Memory attributes and
// exclusive accesses"): LR.W, SC.W and AMOs on AXI memory with the D-cache disabled retire (AXI
// exclusive accesses, no access fault); an SC there takes its result from the bus (a failure
// the DUT reports is accepted, a success needs the reservation); a write of another master into
// AXI memory does not clear the reservation, a slave write into the DTCM does; the core-local
// page 5 answers MEM_INFO, EXCL_RETRY, EXCL_FAILS and the region words of Cfg.PmaRegions regions
// and refuses other offsets; the region match (EN, SIZE below 12 acting as 12, BASE bits below
// the size ignored, nothing outside AXI memory, the union of regions, the disabled D-cache).
// Expected values are worked out by hand from those chapters.
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kWord = kAxiMem + 0x2000;
constexpr uint32_t kPage5 = kLocal + 0x5000;

void csrw(Cpu& c, uint32_t csr, uint32_t val) {
  c.m.set_reg(1, val);
  c.exec32(CSR(1, csr, RA, X0));
}

StepOut lw(Cpu& c, uint32_t addr) {
  c.m.set_reg(1, addr);
  return c.exec32(I(0, RA, 2, X3, LOAD));
}

StepOut sw(Cpu& c, uint32_t addr, uint32_t data) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, data);
  return c.exec32(S(0, SP, RA, 2));
}

// PMA_BASEn and PMA_CFGn written by stores, as software does.
void region(Cpu& c, unsigned n, uint32_t base, uint32_t cfg) {
  sw(c, kPage5 + 0x100 + 8 * n, base);
  sw(c, kPage5 + 0x104 + 8 * n, cfg);
}

constexpr uint32_t kEn = 1u;
uint32_t size(unsigned log2) { return log2 << 8; }

void atomics_uncached() {
  {
    Vec v("D-cache disabled: amoadd.w on AXI memory retires with the old word");
    Cpu c;
    csrw(c, 0x7c0, 0x1);  // DC_EN = 0
    c.m.mem_write32(kWord, 41);
    c.m.set_reg(1, kWord);
    c.m.set_reg(2, 2);
    StepOut o = c.exec32(AMO(0x00, SP, RA, X3));
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("rd", c.m.reg(3), 41);
    v.eq("mem", c.m.mem_read32(kWord), 43);
  }
  {
    Vec v("D-cache disabled: lr.w then sc.w on AXI memory succeed");
    Cpu c;
    csrw(c, 0x7c0, 0x1);
    c.m.mem_write32(kWord, 7);
    c.m.set_reg(1, kWord);
    c.m.set_reg(2, 8);
    StepOut o = c.exec32(AMO(0x02, 0, RA, X3));
    v.eq("lr kind", o.rec.kind, ibref::kRetInsn);
    v.eq("lr value", c.m.reg(3), 7);
    o = c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc kind", o.rec.kind, ibref::kRetInsn);
    v.eq("sc result", c.m.reg(3), 0);
    v.eq("mem", c.m.mem_read32(kWord), 8);
  }
  {
    Vec v("D-cache disabled: sc.w answered OKAY by the bus fails (rd = 1, memory unchanged)");
    Cpu c;
    csrw(c, 0x7c0, 0x1);
    c.m.mem_write32(kWord, 7);
    c.m.set_reg(1, kWord);
    c.m.set_reg(2, 8);
    c.exec32(AMO(0x02, 0, RA, X3));
    StepIn in;
    in.dut_sc_fail = true;
    c.exec32(AMO(0x03, SP, RA, X3), in);
    v.eq("sc result", c.m.reg(3), 1);
    v.eq("mem", c.m.mem_read32(kWord), 7);
  }
  {
    Vec v("sc.w without a reservation fails even if the bus could succeed");
    Cpu c;
    csrw(c, 0x7c0, 0x1);
    c.m.mem_write32(kWord, 7);
    c.m.set_reg(1, kWord);
    c.m.set_reg(2, 8);
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc result", c.m.reg(3), 1);
    v.eq("mem", c.m.mem_read32(kWord), 7);
  }
  {
    Vec v("another master's write into AXI memory keeps the reservation; a DTCM one clears it");
    Cpu c;
    csrw(c, 0x7c0, 0x1);
    c.m.set_reg(1, kWord);
    c.m.set_reg(2, 8);
    c.exec32(AMO(0x02, 0, RA, X3));
    c.m.dma_write8(kWord + 1, 0x55);
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc result (AXI memory)", c.m.reg(3), 0);
    Cpu d;
    d.m.set_reg(1, kDtcm + 0x40);
    d.m.set_reg(2, 8);
    d.exec32(AMO(0x02, 0, RA, X3));
    d.m.dma_write8(kDtcm + 0x44, 0x55);
    d.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc result (DTCM)", d.m.reg(3), 1);
  }
}

void page5() {
  {
    Vec v("page 5: MEM_INFO, EXCL_RETRY, EXCL_FAILS and the region words are answered (ftl)");
    Cpu c;
    const uint32_t offs[] = {0x000, 0x004, 0x008, 0x100, 0x104, 0x118, 0x11c};
    for (uint32_t off : offs) {
      v.eq("kind", lw(c, kPage5 + off).rec.kind, ibref::kRetInsn);
    }
  }
  {
    Vec v("page 5: other offsets refused (ftl)");
    Cpu c;
    exc_vec(v, lw(c, kPage5 + 0x00c), ibref::kExcLoadAccess, kPage5 + 0x00c);
    exc_vec(v, lw(c, kPage5 + 0x120), ibref::kExcLoadAccess, kPage5 + 0x120);
    exc_vec(v, sw(c, kPage5 + 0x0fc, 1), ibref::kExcStoreAccess, kPage5 + 0x0fc);
  }
  {
    Vec v("page 5: regions 2 and 3 refused in channel (two regions)");
    Cpu c(1);
    v.eq("region 1 base", lw(c, kPage5 + 0x108).rec.kind, ibref::kRetInsn);
    exc_vec(v, lw(c, kPage5 + 0x110), ibref::kExcLoadAccess, kPage5 + 0x110);
  }
  {
    Vec v("page 5: refused in U-mode");
    Cpu c;
    c.open_pmp();
    c.m.csr_poke(0x341, 0x400);
    c.exec32(kMret);
    exc_vec(v, lw(c, kPage5), ibref::kExcLoadAccess, kPage5);
  }
}

void match() {
  {
    Vec v("no region enabled, D-cache enabled: AXI memory cacheable");
    Cpu c;
    v.truth("cacheable", !c.m.noncacheable(kWord));
  }
  {
    Vec v("D-cache disabled: all of AXI memory non-cacheable, nothing else");
    Cpu c;
    csrw(c, 0x7c0, 0x1);
    v.truth("AXI memory", c.m.noncacheable(kAxiMem) && c.m.noncacheable(0xfffffffcu));
    v.truth("DTCM", !c.m.noncacheable(kDtcm));
  }
  {
    Vec v("region of 4 KiB at 0x8000_3000: covers 0x8000_3000 to 0x8000_3fff");
    Cpu c;
    region(c, 0, kAxiMem + 0x3000, kEn | size(12));
    v.truth("first byte", c.m.noncacheable(kAxiMem + 0x3000));
    v.truth("last byte", c.m.noncacheable(kAxiMem + 0x3fff));
    v.truth("below", !c.m.noncacheable(kAxiMem + 0x2fff));
    v.truth("above", !c.m.noncacheable(kAxiMem + 0x4000));
  }
  {
    Vec v("region not enabled: nothing covered");
    Cpu c;
    region(c, 1, kAxiMem + 0x3000, size(12));
    v.truth("not covered", !c.m.noncacheable(kAxiMem + 0x3000));
  }
  {
    Vec v("SIZE below 12 acts as 12; BASE bits below the size ignored");
    Cpu c;
    region(c, 2, kAxiMem + 0x5000, kEn | size(4));
    v.truth("4 KiB covered", c.m.noncacheable(kAxiMem + 0x5ffc));
    region(c, 3, kAxiMem + 0x13000, kEn | size(16));  // 64 KiB block 0x8001_0000
    v.truth("aligned block start", c.m.noncacheable(kAxiMem + 0x10000));
    v.truth("aligned block end", c.m.noncacheable(kAxiMem + 0x1fffc));
    v.truth("next block", !c.m.noncacheable(kAxiMem + 0x20000));
  }
  {
    Vec v("a region outside AXI memory marks nothing; SIZE 31 at 0x8000_0000 marks all of it");
    Cpu c;
    region(c, 0, kDtcm, kEn | size(12));
    v.truth("DTCM", !c.m.noncacheable(kDtcm));
    region(c, 1, kAxiMem, kEn | size(31));
    v.truth("AXI memory start", c.m.noncacheable(kAxiMem));
    v.truth("AXI memory end", c.m.noncacheable(0xfffffffcu));
    v.truth("below AXI memory", !c.m.noncacheable(0x7ffffffcu));
  }
  {
    Vec v("byte enables apply to the region words; the union of two regions");
    Cpu c;
    region(c, 0, kAxiMem + 0x7000, kEn | size(12));
    c.m.set_reg(1, kPage5 + 0x104);
    c.m.set_reg(2, 0);
    c.exec32(S(1, SP, RA, 0));  // sb zero at PMA_CFG0 + 1: SIZE cleared, EN kept
    v.truth("SIZE 0 acts as 12", c.m.noncacheable(kAxiMem + 0x7ffc));
    region(c, 1, kAxiMem + 0x9000, kEn | size(12));
    v.truth("region 0", c.m.noncacheable(kAxiMem + 0x7000));
    v.truth("region 1", c.m.noncacheable(kAxiMem + 0x9000));
    v.truth("between", !c.m.noncacheable(kAxiMem + 0x8000));
  }
}

}  // namespace

void test_excl() {
  begin_group("excl");
  atomics_uncached();
  page5();
  match();
}

}  // namespace ibtest
