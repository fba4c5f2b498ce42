// test_debug.cpp: debug-mode hooks of the model, with values worked out from the run-control
// debug chapter (abstract commands: register access with csrrw effects, DPC, memory access and
// its ERR 3 cases; triggers: kinds, match kinds, chains, actions, privilege enables, priority
// over the other exceptions of the instruction, HIT).
#include "ib_ref_test.h"

namespace ibtest {

namespace {

constexpr uint32_t kExec = ibref::kTctrlExec;
constexpr uint32_t kLoad = ibref::kTctrlLoad;
constexpr uint32_t kStore = ibref::kTctrlStore;
constexpr uint32_t kM = ibref::kTctrlM;
constexpr uint32_t kU = ibref::kTctrlU;
constexpr uint32_t kMask = 1u << ibref::kTctrlMatchShift;
constexpr uint32_t kGe = 2u << ibref::kTctrlMatchShift;
constexpr uint32_t kLt = 3u << ibref::kTctrlMatchShift;
constexpr uint32_t kChain = ibref::kTctrlChain;
constexpr uint32_t kHalt = ibref::kTctrlAction;
constexpr uint32_t kHit = ibref::kTctrlHit;

constexpr uint32_t kLw = 2, kSw = 2;

// Fills [0, n) with NOPs.
void nops(Cpu& c, uint32_t n) {
  for (uint32_t a = 0; a < n; a += 4) c.put32(a, kNop);
}

void registers() {
  {
    Vec v("GPR write seen by the next instruction; x0 ignored");
    Cpu c;
    c.m.dbg_write_gpr(5, 0x1234u);
    c.m.dbg_write_gpr(0, 0x55u);
    c.exec32(R(0, X0, X5, 0, X3, OP));  // add x3, x5, x0
    v.eq("x3", c.m.reg(3), 0x1234u);
    v.eq("x0", c.m.reg(0), 0);
  }
  {
    Vec v("CSR writes with csrrw effects");
    Cpu c;
    v.eq("mscratch err", c.m.dbg_csr_write(0x340, 0xcafef00du), 0);
    v.eq("mscratch", c.csr(0x340), 0xcafef00du);
    v.eq("mstatus err", c.m.dbg_csr_write(0x300, 0xffffffffu), 0);
    // MIE, MPIE, MPP = M, MPRV, TW, FS = Dirty with SD (ftl): the implemented fields
    v.eq("mstatus", c.csr(0x300), 0x80227888u);
    c.m.dbg_csr_write(0x305, 0x1003u);
    v.eq("mtvec (bit 1 reads 0)", c.csr(0x305), 0x1001u);
    c.m.dbg_csr_write(0x341, 0x203u);
    v.eq("mepc (bit 0 reads 0)", c.csr(0x341), 0x202u);
  }
  {
    Vec v("mstatus.MIE written by the debugger enables the interrupt");
    Cpu c;
    c.m.dbg_csr_write(0x744, 0x8);  // mnstatus.NMIE
    c.m.dbg_csr_write(0x304, 0x80);  // mie.MTIE
    c.m.dbg_csr_write(0x300, 0x8);  // mstatus.MIE
    c.m.set_irq(0x80, 0, 0);
    bool ok = false;
    c.m.interrupt(7, false, &ok);
    v.truth("interrupt allowed", ok);
  }
  {
    Vec v("non-existent CSR and read-only writes: ERR 3, nothing changes");
    Cpu c;
    uint32_t e = 0;
    bool ok = false;
    v.eq("write 0x7ff", c.m.dbg_csr_write(0x7ff, 1), ibref::kAbsErrException);
    v.eq("read 0x7ff", c.m.dbg_csr_read(0x7ff, 0, &e, &ok), ibref::kAbsErrException);
    v.eq("write mhartid", c.m.dbg_csr_write(0xf14, 1), ibref::kAbsErrException);
    v.eq("write cycle", c.m.dbg_csr_write(0xc00, 1), ibref::kAbsErrException);
    v.eq("read mhartid", c.m.dbg_csr_read(0xf14, 0, &e, &ok), 0);
    v.eq("mhartid", e, 0);
    v.eq("read misa", c.m.dbg_csr_read(0x301, 0, &e, &ok), 0);
    v.eq("misa", e, ibref::kMisaValue | ibref::kMisaF);
  }
  {
    Vec v("DPC write: resume at the written PC, bit 0 written as 0");
    Cpu c;
    nops(c, 0x40);
    v.eq("err", c.m.dbg_csr_write(ibref::kCsrDpc, 0x21u), 0);
    v.eq("pc", c.m.pc(), 0x20u);
    StepOut o = c.m.step();
    v.eq("record pc", o.rec.pc, 0x20u);
    uint32_t e = 0;
    bool ok = false;
    c.m.dbg_csr_read(ibref::kCsrDpc, 0, &e, &ok);
    v.eq("dpc read", e, 0x24u);
  }
  {
    Vec v("minstret written: the next instruction reads it");
    Cpu c;
    c.m.dbg_csr_write(0xb02, 100);
    StepOut o = c.exec32(CSR(2, 0xb02, X0, X3));  // csrr x3, minstret
    v.eq("x3", o.rec.rd_wdata, 100);
    uint32_t e = 0;
    bool ok = false;
    c.m.dbg_csr_read(0xb02, 0, &e, &ok);
    v.eq("minstret after", e, 101);
  }
  {
    Vec v("mcycle read: the DUT's value, not behind the last one");
    Cpu c;
    uint32_t e = 0;
    bool ok = false;
    c.m.dbg_csr_write(0xb00, 1000);
    c.m.dbg_csr_read(0xb00, 1500, &e, &ok);
    v.truth("1500 accepted", ok);
    v.eq("value", e, 1500);
    c.m.dbg_csr_read(0xb00, 1400, &e, &ok);
    v.truth("1400 refused", !ok);
  }
}

void memory() {
  {
    Vec v("byte, halfword and word writes and reads");
    Cpu c;
    uint32_t e = 0;
    bool p = false;
    c.m.mem_write32(kDtcm, 0x11223344u);
    v.eq("sb err", c.m.dbg_mem_write(kDtcm + 1, 1, 0x1abu), 0);
    v.eq("word after sb", c.m.mem_read32(kDtcm), 0x1122ab44u);
    v.eq("sh err", c.m.dbg_mem_write(kDtcm + 6, 2, 0xbeefu), 0);
    v.eq("word after sh", c.m.mem_read32(kDtcm + 4), 0xbeef0000u);
    v.eq("sw err", c.m.dbg_mem_write(0x100, 4, 0xa5a5a5a5u), 0);
    v.eq("ITCM word", c.m.mem_read32(0x100), 0xa5a5a5a5u);
    v.eq("lh err", c.m.dbg_mem_read(kDtcm + 2, 2, 0, &e, &p), 0);
    v.eq("lh zero-extended", e, 0x1122u);
    v.truth("predicted", p);
    c.m.dbg_mem_read(kDtcm + 1, 1, 0, &e, &p);
    v.eq("lb", e, 0xabu);
    c.m.dbg_mem_read(kDtcm, 4, 0, &e, &p);
    v.eq("lw", e, 0x1122ab44u);
  }
  {
    Vec v("the program's load sees the debugger's write");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    c.m.dbg_mem_write(kDtcm + 8, 4, 0x600dcafeu);
    StepOut o = c.exec32(I(8, RA, kLw, X3, LOAD));
    v.eq("x3", c.m.reg(3), 0x600dcafeu);
    v.eq("mem_rdata", o.rec.mem_rdata, 0x600dcafeu);
  }
  {
    Vec v("misaligned and unmapped: ERR 3, memory unchanged");
    Cpu c;
    uint32_t e = 0;
    bool p = false;
    v.eq("sh misaligned", c.m.dbg_mem_write(kDtcm + 1, 2, 0xffffu), ibref::kAbsErrException);
    v.eq("sw misaligned", c.m.dbg_mem_write(kDtcm + 2, 4, 0xffffu), ibref::kAbsErrException);
    v.eq("lw misaligned", c.m.dbg_mem_read(kDtcm + 3, 4, 0, &e, &p), ibref::kAbsErrException);
    v.eq("unmapped write", c.m.dbg_mem_write(0x30000000u, 4, 1), ibref::kAbsErrException);
    v.eq("unmapped read", c.m.dbg_mem_read(0x30000000u, 1, 0, &e, &p), ibref::kAbsErrException);
    v.eq("past the DTCM", c.m.dbg_mem_write(kDtcm + 128u * 1024u, 4, 1),
         ibref::kAbsErrException);
    v.eq("size 3", c.m.dbg_mem_write(kDtcm, 3, 1), ibref::kAbsErrException);
    v.eq("DTCM unchanged", c.m.mem_read32(kDtcm), 0);
  }
  {
    Vec v("device regions: stores recorded, reads not predicted");
    Cpu c;
    uint32_t e = 0;
    bool p = true;
    v.eq("periph write", c.m.dbg_mem_write(kPeriph + 0x12, 2, 0x1234u), 0);
    v.eq("dev stores", c.m.dev_stores().size(), 1);
    if (!c.m.dev_stores().empty()) {
      v.eq("addr", c.m.dev_stores()[0].addr, kPeriph + 0x12);
      v.eq("be", c.m.dev_stores()[0].be, 0xc);
      v.eq("wdata", c.m.dev_stores()[0].wdata, 0x12340000u);
    }
    v.eq("memory not written", c.m.mem_read32(kPeriph + 0x10), 0);
    v.eq("local read err", c.m.dbg_mem_read(kLocal, 4, 0x77, &e, &p), 0);
    v.truth("not predicted", !p);
  }
  {
    Vec v("a locked PMP entry binds the debugger's access: ERR 3");
    Cpu c;
    c.m.csr_poke(0x3b0, kDtcm >> 2);  // NA4 at the first DTCM word
    c.m.csr_poke(0x3a0, 0x90u);       // L, NA4, no permission
    v.eq("write", c.m.dbg_mem_write(kDtcm, 4, 1), ibref::kAbsErrException);
    v.eq("next word", c.m.dbg_mem_write(kDtcm + 4, 4, 1), 0);
  }
  {
    Vec v("an unlocked PMP entry does not bind M-mode, MPRV not applied");
    Cpu c;
    c.m.csr_poke(0x3b0, kDtcm >> 2);
    c.m.csr_poke(0x3a0, 0x10u);                // NA4, no permission, unlocked
    c.m.dbg_csr_write(0x300, 0x00020000u);     // MPRV, MPP = U
    c.m.dbg_csr_write(0x744, 0x8);             // NMIE (MPRV active for instructions)
    v.eq("write", c.m.dbg_mem_write(kDtcm, 4, 7), 0);
    v.eq("word", c.m.mem_read32(kDtcm), 7);
  }
}

void triggers() {
  {
    Vec v("execute trigger, exact, breakpoint exception");
    Cpu c;
    nops(c, 0x20);
    c.m.dbg_trigger_write(0, kExec | kM, 0x8);
    c.m.step();
    c.m.step();
    uint32_t f = 0;
    v.eq("predict", c.m.dbg_trigger_predict(&f), 1);
    v.eq("fired", f, 1);
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcBreakpoint, 0x8);
    v.eq("mepc", c.csr(0x341), 0x8);
    v.eq("HIT", c.m.dbg_trigger_tctrl(0), kExec | kM | kHit);
    c.m.dbg_trigger_write(0, kExec | kM, 0x8);
    v.eq("HIT cleared by writing 0", c.m.dbg_trigger_tctrl(0), kExec | kM);
  }
  {
    Vec v("execute trigger, halt: no record, nothing executes");
    Cpu c;
    c.put32(0, I(5, X0, 0, X3, OPIMM));  // addi x3, x0, 5
    c.m.dbg_trigger_write(2, kExec | kM | kHalt, 0x0);
    StepOut o = c.m.step();
    v.truth("halt", o.trig_halt);
    v.eq("kind", o.rec.kind, ibref::kRetNone);
    v.eq("pc", c.m.pc(), 0);
    v.eq("x3", c.m.reg(3), 0);
    v.truth("wrong DPC refused", !c.m.dbg_trigger_halt(0x4));
    v.eq("no HIT yet", c.m.dbg_trigger_tctrl(2) & kHit, 0);
    v.truth("halt at 0 accepted", c.m.dbg_trigger_halt(0x0));
    v.eq("HIT", c.m.dbg_trigger_tctrl(2) & kHit, kHit);
    c.m.dbg_trigger_write(2, 0, 0);
    o = c.m.step();
    v.eq("resumed, executes", c.m.reg(3), 5);
  }
  {
    Vec v("trace chains (TRACE 1 start, 2 stop) never fire in the core; TRACE 3 is as 0");
    Cpu c;
    nops(c, 0x20);
    c.m.dbg_trigger_write(0, kExec | kM | (1u << ibref::kTctrlTraceShift), 0x0);
    c.m.dbg_trigger_write(1, kExec | kM | kHalt | (2u << ibref::kTctrlTraceShift), 0x4);
    c.m.dbg_trigger_write(2, kExec | kM | (3u << ibref::kTctrlTraceShift), 0x8);
    v.eq("TRACE kept", c.m.dbg_trigger_tctrl(1), kExec | kM | kHalt | (2u << 10));
    StepOut o = c.m.step();
    v.eq("start chain: retires", o.rec.kind, ibref::kRetInsn);
    o = c.m.step();
    v.eq("stop chain with ACTION 1: retires", o.rec.kind, ibref::kRetInsn);
    v.truth("no halt", !o.trig_halt);
    o = c.m.step();
    exc_vec(v, o, ibref::kExcBreakpoint, 0x8);
    v.eq("no HIT on the trace chains", c.m.dbg_trigger_tctrl(0) & kHit, 0);
  }
  {
    Vec v("check: a record where a trigger halts is a mismatch");
    Cpu c;
    nops(c, 0x10);
    c.m.dbg_trigger_write(1, kExec | kM | kHalt, 0x0);
    Retire r;
    r.kind = ibref::kRetInsn;
    r.pc = 0;
    r.insn = kNop;
    r.priv = ibref::kPrivM;
    r.next_pc = 4;
    v.truth("mismatch", c.m.check(r, false, 0) != 0);
    v.eq("model follows the DUT", c.m.pc(), 4);
  }
  {
    Vec v("check: the breakpoint exception of a trigger matches");
    Cpu c;
    nops(c, 0x10);
    c.m.dbg_trigger_write(0, kExec | kM, 0x4);
    c.m.step();
    Retire r;
    r.kind = ibref::kRetExc;
    r.pc = 4;
    r.insn = kNop;
    r.priv = ibref::kPrivM;
    r.cause = ibref::kExcBreakpoint;
    r.tval = 4;
    r.next_pc = 0x100;
    v.eq("match", c.m.check(r, false, 0), 0);
    v.eq("HIT", c.m.dbg_trigger_tctrl(0) & kHit, kHit);
  }
  {
    Vec v("load trigger: before the access, mtval = the effective address");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    c.m.mem_write32(kDtcm + 4, 0x99u);
    c.m.dbg_trigger_write(0, kLoad | kM, kDtcm + 4);
    c.m.dbg_trigger_write(1, kStore | kM, kDtcm + 4);
    StepOut o = c.exec32(I(4, RA, kLw, X3, LOAD));
    exc_vec(v, o, ibref::kExcBreakpoint, kDtcm + 4);
    v.eq("x3 not written", c.m.reg(3), 0);
    v.eq("only the load trigger", c.m.dbg_trigger_tctrl(1) & kHit, 0);
  }
  {
    Vec v("store trigger: no store, a load at the address does not fire it");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    c.m.set_reg(2, 0x77u);
    c.m.dbg_trigger_write(3, kStore | kM, kDtcm + 8);
    StepOut o = c.exec32(I(8, RA, kLw, X3, LOAD));
    v.eq("load retires", o.rec.kind, ibref::kRetInsn);
    o = c.exec32(S(8, SP, RA, kSw));
    exc_vec(v, o, ibref::kExcBreakpoint, kDtcm + 8);
    v.eq("memory unchanged", c.m.mem_read32(kDtcm + 8), 0);
    v.truth("no write", !o.has_write);
  }
  {
    Vec v("a load trigger has priority over misalignment and access faults");
    Cpu c;
    c.m.set_reg(1, kDtcm + 2);
    c.m.dbg_trigger_write(0, kLoad | kM, kDtcm + 2);
    exc_vec(v, c.exec32(I(0, RA, kLw, X3, LOAD)), ibref::kExcBreakpoint, kDtcm + 2);
    c.m.set_reg(1, 0x30000000u);
    c.m.dbg_trigger_write(0, kLoad | kM, 0x30000000u);
    exc_vec(v, c.exec32(I(0, RA, kLw, X3, LOAD)), ibref::kExcBreakpoint, 0x30000000u);
  }
  {
    Vec v("an execute trigger has priority over a fetch fault and an illegal instruction");
    Cpu c;
    c.m.reset(kDtcm, 0);  // DTCM is not fetchable
    c.m.dbg_trigger_write(0, kExec | kM, kDtcm);
    exc_vec(v, c.m.step(), ibref::kExcBreakpoint, kDtcm);
    Cpu d;
    d.put32(0, 0xffffffffu);
    d.m.dbg_trigger_write(0, kExec | kM, 0);
    exc_vec(v, d.m.step(), ibref::kExcBreakpoint, 0);
  }
  {
    Vec v("mask match: TADDR's trailing ones and the zero above are don't-care");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    c.m.dbg_trigger_write(0, kLoad | kM | kMask, kDtcm | 0xfu);  // a 32-byte block
    v.eq("+0x1c", c.exec32(I(0x1c, RA, kLw, X3, LOAD)).rec.kind, ibref::kRetExc);
    v.eq("+0x00", c.exec32(I(0x0, RA, kLw, X3, LOAD)).rec.kind, ibref::kRetExc);
    v.eq("+0x20", c.exec32(I(0x20, RA, kLw, X3, LOAD)).rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("range chain [0x10, 0x18): action of the last trigger (halt)");
    Cpu c;
    nops(c, 0x40);
    c.m.dbg_trigger_write(0, kExec | kM | kGe | kChain, 0x10);
    c.m.dbg_trigger_write(1, kExec | kM | kLt | kHalt, 0x18);
    uint32_t f = 0;
    for (uint32_t pc = 0; pc < 0x30; pc += 4) {
      c.m.dbg_set_pc(pc);
      const unsigned what = c.m.dbg_trigger_predict(&f);
      const bool in = pc >= 0x10 && pc < 0x18;
      v.eq("predict", what, in ? 2u : 0u);
      v.eq("fired", f, in ? 3u : 0u);
    }
  }
  {
    Vec v("chain: trigger 0 ACTION 1, trigger 1 ACTION 0 gives the exception");
    Cpu c;
    nops(c, 0x10);
    c.m.dbg_trigger_write(0, kExec | kM | kChain | kHalt, 0x0);
    c.m.dbg_trigger_write(1, kExec | kM | kMask, 0x7);
    exc_vec(v, c.m.step(), ibref::kExcBreakpoint, 0x0);
    v.eq("HIT 0", c.m.dbg_trigger_tctrl(0) & kHit, kHit);
    v.eq("HIT 1", c.m.dbg_trigger_tctrl(1) & kHit, kHit);
  }
  {
    Vec v("chained trigger alone does not fire; trigger 3's CHAIN ignored");
    Cpu c;
    nops(c, 0x10);
    c.m.dbg_trigger_write(2, kExec | kM | kChain, 0x100);
    c.m.dbg_trigger_write(3, kExec | kM | kChain, 0x0);
    uint32_t f = 0;
    v.eq("no fire", c.m.dbg_trigger_predict(&f), 0);
    c.m.dbg_trigger_write(2, kExec | kM, 0x100);
    v.eq("trigger 3 alone fires", c.m.dbg_trigger_predict(&f), 1);
    v.eq("fired", f, 8);
  }
  {
    Vec v("several hits: halt if any has ACTION 1, all set HIT");
    Cpu c;
    nops(c, 0x10);
    c.m.dbg_trigger_write(0, kExec | kM, 0x0);
    c.m.dbg_trigger_write(2, kExec | kM | kHalt | kMask, 0x1);
    uint32_t f = 0;
    v.eq("halt", c.m.dbg_trigger_predict(&f), 2);
    v.truth("accepted", c.m.dbg_trigger_halt(0));
    v.eq("HIT 0", c.m.dbg_trigger_tctrl(0) & kHit, kHit);
    v.eq("HIT 2", c.m.dbg_trigger_tctrl(2) & kHit, kHit);
  }
  {
    Vec v("privilege enables: M only does not fire in U-mode, U does");
    Cpu c;
    c.open_pmp();
    nops(c, 0x100);
    c.m.dbg_csr_write(0x341, 0x40);
    c.exec32(kMret);  // to U-mode at 0x40
    c.m.dbg_trigger_write(0, kExec | kM, 0x40);
    uint32_t f = 0;
    v.eq("M only", c.m.dbg_trigger_predict(&f), 0);
    c.m.dbg_trigger_write(0, kExec | kU, 0x40);
    v.eq("U", c.m.dbg_trigger_predict(&f), 1);
    StepOut o = c.m.step();
    exc_vec(v, o, ibref::kExcBreakpoint, 0x40);
    v.eq("priv after", c.m.priv(), ibref::kPrivM);
    c.m.dbg_trigger_write(0, kExec | kU, 0x100);
    v.eq("U trigger in M-mode", c.m.dbg_trigger_predict(&f), 0);
  }
  {
    Vec v("AMO matches load and store triggers; LR loads only, SC stores only");
    Cpu c;
    c.m.set_reg(1, kDtcm);
    c.m.dbg_trigger_write(0, kStore | kM, kDtcm);
    exc_vec(v, c.exec32(AMO(0x00, SP, RA, X3)), ibref::kExcBreakpoint, kDtcm);
    v.eq("LR with a store trigger", c.exec32(AMO(0x02, X0, RA, X3)).rec.kind, ibref::kRetInsn);
    c.m.dbg_trigger_write(0, kLoad | kM, kDtcm);
    exc_vec(v, c.exec32(AMO(0x00, SP, RA, X3)), ibref::kExcBreakpoint, kDtcm);
    v.eq("SC with a load trigger", c.exec32(AMO(0x03, SP, RA, X3)).rec.kind, ibref::kRetInsn);
  }
  {
    Vec v("no kind or no privilege: never matches");
    Cpu c;
    nops(c, 0x10);
    uint32_t f = 0;
    c.m.dbg_trigger_write(0, kM | kMask, 0xffffffffu);
    v.eq("no kind", c.m.dbg_trigger_predict(&f), 0);
    c.m.dbg_trigger_write(0, kExec | kMask, 0xffffffffu);
    v.eq("no privilege", c.m.dbg_trigger_predict(&f), 0);
    c.m.dbg_trigger_write(0, kExec | kM | kMask, 0xffffffffu);
    v.eq("all ones matches everything", c.m.dbg_trigger_predict(&f), 1);
  }
  {
    Vec v("triggers survive a core reset, not a debug reset (init)");
    Cpu c;
    c.m.dbg_trigger_write(1, kExec | kM, 0x44);
    c.m.reset(0, 0);
    v.eq("after reset", c.m.dbg_trigger_tctrl(1), kExec | kM);
    c.m.init(0);
    v.eq("after init", c.m.dbg_trigger_tctrl(1), 0);
  }
}

}  // namespace

void test_debug() {
  begin_group("debug");
  registers();
  memory();
  triggers();
}

}  // namespace ibtest
