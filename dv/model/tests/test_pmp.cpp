// test_pmp.cpp: physical memory protection (RISC-V Privileged specification, PMP chapter;
// architecture section 7): address matching OFF, TOR (entry 0 from address 0), NA4 and NAPOT
// (8 bytes to 4 GiB), R/W/X, the lock bit in M-mode, the lowest-numbered match, U-mode denied
// without a match, MPRV/MPP, fetch per halfword, AMO/LR/SC and cache-block
// operations, WARL legalization and the channel configuration's four entries. Expected values
// are worked out by hand from the specification.
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kPmpCfg0 = 0x3a0;
constexpr uint32_t kPmpAddr0 = 0x3b0;
constexpr uint8_t R = 0x01, W = 0x02, Xp = 0x04, L = 0x80;
constexpr uint8_t kTor = 0x08, kNa4 = 0x10, kNapot = 0x18;
constexpr uint32_t kLw = 2, kLb = 0, kSw = 2, kSb = 0;
constexpr uint32_t kUserPc = 0x400;  // U-mode code; entry 0 of most vectors makes it executable

// Sets pmpaddr[e] and the pmpcfg byte of entry e (other bytes of that pmpcfg kept).
void entry(Cpu& c, unsigned e, uint32_t addr, uint8_t cfg) {
  c.m.csr_poke(kPmpAddr0 + e, addr);
  const uint32_t reg = kPmpCfg0 + e / 4;
  const uint32_t old = c.csr(reg);
  const unsigned sh = 8 * (e % 4);
  c.m.csr_poke(reg, (old & ~(0xffu << sh)) | (static_cast<uint32_t>(cfg) << sh));
}

// NAPOT pmpaddr of a region of 2**size_log2 bytes (size_log2 >= 3) at base.
uint32_t napot(uint32_t base, unsigned size_log2) {
  return static_cast<uint32_t>((static_cast<uint64_t>(base) >> 2) |
                               ((1ull << (size_log2 - 3)) - 1u));
}

// Enters U-mode at kUserPc (mret with MPP = U after reset).
void to_user(Cpu& c) {
  c.m.csr_poke(0x341, kUserPc);
  c.exec32(kMret);
}

// Entry 15 (ftl) or 3 (channel): NAPOT over the ITCM with X, the code of U-mode vectors.
void user_code(Cpu& c, unsigned last = 15) { entry(c, last, napot(0, 17), kNapot | R | Xp); }

StepOut ld(Cpu& c, uint32_t f3, uint32_t addr) {
  c.m.set_reg(1, addr);
  return c.exec32(I(0, RA, f3, X3, LOAD));
}
StepOut st(Cpu& c, uint32_t f3, uint32_t addr) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, 0x5a5a5a5au);
  return c.exec32(S(0, SP, RA, f3));
}
StepOut amo(Cpu& c, uint32_t f5, uint32_t addr) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, 1);
  return c.exec32(AMO(f5, f5 == 0x02 ? 0u : static_cast<uint32_t>(SP), RA, X3));
}

void ok_vec(Vec& v, const StepOut& o, const char* what) {
  if (o.rec.kind != ibref::kRetInsn) {
    v.truth(what, false);
    v.eq("cause", o.rec.cause, 0);
  }
}

void no_match() {
  {
    Vec v("U-mode without a matching entry: fetch denied");
    Cpu c;
    to_user(c);
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcInsnAccess, kUserPc);
  }
  {
    Vec v("U-mode without a matching entry: load and store denied");
    Cpu c;
    user_code(c);
    to_user(c);
    exc_vec(v, ld(c, kLw, kDtcm), ibref::kExcLoadAccess, kDtcm);
    to_user(c);
    exc_vec(v, st(c, kSw, kDtcm + 4), ibref::kExcStoreAccess, kDtcm + 4);
  }
  {
    Vec v("M-mode without a matching entry: allowed");
    Cpu c;
    entry(c, 0, napot(kDtcm, 3), kNapot);  // no permission, unlocked, other address
    ok_vec(v, ld(c, kLw, kDtcm + 0x100), "load retires");
    ok_vec(v, st(c, kSw, kDtcm + 0x100), "store retires");
  }
  {
    Vec v("unlocked entry without permissions does not restrict M-mode");
    Cpu c;
    entry(c, 0, napot(kDtcm, 12), kNapot);
    ok_vec(v, ld(c, kLw, kDtcm), "load retires");
    ok_vec(v, st(c, kSw, kDtcm), "store retires");
  }
}

void tor() {
  {
    Vec v("TOR entry 0: [0, pmpaddr0 << 2)");
    Cpu c;
    entry(c, 0, (kDtcm + 0x100) >> 2, kTor | R | W | Xp);
    user_code(c);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0xfc), "load below the top");
    exc_vec(v, ld(c, kLw, kDtcm + 0x100), ibref::kExcLoadAccess, kDtcm + 0x100);
  }
  {
    Vec v("TOR entry 1: [pmpaddr0 << 2, pmpaddr1 << 2), entry 0 OFF");
    Cpu c;
    c.m.csr_poke(kPmpAddr0, (kDtcm + 0x40) >> 2);  // entry 0 OFF: only its address is used
    entry(c, 1, (kDtcm + 0x80) >> 2, kTor | R);
    user_code(c);
    to_user(c);
    exc_vec(v, ld(c, kLw, kDtcm + 0x3c), ibref::kExcLoadAccess, kDtcm + 0x3c);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x40), "load at the bottom");
    ok_vec(v, ld(c, kLb, kDtcm + 0x7f), "byte load at the last byte");
    exc_vec(v, ld(c, kLw, kDtcm + 0x80), ibref::kExcLoadAccess, kDtcm + 0x80);
    to_user(c);
    exc_vec(v, st(c, kSw, kDtcm + 0x40), ibref::kExcStoreAccess, kDtcm + 0x40);
  }
  {
    Vec v("TOR with the lower bound at or above the upper matches nothing");
    Cpu c;
    c.m.csr_poke(kPmpAddr0, (kDtcm + 0x80) >> 2);
    entry(c, 1, (kDtcm + 0x80) >> 2, kTor | R | W);
    entry(c, 2, napot(kDtcm, 12), kNapot | R);
    user_code(c);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x80), "load decided by entry 2");
    exc_vec(v, st(c, kSw, kDtcm + 0x7c), ibref::kExcStoreAccess, kDtcm + 0x7c);
  }
}

void na4_napot() {
  {
    Vec v("NA4: the four bytes at pmpaddr << 2");
    Cpu c;
    entry(c, 0, (kDtcm + 0x20) >> 2, kNa4 | R | W);
    user_code(c);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x20), "word");
    ok_vec(v, st(c, kSb, kDtcm + 0x23), "last byte");
    exc_vec(v, ld(c, kLb, kDtcm + 0x24), ibref::kExcLoadAccess, kDtcm + 0x24);
    to_user(c);
    exc_vec(v, ld(c, kLb, kDtcm + 0x1f), ibref::kExcLoadAccess, kDtcm + 0x1f);
  }
  {
    Vec v("NAPOT 8 bytes");
    Cpu c;
    entry(c, 0, napot(kDtcm + 0x18, 3), kNapot | R);
    v.eq("encoding", c.csr(kPmpAddr0), 0x04000006u);
    user_code(c);
    to_user(c);
    exc_vec(v, ld(c, kLw, kDtcm + 0x14), ibref::kExcLoadAccess, kDtcm + 0x14);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x18), "first word");
    ok_vec(v, ld(c, kLw, kDtcm + 0x1c), "second word");
    exc_vec(v, ld(c, kLw, kDtcm + 0x20), ibref::kExcLoadAccess, kDtcm + 0x20);
  }
  {
    Vec v("NAPOT 4 KiB (pmpaddr = base >> 2 | 0x1ff)");
    Cpu c;
    entry(c, 0, (kDtcm >> 2) | 0x1ffu, kNapot | R | W);
    user_code(c);
    to_user(c);
    ok_vec(v, st(c, kSw, kDtcm), "first word");
    ok_vec(v, st(c, kSw, kDtcm + 0xffc), "last word");
    exc_vec(v, st(c, kSw, kDtcm + 0x1000), ibref::kExcStoreAccess, kDtcm + 0x1000);
  }
  {
    Vec v("NAPOT 4 GiB (pmpaddr = 0x1fffffff) covers every address");
    Cpu c;
    entry(c, 0, 0x1fffffffu, kNapot | R | W | Xp);
    to_user(c);
    ok_vec(v, c.exec32(kNop), "fetch");
    ok_vec(v, ld(c, kLw, kDtcm), "DTCM load");
    ok_vec(v, st(c, kSw, kPeriph + 0x10), "device store");
    ok_vec(v, ld(c, kLw, 0xfffffffcu), "top word (unmapped: not a PMP fault)");
  }
  {
    Vec v("NAPOT with every bit set: 2**35 bytes, covers every address");
    Cpu c;
    entry(c, 0, 0xffffffffu, kNapot | R | Xp);
    to_user(c);
    ok_vec(v, ld(c, kLw, 0x80000000u), "load");
    exc_vec(v, st(c, kSw, kDtcm), ibref::kExcStoreAccess, kDtcm);
  }
}

void priority_and_lock() {
  {
    Vec v("lowest-numbered match wins");
    Cpu c;
    entry(c, 0, (kDtcm + 0x10) >> 2, kNa4);  // no permission
    entry(c, 1, napot(kDtcm, 8), kNapot | R | W);
    user_code(c);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x0c), "word below");
    exc_vec(v, ld(c, kLw, kDtcm + 0x10), ibref::kExcLoadAccess, kDtcm + 0x10);
    to_user(c);
    ok_vec(v, ld(c, kLw, kDtcm + 0x14), "word above");
  }
  {
    Vec v("a higher-numbered entry with fewer permissions does not restrict");
    Cpu c;
    entry(c, 0, napot(kDtcm, 8), kNapot | R | W);
    entry(c, 1, (kDtcm + 0x10) >> 2, kNa4);
    user_code(c);
    to_user(c);
    ok_vec(v, st(c, kSw, kDtcm + 0x10), "store");
  }
  {
    Vec v("locked entry applies to M-mode");
    Cpu c;
    entry(c, 0, napot(kDtcm, 5), kNapot | L | R);
    ok_vec(v, ld(c, kLw, kDtcm), "load");
    exc_vec(v, st(c, kSw, kDtcm + 0x1c), ibref::kExcStoreAccess, kDtcm + 0x1c);
  }
  {
    Vec v("locked entry without X denies M-mode fetch");
    Cpu c;
    entry(c, 0, napot(0x800, 11), kNapot | L | R);
    c.m.reset(0, 0);  // reset clears the PMP entries
    v.eq("pmpcfg0 after reset", c.csr(kPmpCfg0), 0);
    entry(c, 0, napot(0x800, 11), kNapot | L | R);
    c.m.set_reg(1, 0x800);
    c.exec32(I(0, RA, 0, X0, JALR));
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcInsnAccess, 0x800);
  }
  {
    Vec v("locked entry: writes to its pmpcfg and pmpaddr ignored");
    Cpu c;
    entry(c, 2, 0x1234, kNa4 | L | R);
    entry(c, 2, 0x5678, kNapot | R | W | Xp);
    v.eq("pmpcfg0 byte 2", (c.csr(kPmpCfg0) >> 16) & 0xffu, kNa4 | L | R);
    v.eq("pmpaddr2", c.csr(kPmpAddr0 + 2), 0x1234);
  }
  {
    Vec v("locked TOR entry: pmpaddr of the entry below is locked, its pmpcfg is not");
    Cpu c;
    c.m.csr_poke(kPmpAddr0 + 4, 0x100);
    entry(c, 5, 0x200, kTor | L | R);
    c.m.csr_poke(kPmpAddr0 + 4, 0x150);
    entry(c, 4, 0x150, kNa4 | R);
    v.eq("pmpaddr4", c.csr(kPmpAddr0 + 4), 0x100);
    v.eq("pmpcfg1 byte 0", c.csr(kPmpCfg0 + 1) & 0xffu, kNa4 | R);
  }
  {
    Vec v("locked NAPOT entry does not lock the pmpaddr below");
    Cpu c;
    entry(c, 1, 0x200, kNapot | L);
    c.m.csr_poke(kPmpAddr0, 0x77);
    v.eq("pmpaddr0", c.csr(kPmpAddr0), 0x77);
  }
}

void partial_and_kinds() {
  {
    Vec v("cache-block operation: the granule at rs1 decides, not the rest of the block");
    Cpu c;
    entry(c, 0, (kDtcm + 0x48) >> 2, kNa4 | L);  // no permission, in the same block
    c.m.set_reg(1, kDtcm + 0x44);
    ok_vec(v, c.exec32(0x0010a00fu), "cbo.clean beside the entry");  // cbo.clean
    c.m.set_reg(1, kDtcm + 0x4a);
    exc_vec(v, c.exec32(0x0010a00fu), ibref::kExcStoreAccess, kDtcm + 0x4a);
  }

  {
    Vec v("cache-block operation allowed with R only (load or store permitted)");
    Cpu c;
    entry(c, 0, napot(kDtcm, 5), kNapot | L | R);
    c.m.set_reg(1, kDtcm + 0x08);
    ok_vec(v, c.exec32(0x0020a00fu), "cbo.flush");  // cbo.flush
  }
  {
    Vec v("X without R: fetch allowed, load denied");
    Cpu c;
    entry(c, 0, napot(0, 17), kNapot | Xp);
    to_user(c);
    exc_vec(v, ld(c, kLw, 0x100), ibref::kExcLoadAccess, 0x100);
  }
  {
    Vec v("R without X: fetch denied");
    Cpu c;
    entry(c, 0, napot(0, 17), kNapot | R);
    to_user(c);
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, kUserPc);
  }
  {
    Vec v("AMO needs R and W; LR needs R; SC needs W");
    Cpu c;
    entry(c, 0, napot(kDtcm, 6), kNapot | R);
    entry(c, 1, napot(kDtcm + 0x40, 6), kNapot | R | W);
    user_code(c);
    to_user(c);
    exc_vec(v, amo(c, 0x00, kDtcm + 8), ibref::kExcStoreAccess, kDtcm + 8);
    to_user(c);
    ok_vec(v, amo(c, 0x02, kDtcm + 8), "lr.w");
    exc_vec(v, amo(c, 0x03, kDtcm + 8), ibref::kExcStoreAccess, kDtcm + 8);
    to_user(c);
    ok_vec(v, amo(c, 0x01, kDtcm + 0x48), "amoswap in the RW entry");
  }
  {
    Vec v("fetch per halfword: a 32-bit instruction whose second half is not executable");
    Cpu c;
    entry(c, 0, (kUserPc + 6) >> 2, kTor | Xp);  // [0, kUserPc + 4): [.., 0x404)
    to_user(c);
    c.put16(kUserPc, 0x0001);      // c.nop at 0x400
    c.put16(kUserPc + 2, 0x0013);  // addi at 0x402: its upper half at 0x404 is outside
    c.put16(kUserPc + 4, 0x0000);
    ok_vec(v, c.m.step(), "c.nop");
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcInsnAccess, kUserPc + 4);
  }
  {
    Vec v("fetch per halfword: compressed instruction at the last executable halfword");
    Cpu c;
    entry(c, 0, (kUserPc + 4) >> 2, kTor | Xp);
    to_user(c);
    c.put16(kUserPc, 0x0001);
    c.put16(kUserPc + 2, 0x0001);
    ok_vec(v, c.m.step(), "first");
    ok_vec(v, c.m.step(), "second");
    exc_vec(v, c.m.step(), ibref::kExcInsnAccess, kUserPc + 4);
  }
  {
    Vec v("fetch per halfword: a 32-bit instruction across two NA4 entries");
    Cpu c;
    entry(c, 0, kUserPc >> 2, kNa4 | Xp);
    entry(c, 1, (kUserPc + 4) >> 2, kNa4 | Xp);
    to_user(c);
    c.put16(kUserPc, 0x0001);
    c.put32(kUserPc + 2, kNop);
    ok_vec(v, c.m.step(), "c.nop");
    ok_vec(v, c.m.step(), "nop across the entries");
    v.eq("pc", c.m.pc(), kUserPc + 6);
  }
}

void mprv() {
  {
    Vec v("MPRV with MPP = U: M-mode loads and stores checked as U");
    Cpu c;
    c.m.csr_poke(0x744, 0x8);  // NMIE = 1 (Smrnmi: MPRV has no effect while NMIE = 0)
    entry(c, 0, napot(kDtcm, 6), kNapot | R);
    c.m.csr_poke(0x300, 0x00020000u);  // MPRV, MPP = U
    ok_vec(v, ld(c, kLw, kDtcm), "load in the R entry");
    exc_vec(v, st(c, kSw, kDtcm), ibref::kExcStoreAccess, kDtcm);
    c.m.csr_poke(0x300, 0x00020000u);
    exc_vec(v, ld(c, kLw, kDtcm + 0x40), ibref::kExcLoadAccess, kDtcm + 0x40);
  }
  {
    Vec v("MPRV does not apply to fetch");
    Cpu c;
    c.m.csr_poke(0x744, 0x8);
    c.m.csr_poke(0x300, 0x00020000u);
    ok_vec(v, c.exec32(kNop), "M-mode fetch without an entry");
  }
  {
    Vec v("MPRV with MPP = M: M-mode rules");
    Cpu c;
    c.m.csr_poke(0x744, 0x8);
    c.m.csr_poke(0x300, 0x00021800u);
    ok_vec(v, st(c, kSw, kDtcm), "store");
  }
  {
    Vec v("MPRV ignored while mnstatus.NMIE = 0");
    Cpu c;
    c.m.csr_poke(0x300, 0x00020000u);
    ok_vec(v, ld(c, kLw, kDtcm), "load");
  }
  {
    Vec v("MPRV applies to AMOs");
    Cpu c;
    c.m.csr_poke(0x744, 0x8);
    c.m.csr_poke(0x300, 0x00020000u);
    exc_vec(v, amo(c, 0x01, kDtcm), ibref::kExcStoreAccess, kDtcm);
  }
}

void warl_and_channel() {
  {
    Vec v("pmpcfg R = 0, W = 1 legalized: W cleared, A and X kept");
    Cpu c;
    entry(c, 1, 0x10, kTor | W | Xp);
    v.eq("pmpcfg0 byte 1", (c.csr(kPmpCfg0) >> 8) & 0xffu, kTor | Xp);
  }
  {
    Vec v("NA4 selectable (granularity 4 bytes) and pmpaddr fully writable");
    Cpu c;
    entry(c, 3, 0xffffffffu, kNa4 | R);
    v.eq("pmpcfg0 byte 3", c.csr(kPmpCfg0) >> 24, kNa4 | R);
    v.eq("pmpaddr3", c.csr(kPmpAddr0 + 3), 0xffffffffu);
  }
  {
    Vec v("channel: four entries; entry 4 does not exist");
    Cpu c(1);
    c.m.reset(0, 0);
    entry(c, 4, 0x1fffffffu, kNapot | R | W | Xp);
    v.eq("pmpcfg1", c.csr(kPmpCfg0 + 1), 0);
    entry(c, 3, napot(0, 13), kNapot | R | Xp);
    to_user(c);
    exc_vec(v, ld(c, kLw, kDtcm), ibref::kExcLoadAccess, kDtcm);
    to_user(c);
    ok_vec(v, ld(c, kLw, 0x10), "ITCM load through entry 3");
  }
}

void check_records() {
  {
    Vec v("check(): a PMP load fault matches; a retired load where the model faults does not");
    Cpu c;
    user_code(c);
    to_user(c);
    c.put32(kUserPc, I(0, RA, kLw, X3, LOAD));
    c.m.set_reg(1, kDtcm);
    Retire r;
    r.kind = ibref::kRetExc;
    r.pc = kUserPc;
    r.insn = I(0, RA, kLw, X3, LOAD);
    r.priv = ibref::kPrivU;
    r.cause = ibref::kExcLoadAccess;
    r.tval = kDtcm;
    r.next_pc = 0x100;
    v.eq("match", c.m.check(r, false, 0), 0);
    to_user(c);
    v.eq("model back in U at the load", c.m.pc(), kUserPc);
    c.put32(kUserPc, I(0, RA, kLw, X3, LOAD));
    Retire q;
    q.kind = ibref::kRetInsn;
    q.pc = kUserPc;
    q.insn = I(0, RA, kLw, X3, LOAD);
    q.priv = ibref::kPrivU;
    q.rd_we = 1;
    q.rd = 3;
    q.mem_valid = 1;
    q.mem_addr = kDtcm;
    q.mem_be = 0xf;
    q.next_pc = kUserPc + 4;
    v.truth("mismatch reported", c.m.check(q, false, 0) != 0);
    v.truth("message names the kind",
            c.m.last_error().find("kind expected exception") != std::string::npos);
  }
}

}  // namespace

void test_pmp() {
  begin_group("pmp");
  no_match();
  tor();
  na4_napot();
  priority_and_lock();
  partial_and_kinds();
  mprv();
  warl_and_channel();
  check_records();
}

}  // namespace ibtest
