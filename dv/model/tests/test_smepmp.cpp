// test_smepmp.cpp: the Smepmp extension ("PMP Enhancements for memory access and execution
// prevention on Machine mode", version 1.0) on the ftl configuration: the truth table of
// mseccfg.MML for every L/R/W/X encoding, for loads, stores and fetches in M-mode and U-mode;
// MML's M-mode fetch without a match; MMWP (M-mode denied without a match); RLB (locked rules
// writable while set, RLB refused once cleared with a rule locked); MML and MMWP sticky; the
// pmpcfg writes ignored under MML (a locked rule with X, a locked shared-code rule) and the
// R = 0, W = 1 encoding kept under MML. Expected values are typed from that specification's
// truth table and rules, not taken from the model.
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kMseccfg = 0x747;
constexpr uint32_t kMml = 1u << 0, kMmwp = 1u << 1, kRlb = 1u << 2;
constexpr uint32_t kPmpCfg0 = 0x3a0;
constexpr uint32_t kPmpAddr0 = 0x3b0;
constexpr uint8_t R = 0x01, W = 0x02, Xp = 0x04, L = 0x80, kNapot = 0x18;
constexpr uint32_t kLw = 2, kSw = 2;
constexpr uint32_t kCodeM = 0x0;      // M-mode code of the vectors: [0, 0x400)
constexpr uint32_t kCodeU = 0x400;    // U-mode code: [0x400, 0x800)
constexpr uint32_t kFetchAt = 0x1000;  // fetch target: rule under test on [0x1000, 0x2000)
constexpr uint32_t kDataAt = kDtcm + 0x100;  // data target: rule under test on the DTCM page

uint32_t napot(uint32_t base, unsigned size_log2) {
  return static_cast<uint32_t>((static_cast<uint64_t>(base) >> 2) |
                               ((1ull << (size_log2 - 3)) - 1u));
}

void entry(Cpu& c, unsigned e, uint32_t addr, uint8_t cfg) {
  c.m.csr_poke(kPmpAddr0 + e, addr);
  const uint32_t reg = kPmpCfg0 + e / 4;
  const uint32_t old = c.csr(reg);
  const unsigned sh = 8 * (e % 4);
  c.m.csr_poke(reg, (old & ~(0xffu << sh)) | (static_cast<uint32_t>(cfg) << sh));
}

uint8_t cfg_of(Cpu& c, unsigned e) {
  return static_cast<uint8_t>(c.csr(kPmpCfg0 + e / 4) >> (8 * (e % 4)));
}

// The truth table of the Smepmp specification (mseccfg.MML = 1), typed per encoding LRWX as
// the permissions of M-mode and of U-mode ("r", "w", "x" letters).
struct Row {
  unsigned lrwx;
  const char* m;
  const char* u;
};
constexpr Row kTable[16] = {
    {0x0, "", ""},     {0x1, "", "x"},    {0x2, "rw", "r"},  {0x3, "rw", "rw"},
    {0x4, "", "r"},    {0x5, "", "rx"},   {0x6, "", "rw"},   {0x7, "", "rwx"},
    {0x8, "", ""},     {0x9, "x", ""},    {0xa, "x", "x"},   {0xb, "rx", "x"},
    {0xc, "r", ""},    {0xd, "rx", ""},   {0xe, "rw", ""},   {0xf, "r", "r"},
};

bool has(const char* p, char k) {
  for (; *p; ++p) {
    if (*p == k) return true;
  }
  return false;
}

uint8_t cfg_byte(unsigned lrwx) {
  uint8_t v = kNapot;
  if (lrwx & 8u) v |= L;
  if (lrwx & 4u) v |= R;
  if (lrwx & 2u) v |= W;
  if (lrwx & 1u) v |= Xp;
  return v;
}

// A model with mseccfg.RLB set, the code rules (entry 14: M-mode read/execute over kCodeM,
// entry 15: U-mode read/execute over kCodeU), mseccfg = MML | RLB | extra, then entry 0 = the
// rule under test at base over 4 KiB.
void setup(Cpu& c, uint32_t base, uint8_t cfg, uint32_t extra = 0) {
  c.m.csr_poke(kMseccfg, kRlb);
  entry(c, 14, napot(kCodeM, 10), kNapot | L | R | Xp);
  entry(c, 15, napot(kCodeU, 10), kNapot | R | Xp);
  c.m.csr_poke(kMseccfg, kMml | kRlb | extra);  // before entry 0: R = 0, W = 1 is kept
  entry(c, 0, napot(base, 12), cfg);
}

void to_user(Cpu& c, uint32_t pc) {
  c.m.csr_poke(0x341, pc);
  c.exec32(kMret);
}

StepOut ld(Cpu& c, uint32_t addr) {
  c.m.set_reg(1, addr);
  return c.exec32(I(0, RA, kLw, X3, LOAD));
}
StepOut st(Cpu& c, uint32_t addr) {
  c.m.set_reg(1, addr);
  c.m.set_reg(2, 0x5a5a5a5au);
  return c.exec32(S(0, SP, RA, kSw));
}

void expect(Vec& v, const StepOut& o, bool allowed, uint32_t cause, uint32_t tval) {
  if (allowed) {
    v.eq("kind (allowed)", o.rec.kind, ibref::kRetInsn);
  } else {
    exc_vec(v, o, cause, tval);
  }
}

void truth_table() {
  for (const Row& row : kTable) {
    const uint8_t cfg = cfg_byte(row.lrwx);
    char name[32];
    std::snprintf(name, sizeof name, "MML LRWX=%u%u%u%u", (row.lrwx >> 3) & 1,
                  (row.lrwx >> 2) & 1, (row.lrwx >> 1) & 1, row.lrwx & 1);
    {
      Vec v(std::string(name) + ": M-mode load, store");
      Cpu c;
      setup(c, kDtcm, cfg);
      v.eq("pmpcfg0 byte 0 stored", cfg_of(c, 0), cfg);
      expect(v, ld(c, kDataAt), has(row.m, 'r'), ibref::kExcLoadAccess, kDataAt);
      Cpu c2;
      setup(c2, kDtcm, cfg);
      expect(v, st(c2, kDataAt + 4), has(row.m, 'w'), ibref::kExcStoreAccess, kDataAt + 4);
    }
    {
      Vec v(std::string(name) + ": U-mode load, store");
      Cpu c;
      setup(c, kDtcm, cfg);
      to_user(c, kCodeU);
      expect(v, ld(c, kDataAt), has(row.u, 'r'), ibref::kExcLoadAccess, kDataAt);
      Cpu c2;
      setup(c2, kDtcm, cfg);
      to_user(c2, kCodeU);
      expect(v, st(c2, kDataAt + 4), has(row.u, 'w'), ibref::kExcStoreAccess, kDataAt + 4);
    }
    {
      Vec v(std::string(name) + ": M-mode and U-mode fetch");
      Cpu c;
      setup(c, kFetchAt, cfg);
      c.put32(kFetchAt, kNop);
      c.m.dbg_set_pc(kFetchAt);
      expect(v, c.m.step(), has(row.m, 'x'), ibref::kExcInsnAccess, kFetchAt);
      Cpu c2;
      setup(c2, kFetchAt, cfg);
      c2.put32(kFetchAt, kNop);
      to_user(c2, kFetchAt);
      expect(v, c2.m.step(), has(row.u, 'x'), ibref::kExcInsnAccess, kFetchAt);
    }
  }
}

void no_match() {
  {
    Vec v("MML without MMWP: M-mode load and store without a match allowed, fetch denied");
    Cpu c;
    setup(c, kFetchAt, cfg_byte(0x8));  // a rule elsewhere (locked inaccessible)
    expect(v, ld(c, kDataAt), true, 0, 0);
    expect(v, st(c, kDataAt), true, 0, 0);
    c.put32(0x3000, kNop);
    c.m.dbg_set_pc(0x3000);
    expect(v, c.m.step(), false, ibref::kExcInsnAccess, 0x3000);
  }
  {
    Vec v("MML without MMWP: U-mode load without a match denied");
    Cpu c;
    setup(c, kFetchAt, cfg_byte(0x8));
    to_user(c, kCodeU);
    expect(v, ld(c, kDataAt), false, ibref::kExcLoadAccess, kDataAt);
  }
  {
    Vec v("MMWP alone: M-mode load, store and fetch without a match denied");
    Cpu c;
    entry(c, 15, napot(kCodeM, 10), kNapot | L | R | Xp);  // M code (locked R/X, no MML)
    c.m.csr_poke(kMseccfg, kMmwp);
    v.eq("mseccfg", c.csr(kMseccfg), kMmwp);
    expect(v, ld(c, kDataAt), false, ibref::kExcLoadAccess, kDataAt);
    expect(v, st(c, kDataAt), false, ibref::kExcStoreAccess, kDataAt);
    c.put32(0x3000, kNop);
    c.m.dbg_set_pc(0x3000);
    expect(v, c.m.step(), false, ibref::kExcInsnAccess, 0x3000);
  }
  {
    Vec v("MMWP alone: an unlocked matching rule still applies only to U-mode (M allowed)");
    Cpu c;
    entry(c, 15, napot(kCodeM, 10), kNapot | L | R | Xp);
    entry(c, 0, napot(kDtcm, 12), kNapot);  // unlocked, no permission
    c.m.csr_poke(kMseccfg, kMmwp);
    expect(v, ld(c, kDataAt), true, 0, 0);
  }
  {
    Vec v("MMWP with MML: M-mode load without a match denied");
    Cpu c;
    setup(c, kFetchAt, cfg_byte(0x8), kMmwp);
    expect(v, ld(c, kDataAt), false, ibref::kExcLoadAccess, kDataAt);
  }
}

void sticky_and_rlb() {
  {
    Vec v("MML and MMWP are sticky: a write of 0 leaves them set");
    Cpu c;
    setup(c, kDtcm, cfg_byte(0xe), kMmwp);
    c.m.csr_poke(kMseccfg, 0);
    v.eq("mseccfg MML, MMWP", c.csr(kMseccfg) & (kMml | kMmwp), kMml | kMmwp);
  }
  {
    Vec v("RLB set with no rule locked, cleared, set again (no rule locked)");
    Cpu c;
    c.m.csr_poke(kMseccfg, kRlb);
    v.eq("set", c.csr(kMseccfg), kRlb);
    c.m.csr_poke(kMseccfg, 0);
    v.eq("cleared", c.csr(kMseccfg), 0);
    c.m.csr_poke(kMseccfg, kRlb);
    v.eq("set again", c.csr(kMseccfg), kRlb);
  }
  {
    Vec v("RLB set: a locked rule's pmpcfg and pmpaddr can be written");
    Cpu c;
    c.m.csr_poke(kMseccfg, kRlb);
    entry(c, 2, napot(kDtcm, 12), kNapot | L | R);
    entry(c, 2, napot(kDtcm + 0x1000, 12), kNapot | L | R | W);
    v.eq("pmpcfg", cfg_of(c, 2), kNapot | L | R | W);
    v.eq("pmpaddr", c.csr(kPmpAddr0 + 2), napot(kDtcm + 0x1000, 12));
  }
  {
    Vec v("RLB cleared with a rule locked: the rule is locked and RLB cannot be set again");
    Cpu c;
    c.m.csr_poke(kMseccfg, kRlb);
    entry(c, 2, napot(kDtcm, 12), kNapot | L | R);
    c.m.csr_poke(kMseccfg, 0);
    v.eq("RLB cleared", c.csr(kMseccfg), 0);
    c.m.csr_poke(kMseccfg, kRlb);
    v.eq("RLB refused", c.csr(kMseccfg), 0);
    entry(c, 2, napot(kDtcm + 0x1000, 12), kNapot | L | R | W);
    v.eq("pmpcfg unchanged", cfg_of(c, 2), kNapot | L | R);
    v.eq("pmpaddr unchanged", c.csr(kPmpAddr0 + 2), napot(kDtcm, 12));
  }
  {
    Vec v("RLB 0 without a locked rule: setting RLB with a locked disabled entry refused");
    Cpu c;
    c.m.csr_poke(kPmpCfg0, L);  // entry 0 locked, A = OFF
    c.m.csr_poke(kMseccfg, kRlb);
    v.eq("RLB refused", c.csr(kMseccfg), 0);
  }
}

void mml_writes() {
  // Under MML without RLB a write adding a locked rule with X or a locked shared-code rule is
  // ignored; the other encodings are written.
  for (unsigned lrwx = 0; lrwx < 16; ++lrwx) {
    const bool ignored = (lrwx & 8u) && lrwx != 0xf && ((lrwx & 1u) || (lrwx & 6u) == 2u);
    char name[96];
    std::snprintf(name, sizeof name, "MML without RLB: pmpcfg write LRWX=%u%u%u%u %s",
                  (lrwx >> 3) & 1, (lrwx >> 2) & 1, (lrwx >> 1) & 1, lrwx & 1,
                  ignored ? "ignored" : "written");
    Vec v(name);
    Cpu c;
    c.m.csr_poke(kMseccfg, kRlb);
    entry(c, 14, napot(kCodeM, 10), kNapot | L | R | Xp);
    c.m.csr_poke(kMseccfg, kMml);  // RLB cleared with entry 14 locked
    v.eq("mseccfg", c.csr(kMseccfg), kMml);
    entry(c, 3, napot(kDtcm, 12), cfg_byte(lrwx));
    v.eq("pmpcfg byte", cfg_of(c, 3), ignored ? 0 : cfg_byte(lrwx));
  }
  {
    Vec v("without MML: R = 0, W = 1 is reserved (W cleared); with MML it is kept");
    Cpu c;
    entry(c, 3, napot(kDtcm, 12), kNapot | W);
    v.eq("pmpcfg without MML", cfg_of(c, 3), kNapot);
    Cpu c2;
    c2.m.csr_poke(kMseccfg, kRlb);
    entry(c2, 14, napot(kCodeM, 10), kNapot | L | R | Xp);
    c2.m.csr_poke(kMseccfg, kMml | kRlb);
    entry(c2, 3, napot(kDtcm, 12), kNapot | W);
    v.eq("pmpcfg with MML", cfg_of(c2, 3), kNapot | W);
  }
}

void deciding_entry() {
  Vec v("deciding entry (cover points): lowest-numbered match, -1 without, -2 partial");
  Cpu c;
  entry(c, 2, napot(kDtcm, 12), kNapot | R);
  entry(c, 5, napot(kDtcm, 13), kNapot | R | W);
  v.eq("entry 2 first", static_cast<uint32_t>(c.m.pmp_match_entry(kDtcm + 0x10, 4)), 2);
  v.eq("entry 5 above entry 2", static_cast<uint32_t>(c.m.pmp_match_entry(kDtcm + 0x1010, 4)),
       5);
  v.eq("no match", static_cast<uint32_t>(c.m.pmp_match_entry(kDtcm + 0x4000, 4)),
       static_cast<uint32_t>(-1));
  v.eq("partial", static_cast<uint32_t>(c.m.pmp_match_entry(kDtcm + 0x1ffe, 4)),
       static_cast<uint32_t>(-2));
}

}  // namespace

void test_smepmp() {
  begin_group("smepmp");
  truth_table();
  no_match();
  sticky_and_rlb();
  mml_writes();
  deciding_entry();
}

}  // namespace ibtest
