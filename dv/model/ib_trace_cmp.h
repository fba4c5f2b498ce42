// ib_trace_cmp.h: the testbench side of instruction-trace checking (C++17): the program image
// the decoder follows, the control-flow class of an instruction, the events of a retired stream
// and the comparison of a decoded stream with the retirement stream the testbench observed.
// Written from the RISC-V Unprivileged specification (RV32I and RV32C encodings), the
// Privileged specification (MRET), the Smrnmi specification (MNRET) and the trace chapter of the
// Ibadan-CPU specification; not from the RTL.
#ifndef IB_TRACE_CMP_H
#define IB_TRACE_CMP_H

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace ibtrace {

// Control-flow class of an instruction.
enum class Cf {
  kSeq,       // continues at pc + length
  kBranch,    // conditional branch with a target from its encoding (inferable)
  kJump,      // direct jump with a target from its encoding (jal, c.j, c.jal: inferable)
  kIndirect,  // jalr, c.jr, c.jalr: the target is not in the program image (uninferable)
  kEcall,
  kEbreak,
  kMret,
  kMnret
};

struct InsnInfo {
  unsigned len = 4;     // bytes
  Cf cf = Cf::kSeq;
  uint32_t target = 0;  // kBranch, kJump
};

// Classifies the instruction bits at pc (a 16-bit encoding in bits 15:0).
InsnInfo classify(uint32_t pc, uint32_t bits);

// Sparse byte image of the program the core runs (what the test loaded).
class Image {
 public:
  void clear() { bytes_.clear(); }
  void write8(uint32_t addr, uint8_t v) { bytes_[addr] = v; }
  bool has(uint32_t addr) const { return bytes_.count(addr) != 0; }
  uint8_t read8(uint32_t addr) const {
    auto it = bytes_.find(addr);
    return it == bytes_.end() ? 0 : it->second;
  }
  // The instruction at pc: its bits (16-bit encodings zero-extended); false when its bytes are
  // not in the image.
  bool fetch(uint32_t pc, uint32_t* bits) const;

 private:
  std::unordered_map<uint32_t, uint8_t> bytes_;
};

// One event of a retired stream.
enum class EvKind : uint32_t {
  kInsn = 1,    // instruction retired at pc
  kExc = 2,     // instruction at pc took an exception (cause, tval)
  kIntr = 3,    // interrupt (nmi = 0) or NMI taken before the instruction at pc (cause)
  kHalt = 4,    // entry into debug mode; pc = DPC (the next instruction)
  kResume = 5,  // resume from debug mode (no pc)
  kGap = 6,     // decoded stream only: events may be lost (overflow, or a stop whose place in
                // the retired stream is not known: disable, core reset); the comparison
                // aligns again at the next event
  kStop = 7     // decoded stream only: the traced stream stopped with no loss (GAP packet of
                // reason filter, stop trigger or flush; reason in cause)
};

struct Ev {
  EvKind kind = EvKind::kInsn;
  uint32_t pc = 0;
  uint32_t priv = 3;
  uint32_t cause = 0;
  uint32_t tval = 0;
  uint32_t nmi = 0;
  bool has_priv = true;   // decoded events: the privilege is known
  bool has_tval = true;   // decoded events: tval was reported
  bool has_cause = true;  // decoded events: the cause was reported
  bool traced = true;     // expected events: inside the filter
  bool stop_trig = false;  // expected records: fired a trace stop chain
  uint64_t cycle = 0;     // expected events: retirement cycle; decoded: packet index
};

std::string ev_str(const Ev& e);

// The trace unit's decision per record (trace chapter, "Filters and trace triggers"), for the
// expected stream: tracing enabled, started (TRIGSTART and the trace chains of the debug
// triggers), the privilege filter and the two address ranges. The configuration is the one the
// test writes (with TRCTRL.EN = 0); HALT and RESUME are traced whenever tracing is enabled.
class Filter {
 public:
  struct Cfg {
    bool privm = true;
    bool privu = true;
    bool trigstart = false;
    unsigned rmode[2] = {0, 0};  // 0 off, 1 include, 2 exclude, 3 off
    uint32_t rlo[2] = {0, 0};
    uint32_t rhi[2] = {0, 0};
    uint32_t tctrl[4] = {0, 0, 0, 0};  // TCTRLn (TRACE in bits 11:10)
    uint32_t taddr[4] = {0, 0, 0, 0};
  };
  Cfg cfg;
  // TRCTRL.EN written: 0 to 1 sets STARTED unless TRIGSTART.
  void set_enable(bool en);
  bool enabled() const { return en_; }
  bool started() const { return started_; }
  // Decides e (a record: kInsn, kExc, kIntr; or kHalt, kResume) and sets e->traced and
  // e->stop_trig; mem_* are the record's data access (trace triggers on LOAD and STORE).
  void decide(Ev* e, bool mem_valid, bool mem_we, uint32_t mem_addr);
  // Trace chains that fired (HIT bits the trace unit sets), per trigger.
  uint32_t hit = 0;
  // Filter statistics (coverage): records kept by an include range, records removed by an
  // exclude range, by the privilege filter (M, U), start and stop chains fired, records not
  // traced because tracing was not started.
  uint64_t n_incl[2] = {0, 0};
  uint64_t n_excl[2] = {0, 0};
  uint64_t n_priv_out[2] = {0, 0};  // [0] M-mode record removed, [1] U-mode
  uint64_t n_start = 0;
  uint64_t n_stop = 0;
  uint64_t n_not_started = 0;
  uint64_t n_traced = 0;

 private:
  // Trace chains (TRACE = want) that fire on a record.
  uint32_t chains(unsigned want, uint32_t priv, uint32_t pc, bool load, bool store,
                  uint32_t addr) const;
  bool en_ = false;
  bool started_ = false;
};

// Comparison of a decoded stream with the expected one. The expected stream holds every event
// of the run in order, each marked traced (inside the filter) or not; only traced events are
// compared. The decoded stream is aligned with it at its start (strict_start: with the first
// traced event; otherwise at the first traced event from which every decoded event up to the
// next gap matches) and again after every gap (overflow, disable, core reset); between
// alignments every traced event must be decoded, in order, with the same kind, pc, privilege,
// cause and tval (where the decoded event carries them), and a stop without loss (kStop) must
// agree with the filter and the stop triggers. With strict_end the decoded stream must reach
// the last traced event.
class Compare {
 public:
  void clear();
  void push_expected(const Ev& e) { exp_.push_back(e); }
  size_t expected_size() const { return exp_.size(); }
  const std::vector<Ev>& expected() const { return exp_; }
  std::vector<Ev>& expected_mut() { return exp_; }
  // Returns true when the streams agree; error() describes the first difference.
  bool run(const std::vector<Ev>& dec, bool strict_start, bool strict_end);
  // The comparison starts at expected event first (events before it belong to earlier windows).
  void set_first(size_t first) { first_ = first; }
  // An alignment takes only expected events retired at or after this cycle (the cycle in which
  // the test enabled tracing, for a window that starts with it).
  void set_align_min_cycle(uint64_t c) { align_min_cycle_ = c; }
  const std::string& error() const { return err_; }
  // Statistics of the last run.
  uint64_t n_matched = 0;     // decoded events compared equal
  uint64_t n_skipped = 0;     // traced expected events skipped at alignments (lost in gaps)
  uint64_t n_gaps = 0;        // gaps in the decoded stream
  uint64_t n_ambiguous = 0;   // alignments that passed over a candidate with the same event
  uint64_t n_stops = 0;       // stops without loss (filter, stop trigger, flush)
  uint64_t n_after_gap = 0;   // events matched after an alignment that followed a gap
  size_t last_index = 0;      // one past the last expected event matched

 private:
  static bool is_record(const Ev& e);
  bool match(const Ev& d, const Ev& e, std::string* why) const;
  // First expected index >= from (retired at or after the alignment cycle) from which the
  // decoded events dec[j..] all match up to the next gap; exp_.size() when there is none.
  size_t align(const std::vector<Ev>& dec, size_t j, size_t from, bool* ambiguous) const;
  std::vector<Ev> exp_;
  size_t first_ = 0;
  uint64_t align_min_cycle_ = 0;
  std::string err_;
};

}  // namespace ibtrace

#endif  // IB_TRACE_CMP_H
