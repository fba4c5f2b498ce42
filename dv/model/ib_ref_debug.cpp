// ib_ref_debug.cpp: debug mode as the reference model sees it (run-control debug chapter):
// the state a debugger's abstract commands change while the core is halted (GPRs, CSRs with
// the effects of csrrw, DPC, memory), and the four triggers (execute, load and store address;
// exact, mask, greater-or-equal and less-than match; chains; M and U enables; action breakpoint
// exception or halt), predicted for every executed instruction.
#include <cstdio>

#include "ib_ref.h"
#include "ib_ref_util.h"

namespace ibref {

namespace {

constexpr uint32_t kTctrlMatchMask = 3u << kTctrlMatchShift;

// TADDR against an address, by the MATCH field of TCTRL.
bool addr_matches(uint32_t tctrl, uint32_t taddr, uint32_t a) {
  switch ((tctrl & kTctrlMatchMask) >> kTctrlMatchShift) {
    case 0:
      return a == taddr;
    case 1: {
      // The trailing ones of TADDR and the zero above them are don't-care bits.
      const uint32_t m = taddr ^ (taddr + 1u);
      return (a & ~m) == (taddr & ~m);
    }
    case 2:
      return a >= taddr;
    default:
      return a < taddr;
  }
}

}  // namespace

// ------------------------------------------------------------------------------------------
// Triggers
// ------------------------------------------------------------------------------------------
void IbRef::dbg_trigger_write(unsigned n, uint32_t tctrl, uint32_t taddr) {
  if (n >= kTriggers) return;
  trig_ctrl_[n] = tctrl & kTctrlMask;
  trig_addr_[n] = taddr;
}

uint32_t IbRef::dbg_trigger_tctrl(unsigned n) const {
  return n < kTriggers ? trig_ctrl_[n] & kTctrlMask : 0u;
}

uint32_t IbRef::trig_match(uint32_t kinds, uint32_t addr, uint32_t priv) const {
  uint32_t m = 0;
  for (unsigned n = 0; n < kTriggers; ++n) {
    const uint32_t c = trig_ctrl_[n];
    const bool priv_on = priv == kPrivM ? (c & kTctrlM) != 0 : (c & kTctrlU) != 0;
    if ((c & kinds) != 0 && priv_on && addr_matches(c, trig_addr_[n], addr)) m |= 1u << n;
  }
  return m;
}

// Chains are the maximal runs n .. k where triggers n .. k-1 have CHAIN set (CHAIN of the last
// trigger is ignored). A run fires when every trigger of it matches the same check. A trace
// chain (TRACE of its last trigger 1 or 2) is not the core's: it never fires here.
uint32_t IbRef::trig_chain(uint32_t match) const {
  uint32_t fired = 0;
  unsigned n = 0;
  while (n < kTriggers) {
    unsigned k = n;
    while (k + 1 < kTriggers && (trig_ctrl_[k] & kTctrlChain)) ++k;
    const uint32_t run = ((2u << k) - 1u) & ~((1u << n) - 1u);
    const uint32_t trace = (trig_ctrl_[k] >> kTctrlTraceShift) & 3u;
    if ((match & run) == run && trace != 1 && trace != 2) fired |= run;
    n = k + 1;
  }
  return fired;
}

// The check of one address (the PC for execute triggers, the effective address for load and
// store triggers): a halt when the last trigger of any fired chain has ACTION 1, else the
// breakpoint exception with mtval = the address. Returns true when a trigger fired.
bool IbRef::trig_take(ArchState& s, StepOut& o, uint32_t kinds, uint32_t addr) const {
  if (o.trig_off) return false;
  const uint32_t fired = trig_chain(trig_match(kinds, addr, s.priv));
  if (fired == 0) return false;
  o.trig_fired = fired;
  bool halt = false;
  for (unsigned n = 0; n < kTriggers; ++n) {
    // The action of a chain is that of its last trigger.
    const bool last = n + 1 == kTriggers || !(trig_ctrl_[n] & kTctrlChain);
    if (((fired >> n) & 1u) && last && (trig_ctrl_[n] & kTctrlAction)) halt = true;
  }
  if (halt) {
    o.trig_halt = true;
    o.rec.kind = kRetNone;
    o.rec.mem_valid = 0;
    o.rec.rd_we = 0;
    o.has_write = false;
    o.dev_store = false;
    return true;
  }
  raise(s, o, kExcBreakpoint, addr);
  return true;
}

unsigned IbRef::dbg_trigger_predict(uint32_t* fired) const {
  ArchState next = s_;
  StepOut o;
  exec(next, StepIn(), o);
  if (fired != nullptr) *fired = o.trig_fired;
  if (o.trig_halt) return 2;
  return o.trig_fired != 0 ? 1 : 0;
}

bool IbRef::dbg_trigger_halt(uint32_t dpc) {
  uint32_t fired = 0;
  const unsigned what = dbg_trigger_predict(&fired);
  char b[160];
  if (what != 2) {
    std::snprintf(b, sizeof b, "trigger halt at 0x%08x: the model predicts %s at pc 0x%08x", dpc,
                  what == 1 ? "a breakpoint exception" : "no trigger", s_.pc);
    last_error_ = b;
    return false;
  }
  if (dpc != s_.pc) {
    std::snprintf(b, sizeof b, "trigger halt: DPC 0x%08x, the model's pc 0x%08x", dpc, s_.pc);
    last_error_ = b;
    return false;
  }
  for (unsigned n = 0; n < kTriggers; ++n) {
    if ((fired >> n) & 1u) trig_ctrl_[n] |= kTctrlHit;
  }
  return true;
}

// ------------------------------------------------------------------------------------------
// Abstract register access
// ------------------------------------------------------------------------------------------
uint32_t IbRef::dbg_csr_write(uint32_t addr, uint32_t val) {
  if (addr == kCsrDpc) {
    dbg_set_pc(val);
    return kAbsErrNone;
  }
  if (!csr_exists(addr) || bits(addr, 11, 10) == 3) return kAbsErrException;
  if (addr <= 0x003 && !fp_on(s_)) return kAbsErrException;  // fcsr with FS Off: illegal
  StepOut o;
  csr_write(s_, addr, val, o);
  dc_commit(o);
  return kAbsErrNone;
}

uint32_t IbRef::dbg_csr_read(uint32_t addr, uint32_t dut_val, uint32_t* exp, bool* ok) {
  *ok = true;
  if (addr == kCsrDpc) {
    *exp = s_.pc;
    return kAbsErrNone;
  }
  if (!csr_exists(addr)) return kAbsErrException;
  if (addr <= 0x003 && !fp_on(s_)) return kAbsErrException;  // fcsr with FS Off: illegal
  StepIn in;
  in.dut_rd_valid = true;
  in.dut_rd = dut_val;
  StepOut o;
  *exp = csr_read(s_, addr, in, o);
  if (o.rd_lower_bound) {
    char b[128];
    std::snprintf(b, sizeof b, "abstract read of CSR 0x%03x: 0x%08x is behind 0x%08x", addr,
                  dut_val, *exp);
    last_error_ = b;
    *ok = false;
  }
  return kAbsErrNone;
}

// ------------------------------------------------------------------------------------------
// Abstract memory access
// ------------------------------------------------------------------------------------------
uint32_t IbRef::dbg_mem_write(uint32_t addr, unsigned size, uint32_t data) {
  if ((size != 1 && size != 2 && size != 4) || (addr & (size - 1u)) != 0) {
    return kAbsErrException;
  }
  const Region r = region_of(*cfg_, addr);
  if (r == kRegionNone || !pmp_allows(s_, addr, size, Access::kStore, kPrivM)) {
    return kAbsErrException;
  }
  const unsigned lane = addr & 3u;
  const uint32_t be = ((1u << size) - 1u) << lane;
  const uint32_t lanes = size == 4 ? 0xffffffffu : (((1u << (8 * size)) - 1u) << (8 * lane));
  StepOut w;
  if (is_device(r)) {
    w.dev_store = true;
    w.dev = DevStore{addr, be, (data << (8 * lane)) & lanes};
  } else {
    w.has_write = true;
    w.write_addr = addr & ~3u;
    w.write_be = be;
    w.write_data = (data << (8 * lane)) & lanes;
  }
  commit_write(w);
  return kAbsErrNone;
}

uint32_t IbRef::dbg_mem_read(uint32_t addr, unsigned size, uint32_t dut_val, uint32_t* exp,
                             bool* predicted) {
  *predicted = false;
  *exp = 0;
  if ((size != 1 && size != 2 && size != 4) || (addr & (size - 1u)) != 0) {
    return kAbsErrException;
  }
  const Region r = region_of(*cfg_, addr);
  if (r == kRegionNone || !pmp_allows(s_, addr, size, Access::kLoad, kPrivM)) {
    return kAbsErrException;
  }
  backing_valid_ = backing_valid_ && (backing_addr_ == (addr & ~3u));
  if (is_device(r)) return kAbsErrNone;
  const unsigned lane = addr & 3u;
  uint32_t word = read_word(addr);
  if (r == kRegionAxiMem) {
    StepIn in;
    in.dut_mem_valid = true;
    in.dut_mem_rdata = dut_val << (8 * lane);
    word = axi_view(s_, addr, word, in);
  }
  backing_valid_ = false;
  const uint32_t v = word >> (8 * lane);
  *exp = size == 4 ? v : (v & ((1u << (8 * size)) - 1u));
  *predicted = true;
  return kAbsErrNone;
}

}  // namespace ibref
