// test_trace.cpp: the instruction-trace decoder and comparator on hand-made packet sequences.
// The words are built here field by field from the trace chapter's packet layouts (a test-side
// packer, independent of the decoder), over small programs placed in an image; the expected
// streams are worked out by hand from the chapter's encoding and decoding rules.
#include <string>
#include <vector>

#include "ib_ref_test.h"
#include "ib_trace_dec.h"

namespace ibtest {

namespace {

using ibtrace::Compare;
using ibtrace::Decoder;
using ibtrace::Ev;
using ibtrace::EvKind;
using ibtrace::Filter;
using ibtrace::Image;

// ---- packer (trace chapter, "Packet kinds") ----
constexpr uint32_t kH = 1u << 31;
uint32_t hdr(uint32_t kind, uint32_t pay) { return kH | (kind << 27) | (pay & 0x07ffffffu); }
uint32_t cont(uint32_t v) { return v & 0x7fffffffu; }

struct Words {
  std::vector<uint32_t> w;
  void sync(uint32_t pc, uint32_t priv, bool periodic = false) {
    w.push_back(hdr(1, (periodic ? 1u << 26 : 0u) | priv));
    w.push_back(cont(pc >> 1));
  }
  void bmap(const std::vector<int>& bits) {
    uint32_t v = 0;
    for (size_t i = 0; i < bits.size(); ++i) v |= static_cast<uint32_t>(bits[i] ? 1 : 0) << i;
    w.push_back(hdr(2, (static_cast<uint32_t>(bits.size()) << 22) | v));
  }
  void jump(uint32_t kind, uint32_t diff, bool force_long = false) {
    const int32_t d = static_cast<int32_t>(diff);
    if (!force_long && d >= -(1 << 26) && d <= (1 << 26) - 2) {
      w.push_back(hdr(kind, (diff >> 1) & 0x03ffffffu));
    } else {
      w.push_back(hdr(kind, 1u << 26));
      w.push_back(cont(diff >> 1));
    }
  }
  void trap(bool intr, bool nmi, uint32_t cause, uint32_t pc, uint32_t tval, uint32_t handler) {
    w.push_back(hdr(5, (nmi ? 1u << 26 : 0u) | (intr ? 1u << 25 : 0u) |
                           ((tval >> 31) << 24) | (cause & 0xffffu)));
    w.push_back(cont(pc >> 1));
    w.push_back(cont(tval));
    w.push_back(cont(handler >> 1));
  }
  void priv(uint32_t p) { w.push_back(hdr(6, p)); }
  void halt(uint32_t cause, uint32_t pc) {
    w.push_back(hdr(7, cause));
    w.push_back(cont(pc >> 1));
  }
  void resume() { w.push_back(hdr(8, 0)); }
  void overflow(uint32_t pc) {
    w.push_back(hdr(9, 0));
    w.push_back(cont(pc >> 1));
  }
  void gap(uint32_t reason, uint32_t pc) {
    w.push_back(hdr(10, reason));
    w.push_back(cont(pc >> 1));
  }
};

// ---- program ----
// 0x100 addi x1, x1, 1
// 0x104 beq x0, x0, +8        -> 0x10c (branch)
// 0x108 addi x2, x2, 1
// 0x10c c.nop                  (2 bytes)
// 0x10e c.beqz x8, +6          -> 0x114 (compressed branch)
// 0x110 jal x0, +8             -> 0x118 (forward jump: inferable)
// 0x114 c.nop
// 0x116 c.nop
// 0x118 jalr x0, 0(x5)         (indirect)
// 0x11c addi x3, x3, 1
// 0x120 jal x0, -0x20          -> 0x100 (backward jump: one bit)
// 0x124 ecall
// 0x128 mret
// 0x12c c.j 0                  (self loop: backward jump)
// 0x12e c.jr x1                (indirect, compressed)
// 0x200 handler: addi x4, x4, 1
// 0x204 mret
constexpr uint16_t kCNop = 0x0001;
// c.beqz x8, +6: funct3 110, offset[8|4:3] = 0|00 in 12:10, rs1' = 0 (x8) in 9:7,
// offset[7:6|2:1|5] = 00|11|0 in 6:2, op 01
constexpr uint16_t kCBeqz6 = 0xc000 | (0u << 7) | (0x6u << 2) | 0x1;
constexpr uint16_t kCJ0 = 0xa001;        // c.j 0
constexpr uint16_t kCJrX1 = 0x8082;      // c.jr x1 (c.ret)

void put16(Image& m, uint32_t a, uint16_t v) {
  m.write8(a, static_cast<uint8_t>(v));
  m.write8(a + 1, static_cast<uint8_t>(v >> 8));
}
void put32(Image& m, uint32_t a, uint32_t v) {
  for (unsigned i = 0; i < 4; ++i) m.write8(a + i, static_cast<uint8_t>(v >> (8 * i)));
}

Image program() {
  Image m;
  put32(m, 0x100, I(1, 1, 0, 1, OPIMM));
  put32(m, 0x104, B(8, 0, 0, 0));
  put32(m, 0x108, I(1, 2, 0, 2, OPIMM));
  put16(m, 0x10c, kCNop);
  put16(m, 0x10e, kCBeqz6);
  put32(m, 0x110, J(8, 0));
  put16(m, 0x114, kCNop);
  put16(m, 0x116, kCNop);
  put32(m, 0x118, I(0, 5, 0, 0, JALR));
  put32(m, 0x11c, I(1, 3, 0, 3, OPIMM));
  put32(m, 0x120, J(-0x20, 0));
  put32(m, 0x124, kEcall);
  put32(m, 0x128, kMret);
  put16(m, 0x12c, kCJ0);
  put16(m, 0x12e, kCJrX1);
  put32(m, 0x200, I(1, 4, 0, 4, OPIMM));
  put32(m, 0x204, kMret);
  return m;
}

Ev ins(uint32_t pc, uint32_t priv = 3) {
  Ev e;
  e.kind = EvKind::kInsn;
  e.pc = pc;
  e.priv = priv;
  return e;
}
Ev exc(uint32_t pc, uint32_t cause, uint32_t tval, uint32_t priv = 3) {
  Ev e = ins(pc, priv);
  e.kind = EvKind::kExc;
  e.cause = cause;
  e.tval = tval;
  return e;
}
Ev intr(uint32_t pc, uint32_t cause, bool nmi, uint32_t priv = 3) {
  Ev e = ins(pc, priv);
  e.kind = EvKind::kIntr;
  e.cause = cause;
  e.nmi = nmi ? 1 : 0;
  return e;
}
Ev halt(uint32_t pc, uint32_t cause) {
  Ev e = ins(pc);
  e.kind = EvKind::kHalt;
  e.cause = cause;
  return e;
}
Ev resume() {
  Ev e = ins(0);
  e.kind = EvKind::kResume;
  return e;
}
Ev stop(uint32_t reason, uint32_t pc) {
  Ev e = ins(pc);
  e.kind = EvKind::kStop;
  e.cause = reason;
  return e;
}
Ev lost(uint32_t cause, uint32_t pc) {
  Ev e = ins(pc);
  e.kind = EvKind::kGap;
  e.cause = cause;
  return e;
}

// The decoded events must be exactly `exp` (kind, pc, priv where known, cause, tval).
void expect_events(Vec& v, const Decoder& d, const std::vector<Ev>& exp) {
  v.eq("events", d.events().size(), exp.size());
  for (size_t i = 0; i < exp.size() && i < d.events().size(); ++i) {
    const Ev& g = d.events()[i];
    const Ev& e = exp[i];
    v.eq("kind", static_cast<uint32_t>(g.kind), static_cast<uint32_t>(e.kind));
    v.eq("pc", g.pc, e.pc);
    if (g.has_priv) v.eq("priv", g.priv, e.priv);
    if (e.kind == EvKind::kExc || e.kind == EvKind::kIntr || e.kind == EvKind::kHalt ||
        e.kind == EvKind::kStop || e.kind == EvKind::kGap) {
      v.eq("cause", g.cause, e.cause);
    }
    if (e.kind == EvKind::kExc || e.kind == EvKind::kIntr) v.eq("tval", g.tval, e.tval);
    if (e.kind == EvKind::kIntr) v.eq("nmi", g.nmi, e.nmi);
  }
}

void straight_and_branches() {
  Image m = program();
  {
    Vec v("SYNC, BMAP of two branches (taken, not taken), forward jump, JUMP, GAP flush");
    // 0x100, 0x104 taken -> 0x10c, 0x10e not taken (bit 0) -> 0x110 jal -> 0x118 jalr
    // (JUMP to 0x11c: D = 0x11c - 0x100), 0x11c, then GAP (flush) at 0x120.
    Words w;
    w.sync(0x100, 3);
    w.bmap({1, 0});
    w.jump(3, 0x1c);
    w.gap(2, 0x120);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x100), ins(0x104), ins(0x10c), ins(0x10e), ins(0x110), ins(0x118),
                         ins(0x11c), stop(2, 0x120)});
    v.eq("branch bits", d.stats.branch_bits, 2);
    v.eq("packets", d.stats.packets, 4);
  }
  {
    Vec v("backward jump: one bit; a loop twice round; long JUMP form");
    // 0x100 .. 0x11c as above with the first branch not taken (0x108 runs), 0x120 jal back
    // (bit 1), the second pass takes the branch; the jalr's targets are 0x11c, then 0x8000_0000
    // (a long difference from LAST = 0x11c).
    Image m2 = program();
    put32(m2, 0x80000000u, I(1, 1, 0, 1, OPIMM));
    Words w;
    w.sync(0x100, 3);
    w.bmap({0, 0});                // 0x104 not taken, 0x10e not taken
    w.jump(3, 0x1c);               // 0x118 -> 0x11c (LAST 0x100)
    w.bmap({1, 1, 1});             // 0x120 back, 0x104 taken, 0x10e taken -> 0x114
    w.jump(3, 0x80000000u - 0x11c);  // 0x118 -> 0x8000_0000 (LAST 0x11c)
    w.gap(2, 0x80000004u);
    Decoder d(&m2);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x100), ins(0x104), ins(0x108), ins(0x10c), ins(0x10e), ins(0x110),
                         ins(0x118), ins(0x11c), ins(0x120), ins(0x100), ins(0x104), ins(0x10c),
                         ins(0x10e), ins(0x114), ins(0x116), ins(0x118), ins(0x80000000u),
                         stop(2, 0x80000004u)});
    v.eq("long JUMP", d.stats.jump_long, 1);
    v.eq("the long form is two words", w.w.size(), 9);
  }
  {
    Vec v("self loop (c.j 0): one bit per pass, 22 bits per BMAP, then a compressed c.jr");
    Words w;
    w.sync(0x12c, 3);
    w.bmap(std::vector<int>(22, 1));
    w.bmap({1, 1});
    w.gap(0, 0x12c);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    v.eq("events", d.events().size(), 25);
    v.eq("all at 0x12c", d.events().size() > 23 ? d.events()[23].pc : 0, 0x12c);
    v.eq("stop reason filter", d.events().empty() ? 9 : d.events().back().cause, 0);
  }
  {
    Vec v("compressed indirect jump, short JUMP with a negative difference");
    Words w;
    w.sync(0x12e, 3);
    w.jump(3, static_cast<uint32_t>(0x100 - 0x12e));
    w.gap(2, 0x104);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x12e), ins(0x100), stop(2, 0x104)});
  }
}

void traps() {
  Image m = program();
  {
    Vec v("ECALL in U-mode: TRAP, PRIV M in the handler, RET to U-mode with PRIV U");
    // U-mode 0x11c, 0x120 jal back (bit), 0x100 .. 0x104 taken, 0x10c, 0x10e taken -> 0x114,
    // 0x116, 0x118 jalr -> 0x124 (ecall: D = 0x124 - 0x11c... LAST is the SYNC pc 0x11c).
    Words w;
    w.sync(0x11c, 0);
    w.bmap({1, 1, 1});
    w.jump(3, 0x124 - 0x11c);
    w.trap(false, false, 8, 0x124, 0, 0x200);
    w.priv(3);
    w.jump(4, 0x128 - 0x200);  // mret at 0x204 -> 0x128 (LAST = handler 0x200)
    w.priv(0);
    w.gap(3, 0x128);           // disabled before the mret at 0x128
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x11c, 0), ins(0x120, 0), ins(0x100, 0), ins(0x104, 0),
                         ins(0x10c, 0), ins(0x10e, 0), ins(0x114, 0), ins(0x116, 0),
                         ins(0x118, 0), exc(0x124, 8, 0, 0), ins(0x200), ins(0x204),
                         lost(3, 0x128)});
    v.eq("exceptions", d.stats.trap_exc, 1);
  }
  {
    Vec v("interrupt before an instruction, NMI in the handler, tval with bit 31");
    Words w;
    w.sync(0x100, 3);
    w.trap(true, false, 0x80000000u | 23, 0x100, 0, 0x200);
    w.trap(true, true, 0x80000000u | 0x77, 0x204, 0, 0x11c);
    w.trap(false, false, 2, 0x11c, 0x80001234u, 0x200);
    w.gap(2, 0x204);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {intr(0x100, 0x80000017u, false), ins(0x200),
                         intr(0x204, 0x80000077u, true), exc(0x11c, 2, 0x80001234u), ins(0x200),
                         stop(2, 0x204)});
    v.eq("nmi", d.stats.trap_nmi, 1);
    v.eq("interrupts", d.stats.trap_intr, 1);
  }
}

void debug_and_overflow() {
  Image m = program();
  {
    Vec v("halt, resume, a single step (RESUME, SYNC, record, HALT), halt while closed");
    Words w;
    w.sync(0x100, 3);
    w.halt(3, 0x104);  // halt request after 0x100
    w.resume();
    w.sync(0x104, 3);
    w.bmap({1});
    w.halt(4, 0x10c);  // step of 0x104 (taken)
    w.resume();
    w.halt(2, 0x10c);  // step onto a halting trigger: no record
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x100), halt(0x104, 3), resume(), ins(0x104), halt(0x10c, 4),
                         resume(), halt(0x10c, 2)});
  }
  {
    Vec v("OVERFLOW: the stretch ends at its pc, packets before the next SYNC are not used");
    Words w;
    w.sync(0x100, 3);
    w.bmap({1});
    w.overflow(0x10e);
    w.sync(0x11c, 3);
    w.gap(2, 0x120);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x100), ins(0x104), ins(0x10c), lost(ibtrace::kGapOverflow, 0x10e),
                         ins(0x11c), stop(2, 0x120)});
  }
  {
    Vec v("OVERFLOW while closed: a loss, no stretch");
    Words w;
    w.sync(0x100, 3);
    w.gap(0, 0x104);
    w.overflow(0x104);
    w.sync(0x11c, 3);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, false));
    expect_events(v, d, {ins(0x100), stop(0, 0x104), lost(ibtrace::kGapOverflow, 0x104)});
  }
  {
    Vec v("wrapped buffer: continuation words and packets before the first SYNC are skipped");
    Words w;
    w.w.push_back(cont(0x123));  // tail of an overwritten packet
    w.w.push_back(cont(0x456));
    w.bmap({1, 0});              // before any SYNC: not used
    w.jump(3, 0x40);
    w.sync(0x11c, 3, true);      // a periodic SYNC starts the decode
    w.gap(2, 0x120);
    Decoder d(&m);
    v.truth("decode", d.decode(w.w, true));
    expect_events(v, d, {ins(0x11c), stop(2, 0x120)});
    v.eq("skipped words", d.stats.skipped_words, 2);
    v.eq("skipped packets", d.stats.skipped_packets, 2);
  }
  {
    Vec v("periodic SYNC: taken as a stop point with LAST = its pc");
    Words w;
    Decoder d(&m);
    d.set_period(2);
    w.sync(0x100, 3);
    w.bmap({0, 0});
    w.jump(3, 0x1c);           // LAST 0x11c
    w.sync(0x11c, 3, true);    // NPKT = 2 = PERIOD
    w.bmap({1, 1, 1});
    w.jump(3, 0x11c - 0x11c);  // D from the periodic SYNC's pc
    w.gap(2, 0x120);
    v.truth("decode", d.decode(w.w, false));
    v.eq("events", d.events().size(), 18);
    v.eq("periodic", d.stats.sync_periodic, 1);
  }
}

// Decodings the chapter forbids: each must fail.
void errors() {
  Image m = program();
  struct Case {
    const char* name;
    Words w;
    bool any;
    unsigned period;
  };
  std::vector<Case> cases;
  {
    Case c{"continuation word first", {}, false, 0};
    c.w.w.push_back(cont(1));
    c.w.sync(0x100, 3);
    cases.push_back(c);
  }
  {
    Case c{"packet cut off at the end", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.w.pop_back();
    cases.push_back(c);
  }
  {
    Case c{"header inside a TRAP", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.trap(false, false, 2, 0x100, 0, 0x200);
    c.w.w[3] = kH | c.w.w[3];
    cases.push_back(c);
  }
  {
    Case c{"reserved kind 0xB", {}, false, 0};
    c.w.w.push_back(hdr(0xb, 0));
    cases.push_back(c);
  }
  {
    Case c{"BMAP COUNT 0", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.w.push_back(hdr(2, 0));
    cases.push_back(c);
  }
  {
    Case c{"BMAP bit above COUNT", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.w.push_back(hdr(2, (1u << 22) | 2u));
    cases.push_back(c);
  }
  {
    Case c{"long JUMP for a short difference", {}, false, 0};
    c.w.sync(0x118, 3);
    c.w.jump(3, 8, true);
    cases.push_back(c);
  }
  {
    Case c{"reserved SYNC bits", {}, false, 0};
    c.w.w.push_back(hdr(1, 0x100 | 3));
    c.w.w.push_back(cont(0x80));
    cases.push_back(c);
  }
  {
    Case c{"JUMP where a branch bit is due", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.jump(3, 0x1c);
    cases.push_back(c);
  }
  {
    Case c{"BMAP where a JUMP is due", {}, false, 0};
    c.w.sync(0x110, 3);
    c.w.bmap({1});
    cases.push_back(c);
  }
  {
    Case c{"branch bits left at an indirect jump", {}, false, 0};
    c.w.sync(0x10e, 3);
    c.w.bmap({0, 1});
    c.w.jump(3, 4);
    cases.push_back(c);
  }
  {
    Case c{"backward jump not taken", {}, false, 0};
    c.w.sync(0x120, 3);
    c.w.bmap({0});
    cases.push_back(c);
  }
  {
    Case c{"RET for an indirect jump", {}, false, 0};
    c.w.sync(0x118, 3);
    c.w.jump(4, 4);
    cases.push_back(c);
  }
  {
    Case c{"stop point never reached (TRAP pc passed)", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.trap(false, false, 2, 0x102, 0, 0x200);
    cases.push_back(c);
  }
  {
    Case c{"BMAP outside an open stream", {}, false, 0};
    c.w.bmap({1});
    cases.push_back(c);
  }
  {
    Case c{"start SYNC inside an open stream", {}, false, 0};
    c.w.sync(0x100, 3);
    c.w.sync(0x100, 3);
    cases.push_back(c);
  }
  {
    Case c{"periodic SYNC too early", {}, false, 4};
    c.w.sync(0x100, 3);
    c.w.bmap({1, 1});
    c.w.sync(0x110, 3, true);
    cases.push_back(c);
  }
  {
    Case c{"periodic SYNC missing", {}, false, 1};
    c.w.sync(0x12c, 3);
    for (int i = 0; i < 5; ++i) c.w.bmap(std::vector<int>(22, 1));
    cases.push_back(c);
  }
  {
    Case c{"walk leaves the image", {}, false, 0};
    c.w.sync(0x300, 3);
    c.w.bmap({1});
    cases.push_back(c);
  }
  for (const Case& c : cases) {
    Vec v(std::string("error: ") + c.name);
    Decoder d(&m);
    d.set_period(c.period);
    v.truth("decode fails", !d.decode(c.w.w, c.any));
    v.truth("with a message", !d.error().empty());
  }
}

// The comparison of decoded streams with expected ones.
void compare() {
  // Expected: 0x100, 0x104, 0x108, [0x10c untraced], 0x10e, halt, resume, 0x110, 0x118
  auto expected = [](Compare& c) {
    c.clear();
    uint64_t cyc = 10;
    for (uint32_t pc : {0x100u, 0x104u, 0x108u, 0x10cu, 0x10eu}) {
      Ev e = ins(pc);
      e.cycle = cyc++;
      e.traced = pc != 0x10cu;
      c.push_expected(e);
    }
    c.push_expected(halt(0x110, 3));
    c.push_expected(resume());
    c.push_expected(ins(0x110));
    c.push_expected(ins(0x118));
  };
  {
    Vec v("equal streams, strict start and end; untraced events skipped");
    Compare c;
    expected(c);
    std::vector<Ev> d = {ins(0x100), ins(0x104), ins(0x108), ins(0x10e), halt(0x110, 3),
                         resume(), ins(0x110), ins(0x118)};
    v.truth("run", c.run(d, true, true));
    v.eq("matched", c.n_matched, 8);
  }
  {
    Vec v("a missing instruction, a wrong pc, a wrong halt cause, a short stream: each fails");
    Compare c;
    expected(c);
    v.truth("missing", !c.run({ins(0x100), ins(0x108)}, true, false));
    v.truth("pc", !c.run({ins(0x100), ins(0x106)}, true, false));
    v.truth("halt cause", !c.run({ins(0x100), ins(0x104), ins(0x108), ins(0x10e), halt(0x110, 4)},
                                 true, false));
    v.truth("short with strict end", !c.run({ins(0x100), ins(0x104)}, true, true));
    v.truth("short without strict end", c.run({ins(0x100), ins(0x104)}, true, false));
    v.truth("untraced event decoded", !c.run({ins(0x100), ins(0x104), ins(0x108), ins(0x10c)},
                                             true, false));
    v.truth("strict start", !c.run({ins(0x104)}, true, false));
  }
  {
    Vec v("alignment at a window start and after an overflow gap");
    Compare c;
    expected(c);
    v.truth("window", c.run({ins(0x108), ins(0x10e)}, false, false));
    v.eq("skipped", c.n_skipped, 2);
    v.truth("gap", c.run({ins(0x100), lost(ibtrace::kGapOverflow, 0x104), ins(0x110),
                          ins(0x118)},
                         true, true));
    v.eq("gaps", c.n_gaps, 1);
    v.truth("nothing after the gap matches", !c.run({ins(0x100), lost(0x100, 0x104), ins(0x120)},
                                                    true, false));
    c.set_align_min_cycle(13);
    v.truth("alignment before the enable cycle refused", !c.run({ins(0x108)}, false, false));
  }
  {
    Vec v("a filter stop needs the next record outside the filter");
    Compare c;
    expected(c);
    v.truth("GAP filter after 0x108 (0x10c is outside)",
            c.run({ins(0x100), ins(0x104), ins(0x108), stop(0, 0x10c), ins(0x10e)}, true, false));
    v.truth("GAP filter after 0x104 (0x108 is inside)",
            !c.run({ins(0x100), ins(0x104), stop(0, 0x108)}, true, false));
    v.truth("GAP stop trigger without a stop chain",
            !c.run({ins(0x100), stop(1, 0x104)}, true, false));
  }
}

void filter() {
  auto rec = [](Filter& f, uint32_t pc, uint32_t priv, bool mv = false, bool we = false,
                uint32_t ma = 0) {
    Ev e = ins(pc, priv);
    f.decide(&e, mv, we, ma);
    return e;
  };
  {
    Vec v("disabled: nothing traced; privilege filter");
    Filter f;
    v.truth("disabled", !rec(f, 0x100, 3).traced);
    f.cfg.privu = false;
    f.set_enable(true);
    v.truth("M traced", rec(f, 0x100, 3).traced);
    v.truth("U removed", !rec(f, 0x100, 0).traced);
    v.eq("U removals", f.n_priv_out[1], 1);
    Ev h = halt(0x100, 3);
    h.priv = 0;
    f.decide(&h, false, false, 0);
    v.truth("halt traced whatever the filters", h.traced);
  }
  {
    Vec v("ranges: include and exclude, bounds [lo, hi)");
    Filter f;
    f.cfg.rmode[0] = 1;
    f.cfg.rlo[0] = 0x100;
    f.cfg.rhi[0] = 0x200;
    f.cfg.rmode[1] = 2;
    f.cfg.rlo[1] = 0x180;
    f.cfg.rhi[1] = 0x190;
    f.set_enable(true);
    v.truth("low bound in", rec(f, 0x100, 3).traced);
    v.truth("high bound out", !rec(f, 0x200, 3).traced);
    v.truth("below", !rec(f, 0xfe, 3).traced);
    v.truth("excluded", !rec(f, 0x184, 3).traced);
    v.truth("after the exclusion", rec(f, 0x190, 3).traced);
    v.eq("include hits", f.n_incl[0], 2);
    v.eq("exclude hits", f.n_excl[1], 1);
    f.cfg.rmode[0] = 3;  // reserved: off
    v.truth("reserved mode is off", rec(f, 0x300, 3).traced);
  }
  {
    Vec v("trace triggers: start on an exec match, stop on a store range (chained)");
    Filter f;
    f.cfg.trigstart = true;
    f.cfg.tctrl[0] = 0x1u | 0x8u | (1u << 10);             // EXEC, M, exact, start
    f.cfg.taddr[0] = 0x104;
    f.cfg.tctrl[1] = 0x4u | 0x8u | (2u << 5) | (1u << 7);  // STORE, M, >=, CHAIN
    f.cfg.taddr[1] = 0x10000010;
    f.cfg.tctrl[2] = 0x4u | 0x8u | (3u << 5) | (2u << 10); // STORE, M, <, stop
    f.cfg.taddr[2] = 0x10000020;
    f.set_enable(true);
    v.truth("not started", !rec(f, 0x100, 3).traced);
    v.truth("start record traced", rec(f, 0x104, 3).traced);
    v.truth("started", rec(f, 0x108, 3).traced);
    v.truth("a load in the range does not stop", rec(f, 0x10c, 3, true, false, 0x10000014).traced);
    v.truth("store below the range", rec(f, 0x110, 3, true, true, 0x1000000c).traced);
    Ev e = rec(f, 0x114, 3, true, true, 0x10000014);
    v.truth("stop record traced (decided with STARTED)", e.traced);
    v.truth("stop record marked", e.stop_trig);
    v.truth("after the stop", !rec(f, 0x118, 3).traced);
    v.eq("HIT of the chains", f.hit, 0x7);
    v.eq("starts", f.n_start, 1);
    v.eq("stops", f.n_stop, 1);
    f.set_enable(false);
    f.cfg.trigstart = false;
    f.set_enable(true);
    v.truth("TRIGSTART 0: started at enable", rec(f, 0x200, 3).traced);
  }
}

// ---- round trip: a test-side encoder of the chapter's "Encoding rules" over random walks ----
// A random program (ALU, branches, direct jumps both ways, indirect jumps, MRET, compressed
// forms) and random record streams through it (branch outcomes, indirect targets, exceptions,
// interrupts, NMIs, privilege changes at traps and trap returns, halts with resumes, flushes,
// overflows dropping records), encoded by the rules, decoded and compared.
struct Rec {
  uint32_t kind;  // 1 insn, 2 exc, 3 intr
  uint32_t pc, priv, cause, tval, nmi, next;
};

class Encoder {
 public:
  explicit Encoder(unsigned period) : period_(period) {}
  Words w;
  void record(const Rec& r, const ibtrace::InsnInfo& d) {
    if (!open_) {
      put_sync(r, false);
      open_ = true;
    } else if (syncreq_) {
      flush();
      put_sync(r, true);
    } else if (r.priv != curpriv_) {
      flush();
      w.priv(r.priv);
      count();
    }
    if (r.kind != 1) {
      flush();
      w.trap(r.kind == 3, r.nmi != 0, r.cause, r.pc, r.tval, r.next);
      count();
      last_ = r.next;
    } else if (d.cf == ibtrace::Cf::kBranch ||
               (d.cf == ibtrace::Cf::kJump && static_cast<int32_t>(d.target - r.pc) <= 0)) {
      map_.push_back(r.next != r.pc + d.len ? 1 : 0);
      if (map_.size() == 22) flush();
    } else if (d.cf == ibtrace::Cf::kIndirect || d.cf == ibtrace::Cf::kMret) {
      flush();
      w.jump(d.cf == ibtrace::Cf::kIndirect ? 3 : 4, r.next - last_);
      count();
      last_ = r.next;
    }
    curpriv_ = r.priv;
    lastnext_ = r.next;
  }
  void close(uint32_t reason) {
    if (!open_) return;
    flush();
    w.gap(reason, lastnext_);
    count();
    open_ = false;
  }
  void halt(uint32_t cause, uint32_t dpc) {
    if (open_) flush();
    w.halt(cause, dpc);
    count();
    open_ = false;
  }
  void resume() {
    w.resume();
    count();
  }
  void overflow() {
    flush();
    w.overflow(lastnext_);
    count();
    open_ = false;
  }
  uint32_t lastnext() const { return lastnext_; }

 private:
  void put_sync(const Rec& r, bool periodic) {
    w.sync(r.pc, r.priv, periodic);
    npkt_ = 0;
    syncreq_ = false;
    last_ = r.pc;
  }
  void flush() {
    if (map_.empty()) return;
    w.bmap(map_);
    map_.clear();
    count();
  }
  void count() {
    ++npkt_;
    if (period_ != 0 && npkt_ >= period_) syncreq_ = true;
  }
  unsigned period_;
  bool open_ = false;
  bool syncreq_ = false;
  std::vector<int> map_;
  uint32_t last_ = 0, curpriv_ = 3, lastnext_ = 0, npkt_ = 0;
};

// xorshift, so the vectors are the same on every host
struct Rng {
  uint32_t s;
  uint32_t next() {
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  }
  uint32_t below(uint32_t n) { return next() % n; }
};

void round_trip() {
  for (uint32_t seed = 1; seed <= 24; ++seed) {
    Rng g{seed * 2654435761u};
    Image m;
    std::vector<uint32_t> starts;
    std::vector<uint32_t> kinds;  // 0 alu32, 1 c.nop, 2 branch, 3 c.beqz, 4 jal, 5 c.j, 6 jalr,
                                  // 7 c.jr, 8 mret
    uint32_t a = 0x1000;
    while (a < 0x1400) {
      const uint32_t r = g.below(100);
      const uint32_t k = r < 50 ? 0 : r < 62 ? 1 : r < 74 ? 2 : r < 78 ? 3 : r < 84 ? 4 :
                         r < 87 ? 5 : r < 93 ? 6 : r < 96 ? 7 : 8;
      starts.push_back(a);
      kinds.push_back(k);
      a += (k == 1 || k == 3 || k == 5 || k == 7) ? 2 : 4;
    }
    // The last instruction jumps back to the first, so that no walk leaves the program.
    kinds.back() = 4;
    if (starts.back() + 4 > 0x1400) kinds.back() = 5;
    // Encode with targets among the instruction starts (in range for each format).
    for (size_t i = 0; i < starts.size(); ++i) {
      const uint32_t pc = starts[i];
      uint32_t t = i + 1 == starts.size() ? starts[0]
                                          : starts[g.below(static_cast<uint32_t>(starts.size()))];
      switch (kinds[i]) {
        case 0: put32(m, pc, I(1, 1, 0, 1, OPIMM)); break;
        case 1: put16(m, pc, kCNop); break;
        case 2: put32(m, pc, B(static_cast<int32_t>(t - pc), 0, 1, 0)); break;
        case 3: {
          // c.beqz x8: a target within +-256 (else the next instruction)
          int32_t off = static_cast<int32_t>(t - pc);
          if (off < -256 || off > 254) off = static_cast<int32_t>(starts[i + 1 < starts.size() ? i + 1 : i] - pc);
          const uint32_t u = static_cast<uint32_t>(off);
          put16(m, pc, static_cast<uint16_t>(0xc001u | (((u >> 8) & 1u) << 12) |
                                             (((u >> 3) & 3u) << 10) | (((u >> 6) & 3u) << 5) |
                                             (((u >> 1) & 3u) << 3) | (((u >> 5) & 1u) << 2)));
          break;
        }
        case 4: put32(m, pc, J(static_cast<int32_t>(t - pc), 0)); break;
        case 5: {
          const uint32_t u = t - pc;
          put16(m, pc, static_cast<uint16_t>(0xa001u | (((u >> 11) & 1u) << 12) |
                                             (((u >> 4) & 1u) << 11) | (((u >> 8) & 3u) << 9) |
                                             (((u >> 10) & 1u) << 8) | (((u >> 6) & 1u) << 7) |
                                             (((u >> 7) & 1u) << 6) | (((u >> 1) & 7u) << 3) |
                                             (((u >> 5) & 1u) << 2)));
          break;
        }
        case 6: put32(m, pc, I(0, 5, 0, 0, JALR)); break;
        case 7: put16(m, pc, kCJrX1); break;
        default: put32(m, pc, kMret); break;
      }
    }
    const unsigned periods[] = {0, 1, 4, 16, 64};
    const unsigned period = periods[seed % 5];
    Encoder enc(period);
    Compare cmp;
    uint32_t pc = starts[0];
    uint32_t priv = 3;
    unsigned drops = 0;
    for (unsigned n = 0; n < 3000; ++n) {
      const uint32_t ev = g.below(1000);
      if (ev < 4 && drops == 0) {  // halt, then resume
        enc.halt(3, pc);
        Ev h = halt(pc, 3);
        cmp.push_expected(h);
        enc.resume();
        cmp.push_expected(resume());
        continue;
      }
      if (ev < 8 && drops == 0) {
        enc.close(2);
        continue;
      }
      if (ev < 11 && drops == 0) drops = 1 + g.below(20);  // overflow: records dropped
      Rec r{1, pc, priv, 0, 0, 0, 0};
      uint32_t bits = 0;
      m.fetch(pc, &bits);
      const ibtrace::InsnInfo d = ibtrace::classify(pc, bits);
      if (ev < 40) {  // exception, interrupt or NMI before or at pc
        const uint32_t x = g.below(3);
        r.kind = x == 0 ? 2 : 3;
        r.nmi = x == 2 ? 1 : 0;
        r.cause = x == 0 ? 2 : 0x80000000u | (x == 2 ? 0x7u : 16u + g.below(64));
        r.tval = x == 0 ? g.next() : 0;
        r.next = starts[g.below(16)];
      } else if (d.cf == ibtrace::Cf::kBranch) {
        r.next = g.below(2) ? d.target : pc + d.len;
      } else if (d.cf == ibtrace::Cf::kJump) {
        r.next = d.target;
      } else if (d.cf == ibtrace::Cf::kIndirect || d.cf == ibtrace::Cf::kMret) {
        r.next = starts[g.below(static_cast<uint32_t>(starts.size()))];
      } else {
        r.next = pc + d.len;
      }
      Ev e;
      e.kind = static_cast<EvKind>(r.kind);
      e.pc = r.pc;
      e.priv = r.priv;
      e.cause = r.cause;
      e.tval = r.tval;
      e.nmi = r.nmi;
      cmp.push_expected(e);
      if (drops > 0) {
        if (--drops == 0) enc.overflow();
      } else {
        enc.record(r, d);
      }
      pc = r.next;
      if (r.kind != 1) priv = 3;
      else if (d.cf == ibtrace::Cf::kMret) priv = g.below(2) ? 3 : 0;
    }
    enc.close(2);
    Vec v("round trip, seed " + std::to_string(seed) + ", TRSYNC.PERIOD " +
          std::to_string(period));
    Decoder dec(&m);
    dec.set_period(period);
    const bool ok = dec.decode(enc.w.w, false);
    v.truth(("decode: " + dec.error()).c_str(), ok);
    if (ok) {
      const bool same = cmp.run(dec.events(), true, false);
      v.truth(("compare: " + cmp.error()).c_str(), same);
      v.truth("most events matched", cmp.n_matched > 2000);
    }
    // The same words from a point inside the stream (a wrapped buffer).
    Decoder dec2(&m);
    dec2.set_period(period);
    std::vector<uint32_t> tail(enc.w.w.begin() + static_cast<long>(enc.w.w.size() / 3),
                               enc.w.w.end());
    const bool ok2 = dec2.decode(tail, true);
    v.truth(("decode from a word inside: " + dec2.error()).c_str(), ok2);
    if (ok2) v.truth(("compare, aligned: " + cmp.error()).c_str(), cmp.run(dec2.events(), false, false));
  }
}

}  // namespace

void test_trace() {
  begin_group("trace decoder");
  straight_and_branches();
  traps();
  debug_and_overflow();
  errors();
  compare();
  filter();
  round_trip();
}

}  // namespace ibtest
