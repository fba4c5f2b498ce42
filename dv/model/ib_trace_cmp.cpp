// ib_trace_cmp.cpp: instruction classes, program image and stream comparison of the
// instruction-trace checks (see ib_trace_cmp.h).
#include "ib_trace_cmp.h"

#include <cstdio>

namespace ibtrace {

namespace {

uint32_t sext(uint32_t v, unsigned width) {
  const uint32_t m = 1u << (width - 1);
  v &= (1u << width) - 1u;
  return (v ^ m) - m;
}

uint32_t bit(uint32_t v, unsigned n) { return (v >> n) & 1u; }

}  // namespace

InsnInfo classify(uint32_t pc, uint32_t bits) {
  InsnInfo d;
  if ((bits & 3u) != 3u) {
    const uint32_t c = bits & 0xffffu;
    const uint32_t op = c & 3u;
    const uint32_t f3 = (c >> 13) & 7u;
    d.len = 2;
    if (op == 1u && (f3 == 1u || f3 == 5u)) {
      // c.jal (RV32), c.j: offset[11|4|9:8|10|6|7|3:1|5] in bits 12:2
      const uint32_t imm = (bit(c, 12) << 11) | (bit(c, 11) << 4) | (((c >> 9) & 3u) << 8) |
                           (bit(c, 8) << 10) | (bit(c, 7) << 6) | (bit(c, 6) << 7) |
                           (((c >> 3) & 7u) << 1) | (bit(c, 2) << 5);
      d.cf = Cf::kJump;
      d.target = pc + sext(imm, 12);
    } else if (op == 1u && (f3 == 6u || f3 == 7u)) {
      // c.beqz, c.bnez: offset[8|4:3] in bits 12:10, offset[7:6|2:1|5] in bits 6:2
      const uint32_t imm = (bit(c, 12) << 8) | (((c >> 10) & 3u) << 3) | (((c >> 5) & 3u) << 6) |
                           (((c >> 3) & 3u) << 1) | (bit(c, 2) << 5);
      d.cf = Cf::kBranch;
      d.target = pc + sext(imm, 9);
    } else if (c == 0x9002u) {
      d.cf = Cf::kEbreak;
    } else if (op == 2u && f3 == 4u && ((c >> 2) & 0x1fu) == 0u && ((c >> 7) & 0x1fu) != 0u) {
      d.cf = Cf::kIndirect;  // c.jr (bit 12 = 0), c.jalr (bit 12 = 1)
    }
    return d;
  }
  d.len = 4;
  const uint32_t opc = bits & 0x7fu;
  const uint32_t f3 = (bits >> 12) & 7u;
  if (opc == 0x63u && f3 != 2u && f3 != 3u) {
    const uint32_t imm = (bit(bits, 31) << 12) | (bit(bits, 7) << 11) |
                         (((bits >> 25) & 0x3fu) << 5) | (((bits >> 8) & 0xfu) << 1);
    d.cf = Cf::kBranch;
    d.target = pc + sext(imm, 13);
  } else if (opc == 0x6fu) {
    const uint32_t imm = (bit(bits, 31) << 20) | (((bits >> 12) & 0xffu) << 12) |
                         (bit(bits, 20) << 11) | (((bits >> 21) & 0x3ffu) << 1);
    d.cf = Cf::kJump;
    d.target = pc + sext(imm, 21);
  } else if (opc == 0x67u && f3 == 0u) {
    d.cf = Cf::kIndirect;
  } else if (bits == 0x00000073u) {
    d.cf = Cf::kEcall;
  } else if (bits == 0x00100073u) {
    d.cf = Cf::kEbreak;
  } else if (bits == 0x30200073u) {
    d.cf = Cf::kMret;
  } else if (bits == 0x70200073u) {
    d.cf = Cf::kMnret;
  }
  return d;
}

bool Image::fetch(uint32_t pc, uint32_t* bits) const {
  if (!has(pc) || !has(pc + 1)) return false;
  const uint32_t lo = read8(pc) | (static_cast<uint32_t>(read8(pc + 1)) << 8);
  if ((lo & 3u) != 3u) {
    *bits = lo;
    return true;
  }
  if (!has(pc + 2) || !has(pc + 3)) return false;
  *bits = lo | (static_cast<uint32_t>(read8(pc + 2)) << 16) |
          (static_cast<uint32_t>(read8(pc + 3)) << 24);
  return true;
}

std::string ev_str(const Ev& e) {
  static const char* const kNames[] = {"?", "insn", "exception", "interrupt", "halt", "resume",
                                       "gap"};
  const unsigned k = static_cast<unsigned>(e.kind);
  char b[160];
  std::snprintf(b, sizeof b, "%s pc %08x", k < 7 ? kNames[k] : "?", e.pc);
  std::string s = b;
  if (e.has_priv) {
    std::snprintf(b, sizeof b, " priv %u", e.priv);
    s += b;
  }
  if (e.kind == EvKind::kExc || e.kind == EvKind::kIntr) {
    if (e.has_cause) {
      std::snprintf(b, sizeof b, " cause %08x", e.cause);
      s += b;
    }
    if (e.kind == EvKind::kExc && e.has_tval) {
      std::snprintf(b, sizeof b, " tval %08x", e.tval);
      s += b;
    }
    if (e.kind == EvKind::kIntr && e.nmi) s += " nmi";
  }
  return s;
}

// TADDR against an address by the MATCH field (debug chapter, "Triggers").
static bool trig_addr_match(uint32_t tctrl, uint32_t taddr, uint32_t a) {
  switch ((tctrl >> 5) & 3u) {
    case 0:
      return a == taddr;
    case 1: {
      const uint32_t m = taddr ^ (taddr + 1u);
      return (a & ~m) == (taddr & ~m);
    }
    case 2:
      return a >= taddr;
    default:
      return a < taddr;
  }
}

void Filter::set_enable(bool en) {
  if (en && !en_) started_ = !cfg.trigstart;
  en_ = en;
}

uint32_t Filter::chains(unsigned want, uint32_t priv, uint32_t pc, bool load, bool store,
                        uint32_t addr) const {
  constexpr uint32_t kExec = 1u << 0, kLoad = 1u << 1, kStore = 1u << 2, kM = 1u << 3,
                     kU = 1u << 4, kChain = 1u << 7;
  uint32_t mexec = 0;
  uint32_t mdata = 0;
  for (unsigned n = 0; n < 4; ++n) {
    const uint32_t c = cfg.tctrl[n];
    const bool pon = priv == 3 ? (c & kM) != 0 : (c & kU) != 0;
    if (!pon) continue;
    if ((c & kExec) && trig_addr_match(c, cfg.taddr[n], pc)) mexec |= 1u << n;
    if (((c & kLoad) && load) || ((c & kStore) && store)) {
      if (trig_addr_match(c, cfg.taddr[n], addr)) mdata |= 1u << n;
    }
  }
  uint32_t fired = 0;
  unsigned n = 0;
  while (n < 4) {
    unsigned k = n;
    while (k + 1 < 4 && (cfg.tctrl[k] & kChain)) ++k;
    const uint32_t run = ((2u << k) - 1u) & ~((1u << n) - 1u);
    const unsigned trace = (cfg.tctrl[k] >> 10) & 3u;
    if (trace == want && ((mexec & run) == run || (mdata & run) == run)) fired |= run;
    n = k + 1;
  }
  return fired;
}

void Filter::decide(Ev* e, bool mem_valid, bool mem_we, uint32_t mem_addr) {
  e->stop_trig = false;
  if (!en_) {
    e->traced = false;
    return;
  }
  if (e->kind == EvKind::kHalt || e->kind == EvKind::kResume) {
    e->traced = true;
    return;
  }
  uint32_t start = 0;
  uint32_t stop = 0;
  if (e->kind == EvKind::kInsn) {
    const bool load = mem_valid && !mem_we;
    const bool store = mem_valid && mem_we;
    start = chains(1, e->priv, e->pc, load, store, mem_addr);
    stop = chains(2, e->priv, e->pc, load, store, mem_addr);
  }
  hit |= start | stop;
  if (start) {
    started_ = true;
    ++n_start;
  }
  bool pass = started_;
  if (!started_) ++n_not_started;
  const bool priv_ok = e->priv == 3 ? cfg.privm : cfg.privu;
  if (pass && !priv_ok) {
    ++n_priv_out[e->priv == 3 ? 0 : 1];
    pass = false;
  }
  if (pass) {
    bool any_incl = false;
    bool in_incl = false;
    int excl_by = -1;
    int incl_by = -1;
    for (unsigned r = 0; r < 2; ++r) {
      const bool holds = cfg.rlo[r] <= e->pc && e->pc < cfg.rhi[r];
      if (cfg.rmode[r] == 1) {
        any_incl = true;
        if (holds && !in_incl) {
          in_incl = true;
          incl_by = static_cast<int>(r);
        }
      } else if (cfg.rmode[r] == 2 && holds && excl_by < 0) {
        excl_by = static_cast<int>(r);
      }
    }
    if (excl_by >= 0) {
      ++n_excl[excl_by];
      pass = false;
    } else if (any_incl && !in_incl) {
      pass = false;
    } else if (incl_by >= 0) {
      ++n_incl[incl_by];
    }
  }
  e->traced = pass;
  if (pass) ++n_traced;
  if (stop) {
    e->stop_trig = true;
    started_ = false;
    ++n_stop;
  }
}

void Compare::clear() {
  exp_.clear();
  first_ = 0;
  err_.clear();
  n_matched = n_skipped = n_gaps = n_ambiguous = n_stops = 0;
  last_index = 0;
  align_min_cycle_ = 0;
}

bool Compare::match(const Ev& d, const Ev& e, std::string* why) const {
  const char* w = nullptr;
  if (d.kind != e.kind) {
    w = "kind";
  } else if (d.kind != EvKind::kResume && d.pc != e.pc) {
    w = "pc";
  } else if (d.has_priv && d.priv != e.priv) {
    w = "privilege";
  } else if ((d.kind == EvKind::kExc || d.kind == EvKind::kIntr || d.kind == EvKind::kHalt) &&
             d.has_cause && d.cause != e.cause) {
    w = "cause";
  } else if ((d.kind == EvKind::kExc || d.kind == EvKind::kIntr) && d.has_tval &&
             d.tval != e.tval) {
    w = "tval";
  } else if (d.kind == EvKind::kIntr && d.nmi != e.nmi) {
    w = "nmi";
  }
  if (w != nullptr && why != nullptr) *why = w;
  return w == nullptr;
}

size_t Compare::align(const std::vector<Ev>& dec, size_t j, size_t from, bool* ambiguous) const {
  *ambiguous = false;
  for (size_t i = from; i < exp_.size(); ++i) {
    if (!exp_[i].traced || exp_[i].cycle < align_min_cycle_ || !match(dec[j], exp_[i], nullptr)) {
      continue;
    }
    // Follow the candidate up to the next gap of the decoded stream.
    size_t e = i;
    size_t k = j;
    bool ok = true;
    for (; k < dec.size() && dec[k].kind != EvKind::kGap; ++k) {
      if (dec[k].kind == EvKind::kStop) continue;
      while (e < exp_.size() && !exp_[e].traced) ++e;
      if (e >= exp_.size() || !match(dec[k], exp_[e], nullptr)) {
        ok = false;
        break;
      }
      ++e;
    }
    if (ok) return i;
    *ambiguous = true;  // an earlier candidate with the same first event did not match
  }
  return exp_.size();
}

bool Compare::is_record(const Ev& e) {
  return e.kind == EvKind::kInsn || e.kind == EvKind::kExc || e.kind == EvKind::kIntr;
}

bool Compare::run(const std::vector<Ev>& dec, bool strict_start, bool strict_end) {
  err_.clear();
  n_matched = n_skipped = n_gaps = n_ambiguous = n_stops = n_after_gap = 0;
  bool after_gap = false;
  size_t e = first_;
  bool need_align = true;
  bool first = true;
  for (size_t j = 0; j < dec.size(); ++j) {
    const Ev& d = dec[j];
    if (d.kind == EvKind::kGap) {
      ++n_gaps;
      need_align = true;
      after_gap = true;
      first = false;
      continue;
    }
    if (d.kind == EvKind::kStop) {
      // The traced stream stopped without loss: by the filter, the next record is outside it;
      // by a stop trigger, the last traced record, or an untraced record before the next traced
      // one, fired a stop chain.
      ++n_stops;
      size_t k = e;
      while (k < exp_.size() && !is_record(exp_[k])) ++k;
      if (d.cause == 0 && k < exp_.size() && exp_[k].traced) {
        err_ = "GAP (filter) at event " + std::to_string(j) + " but the next retired record " +
               ev_str(exp_[k]) + " (expected event " + std::to_string(k) + ") is traced";
        return false;
      }
      if (d.cause == 1) {
        bool fired = e > first_ && exp_[e - 1].stop_trig;
        for (size_t i = e; !fired && i < exp_.size() && !exp_[i].traced; ++i) {
          fired = exp_[i].stop_trig;
        }
        if (!fired) {
          err_ = "GAP (stop trigger) at event " + std::to_string(j) +
                 " but no stop chain fired at expected event " + std::to_string(e);
          return false;
        }
      }
      continue;
    }
    while (e < exp_.size() && !exp_[e].traced) ++e;
    if (need_align) {
      if (first && strict_start) {
        need_align = false;
      } else {
        bool amb = false;
        const size_t a = align(dec, j, e, &amb);
        if (a >= exp_.size()) {
          err_ = "decoded " + ev_str(d) + " (event " + std::to_string(j) +
                 ") and the events after it match no retired stretch after expected event " +
                 std::to_string(e);
          return false;
        }
        if (amb) ++n_ambiguous;
        for (size_t i = e; i < a; ++i) n_skipped += exp_[i].traced ? 1 : 0;
        e = a;
        need_align = false;
      }
      first = false;
    }
    if (e >= exp_.size()) {
      err_ = "decoded " + ev_str(d) + " (event " + std::to_string(j) +
             ") after the last retired event";
      return false;
    }
    std::string why;
    if (!match(d, exp_[e], &why)) {
      err_ = "event " + std::to_string(j) + ": " + why + " differs: decoded " + ev_str(d) +
             ", retired " + ev_str(exp_[e]) + " (expected event " + std::to_string(e) +
             ", cycle " + std::to_string(exp_[e].cycle) + ")";
      return false;
    }
    ++n_matched;
    if (after_gap) ++n_after_gap;
    ++e;
    last_index = e;
  }
  if (strict_end) {
    while (e < exp_.size() && !exp_[e].traced) ++e;
    if (e < exp_.size()) {
      err_ = "decoded stream ends before retired " + ev_str(exp_[e]) + " (expected event " +
             std::to_string(e) + " of " + std::to_string(exp_.size()) + ")";
      return false;
    }
  }
  return true;
}

}  // namespace ibtrace
