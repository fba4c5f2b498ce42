// ib_trace_dec.h: the testbench's instruction-trace decoder (C++17), written from the trace
// chapter of the Ibadan-CPU specification (buffer words, packet kinds and layouts, instruction
// classes, encoding and decoding rules), not from the RTL. It splits the buffer words into
// packets, checks each packet's layout, and rebuilds the retired stream (instructions, traps,
// halts and resumes, the points where the traced stream stops) by walking the program image
// from each SYNC, taking branch outcomes from the branch maps and the targets of indirect jumps
// and trap returns from JUMP and RET packets. It also checks the periodic synchronization
// against TRSYNC.PERIOD.
#ifndef IB_TRACE_DEC_H
#define IB_TRACE_DEC_H

#include <cstdint>
#include <string>
#include <vector>

#include "ib_trace_cmp.h"

namespace ibtrace {

// Packet kinds (trace chapter, "Packet kinds").
enum PktKind : unsigned {
  kPktSync = 0x1,
  kPktBmap = 0x2,
  kPktJump = 0x3,
  kPktRet = 0x4,
  kPktTrap = 0x5,
  kPktPriv = 0x6,
  kPktHalt = 0x7,
  kPktResume = 0x8,
  kPktOverflow = 0x9,
  kPktGap = 0xA
};

// GAP reasons.
enum GapReason : unsigned {
  kGapFilter = 0,
  kGapTrigger = 1,
  kGapFlush = 2,
  kGapDisable = 3,
  kGapReset = 4
};

// Cause of a kGap event made by an OVERFLOW packet (GAP reasons are 0 .. 4).
constexpr uint32_t kGapOverflow = 0x100;

struct Packet {
  unsigned kind = 0;
  unsigned nwords = 0;
  uint32_t w[4] = {0, 0, 0, 0};
  size_t index = 0;  // position of the header among the words given to the decoder
  // Fields
  bool periodic = false;  // SYNC
  uint32_t priv = 0;      // SYNC, PRIV
  uint32_t pc = 0;        // SYNC, TRAP, HALT, OVERFLOW, GAP
  unsigned count = 0;     // BMAP
  uint32_t bits = 0;      // BMAP
  bool is_long = false;   // JUMP, RET
  uint32_t diff = 0;      // JUMP, RET: target - LAST
  bool nmi = false;       // TRAP
  bool intr = false;      // TRAP
  uint32_t cause = 0;     // TRAP: cause with bit 31 = INTR; HALT: DSTATUS.CAUSE; GAP: reason
  uint32_t tval = 0;      // TRAP
  uint32_t handler = 0;   // TRAP
};

// Counts of what a decode saw (for coverage and the bandwidth figure).
struct DecStats {
  uint64_t words = 0;
  uint64_t packets = 0;
  uint64_t kind[16] = {};  // packets per KIND
  uint64_t sync_start = 0;
  uint64_t sync_periodic = 0;
  uint64_t jump_long = 0;
  uint64_t ret_long = 0;
  uint64_t trap_exc = 0;
  uint64_t trap_intr = 0;
  uint64_t trap_nmi = 0;
  uint64_t gap_reason[5] = {};
  uint64_t branch_bits = 0;
  uint64_t insns = 0;  // instructions decoded
  uint64_t skipped_words = 0;  // continuation words before the first header
  uint64_t skipped_packets = 0;  // packets before the first SYNC (not open)
};

class Decoder {
 public:
  explicit Decoder(const Image* img) : img_(img) {}
  // TRSYNC.PERIOD of the traced run (0: no periodic SYNC expected).
  void set_period(unsigned p) { period_ = p; }
  // Decodes buffer words in stream order (for a wrapped circular buffer: from TRWPTR on).
  // from_any_word: the words may start inside a packet or stream (skip to the first header, then
  // to the first SYNC, without checks); otherwise the first word must be a header and every
  // packet is checked from the start. Returns false on a decoding or layout error (error()); the
  // events decoded before it are kept.
  bool decode(const std::vector<uint32_t>& words, bool from_any_word);
  const std::vector<Ev>& events() const { return ev_; }
  const std::vector<Packet>& packets() const { return pk_; }
  const std::string& error() const { return err_; }
  DecStats stats;

 private:
  bool parse(const std::vector<uint32_t>& words, bool from_any_word);
  bool fields(Packet* p);
  bool walk(bool from_any_word);
  bool fail(const std::string& msg, const Packet* p);
  void push(EvKind k, uint32_t pc, uint32_t cause, uint32_t tval, uint32_t nmi, bool has_priv);
  bool count_packet(const Packet& p);

  const Image* img_;
  unsigned period_ = 64;
  std::vector<Packet> pk_;
  std::vector<Ev> ev_;
  std::string err_;
  // Walk state
  bool open_ = false;
  uint32_t pos_ = 0;
  uint32_t last_ = 0;
  uint32_t priv_ = 3;
  uint32_t npkt_ = 0;  // packets other than SYNC since the last SYNC
  bool npkt_known_ = false;  // a SYNC has been seen (NPKT is known)
};

}  // namespace ibtrace

#endif  // IB_TRACE_DEC_H
