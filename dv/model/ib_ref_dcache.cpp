// ib_ref_dcache.cpp: cacheable AXI memory as the write-back D-cache makes it visible to one hart
// (Ibadan-CPU architecture, sections 5 and 6; RISC-V CMO specification, Zicbom). The cache itself
// is not modelled: while it holds its lines, loads see the hart's own stores, which is plain
// memory. It becomes visible where data is dropped or memory is read past it:
//  - cbo.inval with invalidate semantics, an invalidate-all (mcachectl) and a reset may drop the
//    dirty data of a line, so every byte of a block that was possibly dirty then may read back as
//    the AXI memory model's value (the testbench passes it with set_backing32) or as the model's.
//    The first read takes the DUT's value, which must be one of the two; a write makes it known.
//  - with the D-cache disabled, loads bypass it, so a byte of a possibly dirty block may read
//    the AXI memory model's value (accepted, not adopted: the line may hit again once enabled).
// A block is possibly dirty from a store, AMO or SC into it until a clean or flush of it (by
// address or whole cache); the model does not track evictions, which only write data back.
#include "ib_ref.h"

namespace ibref {

void IbRef::set_backing32(uint32_t addr, uint32_t word) {
  backing_valid_ = true;
  backing_addr_ = addr & ~3u;
  backing_word_ = word;
}

uint32_t IbRef::axi_view(const ArchState& s, uint32_t addr, uint32_t word,
                         const StepIn& in) const {
  if (!in.dut_mem_valid || !backing_valid_ || backing_addr_ != (addr & ~3u)) return word;
  const bool dc_off = (s.mcachectl & 2u) == 0;
  for (unsigned b = 0; b < 4; ++b) {
    const uint32_t a = (addr & ~3u) + b;
    const bool either = dc_unknown_.count(a) != 0 || (dc_off && axi_dirty(a));
    const uint8_t db = static_cast<uint8_t>(in.dut_mem_rdata >> (8 * b));
    if (either && db == static_cast<uint8_t>(backing_word_ >> (8 * b))) {
      word = (word & ~(0xffu << (8 * b))) | (static_cast<uint32_t>(db) << (8 * b));
    }
  }
  return word;
}

// A byte written into AXI memory by the hart (commit of a store, AMO or SC).
void IbRef::dc_store(uint32_t addr) {
  if (region_of(*cfg_, addr) != kRegionAxiMem) return;
  // A non-cacheable store goes to memory (a line of the block still cached, left by a region
  // change without the software sequence, is not followed by the model).
  if (!noncacheable(addr)) dc_dirty_.insert(addr & ~(cfg_->line_bytes - 1u));
  // An invalidate-all that may still run can drop the line after this write.
  if (s_.dc_walk_inval) {
    dc_unknown_.insert(addr);
  } else {
    dc_unknown_.erase(addr);
  }
}

void IbRef::dc_commit(const StepOut& o) {
  backing_valid_ = false;
  if (o.cbo_op == 1 || o.cbo_op == 2) dc_dirty_.erase(o.cbo_block);
  if (o.cbo_op == 3 && dc_dirty_.erase(o.cbo_block) != 0) {
    for (uint32_t b = 0; b < cfg_->line_bytes; ++b) dc_unknown_.insert(o.cbo_block + b);
  }
  if (o.dc_op == 3) {
    for (uint32_t blk : dc_dirty_) {
      for (uint32_t b = 0; b < cfg_->line_bytes; ++b) dc_unknown_.insert(blk + b);
    }
  }
  if (o.dc_op >= 2 && o.dc_op <= 4) dc_dirty_.clear();
}

// After a matching read of AXI memory, unknown bytes take the value the DUT read.
void IbRef::dc_adopt(const Retire& dut, const StepOut& o) {
  if (dc_unknown_.empty() || !o.rec.mem_valid || o.dev_load) return;
  if (region_of(*cfg_, o.rec.mem_addr) != kRegionAxiMem) return;
  const bool reads = !o.rec.mem_we || (o.rec.insn & 0x7fu) == 0x2fu;
  if (!reads) return;
  for (unsigned b = 0; b < 4; ++b) {
    const uint32_t a = (o.rec.mem_addr & ~3u) + b;
    if (((o.rec.mem_be >> b) & 1u) && dc_unknown_.count(a)) {
      mem_write8(a, static_cast<uint8_t>(dut.mem_rdata >> (8 * b)));
      if (!s_.dc_walk_inval) dc_unknown_.erase(a);
    }
  }
}

// A reset initializes the D-cache tags: every possibly dirty line is lost.
void IbRef::dc_reset() {
  for (uint32_t blk : dc_dirty_) {
    for (uint32_t b = 0; b < cfg_->line_bytes; ++b) dc_unknown_.insert(blk + b);
  }
  dc_dirty_.clear();
  backing_valid_ = false;
}

}  // namespace ibref
