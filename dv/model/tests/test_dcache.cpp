// test_dcache.cpp: cacheable AXI memory (architecture sections 5 and 6) and Zicbom with menvcfg
// (RISC-V CMO specification): atomics on AXI memory (disabled D-cache: test_excl.cpp), cbo.* below
// M-mode under menvcfg.CBIE and CBCFE, the data a cbo.inval, an invalidate-all or a reset may
// drop, loads past a disabled D-cache, the DC_BUSY flag of a whole-cache operation and the
// reservation. The DUT records are written by hand.
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kBlk = kAxiMem + 0x1000;  // a 32-byte block of AXI memory
constexpr uint32_t kLw = 2;
constexpr uint32_t kCboInval = 0x0000a00fu;  // cbo.inval (x1)
constexpr uint32_t kCboClean = 0x0010a00fu;  // cbo.clean (x1)
constexpr uint32_t kCboFlush = 0x0020a00fu;  // cbo.flush (x1)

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

// A load record: lw x3, 0(x1) at pc reading word from addr.
Retire lw_rec(uint32_t pc, uint32_t addr, uint32_t word) {
  Retire r = ret(pc, I(0, RA, kLw, X3, LOAD), 3, word, pc + 4);
  r.mem_valid = 1;
  r.mem_addr = addr;
  r.mem_be = 0xf;
  r.mem_rdata = word;
  return r;
}

// sw x2, 0(x1) with x1 = addr, x2 = data (stand-alone step).
void sw(Cpu& c, uint32_t addr, uint32_t data) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, data);
  c.exec32(S(0, SP, RA, 2));
}

// A CBO on x1 = addr (stand-alone step).
StepOut cbo(Cpu& c, uint32_t insn, uint32_t addr) {
  c.m.set_reg(1, addr);
  return c.exec32(insn);
}

// csrw csr, x1 with x1 = val (stand-alone step).
void csrw(Cpu& c, uint32_t csr, uint32_t val) {
  c.m.set_reg(1, val);
  c.exec32(CSR(1, csr, RA, X0));
}

// Drops to U-mode at the next pc (mepc = pc + 8 after the csrw, MPP = U). PMP entry 0 first
// covers every address with R, W and X (without a matching entry U-mode has no access).
void to_user(Cpu& c) {
  c.m.csr_poke(0x3b0, 0x1fffffffu);  // pmpaddr0: NAPOT, 2**32 bytes
  c.m.csr_poke(0x3a0, 0x1fu);        // pmpcfg0 entry 0: NAPOT, R, W, X
  csrw(c, 0x341, c.m.pc() + 8);
  c.exec32(kMret);
}

void atomics() {
  {
    Vec v("amoadd.w on AXI memory with the D-cache enabled");
    Cpu c;
    c.m.mem_write32(kBlk, 5);
    c.m.set_reg(1, kBlk);
    c.m.set_reg(2, 3);
    StepOut o = c.exec32(AMO(0x00, SP, RA, X3));
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("rd", c.m.reg(3), 5);
    v.eq("mem", c.m.mem_read32(kBlk), 8);
  }
  {
    Vec v("lr/sc on AXI memory succeeds");
    Cpu c;
    c.m.set_reg(1, kBlk + 4);
    c.m.set_reg(2, 9);
    c.exec32(AMO(0x02, 0, RA, X3));
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc result", c.m.reg(3), 0);
    v.eq("mem", c.m.mem_read32(kBlk + 4), 9);
  }
}

void envcfg() {
  {
    Vec v("menvcfg.CBIE = 10 (reserved) is written as 00");
    Cpu c;
    csrw(c, 0x30a, 0x20);
    v.eq("menvcfg", c.csr(0x30a), 0);
  }
  {
    Vec v("cbo.clean in U-mode is illegal with CBCFE = 0");
    Cpu c;
    to_user(c);
    exc_vec(v, cbo(c, kCboClean, kBlk), ibref::kExcIllegal, kCboClean);
  }
  {
    Vec v("cbo.flush in U-mode with CBCFE = 1 retires");
    Cpu c;
    csrw(c, 0x30a, 0x40);
    to_user(c);
    StepOut o = cbo(c, kCboFlush, kBlk);
    v.eq("kind", o.rec.kind, ibref::kRetInsn);
    v.eq("mem_valid", o.rec.mem_valid, 0);
    v.eq("cbo_op", o.cbo_op, 2);
  }
  {
    Vec v("cbo.inval in U-mode with CBIE = 01 is a flush: dirty data kept");
    Cpu c;
    sw(c, kBlk, 0x1234);
    csrw(c, 0x30a, 0x10);
    to_user(c);
    StepOut o = cbo(c, kCboInval, kBlk + 5);
    v.eq("cbo_op", o.cbo_op, 2);
    v.truth("byte known", !c.m.axi_unknown(kBlk));
    v.truth("block clean", !c.m.axi_dirty(kBlk));
  }
  {
    Vec v("cbo.inval in U-mode with CBIE = 11 invalidates: dirty data may be lost");
    Cpu c;
    sw(c, kBlk, 0x1234);
    csrw(c, 0x30a, 0x30);
    to_user(c);
    StepOut o = cbo(c, kCboInval, kBlk + 5);
    v.eq("cbo_op", o.cbo_op, 3);
    v.truth("first byte unknown", c.m.axi_unknown(kBlk));
    v.truth("last byte unknown", c.m.axi_unknown(kBlk + 31));
    v.truth("next block known", !c.m.axi_unknown(kBlk + 32));
  }
  {
    Vec v("cbo.inval in U-mode with CBIE = 00 is illegal");
    Cpu c;
    csrw(c, 0x30a, 0x40);
    to_user(c);
    exc_vec(v, cbo(c, kCboInval, kBlk), ibref::kExcIllegal, kCboInval);
  }
}

void dropped_data() {
  {
    Vec v("cbo.inval of a clean block keeps it known");
    Cpu c;
    sw(c, kBlk, 1);
    cbo(c, kCboClean, kBlk);
    cbo(c, kCboInval, kBlk);
    v.truth("known", !c.m.axi_unknown(kBlk));
  }
  {
    Vec v("cbo.inval of a TCM address has no effect");
    Cpu c;
    sw(c, kDtcm, 1);
    StepOut o = cbo(c, kCboInval, kDtcm);
    v.eq("cbo_op", o.cbo_op, 0);
    v.truth("known", !c.m.axi_unknown(kDtcm));
  }
  {
    Vec v("after cbo.inval of a dirty block a load may return the backing word, then adopted");
    Cpu c;
    c.m.mem_write32(kBlk, 0x11111111u);
    sw(c, kBlk, 0x22222222u);
    cbo(c, kCboInval, kBlk);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.put32(pc + 4, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk);
    c.m.set_backing32(kBlk, 0x11111111u);
    v.eq("backing value", c.m.check(lw_rec(pc, kBlk, 0x11111111u), false, 0), 0);
    v.truth("adopted", !c.m.axi_unknown(kBlk));
    v.eq("model memory", c.m.mem_read32(kBlk), 0x11111111u);
    c.m.set_backing32(kBlk, 0x11111111u);
    v.truth("now exact", c.m.check(lw_rec(pc + 4, kBlk, 0x22222222u), false, 0) != 0);
  }
  {
    Vec v("after cbo.inval of a dirty block the model's value is accepted too");
    Cpu c;
    sw(c, kBlk + 8, 0x33u);
    cbo(c, kCboInval, kBlk);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk + 8);
    c.m.set_backing32(kBlk + 8, 0x44u);
    v.eq("model value", c.m.check(lw_rec(pc, kBlk + 8, 0x33u), false, 0), 0);
  }
  {
    Vec v("after cbo.inval a value that is neither is a mismatch");
    Cpu c;
    sw(c, kBlk + 8, 0x33u);
    cbo(c, kCboInval, kBlk);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk + 8);
    c.m.set_backing32(kBlk + 8, 0x44u);
    v.truth("mismatch", c.m.check(lw_rec(pc, kBlk + 8, 0x55u), false, 0) != 0);
  }
  {
    Vec v("the backing word is not used without set_backing32 for that word");
    Cpu c;
    sw(c, kBlk + 8, 0x33u);
    cbo(c, kCboInval, kBlk);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk + 8);
    c.m.set_backing32(kBlk + 12, 0x44u);
    v.truth("mismatch", c.m.check(lw_rec(pc, kBlk + 8, 0x44u), false, 0) != 0);
  }
  {
    Vec v("a store after cbo.inval makes the byte known");
    Cpu c;
    sw(c, kBlk, 1);
    cbo(c, kCboInval, kBlk);
    sw(c, kBlk, 2);
    v.truth("stored word known", !c.m.axi_unknown(kBlk));
    v.truth("other word unknown", c.m.axi_unknown(kBlk + 4));
  }
  {
    Vec v("invalidate-all: every possibly dirty block may be lost");
    Cpu c;
    sw(c, kBlk, 1);
    sw(c, kBlk + 0x2000, 2);
    StepOut o = cbo(c, kCboClean, kBlk + 0x2000);
    csrw(c, 0x7c0, 0x33);  // op 3, both caches enabled
    v.truth("dirty block unknown", c.m.axi_unknown(kBlk));
    v.truth("cleaned block known", !c.m.axi_unknown(kBlk + 0x2000));
    v.eq("clean op", o.cbo_op, 1);
  }
  {
    Vec v("clean-all and flush-all keep data; a later invalidate-all loses nothing");
    Cpu c;
    sw(c, kBlk, 1);
    csrw(c, 0x7c0, 0x23);  // clean-all
    sw(c, kBlk + 64, 1);
    csrw(c, 0x7c0, 0x43);  // flush-all
    csrw(c, 0x7c0, 0x33);
    v.truth("known", !c.m.axi_unknown(kBlk) && !c.m.axi_unknown(kBlk + 64));
  }
  {
    Vec v("a reset loses possibly dirty blocks");
    Cpu c;
    sw(c, kBlk, 1);
    c.m.reset(0, 0);
    v.truth("unknown", c.m.axi_unknown(kBlk + 3));
  }
  {
    Vec v("with the D-cache disabled a load of a dirty block may read memory, not adopted");
    Cpu c;
    c.m.mem_write32(kBlk, 7);
    sw(c, kBlk, 8);
    csrw(c, 0x7c0, 0x1);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk);
    c.m.set_backing32(kBlk, 7);
    v.eq("backing accepted", c.m.check(lw_rec(pc, kBlk, 7), false, 0), 0);
    v.eq("model keeps the dirty data", c.m.mem_read32(kBlk), 8);
  }
  {
    Vec v("with the D-cache enabled a clean block reads exactly");
    Cpu c;
    c.m.mem_write32(kBlk, 7);
    const uint32_t pc = c.m.pc();
    c.put32(pc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kBlk);
    c.m.set_backing32(kBlk, 9);
    v.truth("mismatch", c.m.check(lw_rec(pc, kBlk, 9), false, 0) != 0);
  }
}

void busy_and_reservation() {
  const uint32_t rd_ctl = CSR(2, 0x7c0, X0, X6);  // csrr x6, mcachectl
  {
    Vec v("DC_BUSY read from the DUT while a whole-cache operation runs, then must stay 0");
    Cpu c;
    csrw(c, 0x7c0, 0x43);  // flush-all
    const uint32_t pc = c.m.pc();
    c.put32(pc, rd_ctl);
    c.put32(pc + 4, rd_ctl);
    c.put32(pc + 8, rd_ctl);
    v.eq("busy", c.m.check(ret(pc, rd_ctl, 6, 0x203, pc + 4), false, 0), 0);
    v.eq("done", c.m.check(ret(pc + 4, rd_ctl, 6, 0x3, pc + 8), false, 0), 0);
    v.truth("busy again", c.m.check(ret(pc + 8, rd_ctl, 6, 0x203, pc + 12), false, 0) != 0);
  }
  {
    Vec v("DC_BUSY without an operation is a mismatch");
    Cpu c;
    c.put32(0, rd_ctl);
    v.truth("mismatch", c.m.check(ret(0, rd_ctl, 6, 0x203, 4), false, 0) != 0);
  }
  {
    Vec v("a store during an invalidate-all may be lost until DC_BUSY reads 0");
    Cpu c;
    csrw(c, 0x7c0, 0x33);
    sw(c, kBlk, 5);
    v.truth("unknown", c.m.axi_unknown(kBlk));
    const uint32_t pc = c.m.pc();
    c.put32(pc, rd_ctl);
    c.m.check(ret(pc, rd_ctl, 6, 0x3, pc + 4), false, 0);
    sw(c, kBlk, 6);
    v.truth("known after the walk", !c.m.axi_unknown(kBlk));
  }
  {
    Vec v("a whole-cache operation clears a reservation in AXI memory");
    Cpu c;
    c.m.set_reg(1, kBlk);
    c.exec32(AMO(0x02, 0, RA, X3));
    csrw(c, 0x7c0, 0x23);
    c.m.set_reg(1, kBlk);
    c.m.set_reg(2, 1);
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc fails", c.m.reg(3), 1);
  }
  {
    Vec v("a whole-cache operation keeps a reservation in DTCM");
    Cpu c;
    c.m.set_reg(1, kDtcm + 0x40);
    c.exec32(AMO(0x02, 0, RA, X3));
    csrw(c, 0x7c0, 0x43);
    c.m.set_reg(1, kDtcm + 0x40);
    c.m.set_reg(2, 1);
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc succeeds", c.m.reg(3), 0);
  }
  {
    Vec v("cbo.flush of the reserved block clears the reservation");
    Cpu c;
    c.m.set_reg(1, kBlk + 4);
    c.exec32(AMO(0x02, 0, RA, X3));
    cbo(c, kCboFlush, kBlk + 16);
    c.m.set_reg(1, kBlk + 4);
    c.m.set_reg(2, 1);
    c.exec32(AMO(0x03, SP, RA, X3));
    v.eq("sc fails", c.m.reg(3), 1);
  }
}

}  // namespace

void test_dcache() {
  begin_group("dcache");
  atomics();
  envcfg();
  dropped_data();
  busy_and_reservation();
}

}  // namespace ibtest
