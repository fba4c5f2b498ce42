// ib_ref_cfg.h: the reference model's copy of the Ibadan-CPU configuration fields it needs.
//
// The values are typed in from the two shipped configurations of rtl/pkg/ib_pkg.sv (IbCfgFtl and
// IbCfgChannel) and selected by id: 0 = ftl, 1 = channel. The memory map follows ib_region() of
// the same package: each region is a power-of-two window at a base aligned to its size, the TCM
// windows are the configured TCM sizes, and the first matching region in the order ITCM, DTCM,
// core-local, peripheral, AXI device, AXI memory wins.
#ifndef IB_REF_CFG_H
#define IB_REF_CFG_H

#include <cstdint>

namespace ibref {

// Region codes, numbered as ib_pkg::ib_region_e.
enum Region : unsigned {
  kRegionNone = 0,    // unmapped: access fault, no bus cycle
  kRegionItcm = 1,
  kRegionDtcm = 2,
  kRegionLocal = 3,   // core-local registers (device)
  kRegionPeriph = 4,  // peripheral port (device)
  kRegionAxiDev = 5,  // AXI device, uncached (device)
  kRegionAxiMem = 6   // AXI memory, cacheable
};

// Bit masks of regions (1u << Region), used for the fetchable and atomic region sets.
constexpr uint32_t region_bit(Region r) { return 1u << static_cast<unsigned>(r); }

// Fetchable regions of the memory map: ITCM, AXI device (uncached fetch) and AXI memory (through
// the I-cache). DTCM, the core-local registers and the peripheral port are not fetchable.
constexpr uint32_t kFetchRegionsDefault =
    region_bit(kRegionItcm) | region_bit(kRegionAxiDev) | region_bit(kRegionAxiMem);

// Sizes of the fixed regions (ib_pkg: IbLocalSizeLog2 .. IbAxiMemSizeLog2).
constexpr unsigned kLocalSizeLog2 = 16;
constexpr unsigned kPeriphSizeLog2 = 29;
constexpr unsigned kAxiDevSizeLog2 = 29;
constexpr unsigned kAxiMemSizeLog2 = 31;

struct Config {
  const char* name;
  // Memory map
  uint32_t itcm_base;
  uint32_t itcm_bytes;
  uint32_t dtcm_base;
  uint32_t dtcm_bytes;
  uint32_t local_base;
  uint32_t periph_base;
  uint32_t axidev_base;
  uint32_t aximem_base;
  // Trap vectors and identification
  uint32_t nmi_vector;
  uint32_t mtvec_reset;
  uint32_t mvendorid;
  uint32_t marchid;
  uint32_t mimpid;
  // Sizes of architectural resources
  unsigned pmp_regions;
  unsigned irq_sources;
  unsigned hpm_counters;  // mhpmcounter3 .. mhpmcounter(3 + hpm_counters - 1)
  unsigned line_bytes;    // cache line and LR/SC reservation granule
  unsigned pma_regions;   // memory attribute regions of the core-local page 5
  bool has_fpu;           // HasFpu: RV32F with its compressed loads and stores
};

constexpr Config kCfgFtl = {
    "ftl",
    0x00000000u, 128u * 1024u,  // ITCM
    0x10000000u, 128u * 1024u,  // DTCM
    0x20000000u,                // core-local
    0x40000000u,                // peripheral
    0x60000000u,                // AXI device
    0x80000000u,                // AXI memory
    0x00000080u,                // NmiVector
    0x00000100u,                // MtvecReset
    0x00000000u,                // MvendorId
    0x00000000u,                // MarchId
    0x00000001u,                // MimpId
    16,                         // PmpRegions
    64,                         // IrqSources
    8,                          // HpmCounters
    32,                         // CacheLineBytes
    4,                          // PmaRegions
    true                        // HasFpu
};

constexpr Config kCfgChannel = {
    "channel",
    0x00000000u, 8u * 1024u,    // ITCM
    0x10000000u, 8u * 1024u,    // DTCM
    0x20000000u,                // core-local
    0x40000000u,                // peripheral
    0x60000000u,                // AXI device
    0x80000000u,                // AXI memory
    0x00000080u,                // NmiVector
    0x00000100u,                // MtvecReset
    0x00000000u,                // MvendorId
    0x00000000u,                // MarchId
    0x00000001u,                // MimpId
    4,                          // PmpRegions
    16,                         // IrqSources
    8,                          // HpmCounters
    32,                         // CacheLineBytes
    2,                          // PmaRegions
    false                       // HasFpu
};

// Configuration by id (0 = ftl, 1 = channel); nullptr for any other id.
inline const Config* config_by_id(int id) {
  if (id == 0) return &kCfgFtl;
  if (id == 1) return &kCfgChannel;
  return nullptr;
}

// log2 of a power of two (TCM sizes).
inline unsigned log2_pow2(uint32_t v) {
  unsigned n = 0;
  while (n < 32 && (1ull << n) < v) ++n;
  return n;
}

// True when addr lies in [base, base + 2**size_log2) with base aligned to the size.
inline bool in_pow2(uint32_t addr, uint32_t base, unsigned size_log2) {
  const uint32_t mask = size_log2 >= 32 ? 0u : ~((1u << size_log2) - 1u);
  return (addr & mask) == (base & mask);
}

inline Region region_of(const Config& c, uint32_t addr) {
  if (in_pow2(addr, c.itcm_base, log2_pow2(c.itcm_bytes))) return kRegionItcm;
  if (in_pow2(addr, c.dtcm_base, log2_pow2(c.dtcm_bytes))) return kRegionDtcm;
  if (in_pow2(addr, c.local_base, kLocalSizeLog2)) return kRegionLocal;
  if (in_pow2(addr, c.periph_base, kPeriphSizeLog2)) return kRegionPeriph;
  if (in_pow2(addr, c.axidev_base, kAxiDevSizeLog2)) return kRegionAxiDev;
  if (in_pow2(addr, c.aximem_base, kAxiMemSizeLog2)) return kRegionAxiMem;
  return kRegionNone;
}

// Device regions: loads take their value from the DUT's bus monitor, stores are not stored.
inline bool is_device(Region r) {
  return r == kRegionLocal || r == kRegionPeriph || r == kRegionAxiDev;
}

}  // namespace ibref

#endif  // IB_REF_CFG_H
