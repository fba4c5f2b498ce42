// ib_ref_pmp.cpp: physical memory protection, from the RISC-V Privileged specification (PMP
// chapter) and the Ibadan-CPU architecture (section 7): Cfg.PmpRegions entries (16 ftl, 4
// channel), address matching OFF, TOR, NA4 and NAPOT, permissions R, W and X, the lock bit, the
// lowest-numbered matching entry decides, M-mode is allowed and U-mode denied when no entry
// matches. An entry decides only when it matches every byte of the access; one that matches
// some bytes only denies it. Instruction fetch is checked per halfword (the caller asks for
// each halfword of an instruction); loads, stores, AMOs and cache-block operations with the
// privilege of mstatus.MPRV / MPP (data_priv in ib_ref_exec.cpp).
//
// Granularity: 2**(kPmpGrainLog2 + 2) bytes. With G = 0 (4 bytes) every pmpaddr bit is
// writable and NA4 is selectable. For G >= 1 the model applies the specification's WARL rules:
// NA4 is not selectable (a write of NA4 selects OFF), pmpaddr[G-1:0] read as zero in OFF and TOR
// mode and pmpaddr[G-2:0] read as ones in NAPOT mode; matching uses the value as read.
// Addresses are compared as 34-bit physical addresses (pmpaddr holds bits 33:2) with bits 33:32
// of every access zero.
//
// Smepmp ("PMP Enhancements for memory access and execution prevention on Machine mode",
// version 1.0): with mseccfg.MML set the entry's L bit marks an M-mode rule (L = 1) or a
// U-mode rule (L = 0), the other mode is denied, and the encodings L/R/W/X give the shared
// regions of that specification's truth table; R = 0 with W = 1 is then stored. With
// mseccfg.MMWP an M-mode access that matches no entry is denied; with MML an M-mode fetch that
// matches no entry is denied.
#include "ib_ref.h"

namespace ibref {

namespace {

constexpr unsigned kPmpGrainLog2 = 0;  // G: the granularity is 2**(G + 2) bytes

constexpr uint8_t kPmpR = 0x01;
constexpr uint8_t kPmpW = 0x02;
constexpr uint8_t kPmpX = 0x04;
constexpr unsigned kPmpAShift = 3;
constexpr uint8_t kPmpL = 0x80;
constexpr uint8_t kPmpCfgMask = 0x9f;  // bits 6:5 are reserved (read zero)

enum PmpMode : unsigned { kPmpOff = 0, kPmpTor = 1, kPmpNa4 = 2, kPmpNapot = 3 };

inline unsigned pmp_mode(uint8_t cfg) { return (cfg >> kPmpAShift) & 3u; }

// The low n bits set.
inline uint32_t low_ones(unsigned n) { return n >= 32 ? ~0u : (1u << n) - 1u; }

// The Smepmp truth table (mseccfg.MML = 1), one row per L/R/W/X value: the permissions of an
// M-mode access and of a U-mode access, as R/W/X bit sets.
struct MmlRow {
  uint8_t m;
  uint8_t u;
};
constexpr uint8_t kR = kPmpR;
constexpr uint8_t kW = kPmpW;
constexpr uint8_t kX = kPmpX;
constexpr MmlRow kMmlTable[16] = {
    // L = 0: U-mode rules; R = 0, W = 1 are shared data regions
    {0, 0},                    // 0000 inaccessible
    {0, kX},                   // 0001 U execute-only
    {kR | kW, kR},             // 0010 shared data: M read/write, U read-only
    {kR | kW, kR | kW},        // 0011 shared data: read/write for both
    {0, kR},                   // 0100 U read-only
    {0, kR | kX},              // 0101 U read/execute
    {0, kR | kW},              // 0110 U read/write
    {0, kR | kW | kX},         // 0111 U read/write/execute
    // L = 1: M-mode rules; R = 0, W = 1 are locked shared code regions
    {0, 0},                    // 1000 locked inaccessible
    {kX, 0},                   // 1001 M execute-only
    {kX, kX},                  // 1010 shared code: execute-only for both
    {kR | kX, kX},             // 1011 shared code: M read/execute, U execute-only
    {kR, 0},                   // 1100 M read-only
    {kR | kX, 0},              // 1101 M read/execute
    {kR | kW, 0},              // 1110 M read/write
    {kR, kR},                  // 1111 locked shared data: read-only for both
};

}  // namespace

bool IbRef::pmp_mml_allows(uint8_t cfg, Access acc, bool m_mode) const {
  const unsigned idx = ((cfg & kPmpL) ? 8u : 0u) | ((cfg & kPmpR) ? 4u : 0u) |
                       ((cfg & kPmpW) ? 2u : 0u) | ((cfg & kPmpX) ? 1u : 0u);
  const uint8_t p = m_mode ? kMmlTable[idx].m : kMmlTable[idx].u;
  switch (acc) {
    case Access::kFetch: return (p & kX) != 0;
    case Access::kLoad: return (p & kR) != 0;
    default: return (p & kW) != 0;
  }
}

uint8_t IbRef::pmp_legal_cfg(const ArchState& s, uint8_t val) const {
  uint8_t v = val & kPmpCfgMask;
  // R = 0 with W = 1 is reserved unless mseccfg.MML (a shared region): W is cleared.
  if (!(v & kPmpR) && !(s.mseccfg & kMseccfgMml)) v &= static_cast<uint8_t>(~kPmpW);
  if (kPmpGrainLog2 >= 1 && pmp_mode(v) == kPmpNa4) {
    v &= static_cast<uint8_t>(~(3u << kPmpAShift));  // NA4 not selectable: OFF
  }
  return v;
}

uint32_t IbRef::pmp_addr_read(const ArchState& s, unsigned e) const {
  if (e >= cfg_->pmp_regions) return 0;
  uint32_t v = s.pmpaddr[e];
  if (kPmpGrainLog2 >= 1) {
    const unsigned mode = pmp_mode(s.pmpcfg[e]);
    if (mode == kPmpNapot) {
      if (kPmpGrainLog2 >= 2) v |= low_ones(kPmpGrainLog2 - 1);
    } else {
      v &= ~low_ones(kPmpGrainLog2);
    }
  }
  return v;
}

bool IbRef::pmp_range(const ArchState& s, unsigned e, uint64_t* lo, uint64_t* hi) const {
  const uint64_t a = pmp_addr_read(s, e);
  switch (pmp_mode(s.pmpcfg[e])) {
    case kPmpTor: {
      const uint64_t below = e == 0 ? 0 : static_cast<uint64_t>(pmp_addr_read(s, e - 1));
      *lo = below << 2;
      *hi = a << 2;
      return *lo < *hi;  // a lower bound at or above the upper one matches nothing
    }
    case kPmpNa4:
      *lo = a << 2;
      *hi = *lo + 4;
      return true;
    case kPmpNapot: {
      unsigned k = 0;  // trailing ones: the region is 2**(k + 3) bytes
      while (k < 32 && ((a >> k) & 1u)) ++k;
      const unsigned size_log2 = k + 3;
      *lo = ((a << 2) >> size_log2) << size_log2;
      *hi = *lo + (1ull << size_log2);
      return true;
    }
    default:
      return false;
  }
}

bool IbRef::pmp_allows(const ArchState& s, uint32_t addr, unsigned bytes, Access acc,
                       uint32_t priv) const {
  const uint64_t a0 = addr;
  const uint64_t a1 = a0 + bytes;
  for (unsigned e = 0; e < cfg_->pmp_regions; ++e) {
    uint64_t lo = 0;
    uint64_t hi = 0;
    if (!pmp_range(s, e, &lo, &hi)) continue;
    if (!(a0 < hi && lo < a1)) continue;       // no byte matches
    if (!(lo <= a0 && a1 <= hi)) return false;  // some bytes only: denied
    const uint8_t c = s.pmpcfg[e];
    if (s.mseccfg & kMseccfgMml) return pmp_mml_allows(c, acc, priv == kPrivM);
    if (priv == kPrivM && !(c & kPmpL)) return true;
    switch (acc) {
      case Access::kFetch: return (c & kPmpX) != 0;
      case Access::kLoad: return (c & kPmpR) != 0;
      default: return (c & kPmpW) != 0;
    }
  }
  if (priv != kPrivM) return false;
  if (s.mseccfg & kMseccfgMmwp) return false;
  return !((s.mseccfg & kMseccfgMml) && acc == Access::kFetch);
}

int IbRef::pmp_match_entry(uint32_t addr, unsigned bytes) const {
  const uint64_t a0 = addr;
  const uint64_t a1 = a0 + bytes;
  for (unsigned e = 0; e < cfg_->pmp_regions; ++e) {
    uint64_t lo = 0;
    uint64_t hi = 0;
    if (!pmp_range(s_, e, &lo, &hi)) continue;
    if (!(a0 < hi && lo < a1)) continue;
    return (lo <= a0 && a1 <= hi) ? static_cast<int>(e) : -2;
  }
  return -1;
}

}  // namespace ibref
