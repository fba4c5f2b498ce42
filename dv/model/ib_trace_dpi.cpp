// ib_trace_dpi.cpp: DPI-C functions of the instruction-trace checks (declared in
// ib_trace_dpi_pkg.sv): the program image, the expected stream with the filter model, the
// buffer words, the decoder and the comparison. One instance of each per simulation. Argument
// types follow the SystemVerilog DPI mapping (int unsigned is unsigned int, longint unsigned is
// unsigned long long, a string result stays valid until the next call that changes it).
#include <algorithm>
#include <cstdio>
#include <vector>

#include "ib_trace_dec.h"

namespace {

struct TraceState {
  ibtrace::Image img;
  ibtrace::Filter filter;
  ibtrace::Compare cmp;
  std::vector<uint32_t> words;
  ibtrace::Decoder dec{&img};
  std::string err;
};

TraceState& st() {
  static TraceState s;
  return s;
}

}  // namespace

extern "C" {

void ib_trace_init() {
  TraceState& s = st();
  s.img.clear();
  s.filter = ibtrace::Filter();
  s.cmp.clear();
  s.words.clear();
  s.err.clear();
}

void ib_trace_mem_write8(unsigned int addr, unsigned char data) { st().img.write8(addr, data); }

void ib_trace_exp_clear() { st().cmp.clear(); }

unsigned long long ib_trace_exp_size() { return st().cmp.expected_size(); }

unsigned long long ib_trace_exp_traced_end(unsigned long long limit) {
  const std::vector<ibtrace::Ev>& exp = st().cmp.expected();
  for (size_t i = std::min<size_t>(limit, exp.size()); i > 0; --i) {
    if (exp[i - 1].traced) return i;
  }
  return 0;
}

void ib_trace_exp_push(unsigned int kind, unsigned int pc, unsigned int priv, unsigned int cause,
                       unsigned int tval, unsigned int nmi, unsigned int mem_valid,
                       unsigned int mem_we, unsigned int mem_addr, unsigned long long cycle) {
  ibtrace::Ev e;
  e.kind = static_cast<ibtrace::EvKind>(kind);
  e.pc = pc;
  e.priv = priv;
  e.cause = cause;
  // Interrupts and NMIs report tval 0 (trace chapter, TRAP packet).
  e.tval = kind == static_cast<unsigned>(ibtrace::EvKind::kIntr) ? 0u : tval;
  e.nmi = nmi;
  e.cycle = cycle;
  st().filter.decide(&e, mem_valid != 0, mem_we != 0, mem_addr);
  st().cmp.push_expected(e);
}

void ib_trace_cfg(unsigned int privm, unsigned int privu, unsigned int trigstart,
                  unsigned int r0mode, unsigned int r1mode, unsigned int r0lo, unsigned int r0hi,
                  unsigned int r1lo, unsigned int r1hi) {
  ibtrace::Filter::Cfg& c = st().filter.cfg;
  c.privm = privm != 0;
  c.privu = privu != 0;
  c.trigstart = trigstart != 0;
  c.rmode[0] = r0mode & 3u;
  c.rmode[1] = r1mode & 3u;
  c.rlo[0] = r0lo & ~1u;
  c.rhi[0] = r0hi & ~1u;
  c.rlo[1] = r1lo & ~1u;
  c.rhi[1] = r1hi & ~1u;
}

void ib_trace_cfg_trigger(unsigned int n, unsigned int tctrl, unsigned int taddr) {
  if (n >= 4) return;
  st().filter.cfg.tctrl[n] = tctrl;
  st().filter.cfg.taddr[n] = taddr;
}

void ib_trace_set_enable(unsigned int en) { st().filter.set_enable(en != 0); }

unsigned int ib_trace_trigger_hits() { return st().filter.hit; }

void ib_trace_words_clear() { st().words.clear(); }

void ib_trace_words_push(unsigned int w) { st().words.push_back(w); }

unsigned long long ib_trace_words_size() { return st().words.size(); }

unsigned int ib_trace_lost_at_end(unsigned long long limit, unsigned long long max_cycles) {
  const TraceState& s = st();
  const std::vector<ibtrace::Ev>& exp = s.cmp.expected();
  const std::vector<ibtrace::Ev>& dec = s.dec.events();
  const size_t end = std::min<size_t>(limit, exp.size());
  size_t first = s.cmp.last_index;
  while (first < end && !exp[first].traced) ++first;
  if (first >= end) return 1;  // nothing traced is missing
  if (dec.empty() || dec.back().kind != ibtrace::EvKind::kGap ||
      dec.back().cause != ibtrace::kGapOverflow || dec.back().pc != exp[first].pc) {
    return 0;
  }
  for (size_t i = first; i < end; ++i) {
    if (exp[i].traced && exp[i].cycle > exp[first].cycle + max_cycles) return 0;
  }
  return 1;
}

int ib_trace_decode(unsigned int from_any_word, unsigned int period) {
  TraceState& s = st();
  s.dec.set_period(period);
  const bool ok = s.dec.decode(s.words, from_any_word != 0);
  s.err = ok ? "" : "decode: " + s.dec.error();
  return ok ? 0 : 1;
}

int ib_trace_compare(unsigned long long first, unsigned long long align_min_cycle,
                     unsigned int strict_start, unsigned int strict_end) {
  TraceState& s = st();
  s.cmp.set_first(first);
  s.cmp.set_align_min_cycle(align_min_cycle);
  const bool ok = s.cmp.run(s.dec.events(), strict_start != 0, strict_end != 0);
  s.err = ok ? "" : "compare: " + s.cmp.error();
  return ok ? 0 : 1;
}

const char* ib_trace_error() { return st().err.c_str(); }

// Writes the words, the decoded events and the expected events of the last decode and
// comparison to a text file (debugging of a failing window). Returns 0 when it was written.
int ib_trace_dump(const char* path) {
  const TraceState& s = st();
  FILE* f = std::fopen(path, "w");
  if (f == nullptr) return 1;
  std::fprintf(f, "# words %zu\n", s.words.size());
  for (size_t i = 0; i < s.words.size(); ++i) std::fprintf(f, "w %zu %08x\n", i, s.words[i]);
  std::fprintf(f, "# decoded %zu (%s)\n", s.dec.events().size(), s.dec.error().c_str());
  for (size_t i = 0; i < s.dec.events().size(); ++i) {
    std::fprintf(f, "d %zu %s\n", i, ibtrace::ev_str(s.dec.events()[i]).c_str());
  }
  const std::vector<ibtrace::Ev>& e = s.cmp.expected();
  std::fprintf(f, "# expected %zu\n", e.size());
  for (size_t i = 0; i < e.size(); ++i) {
    std::fprintf(f, "e %zu %s%s cycle %llu\n", i, ibtrace::ev_str(e[i]).c_str(),
                 e[i].traced ? "" : " (not traced)", static_cast<unsigned long long>(e[i].cycle));
  }
  std::fclose(f);
  return 0;
}

// Statistics by number (ib_trace_dpi_pkg lists them).
unsigned long long ib_trace_stat(unsigned int id) {
  const TraceState& s = st();
  const ibtrace::DecStats& d = s.dec.stats;
  const ibtrace::Filter& f = s.filter;
  const ibtrace::Compare& c = s.cmp;
  if (id < 16) return d.kind[id];
  switch (id) {
    case 16: return d.words;
    case 17: return d.packets;
    case 18: return d.sync_start;
    case 19: return d.sync_periodic;
    case 20: return d.jump_long;
    case 21: return d.ret_long;
    case 22: return d.trap_exc;
    case 23: return d.trap_intr;
    case 24: return d.trap_nmi;
    case 25: return d.branch_bits;
    case 26: return d.insns;
    case 27: return d.skipped_words;
    case 28: return d.skipped_packets;
    case 29: case 30: case 31: case 32: case 33: return d.gap_reason[id - 29];
    case 40: return c.n_matched;
    case 41: return c.n_skipped;
    case 42: return c.n_gaps;
    case 43: return c.n_ambiguous;
    case 44: return c.n_stops;
    case 45: return c.last_index;
    case 46: return c.n_after_gap;
    case 50: return f.n_incl[0];
    case 51: return f.n_incl[1];
    case 52: return f.n_excl[0];
    case 53: return f.n_excl[1];
    case 54: return f.n_priv_out[0];
    case 55: return f.n_priv_out[1];
    case 56: return f.n_start;
    case 57: return f.n_stop;
    case 58: return f.n_not_started;
    case 59: return f.n_traced;
    default: return 0;
  }
}

}  // extern "C"
