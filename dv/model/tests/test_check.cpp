// test_check.cpp: the comparison of DUT retirement records (IbRef::check and the DPI-C
// functions): matches, each kind of mismatch, resynchronization, values taken from the DUT, and
// interrupt records. The DUT records are written by hand.
#include <string>

#include "ib_ref_test.h"

extern "C" {
int ib_ref_select(unsigned int inst);
void ib_ref_init(int cfg_id);
void ib_ref_reset(unsigned int boot_pc, unsigned int hart_id);
void ib_ref_mem_write8(unsigned int addr, unsigned char data);
unsigned char ib_ref_mem_read8(unsigned int addr);
void ib_ref_dma_write8(unsigned int addr, unsigned char data);
void ib_ref_set_irq(unsigned int mip_ext, unsigned int ext_id, unsigned int nmi);
int ib_ref_check(unsigned int kind, unsigned int pc, unsigned int insn, unsigned int priv,
                 unsigned int cause, unsigned int tval, unsigned int nmi, unsigned int rd_we,
                 unsigned int rd, unsigned int rd_wdata, unsigned int mem_valid,
                 unsigned int mem_we, unsigned int mem_addr, unsigned int mem_be,
                 unsigned int mem_wdata, unsigned int mem_rdata, unsigned int next_pc,
                 unsigned int dev_rdata_valid, unsigned int dev_rdata);
const char* ib_ref_last_error();
unsigned int ib_ref_get_pc();
unsigned int ib_ref_get_reg(unsigned int idx);
unsigned long long ib_ref_retired();
}

namespace ibtest {

namespace {

// Retirement record of an instruction that writes rd.
Retire ret(uint32_t pc, uint32_t insn, uint32_t rd, uint32_t val, uint32_t next) {
  Retire r;
  r.kind = ibref::kRetInsn;
  r.pc = pc;
  r.insn = insn;
  r.priv = ibref::kPrivM;
  r.rd_we = rd != 0;
  r.rd = rd;
  r.rd_wdata = val;
  r.next_pc = next;
  return r;
}

bool has(const std::string& s, const char* sub) { return s.find(sub) != std::string::npos; }

const uint32_t kAddi5 = I(7, X0, 0, X5, OPIMM);    // addi x5, x0, 7
const uint32_t kAddi6 = I(1, X5, 0, X6, OPIMM);    // addi x6, x5, 1
const uint32_t kSw = S(0, X5, RA, 2);              // sw x5, 0(x1)
const uint32_t kLwDev = I(0, RA, 2, X6, LOAD);     // lw x6, 0(x1)
const uint32_t kRdcycle = CSR(2, 0xb00, X0, X6);   // csrr x6, mcycle
const uint32_t kRdmip = CSR(2, 0x344, X0, X6);     // csrr x6, mip

void basic() {
  {
    Vec v("matching record");
    Cpu c;
    c.put32(0, kAddi5);
    v.eq("result", c.m.check(ret(0, kAddi5, 5, 7, 4), false, 0), 0);
    v.eq("retired", c.m.retired(), 1);
    v.eq("pc", c.m.pc(), 4);
  }
  {
    Vec v("rd_wdata mismatch is reported and resynchronized");
    Cpu c;
    c.put32(0, kAddi5);
    c.put32(4, kAddi6);
    v.truth("mismatch", c.m.check(ret(0, kAddi5, 5, 8, 4), false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "rd_wdata expected 0x00000007 got 0x00000008"));
    v.truth("message pc", has(c.m.last_error(), "pc 0x00000000"));
    v.eq("x5 from the DUT", c.m.reg(5), 8);
    v.eq("next matches", c.m.check(ret(4, kAddi6, 6, 9, 8), false, 0), 0);
  }
  {
    Vec v("pc mismatch: reported, model continues at the DUT pc");
    Cpu c;
    c.put32(0, kAddi5);
    c.put32(8, kAddi5);
    v.eq("one field", c.m.check(ret(8, kAddi5, 5, 7, 12), false, 0), 1);
    v.truth("message", has(c.m.last_error(), "pc expected 0x00000000 got 0x00000008"));
    v.eq("pc", c.m.pc(), 12);
  }
  {
    Vec v("rd_we mismatch");
    Cpu c;
    c.put32(0, kAddi5);
    Retire r = ret(0, kAddi5, 0, 0, 4);
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "rd_we"));
    v.eq("x5 follows the DUT", c.m.reg(5), 0);
  }
  {
    Vec v("next_pc mismatch resynchronizes the pc");
    Cpu c;
    c.put32(0, kAddi5);
    v.truth("mismatch", c.m.check(ret(0, kAddi5, 5, 7, 0x40), false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "next_pc"));
    v.eq("pc", c.m.pc(), 0x40);
  }
  {
    Vec v("insn mismatch: the DUT's bits are executed");
    Cpu c;
    c.put32(0, kNop);
    v.eq("one field", c.m.check(ret(0, kAddi5, 5, 7, 4), false, 0), 1);
    v.truth("message", has(c.m.last_error(), "insn expected 0x00000013"));
    v.eq("x5", c.m.reg(5), 7);
  }
  {
    Vec v("record of kind none is refused");
    Cpu c;
    Retire r;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
  }
}

void kinds() {
  {
    Vec v("matching exception record");
    Cpu c;
    c.put32(0, kEcall);
    Retire r;
    r.kind = ibref::kRetExc;
    r.insn = kEcall;
    r.priv = ibref::kPrivM;
    r.cause = 11;
    r.next_pc = 0x100;
    v.eq("result", c.m.check(r, false, 0), 0);
    v.eq("retired", c.m.retired(), 0);
  }
  {
    Vec v("DUT retires what the model traps: DUT adopted");
    Cpu c;
    c.put32(0, 0xffffffffu);
    Retire r = ret(0, 0xffffffffu, 0, 0, 4);
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "kind expected exception"));
    v.eq("pc", c.m.pc(), 4);
  }
  {
    Vec v("DUT traps what the model retires: DUT trap adopted");
    Cpu c;
    c.put32(0, kNop);
    Retire r;
    r.kind = ibref::kRetExc;
    r.insn = kNop;
    r.priv = ibref::kPrivM;
    r.cause = 2;
    r.tval = kNop;
    r.next_pc = 0x100;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "kind expected retired"));
    v.eq("mcause", c.csr(0x342), 2);
    v.eq("pc", c.m.pc(), 0x100);
  }
  {
    Vec v("exception cause mismatch");
    Cpu c;
    c.put32(0, kEbreak);
    Retire r;
    r.kind = ibref::kRetExc;
    r.insn = kEbreak;
    r.priv = ibref::kPrivM;
    r.cause = 3;
    r.tval = 4;
    r.next_pc = 0x100;
    v.eq("one field", c.m.check(r, false, 0), 1);
    v.truth("message", has(c.m.last_error(), "tval expected 0x00000000 got 0x00000004"));
  }
}

void memory() {
  {
    Vec v("store record matches");
    Cpu c;
    c.put32(0, kSw);
    c.m.set_reg(1, kDtcm + 4);
    c.m.set_reg(5, 0xcafe);
    Retire r = ret(0, kSw, 0, 0, 4);
    r.mem_valid = 1;
    r.mem_we = 1;
    r.mem_addr = kDtcm + 4;
    r.mem_be = 0xf;
    r.mem_wdata = 0xcafe;
    v.eq("result", c.m.check(r, false, 0), 0);
    v.eq("mem", c.m.mem_read32(kDtcm + 4), 0xcafe);
  }
  {
    Vec v("store data mismatch: memory follows the DUT");
    Cpu c;
    c.put32(0, kSw);
    c.m.set_reg(1, kDtcm + 4);
    c.m.set_reg(5, 0xcafe);
    Retire r = ret(0, kSw, 0, 0, 4);
    r.mem_valid = 1;
    r.mem_we = 1;
    r.mem_addr = kDtcm + 4;
    r.mem_be = 0xf;
    r.mem_wdata = 0xbeef;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "mem_wdata"));
    v.eq("mem", c.m.mem_read32(kDtcm + 4), 0xbeef);
  }
  {
    Vec v("load data mismatch");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm, 0x1234);
    Retire r = ret(0, kLwDev, 6, 0x1234, 4);
    r.mem_valid = 1;
    r.mem_addr = kDtcm;
    r.mem_be = 0xf;
    r.mem_rdata = 0x1235;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "mem_rdata"));
  }
  {
    Vec v("device load takes the bus-monitor data");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kPeriph);
    Retire r = ret(0, kLwDev, 6, 0x5555aaaau, 4);
    r.mem_valid = 1;
    r.mem_addr = kPeriph;
    r.mem_be = 0xf;
    r.mem_rdata = 0x12345678u;  // not compared for a device
    v.eq("result", c.m.check(r, true, 0x5555aaaau), 0);
  }
  {
    Vec v("device load without bus-monitor data fails");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kPeriph);
    Retire r = ret(0, kLwDev, 6, 0x5555aaaau, 4);
    r.mem_valid = 1;
    r.mem_addr = kPeriph;
    r.mem_be = 0xf;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "bus-monitor"));
  }
  {
    Vec v("SC failure in the cacheable region is accepted");
    Cpu c;
    using ibref::region_bit;
    c.m.set_regions(region_bit(ibref::kRegionItcm),
                    region_bit(ibref::kRegionDtcm) | region_bit(ibref::kRegionAxiMem));
    const uint32_t lr = AMO(0x02, 0, RA, X6);
    const uint32_t sc = AMO(0x03, X5, RA, X6);
    c.put32(0, lr);
    c.put32(4, sc);
    c.m.set_reg(1, kAxiMem);
    c.m.mem_write32(kAxiMem, 3);
    Retire r1 = ret(0, lr, 6, 3, 4);
    r1.mem_valid = 1;
    r1.mem_addr = kAxiMem;
    r1.mem_be = 0xf;
    r1.mem_rdata = 3;
    v.eq("lr", c.m.check(r1, false, 0), 0);
    v.eq("sc fails", c.m.check(ret(4, sc, 6, 1, 8), false, 0), 0);
  }
  {
    Vec v("SC failure in DTCM with a valid reservation is a mismatch");
    Cpu c;
    const uint32_t lr = AMO(0x02, 0, RA, X6);
    const uint32_t sc = AMO(0x03, X5, RA, X6);
    c.put32(0, lr);
    c.put32(4, sc);
    c.m.set_reg(1, kDtcm);
    Retire r1 = ret(0, lr, 6, 0, 4);
    r1.mem_valid = 1;
    r1.mem_addr = kDtcm;
    r1.mem_be = 0xf;
    v.eq("lr", c.m.check(r1, false, 0), 0);
    v.truth("sc", c.m.check(ret(4, sc, 6, 1, 8), false, 0) != 0);
  }
}

// Exception record of a load access fault at addr (the load is at pc 0).
Retire load_fault(uint32_t insn, uint32_t addr) {
  Retire r;
  r.kind = ibref::kRetExc;
  r.insn = insn;
  r.priv = ibref::kPrivM;
  r.cause = ibref::kExcLoadAccess;
  r.tval = addr;
  r.next_pc = 0x100;
  return r;
}

// Records of lw x6, 0(x1) and of LR / SC on x1 (SC writes x5).
Retire load_rec(uint32_t pc, uint32_t insn, uint32_t addr, uint32_t val) {
  Retire r = ret(pc, insn, 6, val, pc + 4);
  r.mem_valid = 1;
  r.mem_addr = addr;
  r.mem_be = 0xf;
  r.mem_rdata = val;
  return r;
}

void dma_races() {
  const uint32_t lr = AMO(0x02, 0, RA, X6);
  const uint32_t sc = AMO(0x03, X5, RA, X6);
  {
    Vec v("load may read the value from before a recent DMA write");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm, 0x11111111u);
    c.m.set_irq(0, 0, 0);
    c.m.dma_write8(kDtcm + 1, 0x22);
    c.m.set_irq(0, 0, 0);
    v.eq("old value accepted", c.m.check(load_rec(0, kLwDev, kDtcm, 0x11111111u), false, 0), 0);
    v.eq("x6", c.m.reg(6), 0x11111111u);
    v.eq("memory holds the DMA data", c.m.mem_read32(kDtcm), 0x11112211u);
  }
  {
    Vec v("load reading the new value after a DMA write matches");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm, 0x11111111u);
    c.m.dma_write8(kDtcm + 1, 0x22);
    v.eq("new value", c.m.check(load_rec(0, kLwDev, kDtcm, 0x11112211u), false, 0), 0);
  }
  {
    Vec v("old value after the DMA window is a mismatch");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm, 0x11111111u);
    c.m.dma_write8(kDtcm + 1, 0x22);
    for (int i = 0; i < 17; ++i) c.m.set_irq(0, 0, 0);
    v.truth("mismatch", c.m.check(load_rec(0, kLwDev, kDtcm, 0x11111111u), false, 0) != 0);
  }
  {
    Vec v("value no DMA write ever held is a mismatch");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm, 0x11111111u);
    c.m.dma_write8(kDtcm + 1, 0x22);
    v.truth("mismatch", c.m.check(load_rec(0, kLwDev, kDtcm, 0x11113311u), false, 0) != 0);
  }
  {
    Vec v("SC may fail after an LR that raced a DMA write into its granule");
    Cpu c;
    c.put32(0, lr);
    c.put32(4, sc);
    c.m.set_reg(1, kDtcm + 0x40);
    c.m.set_irq(0, 0, 0);
    c.m.dma_write8(kDtcm + 0x5c, 0x7);
    c.m.set_irq(0, 0, 0);
    v.eq("lr", c.m.check(load_rec(0, lr, kDtcm + 0x40, 0), false, 0), 0);
    v.eq("sc fails", c.m.check(ret(4, sc, 6, 1, 8), false, 0), 0);
  }
  {
    Vec v("SC after a DMA write reported after the LR must fail");
    Cpu c;
    c.put32(0, lr);
    c.put32(4, sc);
    c.m.set_reg(1, kDtcm + 0x40);
    v.eq("lr", c.m.check(load_rec(0, lr, kDtcm + 0x40, 0), false, 0), 0);
    c.m.dma_write8(kDtcm + 0x41, 0x7);
    Retire ok = ret(4, sc, 6, 0, 8);
    ok.mem_valid = 1;
    ok.mem_we = 1;
    ok.mem_addr = kDtcm + 0x40;
    ok.mem_be = 0xf;
    v.truth("success is a mismatch", c.m.check(ok, false, 0) != 0);
  }
}

void injected_errors() {
  {
    Vec v("load access fault without error injection is a mismatch");
    Cpu c;
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    v.truth("mismatch", c.m.check(load_fault(kLwDev, kDtcm), false, 0) != 0);
    v.eq("DUT trap adopted", c.csr(0x342), ibref::kExcLoadAccess);
  }
  {
    Vec v("load access fault at the load address is accepted under error injection");
    Cpu c;
    c.m.set_fault_injection(true);
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm + 8);
    v.eq("accepted", c.m.check(load_fault(kLwDev, kDtcm + 8), false, 0), 0);
    v.eq("mtval", c.csr(0x343), kDtcm + 8);
    v.eq("pc", c.m.pc(), 0x100);
  }
  {
    Vec v("injected fault at another address is a mismatch");
    Cpu c;
    c.m.set_fault_injection(true);
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm + 8);
    v.truth("mismatch", c.m.check(load_fault(kLwDev, kDtcm + 12), false, 0) != 0);
  }
  {
    Vec v("injected fault of the wrong kind (store fault on a load) is a mismatch");
    Cpu c;
    c.m.set_fault_injection(true);
    c.put32(0, kLwDev);
    c.m.set_reg(1, kDtcm);
    Retire r = load_fault(kLwDev, kDtcm);
    r.cause = ibref::kExcStoreAccess;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
  }
  {
    Vec v("injected instruction access fault at pc is accepted");
    Cpu c;
    c.m.set_fault_injection(true);
    c.put32(0, kAddi5);
    Retire r;
    r.kind = ibref::kRetExc;
    r.priv = ibref::kPrivM;
    r.cause = ibref::kExcInsnAccess;
    r.tval = 0;
    r.next_pc = 0x100;
    v.eq("accepted", c.m.check(r, false, 0), 0);
    v.eq("x5 unchanged", c.m.reg(5), 0);
  }
}

void taken_from_dut() {
  {
    Vec v("mcycle reads: accepted, then a backwards read fails");
    Cpu c;
    c.put32(0, kRdcycle);
    c.put32(4, kRdcycle);
    v.eq("first", c.m.check(ret(0, kRdcycle, 6, 100, 4), false, 0), 0);
    v.truth("second", c.m.check(ret(4, kRdcycle, 6, 50, 8), false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "expected >= 0x00000064"));
  }
  {
    Vec v("time: a store to the core-local registers drops the lower bound");
    const uint32_t rdtime = CSR(2, 0xc01, X0, X6);
    Cpu c;
    c.put32(0, rdtime);
    c.put32(4, kSw);
    c.put32(8, rdtime);
    c.put32(12, rdtime);
    c.m.set_reg(1, kLocal + 0x1000);  // MTIME
    v.eq("first read", c.m.check(ret(0, rdtime, 6, 1000, 4), false, 0), 0);
    Retire st = ret(4, kSw, 0, 0, 8);
    st.mem_valid = 1;
    st.mem_we = 1;
    st.mem_addr = kLocal + 0x1000;
    st.mem_be = 0xf;
    v.eq("store", c.m.check(st, false, 0), 0);
    v.eq("dev store recorded", c.m.dev_stores().size(), 1);
    v.eq("lower read after the store", c.m.check(ret(8, rdtime, 6, 10, 12), false, 0), 0);
    v.truth("backwards again", c.m.check(ret(12, rdtime, 6, 5, 16), false, 0) != 0);
  }
  {
    Vec v("mip read: recent input values are accepted");
    Cpu c;
    c.put32(0, kRdmip);
    c.put32(4, kRdmip);
    c.m.set_irq(0x80, 0, 0);
    c.m.set_irq(0, 0, 0);
    v.eq("MTIP seen recently", c.m.check(ret(0, kRdmip, 6, 0x80, 4), false, 0), 0);
    v.truth("MEIP never seen", c.m.check(ret(4, kRdmip, 6, 0x800, 8), false, 0) != 0);
  }
  {
    Vec v("interrupt record: enabled and pending, then disabled in the handler");
    Cpu c;
    c.m.set_reg(1, 0x80);
    c.exec32(CSR(1, 0x304, RA, X0));  // mie.MTIE
    c.m.set_reg(1, 0x8);
    c.exec32(CSR(1, 0x744, RA, X0));  // NMIE
    c.exec32(CSR(1, 0x300, RA, X0));  // MIE
    c.m.set_irq(0x80, 0, 0);
    Retire r;
    r.kind = ibref::kRetIntr;
    r.pc = 12;
    r.priv = ibref::kPrivM;
    r.cause = 0x80000007u;
    r.next_pc = 0x100;
    v.eq("taken", c.m.check(r, false, 0), 0);
    v.eq("mepc", c.csr(0x341), 12);
    r.pc = 0x100;
    v.truth("nested while MIE = 0", c.m.check(r, false, 0) != 0);
    v.truth("message", has(c.m.last_error(), "disabled"));
  }
  {
    Vec v("NMI record");
    Cpu c;
    c.m.set_reg(1, 0x8);
    c.exec32(CSR(1, 0x744, RA, X0));
    c.m.set_irq(0, 0, 1);
    Retire r;
    r.kind = ibref::kRetIntr;
    r.pc = 4;
    r.priv = ibref::kPrivM;
    r.nmi = 1;
    r.cause = 0x80000001u;
    r.next_pc = 0x80;
    v.eq("taken", c.m.check(r, false, 0), 0);
    v.eq("mncause", c.csr(0x742), 0x80000001u);
    v.eq("pc", c.m.pc(), 0x80);
  }
}

void dpi() {
  {
    Vec v("DPI: init, load, check, registers, retired");
    ib_ref_init(1);
    ib_ref_reset(0, 0);
    const uint32_t insn = kAddi5;
    for (unsigned b = 0; b < 4; ++b) {
      ib_ref_mem_write8(b, static_cast<unsigned char>(insn >> (8 * b)));
    }
    v.eq("read8", ib_ref_mem_read8(0), insn & 0xff);
    v.eq("check", ib_ref_check(1, 0, insn, 3, 0, 0, 0, 1, 5, 7, 0, 0, 0, 0, 0, 0, 4, 0, 0), 0);
    v.eq("pc", ib_ref_get_pc(), 4);
    v.eq("x5", ib_ref_get_reg(5), 7);
    v.eq("retired", ib_ref_retired(), 1);
    v.truth("mismatch", ib_ref_check(1, 4, 0, 3, 0, 0, 0, 1, 5, 7, 0, 0, 0, 0, 0, 0, 8, 0, 0) != 0);
    v.truth("message", std::string(ib_ref_last_error()).size() > 10);
  }
  {
    Vec v("DPI: dma write clears a reservation and writes memory");
    ib_ref_init(0);
    ib_ref_reset(0, 0);
    ib_ref_set_irq(0, 0, 0);
    ib_ref_dma_write8(kDtcm + 3, 0xab);
    v.eq("byte", ib_ref_mem_read8(kDtcm + 3), 0xab);
  }
  {
    Vec v("DPI: two instances (one per hart) keep their own state");
    v.eq("select 1", ib_ref_select(1), 0);
    ib_ref_init(0);
    ib_ref_reset(0x100, 1);
    ib_ref_mem_write8(kDtcm, 0x11);
    v.eq("select 0", ib_ref_select(0), 0);
    ib_ref_init(0);
    ib_ref_reset(0x200, 0);
    ib_ref_mem_write8(kDtcm, 0x22);
    v.eq("pc 0", ib_ref_get_pc(), 0x200);
    v.eq("byte 0", ib_ref_mem_read8(kDtcm), 0x22);
    v.eq("select 1 again", ib_ref_select(1), 0);
    v.eq("pc 1", ib_ref_get_pc(), 0x100);
    v.eq("byte 1", ib_ref_mem_read8(kDtcm), 0x11);
    v.truth("out of range refused", ib_ref_select(2) == -1);
    v.eq("still 1", ib_ref_get_pc(), 0x100);
    v.eq("back to 0", ib_ref_select(0), 0);
    v.eq("pc 0 again", ib_ref_get_pc(), 0x200);
  }
  {
    Vec v("DPI: an unknown configuration makes every check fail");
    ib_ref_init(7);
    v.truth("check fails",
            ib_ref_check(1, 0, 0, 3, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, 0, 0) != 0);
    v.truth("message", has(ib_ref_last_error(), "configuration"));
    ib_ref_init(0);
  }
}

}  // namespace

void test_check() {
  begin_group("check");
  basic();
  kinds();
  memory();
  taken_from_dut();
  injected_errors();
  dma_races();
  dpi();
}

}  // namespace ibtest
