// ib_trace_dec.cpp: the instruction-trace decoder (see ib_trace_dec.h), following the trace
// chapter's sections "Buffer words and byte order", "Packet kinds", "Instruction classes",
// "Encoding rules" (periodic sync) and "Decoding".
#include "ib_trace_dec.h"

#include <cstdio>

namespace ibtrace {

namespace {

constexpr uint32_t kStart = 1u << 31;
constexpr unsigned kKindShift = 27;
// Instructions walked without taking a packet before the walk is given up (the path between two
// reported items is acyclic, so a correct trace never needs this many).
constexpr uint64_t kWalkLimit = 1u << 22;

const char* kind_name(unsigned k) {
  static const char* const kNames[] = {"reserved 0", "SYNC", "BMAP",   "JUMP",     "RET",
                                       "TRAP",       "PRIV", "HALT",   "RESUME",   "OVERFLOW",
                                       "GAP"};
  return k <= kPktGap ? kNames[k] : "reserved";
}

// Words of a packet from its header (0 for a reserved kind).
unsigned packet_words(uint32_t h) {
  switch ((h >> kKindShift) & 0xfu) {
    case kPktSync:
    case kPktHalt:
    case kPktOverflow:
    case kPktGap:
      return 2;
    case kPktBmap:
    case kPktPriv:
    case kPktResume:
      return 1;
    case kPktJump:
    case kPktRet:
      return ((h >> 26) & 1u) ? 2 : 1;
    case kPktTrap:
      return 4;
    default:
      return 0;
  }
}

std::string hex(uint32_t v) {
  char b[16];
  std::snprintf(b, sizeof b, "%08x", v);
  return b;
}

}  // namespace

bool Decoder::fail(const std::string& msg, const Packet* p) {
  if (err_.empty()) {
    err_ = msg;
    if (p != nullptr) {
      err_ += " (" + std::string(kind_name(p->kind)) + " packet at word " +
              std::to_string(p->index) + ", header " + hex(p->w[0]) + ")";
    }
  }
  return false;
}

// Field extraction and the layout rules of each kind: reserved bits written as 0, value ranges.
bool Decoder::fields(Packet* p) {
  const uint32_t h = p->w[0];
  const uint32_t pay = h & 0x07ffffffu;
  const uint32_t w1pc = p->nwords > 1 ? (p->w[1] & 0x7fffffffu) << 1 : 0;
  switch (p->kind) {
    case kPktSync:
      p->periodic = (h >> 26) & 1u;
      p->priv = h & 3u;
      p->pc = w1pc;
      if (pay & 0x03fffffcu) return fail("reserved SYNC bits set", p);
      if (p->priv != 0 && p->priv != 3) return fail("SYNC privilege neither U nor M", p);
      return true;
    case kPktBmap:
      p->count = (h >> 22) & 0x1fu;
      p->bits = h & 0x3fffffu;
      if (p->count < 1 || p->count > 22) return fail("BMAP COUNT outside 1 .. 22", p);
      if (p->count < 22 && (p->bits >> p->count) != 0) {
        return fail("BMAP bits set at and above COUNT", p);
      }
      return true;
    case kPktJump:
    case kPktRet: {
      p->is_long = (h >> 26) & 1u;
      if (p->is_long) {
        if (h & 0x03ffffffu) return fail("long form with header payload bits set", p);
        p->diff = w1pc;
        const int32_t d = static_cast<int32_t>(p->diff);
        if (d >= -(1 << 26) && d <= (1 << 26) - 2) {
          return fail("long form for a difference that the short form holds", p);
        }
      } else {
        // {H[25:0], 1'b0} sign-extended from bit 26
        const uint32_t v = (h & 0x03ffffffu) << 1;
        p->diff = (v ^ (1u << 26)) - (1u << 26);
      }
      return true;
    }
    case kPktTrap:
      p->nmi = (h >> 26) & 1u;
      p->intr = (h >> 25) & 1u;
      p->cause = (p->intr ? 0x80000000u : 0u) | (h & 0xffffu);
      p->pc = w1pc;
      p->tval = (((h >> 24) & 1u) << 31) | (p->w[2] & 0x7fffffffu);
      p->handler = (p->w[3] & 0x7fffffffu) << 1;
      if (h & 0x00ff0000u) return fail("reserved TRAP header bits 23:16 set", p);
      if (p->nmi && !p->intr) return fail("TRAP with NMI set and INTR clear", p);
      return true;
    case kPktPriv:
      p->priv = h & 3u;
      if (pay & 0x07fffffcu) return fail("reserved PRIV bits set", p);
      if (p->priv != 0 && p->priv != 3) return fail("PRIV neither U nor M", p);
      return true;
    case kPktHalt:
      p->cause = h & 7u;
      p->pc = w1pc;
      if (pay & 0x07fffff8u) return fail("reserved HALT bits set", p);
      if (p->cause < 1 || p->cause > 5) return fail("HALT CAUSE outside 1 .. 5", p);
      return true;
    case kPktResume:
      if (pay) return fail("reserved RESUME bits set", p);
      return true;
    case kPktOverflow:
      p->pc = w1pc;
      if (pay) return fail("reserved OVERFLOW header bits set", p);
      return true;
    case kPktGap:
      p->cause = h & 7u;
      p->pc = w1pc;
      if (pay & 0x07fffff8u) return fail("reserved GAP bits set", p);
      if (p->cause > kGapReset) return fail("GAP REASON outside 0 .. 4", p);
      return true;
    default:
      return fail("reserved packet kind", p);
  }
}

bool Decoder::parse(const std::vector<uint32_t>& words, bool from_any_word) {
  size_t i = 0;
  if (from_any_word) {
    while (i < words.size() && !(words[i] & kStart)) {
      ++i;
      ++stats.skipped_words;
    }
  }
  while (i < words.size()) {
    Packet p;
    p.index = i;
    p.w[0] = words[i];
    if (!(words[i] & kStart)) {
      return fail("continuation word at word " + std::to_string(i) + " (" + hex(words[i]) +
                      ") where a packet header is expected",
                  nullptr);
    }
    p.kind = (words[i] >> kKindShift) & 0xfu;
    p.nwords = packet_words(words[i]);
    if (p.nwords == 0) return fail("reserved packet kind", &p);
    if (i + p.nwords > words.size()) return fail("packet cut off by the end of the words", &p);
    for (unsigned k = 1; k < p.nwords; ++k) {
      p.w[k] = words[i + k];
      if (words[i + k] & kStart) return fail("header word inside the packet", &p);
    }
    if (!fields(&p)) return false;
    pk_.push_back(p);
    i += p.nwords;
  }
  stats.words += words.size();
  return true;
}

void Decoder::push(EvKind k, uint32_t pc, uint32_t cause, uint32_t tval, uint32_t nmi,
                   bool has_priv) {
  Ev e;
  e.kind = k;
  e.pc = pc;
  e.priv = priv_;
  e.cause = cause;
  e.tval = tval;
  e.nmi = nmi;
  e.has_priv = has_priv;
  e.cycle = ev_.size();
  ev_.push_back(e);
  if (k == EvKind::kInsn) ++stats.insns;
}

// Statistics and the periodic-sync rule for each packet taken by the walk. NPKT counts the
// packets other than SYNC since the last SYNC; a periodic SYNC needs NPKT >= PERIOD. Once NPKT
// has reached PERIOD the record that reached it may add up to two more packets (PRIV, BMAP,
// TRAP/JUMP/RET of one record), and the next traced record gets the SYNC, or a closing packet
// (HALT, OVERFLOW, GAP, each with a BMAP before it) comes first.
bool Decoder::count_packet(const Packet& p) {
  ++stats.packets;
  ++stats.kind[p.kind & 0xfu];
  switch (p.kind) {
    case kPktSync:
      if (p.periodic) {
        ++stats.sync_periodic;
      } else {
        ++stats.sync_start;
      }
      break;
    case kPktJump:
      stats.jump_long += p.is_long ? 1 : 0;
      break;
    case kPktRet:
      stats.ret_long += p.is_long ? 1 : 0;
      break;
    case kPktTrap:
      if (p.nmi) {
        ++stats.trap_nmi;
      } else if (p.intr) {
        ++stats.trap_intr;
      } else {
        ++stats.trap_exc;
      }
      break;
    case kPktGap:
      ++stats.gap_reason[p.cause <= kGapReset ? p.cause : 0];
      break;
    default:
      break;
  }
  if (p.kind == kPktSync) {
    if (p.periodic && npkt_known_ && (period_ == 0 || npkt_ < period_)) {
      return fail("periodic SYNC after " + std::to_string(npkt_) + " packets (TRSYNC.PERIOD " +
                      std::to_string(period_) + ")",
                  &p);
    }
    npkt_ = 0;
    npkt_known_ = true;
    return true;
  }
  ++npkt_;
  const bool closing = p.kind == kPktHalt || p.kind == kPktOverflow || p.kind == kPktGap;
  if (open_ && npkt_known_ && period_ != 0 && !closing && npkt_ > period_ + 3) {
    return fail("no periodic SYNC after " + std::to_string(npkt_) + " packets (TRSYNC.PERIOD " +
                    std::to_string(period_) + ")",
                &p);
  }
  return true;
}

bool Decoder::walk(bool from_any_word) {
  size_t p = 0;
  bool synced = false;
  uint32_t map_bits = 0;
  unsigned map_n = 0;
  unsigned map_i = 0;
  uint64_t steps = 0;
  open_ = false;
  npkt_ = 0;
  npkt_known_ = !from_any_word;
  for (;;) {
    if (!open_) {
      if (p >= pk_.size()) return true;
      const Packet& k = pk_[p++];
      if (!synced && from_any_word && k.kind != kPktSync) {
        ++stats.skipped_packets;
        continue;
      }
      if (!count_packet(k)) return false;
      switch (k.kind) {
        case kPktSync:
          if (k.periodic && synced) return fail("periodic SYNC while the stream is closed", &k);
          open_ = true;
          synced = true;
          pos_ = last_ = k.pc;
          priv_ = k.priv;
          map_n = map_i = 0;
          steps = 0;
          break;
        case kPktHalt:
          push(EvKind::kHalt, k.pc, k.cause, 0, 0, false);
          break;
        case kPktResume:
          push(EvKind::kResume, 0, 0, 0, 0, false);
          break;
        case kPktOverflow:
          // Records may have been lost while no stream was open.
          push(EvKind::kGap, k.pc, kGapOverflow, 0, 0, false);
          break;
        default:
          return fail("packet while the stream is closed (no SYNC since the last HALT, "
                      "OVERFLOW or GAP)",
                      &k);
      }
      continue;
    }
    // Open: a packet that stands before the instruction at POS.
    if (map_i == map_n) {
      if (p >= pk_.size()) return true;  // end of the trace
      const Packet& k = pk_[p];
      if (k.kind == kPktPriv) {
        ++p;
        if (!count_packet(k)) return false;
        priv_ = k.priv;
        steps = 0;
        continue;
      }
      if (k.kind == kPktSync && !k.periodic) {
        return fail("SYNC with PERIODIC 0 inside an open stream", &k);
      }
      if (k.kind == kPktResume) return fail("RESUME inside an open stream", &k);
      const bool stop_point = (k.kind == kPktSync && k.periodic) || k.kind == kPktTrap ||
                              k.kind == kPktHalt || k.kind == kPktOverflow ||
                              k.kind == kPktGap;
      if (stop_point && k.pc == pos_) {
        ++p;
        if (!count_packet(k)) return false;
        steps = 0;
        switch (k.kind) {
          case kPktSync:
            last_ = k.pc;
            priv_ = k.priv;
            break;
          case kPktTrap:
            push(k.intr ? EvKind::kIntr : EvKind::kExc, pos_, k.cause, k.tval, k.nmi ? 1 : 0,
                 true);
            pos_ = last_ = k.handler;
            break;
          case kPktHalt:
            push(EvKind::kHalt, k.pc, k.cause, 0, 0, false);
            open_ = false;
            break;
          case kPktOverflow:
            push(EvKind::kGap, k.pc, kGapOverflow, 0, 0, false);
            open_ = false;
            break;
          default:  // GAP
            push(k.cause == kGapDisable || k.cause == kGapReset ? EvKind::kGap : EvKind::kStop,
                 k.pc, k.cause, 0, 0, false);
            open_ = false;
            break;
        }
        continue;
      }
    }
    // Take the instruction at POS.
    uint32_t bits = 0;
    if (!img_->fetch(pos_, &bits)) {
      return fail("the walk reached pc " + hex(pos_) + ", which is not in the program image",
                  p < pk_.size() ? &pk_[p] : nullptr);
    }
    if (++steps > kWalkLimit) {
      return fail("the walk passed " + std::to_string(kWalkLimit) +
                      " instructions without meeting the next packet's pc",
                  p < pk_.size() ? &pk_[p] : nullptr);
    }
    const InsnInfo d = classify(pos_, bits);
    const bool backward = d.cf == Cf::kJump && static_cast<int32_t>(d.target - pos_) <= 0;
    if (d.cf == Cf::kBranch || backward) {
      if (map_i == map_n) {
        if (p >= pk_.size()) return true;  // its outcome is not in the trace
        const Packet& k = pk_[p];
        if (k.kind != kPktBmap) {
          return fail(std::string(backward ? "backward jump" : "branch") + " at " + hex(pos_) +
                          " needs a branch bit; the next packet is not a BMAP" +
                          (k.pc != 0 ? " (its pc " + hex(k.pc) + " was not reached)" : ""),
                      &k);
        }
        ++p;
        if (!count_packet(k)) return false;
        map_bits = k.bits;
        map_n = k.count;
        map_i = 0;
      }
      const bool taken = (map_bits >> map_i) & 1u;
      ++map_i;
      ++stats.branch_bits;
      if (backward && !taken) {
        return fail("backward jump at " + hex(pos_) + " reported not taken", &pk_[p - 1]);
      }
      push(EvKind::kInsn, pos_, 0, 0, 0, true);
      pos_ = taken ? d.target : pos_ + d.len;
      steps = 0;
    } else if (d.cf == Cf::kJump) {
      push(EvKind::kInsn, pos_, 0, 0, 0, true);
      pos_ = d.target;
    } else if (d.cf == Cf::kIndirect || d.cf == Cf::kMret || d.cf == Cf::kMnret) {
      const bool ret = d.cf != Cf::kIndirect;
      if (map_i != map_n) {
        return fail(std::string(ret ? "trap return" : "indirect jump") + " at " + hex(pos_) +
                        " with " + std::to_string(map_n - map_i) + " branch bits left",
                    &pk_[p - 1]);
      }
      if (p >= pk_.size()) return true;  // its target is not in the trace
      const Packet& k = pk_[p];
      if (k.kind != (ret ? kPktRet : kPktJump)) {
        return fail(std::string(ret ? "trap return" : "indirect jump") + " at " + hex(pos_) +
                        " needs a " + (ret ? "RET" : "JUMP") + " packet",
                    &k);
      }
      ++p;
      if (!count_packet(k)) return false;
      push(EvKind::kInsn, pos_, 0, 0, 0, true);
      pos_ = last_ = last_ + k.diff;
      steps = 0;
    } else {
      push(EvKind::kInsn, pos_, 0, 0, 0, true);
      pos_ += d.len;
    }
  }
}

bool Decoder::decode(const std::vector<uint32_t>& words, bool from_any_word) {
  pk_.clear();
  ev_.clear();
  err_.clear();
  stats = DecStats();
  if (!parse(words, from_any_word)) return false;
  return walk(from_any_word);
}

}  // namespace ibtrace
