// ib_ref_csr.cpp: the CSRs of Ibadan-CPU (architecture section 7), from the RISC-V Privileged
// specification: machine information, trap setup and handling, counters (Zicntr, Zihpm), PMP
// storage, Smrnmi, menvcfg's cache-block fields, and the two custom cache CSRs (mcachectl: enables,
// whole D-cache operations, busy flags from the DUT; micinval: no architectural effect).
//
// fflags, frm and fcsr (F extension) exist with the FP unit and are accessible only while
// mstatus.FS is not Off; a write of one of them makes FS Dirty. mstatus.FS is writable with the FP
// unit (all four values), SD reads as FS == Dirty; misa.F is set with the FP unit.
//
// Access rules: an address that does not exist, bits [9:8] above the current privilege, a write
// to a read-only address (bits [11:10] = 3), or a U-mode counter read with its mcounteren bit
// clear are illegal instructions. Fields that are not implemented read as zero and ignore writes.
#include "ib_ref.h"
#include "ib_ref_util.h"

namespace ibref {

namespace {

constexpr uint32_t kCsrFflags = 0x001;
constexpr uint32_t kCsrFrm = 0x002;
constexpr uint32_t kCsrFcsr = 0x003;
constexpr uint32_t kCsrMstatus = 0x300;
constexpr uint32_t kCsrMisa = 0x301;
constexpr uint32_t kCsrMie = 0x304;
constexpr uint32_t kCsrMtvec = 0x305;
constexpr uint32_t kCsrMcounteren = 0x306;
constexpr uint32_t kCsrMenvcfg = 0x30a;
constexpr uint32_t kCsrMstatush = 0x310;
constexpr uint32_t kCsrMenvcfgh = 0x31a;
constexpr uint32_t kCsrMcountinhibit = 0x320;
constexpr uint32_t kCsrMscratch = 0x340;
constexpr uint32_t kCsrMepc = 0x341;
constexpr uint32_t kCsrMcause = 0x342;
constexpr uint32_t kCsrMtval = 0x343;
constexpr uint32_t kCsrMip = 0x344;
constexpr uint32_t kCsrMnscratch = 0x740;
constexpr uint32_t kCsrMnepc = 0x741;
constexpr uint32_t kCsrMncause = 0x742;
constexpr uint32_t kCsrMnstatus = 0x744;
constexpr uint32_t kCsrMseccfg = 0x747;   // Smepmp
constexpr uint32_t kCsrMseccfgh = 0x757;  // Smepmp, upper half (no field: reads zero)
constexpr uint32_t kCsrMcachectl = 0x7c0;
constexpr uint32_t kCsrMicinval = 0x7c1;
constexpr uint32_t kCsrMvendorid = 0xf11;
constexpr uint32_t kCsrMarchid = 0xf12;
constexpr uint32_t kCsrMimpid = 0xf13;
constexpr uint32_t kCsrMhartid = 0xf14;
constexpr uint32_t kCsrMconfigptr = 0xf15;

constexpr uint32_t kMstatusWritable =
    kMstatusMie | kMstatusMpie | kMstatusMpp | kMstatusMprv | kMstatusTw;

// Counter CSR classification: index 0..31 (0 cycle, 1 time, 2 instret, 3.. hpm), high half.
struct CounterCsr {
  bool is_counter;
  bool machine;  // mcycle / minstret / mhpmcounter (writable) rather than the user alias
  unsigned idx;
  bool hi;
};

CounterCsr classify_counter(uint32_t a) {
  if (a >= 0xc00 && a <= 0xc1f) return {true, false, a - 0xc00, false};
  if (a >= 0xc80 && a <= 0xc9f) return {true, false, a - 0xc80, true};
  if ((a >= 0xb00 && a <= 0xb1f) && a != 0xb01) return {true, true, a - 0xb00, false};
  if ((a >= 0xb80 && a <= 0xb9f) && a != 0xb81) return {true, true, a - 0xb80, true};
  return {false, false, 0, false};
}

// Forward distance modulo 2**32 below 2**31: the counter did not run backwards.
inline bool not_behind(uint32_t now, uint32_t before) { return (now - before) < 0x80000000u; }

}  // namespace

bool IbRef::csr_exists(uint32_t a) const {
  if (classify_counter(a).is_counter) return true;
  if (a >= kCsrFflags && a <= kCsrFcsr) return fpu_;
  if (a >= kCsrMvendorid && a <= kCsrMconfigptr) return true;
  switch (a) {
    case kCsrMstatus: case kCsrMisa: case kCsrMie: case kCsrMtvec: case kCsrMcounteren:
    case kCsrMenvcfg: case kCsrMstatush: case kCsrMenvcfgh: case kCsrMcountinhibit:
    case kCsrMscratch: case kCsrMepc: case kCsrMcause: case kCsrMtval: case kCsrMip:
    case kCsrMnscratch: case kCsrMnepc: case kCsrMncause: case kCsrMnstatus:
    case kCsrMcachectl: case kCsrMicinval: case kCsrMseccfg: case kCsrMseccfgh:
      return true;
    default:
      break;
  }
  if (a >= 0x323 && a <= 0x33f) return true;  // mhpmevent3..31
  if (a >= 0x3a0 && a <= 0x3af) return true;  // pmpcfg0..15
  if (a >= 0x3b0 && a <= 0x3ef) return true;  // pmpaddr0..63
  return false;
}

bool IbRef::csr_access_ok(const ArchState& s, uint32_t a, bool write) const {
  if (!csr_exists(a)) return false;
  if (a >= kCsrFflags && a <= kCsrFcsr && !fp_on(s)) return false;
  if (bits(a, 9, 8) > s.priv) return false;
  if (write && bits(a, 11, 10) == 3) return false;
  const CounterCsr c = classify_counter(a);
  if (s.priv == kPrivU && c.is_counter && !c.machine && !((s.mcounteren >> c.idx) & 1u)) {
    return false;
  }
  return true;
}

bool IbRef::counter_counting(const ArchState& s, unsigned idx) const {
  if (idx == 0) return !(s.mcountinhibit & 1u);
  if (idx == 1) return true;  // time: the machine timer, never inhibited
  if (idx >= 3 && idx < 3 + cfg_->hpm_counters) {
    const uint32_t ev = s.mhpmevent[idx];
    return !((s.mcountinhibit >> idx) & 1u) && ev >= 1 && ev <= kHpmEventMax;
  }
  return false;
}

// Values of CSRs without side effects (counters read from the DUT: the model's last view).
uint32_t IbRef::csr_value(const ArchState& s, uint32_t a) const {
  const CounterCsr c = classify_counter(a);
  if (c.is_counter) {
    if (c.idx == 2) return c.hi ? static_cast<uint32_t>(s.minstret >> 32)
                                : static_cast<uint32_t>(s.minstret);
    if (c.idx >= 3 + cfg_->hpm_counters) return 0;  // read-only zero counters
    return c.hi ? s.ctr[c.idx].hi : s.ctr[c.idx].lo;
  }
  if (a >= 0x323 && a <= 0x33f) return s.mhpmevent[a - 0x320];
  if (a >= 0x3a0 && a <= 0x3af) {
    const unsigned n = a - 0x3a0;
    uint32_t v = 0;
    for (unsigned k = 0; k < 4; ++k) {
      const unsigned e = 4 * n + k;
      if (e < cfg_->pmp_regions) v |= static_cast<uint32_t>(s.pmpcfg[e]) << (8 * k);
    }
    return v;
  }
  if (a >= 0x3b0 && a <= 0x3ef) {
    const unsigned e = a - 0x3b0;
    return pmp_addr_read(s, e);
  }
  switch (a) {
    case kCsrMstatus:
      return s.mstatus | ((s.mstatus & kMstatusFs) == kMstatusFs ? kMstatusSd : 0u);
    case kCsrMisa: return kMisaValue | (fpu_ ? kMisaF : 0u);
    case kCsrFflags: return s.fflags;
    case kCsrFrm: return s.frm;
    case kCsrFcsr: return (s.frm << 5) | s.fflags;
    case kCsrMie: return s.mie;
    case kCsrMtvec: return s.mtvec;
    case kCsrMcounteren: return s.mcounteren;
    case kCsrMcountinhibit: return s.mcountinhibit;
    case kCsrMscratch: return s.mscratch;
    case kCsrMepc: return s.mepc;
    case kCsrMcause: return s.mcause;
    case kCsrMtval: return s.mtval;
    case kCsrMip: return irq_hist_[irq_head_].mip & kMipMask;
    case kCsrMnscratch: return s.mnscratch;
    // The busy flags (bits 8 and 9) are taken from the DUT in csr_read.
    case kCsrMcachectl: return s.mcachectl;
    case kCsrMenvcfg: return s.menvcfg;
    case kCsrMnepc: return s.mnepc;
    case kCsrMncause: return s.mncause;
    case kCsrMnstatus: return s.mnstatus;
    case kCsrMseccfg: return cfg_->pmp_regions > 0 ? s.mseccfg : 0;
    case kCsrMseccfgh: return 0;
    case kCsrMvendorid: return cfg_->mvendorid;
    case kCsrMarchid: return cfg_->marchid;
    case kCsrMimpid: return cfg_->mimpid;
    case kCsrMhartid: return s.mhartid;
    default: return 0;  // mconfigptr, menvcfgh, mstatush, micinval
  }
}

uint32_t IbRef::csr_read(ArchState& s, uint32_t a, const StepIn& in, StepOut& o) const {
  const CounterCsr c = classify_counter(a);
  const bool dut_counter = c.is_counter && c.idx != 2 && c.idx < 3 + cfg_->hpm_counters;
  if (dut_counter) {
    CounterView& v = s.ctr[c.idx];
    uint32_t& half = c.hi ? v.hi : v.lo;
    bool& exact = c.hi ? v.exact_hi : v.exact_lo;
    uint32_t val = half;
    if (in.dut_rd_valid && !exact) {
      if (not_behind(in.dut_rd, half)) {
        val = in.dut_rd;  // unpredictable count: the DUT's value is taken
      } else {
        o.rd_lower_bound = true;  // ran backwards: reported against the lower bound
      }
    }
    half = val;
    if (!counter_counting(s, c.idx)) exact = true;
    return val;
  }
  if (a == kCsrMip && in.dut_rd_valid) {
    // The pending bits change asynchronously to retirement: a value the inputs had within the
    // recent history is accepted.
    uint32_t val = 0;
    const uint32_t now = irq_hist_[irq_head_].mip;
    for (uint32_t b : {kMipMsip, kMipMtip, kMipMeip}) {
      const bool dut_bit = (in.dut_rd & b) != 0;
      const bool use = irq_seen_value(b, dut_bit) ? dut_bit : ((now & b) != 0);
      if (use) val |= b;
    }
    return val;
  }
  if (a == kCsrMcachectl && in.dut_rd_valid) {
    // IC_BUSY (bit 8) is the I-cache walk's, not predicted here; DC_BUSY (bit 9) may be set only
    // while a whole D-cache operation has not been seen finished.
    uint32_t val = s.mcachectl | (in.dut_rd & (1u << 8));
    if (s.dc_walk) {
      val |= in.dut_rd & (1u << 9);
      if (!(in.dut_rd & (1u << 9))) {
        s.dc_walk = false;
        s.dc_walk_inval = false;
      }
    }
    return val;
  }
  return csr_value(s, a);
}

// Smepmp: mseccfg.RLB lets locked entries be written; under mseccfg.MML (without RLB) a byte
// that would add an M-mode rule with X, or a locked shared-code rule, is ignored: L = 1 and
// (X = 1 or R = 0 with W = 1), except L with R, W and X all set (locked shared data).
void IbRef::pmp_write_cfg(ArchState& s, unsigned e, uint8_t val) const {
  if (e >= cfg_->pmp_regions) return;
  const bool rlb = (s.mseccfg & kMseccfgRlb) != 0;
  const bool mml = (s.mseccfg & kMseccfgMml) != 0;
  if ((s.pmpcfg[e] & 0x80u) && !rlb) return;  // locked
  const uint8_t v = pmp_legal_cfg(s, val);  // WARL rules in ib_ref_pmp.cpp
  const bool l = (v & 0x80u) != 0;
  const bool r = (v & 0x01u) != 0;
  const bool w = (v & 0x02u) != 0;
  const bool x = (v & 0x04u) != 0;
  if (mml && !rlb && l && !(r && w && x) && (x || (w && !r))) return;
  s.pmpcfg[e] = v;
}

bool IbRef::pmp_addr_locked(const ArchState& s, unsigned e) const {
  if (s.mseccfg & kMseccfgRlb) return false;  // Smepmp rule-locking bypass
  if (s.pmpcfg[e] & 0x80u) return true;
  if (e + 1 < cfg_->pmp_regions) {
    const uint8_t nxt = s.pmpcfg[e + 1];
    if ((nxt & 0x80u) && ((nxt >> 3) & 3u) == 1u) return true;  // next entry locked TOR
  }
  return false;
}

void IbRef::csr_write(ArchState& s, uint32_t a, uint32_t val, StepOut& o) const {
  const CounterCsr c = classify_counter(a);
  if (c.is_counter) {
    if (!c.machine) return;  // user aliases are read-only (access check traps writes)
    if (c.idx == 2) {
      if (c.hi) {
        s.minstret = (static_cast<uint64_t>(val) << 32) | (s.minstret & 0xffffffffull);
      } else {
        s.minstret = (s.minstret & 0xffffffff00000000ull) | val;
      }
      o.suppress_instret = true;  // the written value is what the next instruction sees
      return;
    }
    if (c.idx >= 3 + cfg_->hpm_counters) return;  // read-only zero counters
    CounterView& v = s.ctr[c.idx];
    const bool stopped = !counter_counting(s, c.idx);
    if (c.hi) {
      v.hi = val;
      v.exact_hi = stopped;
    } else {
      v.lo = val;
      v.exact_lo = stopped;
    }
    return;
  }
  if (a >= 0x323 && a <= 0x33f) {
    const unsigned idx = a - 0x320;
    if (idx < 3 + cfg_->hpm_counters) s.mhpmevent[idx] = val & kHpmEventMask;
    return;
  }
  if (a >= 0x3a0 && a <= 0x3af) {
    const unsigned n = a - 0x3a0;
    for (unsigned k = 0; k < 4; ++k) {
      pmp_write_cfg(s, 4 * n + k, static_cast<uint8_t>(val >> (8 * k)));
    }
    return;
  }
  if (a >= 0x3b0 && a <= 0x3ef) {
    const unsigned e = a - 0x3b0;
    if (e < cfg_->pmp_regions && !pmp_addr_locked(s, e)) s.pmpaddr[e] = val;
    return;
  }
  if (a == kCsrMseccfg) {
    // MML and MMWP are sticky (set only); RLB stays 0 once it is 0 with some entry locked.
    if (cfg_->pmp_regions == 0) return;
    bool any_locked = false;
    for (unsigned e = 0; e < cfg_->pmp_regions; ++e) any_locked |= (s.pmpcfg[e] & 0x80u) != 0;
    uint32_t v = s.mseccfg | (val & (kMseccfgMml | kMseccfgMmwp));
    if (!(any_locked && !(s.mseccfg & kMseccfgRlb))) v = (v & ~kMseccfgRlb) | (val & kMseccfgRlb);
    s.mseccfg = v;
    return;
  }
  if (a == kCsrMseccfgh) return;
  const uint32_t hpm_mask = ((1u << cfg_->hpm_counters) - 1u) << 3;
  switch (a) {
    case kCsrFflags:
      s.fflags = val & 0x1fu;
      fp_dirty(s);
      break;
    case kCsrFrm:
      s.frm = val & 7u;
      fp_dirty(s);
      break;
    case kCsrFcsr:
      s.fflags = val & 0x1fu;
      s.frm = (val >> 5) & 7u;
      fp_dirty(s);
      break;
    case kCsrMstatus: {
      uint32_t v = val & (kMstatusWritable | (fpu_ ? kMstatusFs : 0u));
      if (((v & kMstatusMpp) >> kMstatusMppShift) != kPrivM) v &= ~kMstatusMpp;  // MPP: M or U
      s.mstatus = v;
      break;
    }
    case kCsrMie: s.mie = val & kMipMask; break;
    case kCsrMtvec: s.mtvec = val & ~2u; break;  // base 4-byte aligned, mode direct/vectored
    case kCsrMcounteren: s.mcounteren = val & (7u | hpm_mask); break;
    case kCsrMcountinhibit: s.mcountinhibit = val & (5u | hpm_mask); break;
    case kCsrMscratch: s.mscratch = val; break;
    case kCsrMepc: s.mepc = val & ~1u; break;
    case kCsrMcause: s.mcause = val; break;
    case kCsrMtval: s.mtval = val; break;
    case kCsrMnscratch: s.mnscratch = val; break;
    case kCsrMcachectl: {
      s.mcachectl = val & 0x3u;
      const uint32_t op = bits(val, 6, 4);  // 2 clean, 3 invalidate, 4 flush every D-cache line
      if (op >= 2 && op <= 4) {
        o.dc_op = op;
        s.dc_walk = true;
        s.dc_walk_inval = s.dc_walk_inval || op == 3;
        if (s.resv_valid && region_of(*cfg_, s.resv_addr) == kRegionAxiMem) s.resv_valid = false;
      }
      break;
    }
    case kCsrMenvcfg: {
      // CBIE [5:4]: 00 illegal, 01 flush, 11 invalidate; the reserved 10 is written as 00.
      // CBCFE [6]. FIOM and CBZE read zero.
      uint32_t cbie = bits(val, 5, 4);
      if (cbie == 2) cbie = 0;
      s.menvcfg = (cbie << 4) | (val & (1u << 6));
      break;
    }
    case kCsrMnepc: s.mnepc = val & ~1u; break;
    case kCsrMncause: s.mncause = val; break;
    case kCsrMnstatus: {
      // NMIE can be set but not cleared by software; MNPP holds M or U.
      uint32_t v = (s.mnstatus | val) & kMnstatusNmie;
      if (((val & kMnstatusMnpp) >> kMnstatusMnppShift) == kPrivM) v |= kMnstatusMnpp;
      s.mnstatus = v;
      break;
    }
    default:
      break;  // misa, mip, mstatush, menvcfgh, micinval: writes ignored
  }
}

bool IbRef::csr_peek(uint32_t addr, uint32_t* val) const {
  if (!csr_exists(addr)) return false;
  *val = csr_value(s_, addr);
  return true;
}

bool IbRef::csr_poke(uint32_t addr, uint32_t val) {
  if (!csr_exists(addr)) return false;
  StepOut o;
  csr_write(s_, addr, val, o);
  return true;
}

}  // namespace ibref
