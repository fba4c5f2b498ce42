// ib_ref.cpp: memory, reset, trap entry, interrupts and the comparison with the DUT's
// retirement records, with resynchronization to the DUT after a mismatch.
#include "ib_ref.h"

#include <cstdio>
#include <cstring>

#include "ib_ref_util.h"

namespace ibref {

namespace {

constexpr unsigned kPageBits = 12;
constexpr uint32_t kPageSize = 1u << kPageBits;

std::string hex(uint32_t v) {
  char b[16];
  std::snprintf(b, sizeof b, "0x%08x", v);
  return b;
}

uint32_t lane_mask(uint32_t be) {
  uint32_t m = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if ((be >> b) & 1u) m |= 0xffu << (8 * b);
  }
  return m;
}

// Collects the mismatches of one record.
struct Errors {
  std::vector<std::string> items;
  void field(const char* name, uint32_t exp, uint32_t got) {
    items.push_back(std::string(name) + " expected " + hex(exp) + " got " + hex(got));
  }
  void text(const std::string& t) { items.push_back(t); }
};

}  // namespace

IbRef::IbRef(int cfg_id) : cfg_(&kCfgFtl) { init(cfg_id); }

bool IbRef::init(int cfg_id) {
  const Config* c = config_by_id(cfg_id);
  cfg_ok_ = c != nullptr;
  cfg_ = c != nullptr ? c : &kCfgFtl;
  fpu_ = cfg_->has_fpu;
  mem_.clear();
  dma_log_.clear();
  dc_dirty_.clear();
  dc_unknown_.clear();
  for (auto& h : irq_hist_) h = IrqSample();
  irq_head_ = 0;
  fetch_mask_ = kFetchRegionsDefault;
  atomic_mask_ = region_bit(kRegionDtcm) | region_bit(kRegionAxiMem);
  fault_injection_ = false;
  for (unsigned n = 0; n < kTriggers; ++n) dbg_trigger_write(n, 0, 0);  // debug reset
  reset(cfg_->itcm_base, 0);
  if (!cfg_ok_) last_error_ = "ib_ref_init: unknown configuration id " + std::to_string(cfg_id);
  return cfg_ok_;
}

void IbRef::reset(uint32_t boot_pc, uint32_t hart_id) {
  s_ = ArchState();
  s_.pc = boot_pc & ~1u;
  s_.priv = kPrivM;
  s_.mtvec = cfg_->mtvec_reset & ~2u;
  s_.mhartid = hart_id;
  retired_ = 0;
  last_done_valid_ = false;
  last_fp_valid_ = false;
  dev_stores_.clear();
  for (unsigned n = 0; n < 4; ++n) pma_base_[n] = pma_cfg_[n] = 0;
  dc_reset();
  if (cfg_ok_) last_error_.clear();
}

// ------------------------------------------------------------------------------------------
// Memory
// ------------------------------------------------------------------------------------------
uint8_t* IbRef::page(uint32_t addr, bool create) {
  const uint32_t key = addr >> kPageBits;
  auto it = mem_.find(key);
  if (it != mem_.end()) return it->second.get();
  if (!create) return nullptr;
  std::unique_ptr<uint8_t[]> p(new uint8_t[kPageSize]);
  std::memset(p.get(), 0, kPageSize);
  uint8_t* raw = p.get();
  mem_.emplace(key, std::move(p));
  return raw;
}

const uint8_t* IbRef::page(uint32_t addr) const {
  auto it = mem_.find(addr >> kPageBits);
  return it == mem_.end() ? nullptr : it->second.get();
}

void IbRef::mem_write8(uint32_t addr, uint8_t data) {
  page(addr, true)[addr & (kPageSize - 1)] = data;
}

uint8_t IbRef::mem_read8(uint32_t addr) const {
  const uint8_t* p = page(addr);
  return p == nullptr ? 0 : p[addr & (kPageSize - 1)];
}

void IbRef::mem_write32(uint32_t addr, uint32_t data) {
  for (unsigned b = 0; b < 4; ++b) mem_write8(addr + b, static_cast<uint8_t>(data >> (8 * b)));
}

uint32_t IbRef::mem_read32(uint32_t addr) const {
  uint32_t v = 0;
  for (unsigned b = 0; b < 4; ++b) v |= static_cast<uint32_t>(mem_read8(addr + b)) << (8 * b);
  return v;
}

void IbRef::dma_write8(uint32_t addr, uint8_t data) {
  dma_log_.push_back(DmaByte{addr, mem_read8(addr), cycle_});
  if (dma_log_.size() > kDmaLogMax) dma_log_.pop_front();
  mem_write8(addr, data);
  // The core sees the slave port's writes into its TCMs; another master's write into AXI memory
  // (passed the same way) reaches the hart only through the AXI slave's exclusive monitor.
  const Region r = region_of(*cfg_, addr);
  if ((r == kRegionDtcm || r == kRegionItcm) && s_.resv_valid &&
      (addr & ~(cfg_->line_bytes - 1u)) == s_.resv_addr)
    s_.resv_valid = false;
}

// Memory attribute regions (registers chapter, "Memory attributes and exclusive accesses"):
// a committed store into the core-local page 5 updates PMA_BASEn / PMA_CFGn (byte enables
// apply; BASE [31:12], EN [0], SIZE [12:8]).
void IbRef::pma_store(const DevStore& d) {
  const uint32_t page_base = cfg_->local_base + 5u * 0x1000u;
  if ((d.addr & ~0xfffu) != page_base) return;
  const uint32_t off = d.addr & 0xffcu;
  if (off < 0x100u || off >= 0x100u + 8u * cfg_->pma_regions) return;
  const unsigned n = (off - 0x100u) / 8u;
  uint32_t mask = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if ((d.be >> b) & 1u) mask |= 0xffu << (8 * b);
  }
  uint32_t& reg = (off & 4u) ? pma_cfg_[n] : pma_base_[n];
  const uint32_t fields = (off & 4u) ? 0x00001f01u : 0xfffff000u;
  reg = (reg & ~mask) | (d.wdata & mask & fields);
}

bool IbRef::pma_covers(uint32_t addr) const {
  for (unsigned n = 0; n < cfg_->pma_regions; ++n) {
    if (!(pma_cfg_[n] & 1u)) continue;
    unsigned size = (pma_cfg_[n] >> 8) & 0x1fu;
    if (size < 12) size = 12;
    const uint32_t mask = ~((1u << size) - 1u);
    if (((addr ^ pma_base_[n]) & mask) == 0) return true;
  }
  return false;
}

bool IbRef::noncacheable(uint32_t addr) const {
  if (region_of(*cfg_, addr) != kRegionAxiMem) return false;
  return (s_.mcachectl & 2u) == 0 || pma_covers(addr);
}

void IbRef::commit_write(const StepOut& o) {
  if (o.has_write) {
    for (unsigned b = 0; b < 4; ++b) {
      if ((o.write_be >> b) & 1u) {
        mem_write8(o.write_addr + b, static_cast<uint8_t>(o.write_data >> (8 * b)));
        dc_store(o.write_addr + b);
      }
    }
  }
  if (o.dev_store) {
    dev_stores_.push_back(o.dev);
    pma_store(o.dev);
  }
}

// ------------------------------------------------------------------------------------------
// Interrupt inputs
// ------------------------------------------------------------------------------------------
void IbRef::set_irq(uint32_t mip_ext, uint32_t ext_id, uint32_t nmi) {
  ++cycle_;
  while (!dma_log_.empty() && cycle_ - dma_log_.front().cycle > kDmaWindow) dma_log_.pop_front();
  irq_head_ = (irq_head_ + 1) % kIrqHistory;
  irq_hist_[irq_head_] = IrqSample{mip_ext & kMipMask, ext_id, nmi ? 1u : 0u};
}

void IbRef::set_regions(uint32_t fetch_mask, uint32_t atomic_mask) {
  const uint32_t dev = region_bit(kRegionLocal) | region_bit(kRegionPeriph);
  fetch_mask_ = fetch_mask & ~(dev | region_bit(kRegionNone) | region_bit(kRegionDtcm));
  atomic_mask_ = atomic_mask & ~(dev | region_bit(kRegionAxiDev) | region_bit(kRegionNone));
}

bool IbRef::dma_recent_old(uint32_t addr, uint8_t value) const {
  for (const auto& d : dma_log_) {
    if (d.addr == addr && d.old_value == value) return true;
  }
  return false;
}

bool IbRef::dma_recent_granule(uint32_t granule) const {
  for (const auto& d : dma_log_) {
    if ((d.addr & ~(cfg_->line_bytes - 1u)) == granule) return true;
  }
  return false;
}

bool IbRef::injected_fault_ok(const StepOut& o, const Retire& dut) const {
  if (!fault_injection_) return false;
  const uint32_t pc = o.rec.pc;
  switch (dut.cause) {
    case kExcInsnAccess:
      return dut.tval == pc || (dut.tval == pc + 2 && (o.rec.insn & 3u) == 3u);
    case kExcLoadAccess:
      return o.rec.mem_valid && !o.rec.mem_we && dut.tval == o.rec.mem_addr;
    case kExcStoreAccess:
      return o.rec.mem_valid && o.rec.mem_we && dut.tval == o.rec.mem_addr;
    default:
      return false;
  }
}

bool IbRef::irq_seen(uint32_t b) const { return irq_seen_value(b, true); }

bool IbRef::irq_seen_value(uint32_t b, bool value) const {
  for (const auto& h : irq_hist_) {
    if (((h.mip & b) != 0) == value) return true;
  }
  return false;
}

bool IbRef::ext_id_seen(uint32_t id) const {
  for (const auto& h : irq_hist_) {
    if ((h.mip & kMipMeip) && h.ext_id == id) return true;
  }
  return false;
}

bool IbRef::nmi_seen() const {
  for (const auto& h : irq_hist_) {
    if (h.nmi) return true;
  }
  return false;
}

// ------------------------------------------------------------------------------------------
// Traps
// ------------------------------------------------------------------------------------------
void IbRef::enter_trap(ArchState& s, uint32_t cause, uint32_t tval, bool intr) const {
  s.mepc = s.pc & ~1u;
  s.mcause = (intr ? kCauseIntr : 0u) | (cause & ~kCauseIntr);
  s.mtval = tval;
  uint32_t st = s.mstatus & ~(kMstatusMie | kMstatusMpie | kMstatusMpp);
  if (s.mstatus & kMstatusMie) st |= kMstatusMpie;
  st |= (s.priv & 3u) << kMstatusMppShift;
  s.mstatus = st;
  s.priv = kPrivM;
  const uint32_t base = s.mtvec & ~3u;
  const bool vectored = (s.mtvec & 3u) == 1u;
  s.pc = (intr && vectored) ? base + 4u * (cause & ~kCauseIntr) : base;
  s.resv_valid = false;
}

void IbRef::enter_nmi(ArchState& s, uint32_t cause) const {
  s.mnepc = s.pc & ~1u;
  s.mncause = cause;
  s.mnstatus = (s.mnstatus & ~(kMnstatusNmie | kMnstatusMnpp)) |
               ((s.priv & 3u) << kMnstatusMnppShift);
  s.priv = kPrivM;
  s.pc = cfg_->nmi_vector;
  s.resv_valid = false;
}

// Time passes at every retirement: counters that count are no longer known exactly.
void IbRef::age_counters(ArchState& s) const {
  for (unsigned i = 0; i < 32; ++i) {
    if (i != 2 && counter_counting(s, i)) {
      s.ctr[i].exact_lo = false;
      s.ctr[i].exact_hi = false;
    }
  }
}

// ------------------------------------------------------------------------------------------
// Stepping
// ------------------------------------------------------------------------------------------
StepOut IbRef::step(const StepIn& in) {
  StepOut o;
  ArchState next = s_;
  exec(next, in, o);
  if (o.trig_halt) return o;  // the core halts before the instruction: nothing changes
  s_ = next;
  last_done_valid_ = o.fp_done;
  last_done_ = o.done;
  for (unsigned n = 0; n < kTriggers; ++n) {
    if ((o.trig_fired >> n) & 1u) trig_ctrl_[n] |= kTctrlHit;
  }
  commit_write(o);
  dc_commit(o);
  if (o.rec.kind == kRetInsn) ++retired_;
  return o;
}

Retire IbRef::interrupt(uint32_t cause, bool nmi, bool* ok) {
  Retire r;
  r.kind = kRetIntr;
  r.pc = s_.pc;
  r.priv = s_.priv;
  r.nmi = nmi ? 1 : 0;
  r.cause = nmi ? cause : (cause | kCauseIntr);
  ArchState probe = s_;
  if (nmi) {
    enter_nmi(probe, r.cause);
  } else {
    enter_trap(probe, cause, 0, true);
  }
  r.next_pc = probe.pc;
  const int n = check_interrupt(r);
  if (ok != nullptr) *ok = n == 0;
  return r;
}

int IbRef::check_interrupt(const Retire& dut) {
  Errors e;
  if (dut.pc != s_.pc) {
    e.field("pc", s_.pc, dut.pc);
    s_.pc = dut.pc & ~1u;
  }
  if (dut.priv != s_.priv) {
    e.field("priv", s_.priv, dut.priv);
    s_.priv = dut.priv == kPrivM ? kPrivM : kPrivU;
  }
  if (dut.rd_we) e.text("rd_we set on an interrupt record");
  ArchState next = s_;
  age_counters(next);
  const bool nmie = (next.mnstatus & kMnstatusNmie) != 0;
  if (dut.nmi) {
    if (!nmie) e.text("NMI taken with mnstatus.NMIE = 0");
    if (!nmi_seen()) e.text("NMI taken without an NMI request");
    if (!(dut.cause & kCauseIntr)) e.text("mncause " + hex(dut.cause) + " without bit 31");
    enter_nmi(next, dut.cause);
  } else {
    const uint32_t code = dut.cause & ~kCauseIntr;
    if (!(dut.cause & kCauseIntr)) e.text("interrupt cause " + hex(dut.cause) + " without bit 31");
    const bool global = nmie && (next.priv == kPrivU || (next.mstatus & kMstatusMie));
    if (!global) e.text("interrupt taken while disabled (mstatus.MIE / mnstatus.NMIE)");
    uint32_t pend_bit = 0;
    if (code == kIrqMSoft) {
      pend_bit = kMipMsip;
    } else if (code == kIrqMTimer) {
      pend_bit = kMipMtip;
    } else if (code >= kIrqLocalBase && code - kIrqLocalBase < cfg_->irq_sources) {
      pend_bit = kMipMeip;
      if (!ext_id_seen(code - kIrqLocalBase)) {
        e.text("external interrupt " + std::to_string(code - kIrqLocalBase) +
               " taken but not presented");
      }
    } else {
      e.text("cause " + hex(dut.cause) + " is not an interrupt of this core");
    }
    if (pend_bit != 0) {
      if (!(next.mie & pend_bit)) {
        e.text("interrupt " + std::to_string(code) + " not enabled in mie");
      }
      if (!irq_seen(pend_bit)) e.text("interrupt " + std::to_string(code) + " not pending");
    }
    enter_trap(next, code, 0, true);
  }
  if (dut.next_pc != next.pc) {
    e.field("next_pc", next.pc, dut.next_pc);
    next.pc = dut.next_pc;
  }
  s_ = next;
  if (e.items.empty()) return 0;
  std::string msg = "pc " + hex(dut.pc) + (dut.nmi ? " NMI: " : " interrupt: ");
  for (size_t i = 0; i < e.items.size(); ++i) msg += (i ? "; " : "") + e.items[i];
  last_error_ = msg;
  return static_cast<int>(e.items.size());
}

int IbRef::check(const Retire& dut, bool dev_rdata_valid, uint32_t dev_rdata) {
  if (!cfg_ok_) {
    last_error_ = "model has no valid configuration (ib_ref_init with an unknown id)";
    return 1;
  }
  last_done_valid_ = false;
  last_fp_valid_ = false;
  if (dut.kind == kRetIntr) return check_interrupt(dut);
  Errors e;
  const uint32_t pc_in = s_.pc;
  if (dut.kind != kRetInsn && dut.kind != kRetExc) {
    last_error_ = "pc " + hex(dut.pc) + ": kind " + std::to_string(dut.kind) +
                  " is not a retirement record";
    return 1;
  }
  if (dut.pc != s_.pc) {
    e.field("pc", s_.pc, dut.pc);
    s_.pc = dut.pc & ~1u;
  }
  if (dut.priv != s_.priv) {
    e.field("priv", s_.priv, dut.priv);
    s_.priv = dut.priv == kPrivM ? kPrivM : kPrivU;
  }
  StepIn in;
  in.dev_valid = dev_rdata_valid;
  in.dev_rdata = dev_rdata;
  in.dut_rd_valid = dut.rd_we != 0;
  in.dut_rd = dut.rd_wdata;
  in.dut_sc_fail = dut.kind == kRetInsn && (!dut.mem_valid || (dut.rd_we && dut.rd_wdata != 0));
  in.dut_mem_valid = dut.kind == kRetInsn && dut.mem_valid;
  in.dut_mem_rdata = dut.mem_rdata;

  ArchState next = s_;
  StepOut o;
  exec(next, in, o);
  if (o.trig_halt) {
    // A trigger should have halted the core before this instruction: report, then follow the
    // DUT, which executed it.
    e.text("trigger halt expected (triggers " + hex(o.trig_fired) + "), got a record");
    in.no_triggers = true;
    next = s_;
    o = StepOut();
    exec(next, in, o);
  }
  const bool dut_fetch_fault = dut.kind == kRetExc && dut.cause == kExcInsnAccess;
  if (!o.fetch_fault && !dut_fetch_fault && dut.insn != o.rec.insn) {
    // The DUT executed other bits than the model's memory holds: report, then execute them.
    e.field("insn", o.rec.insn, dut.insn);
    in.insn_valid = true;
    in.insn = dut.insn;
    next = s_;
    o = StepOut();
    exec(next, in, o);
  }
  const bool model_exc = o.rec.kind == kRetExc;
  const bool dut_exc = dut.kind == kRetExc;
  if (!model_exc && dut_exc && injected_fault_ok(o, dut)) {
    // An injected error made the access fault: take the DUT's trap.
    next = s_;
    age_counters(next);
    enter_trap(next, dut.cause, dut.tval, false);
    if (dut.next_pc != next.pc) {
      e.field("next_pc", next.pc, dut.next_pc);
      next.pc = dut.next_pc;
    }
    if (dut.rd_we) e.text("rd_we set on an exception record");
    s_ = next;
  } else if (model_exc != dut_exc) {
    if (model_exc) {
      e.text("kind expected exception (cause " + hex(o.rec.cause) + " tval " + hex(o.rec.tval) +
             ") got retired");
      // Adopt the DUT's retirement: its register write, store and next pc.
      next = s_;
      age_counters(next);
      if (dut.rd_we && dut.rd != 0) next.x[dut.rd & 31] = dut.rd_wdata;
      if (dut.frd_we) next.f[dut.frd & 31] = dut.frd_wdata;
      if (!(next.mcountinhibit & 4u)) ++next.minstret;
      next.pc = dut.next_pc;
      s_ = next;
      if (dut.mem_valid && dut.mem_we && !is_device(region_of(*cfg_, dut.mem_addr))) {
        StepOut w;
        w.has_write = true;
        w.write_addr = dut.mem_addr & ~3u;
        w.write_be = dut.mem_be & 0xfu;
        w.write_data = dut.mem_wdata;
        commit_write(w);
      }
      ++retired_;
    } else {
      e.text("kind expected retired got exception (cause " + hex(dut.cause) + " tval " +
             hex(dut.tval) + ")");
      // Adopt the DUT's trap.
      next = s_;
      age_counters(next);
      enter_trap(next, dut.cause, dut.tval, false);
      next.pc = dut.next_pc;
      s_ = next;
    }
  } else if (model_exc) {
    bool resync = false;
    if (dut.cause != o.rec.cause) {
      e.field("cause", o.rec.cause, dut.cause);
      resync = true;
    }
    if (dut.tval != o.rec.tval) {
      e.field("tval", o.rec.tval, dut.tval);
      resync = true;
    }
    if (dut.rd_we) e.text("rd_we set on an exception record");
    if (dut.frd_we || dut.fp_late || dut.fflags) {
      e.text("frd_we, fp_late or fflags set on an exception record");
    }
    if (resync) {
      next.mcause = dut.cause;
      next.mtval = dut.tval;
    }
    if (dut.next_pc != o.rec.next_pc) {
      e.field("next_pc", o.rec.next_pc, dut.next_pc);
      next.pc = dut.next_pc;
    }
    s_ = next;
  } else {
    // Destination register
    bool rd_bad = false;
    if (dut.rd_we != o.rec.rd_we) {
      e.field("rd_we", o.rec.rd_we, dut.rd_we);
      rd_bad = true;
    } else if (o.rec.rd_we) {
      if (dut.rd != o.rec.rd) {
        e.field("rd", o.rec.rd, dut.rd);
        rd_bad = true;
      }
      if (o.rd_lower_bound) {
        e.text("rd_wdata (counter) expected >= " + hex(o.rec.rd_wdata) + " got " +
               hex(dut.rd_wdata));
        rd_bad = true;
      } else if (dut.rd_wdata != o.rec.rd_wdata) {
        e.field("rd_wdata", o.rec.rd_wdata, dut.rd_wdata);
        rd_bad = true;
      }
    }
    if (rd_bad) {
      if (o.rec.rd_we) next.x[o.rec.rd] = s_.x[o.rec.rd];
      if (dut.rd_we && (dut.rd & 31) != 0) next.x[dut.rd & 31] = dut.rd_wdata;
    }
    // FP register written at retirement (FLW), late completion, flags of integer results
    bool frd_bad = false;
    if (dut.frd_we != o.rec.frd_we) {
      e.field("frd_we", o.rec.frd_we, dut.frd_we);
      frd_bad = true;
    } else if (o.rec.frd_we) {
      if (dut.frd != o.rec.frd) {
        e.field("frd", o.rec.frd, dut.frd);
        frd_bad = true;
      }
      if (dut.frd_wdata != o.rec.frd_wdata) {
        e.field("frd_wdata", o.rec.frd_wdata, dut.frd_wdata);
        frd_bad = true;
      }
    }
    if (frd_bad) {
      if (o.rec.frd_we) next.f[o.rec.frd] = s_.f[o.rec.frd];
      if (dut.frd_we) next.f[dut.frd & 31] = dut.frd_wdata;
    }
    if (dut.fp_late != o.rec.fp_late) e.field("fp_late", o.rec.fp_late, dut.fp_late);
    if (dut.fflags != o.rec.fflags) {
      e.field("fflags", o.rec.fflags, dut.fflags);
      next.fflags = s_.fflags | (dut.fflags & 0x1fu);
    }
    if (o.rec.fp_late && dut.fp_late) {
      last_done_valid_ = true;
      last_done_ = o.done;
    }
    // Memory access
    bool mem_bad = false;
    if (dut.mem_valid != o.rec.mem_valid) {
      e.field("mem_valid", o.rec.mem_valid, dut.mem_valid);
      mem_bad = true;
    } else if (o.rec.mem_valid) {
      if (dut.mem_we != o.rec.mem_we) {
        e.field("mem_we", o.rec.mem_we, dut.mem_we);
        mem_bad = true;
      }
      if (dut.mem_addr != o.rec.mem_addr) {
        e.field("mem_addr", o.rec.mem_addr, dut.mem_addr);
        mem_bad = true;
      }
      if (dut.mem_be != o.rec.mem_be) {
        e.field("mem_be", o.rec.mem_be, dut.mem_be);
        mem_bad = true;
      }
      const uint32_t m = lane_mask(o.rec.mem_be);
      if (o.rec.mem_we && (dut.mem_wdata & m) != (o.rec.mem_wdata & m)) {
        e.field("mem_wdata", o.rec.mem_wdata & m, dut.mem_wdata & m);
        mem_bad = true;
      }
      const bool reads = !o.rec.mem_we || (o.rec.insn & 0x7fu) == kOpAmo;
      const bool sc = (o.rec.insn & 0x7fu) == kOpAmo && bits(o.rec.insn, 31, 27) == 0x03;
      if (reads && !sc && !o.dev_load && (dut.mem_rdata & m) != (o.rec.mem_rdata & m)) {
        e.field("mem_rdata", o.rec.mem_rdata & m, dut.mem_rdata & m);
      }
    }
    if (o.dev_data_missing) e.text("device load without bus-monitor data (dev_rdata_valid = 0)");
    if (dut.next_pc != o.rec.next_pc) {
      e.field("next_pc", o.rec.next_pc, dut.next_pc);
      next.pc = dut.next_pc;
    }
    s_ = next;
    if (mem_bad && (o.rec.mem_we || dut.mem_we)) {
      // Mirror the DUT's memory: drop the model's write and apply the DUT's.
      o.has_write = false;
      o.dev_store = false;
      if (dut.mem_valid && dut.mem_we) {
        const Region r = region_of(*cfg_, dut.mem_addr);
        if (is_device(r)) {
          o.dev_store = true;
          o.dev = DevStore{dut.mem_addr, dut.mem_be & 0xfu, dut.mem_wdata};
        } else {
          o.has_write = true;
          o.write_addr = dut.mem_addr & ~3u;
          o.write_be = dut.mem_be & 0xfu;
          o.write_data = dut.mem_wdata;
        }
      }
    }
    if (!mem_bad) dc_adopt(dut, o);
    commit_write(o);
    dc_commit(o);
    ++retired_;
  }
  if (o.fp_exec) {
    last_fp_valid_ = true;
    last_fp_op_ = o.fp_op;
    last_fp_rm_ = o.fp_rm;
    last_fp_a_ = o.fp_a;
    last_fp_b_ = o.fp_b;
    last_fp_c_ = o.fp_c;
  }
  if (o.rec.kind == dut.kind) {
    for (unsigned n = 0; n < kTriggers; ++n) {
      if ((o.trig_fired >> n) & 1u) trig_ctrl_[n] |= kTctrlHit;
    }
  }
  if (e.items.empty()) return 0;
  std::string msg = "pc " + hex(dut.pc);
  if (dut.pc != pc_in) msg += " (model pc " + hex(pc_in) + ")";
  msg += " insn " + hex(dut.insn) + ": ";
  for (size_t i = 0; i < e.items.size(); ++i) msg += (i ? "; " : "") + e.items[i];
  last_error_ = msg;
  return static_cast<int>(e.items.size());
}

}  // namespace ibref
