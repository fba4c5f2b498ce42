// ib_ref_exec.cpp: fetch, decode and execution of one instruction (RV32IMAC, Zba, Zbb, Zbs,
// Zbkb, Zicond, Zicsr, Zifencei, Zicbom, Smrnmi; FLW and FSW here, the other F instructions in
// ib_ref_fexec.cpp), from the RISC-V Unprivileged and Privileged
// specifications. Executes on a copy of the architectural state; memory writes are returned in
// StepOut and applied by the caller after the comparison with the DUT.
#include "ib_ref.h"
#include "ib_ref_util.h"

namespace ibref {

namespace {

// Byte-lane mask of a 4-bit byte enable.
inline uint32_t lane_mask(uint32_t be) {
  uint32_t m = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if ((be >> b) & 1u) m |= 0xffu << (8 * b);
  }
  return m;
}

// Privilege of explicit loads and stores: mstatus.MPRV selects MPP in M-mode, except while
// mnstatus.NMIE = 0 (Smrnmi: the hart behaves as though MPRV were clear).
inline uint32_t data_priv(const ArchState& s) {
  if (s.priv == kPrivM && (s.mstatus & kMstatusMprv) && (s.mnstatus & kMnstatusNmie)) {
    return (s.mstatus & kMstatusMpp) >> kMstatusMppShift;
  }
  return s.priv;
}

// The core-local register block (registers chapter) refuses with an access fault an access
// from U-mode, one whose address is not word aligned, one to a page without a unit (pages 6 to
// 14) and one to an offset that the interrupt-controller, timer or memory-attribute page's
// table does not list (the interrupt controller's bitmap words and priority words past
// Cfg.IrqSources included; the memory-attribute page: MEM_INFO, EXCL_RETRY, EXCL_FAILS and the
// base and configuration words of Cfg.PmaRegions regions).
// The offsets of the fault-collector, TCM and trace pages and page 15 (the lockstep page, a unit
// of ib_top_ls only) are not predicted: an access there is taken as mapped.
inline bool local_refused(const Config& c, uint32_t addr, uint32_t priv) {
  if (priv != kPrivM || (addr & 3u) != 0) return true;
  const uint32_t page = ((addr - c.local_base) >> 12) & 0xfu;
  const uint32_t off = addr & 0xfffu;
  switch (page) {
    case 0: {
      const uint32_t words = c.irq_sources > 32 ? 2u : 1u;
      const uint32_t prio_words = (c.irq_sources + 7u) / 8u;
      if (off >= 0x080u && off < 0x080u + 4u * prio_words) return false;
      if (off == 0x048u || off == 0x04cu || off == 0x050u || off == 0x054u) return false;
      return !(off < 0x048u && (off % 8u) / 4u < words);
    }
    case 1:
      return off > 0x014u;
    case 5:
      if (off <= 0x008u) return false;
      return !(off >= 0x100u && off < 0x100u + 8u * c.pma_regions);
    case 2:
    case 3:
    case 4:
    case 15:
      return false;
    default:
      return true;
  }
}

constexpr uint32_t kInsnEcall = 0x00000073u;
constexpr uint32_t kInsnEbreak = 0x00100073u;
constexpr uint32_t kInsnMret = 0x30200073u;
constexpr uint32_t kInsnMnret = 0x70200073u;
constexpr uint32_t kInsnWfi = 0x10500073u;

}  // namespace

bool IbRef::fetchable(const ArchState& s, uint32_t addr) const {
  const Region r = region_of(*cfg_, addr);
  if (!(fetch_mask_ & region_bit(r))) return false;
  return pmp_allows(s, addr, 2, Access::kFetch, s.priv);
}

uint32_t IbRef::read_word(uint32_t word_addr) const {
  word_addr &= ~3u;
  return static_cast<uint32_t>(mem_read8(word_addr)) |
         (static_cast<uint32_t>(mem_read8(word_addr + 1)) << 8) |
         (static_cast<uint32_t>(mem_read8(word_addr + 2)) << 16) |
         (static_cast<uint32_t>(mem_read8(word_addr + 3)) << 24);
}

// The word at addr as a load sees it: a byte that a DMA write changed within the window may
// still hold its old value in the DUT's read (the read happened before the write arrived).
uint32_t IbRef::load_word(uint32_t addr, const StepIn& in) const {
  uint32_t w = read_word(addr);
  if (!in.dut_mem_valid || dma_log_.empty()) return w;
  for (unsigned b = 0; b < 4; ++b) {
    const uint8_t mb = static_cast<uint8_t>(w >> (8 * b));
    const uint8_t db = static_cast<uint8_t>(in.dut_mem_rdata >> (8 * b));
    if (mb != db && dma_recent_old((addr & ~3u) + b, db)) {
      w = (w & ~(0xffu << (8 * b))) | (static_cast<uint32_t>(db) << (8 * b));
    }
  }
  return w;
}

void IbRef::raise(ArchState& s, StepOut& o, uint32_t cause, uint32_t tval) const {
  o.rec.kind = kRetExc;
  o.rec.cause = cause;
  o.rec.tval = tval;
  o.rec.rd_we = 0;
  o.rec.rd = 0;
  o.rec.rd_wdata = 0;
  o.rec.mem_valid = 0;
  o.has_write = false;
  o.dev_store = false;
  enter_trap(s, cause, tval, false);
  o.rec.next_pc = s.pc;
}

void IbRef::exec(ArchState& s, const StepIn& in, StepOut& o) const {
  age_counters(s);
  const bool instret_inhibited = (s.mcountinhibit & 4u) != 0;
  o.rec.pc = s.pc;
  o.rec.priv = s.priv;
  o.trig_off = in.no_triggers;
  // An execute trigger is checked before the instruction executes and has priority over every
  // exception of the instruction, a fetch fault included (its bits are then unknown).
  const bool exec_hit = !o.trig_off && trig_chain(trig_match(kTctrlExec, s.pc, s.priv)) != 0;
  uint32_t insn = 0;
  unsigned ilen = 4;
  if (exec_hit && !in.insn_valid &&
      (!fetchable(s, s.pc) ||
       ((mem_read8(s.pc) & 3u) == 3u && !fetchable(s, s.pc + 2)))) {
    o.fetch_fault = true;
    trig_take(s, o, kTctrlExec, o.rec.pc);
    return;
  }
  if (in.insn_valid) {
    insn = in.insn;
    ilen = (insn & 3u) == 3u ? 4 : 2;
    if (ilen == 2) insn &= 0xffffu;
  } else {
    if (!fetchable(s, s.pc)) {
      o.fetch_fault = true;
      raise(s, o, kExcInsnAccess, o.rec.pc);
      return;
    }
    const uint32_t lo = static_cast<uint32_t>(mem_read8(s.pc)) |
                        (static_cast<uint32_t>(mem_read8(s.pc + 1)) << 8);
    if ((lo & 3u) == 3u) {
      const uint32_t pc2 = s.pc + 2;
      if (!fetchable(s, pc2)) {
        o.fetch_fault = true;
        raise(s, o, kExcInsnAccess, pc2);
        return;
      }
      const uint32_t hi = static_cast<uint32_t>(mem_read8(pc2)) |
                          (static_cast<uint32_t>(mem_read8(pc2 + 1)) << 8);
      insn = lo | (hi << 16);
      ilen = 4;
    } else {
      insn = lo;
      ilen = 2;
    }
  }
  o.rec.insn = insn;
  o.rec.kind = kRetInsn;
  if (exec_hit) {
    trig_take(s, o, kTctrlExec, o.rec.pc);
    return;
  }
  if (ilen == 2) {
    uint32_t x = 0;
    if (!rvc_expand(insn, &x, fpu_)) {
      raise(s, o, kExcIllegal, insn);
      return;
    }
    exec_insn(s, x, 2, in, o);
  } else {
    exec_insn(s, insn, 4, in, o);
  }
  if (o.rec.kind == kRetInsn) {
    o.rec.next_pc = s.pc;
    if (!instret_inhibited && !o.suppress_instret) ++s.minstret;
  }
}

void IbRef::exec_insn(ArchState& s, uint32_t insn, unsigned ilen, const StepIn& in,
                      StepOut& o) const {
  const uint32_t opc = insn & 0x7fu;
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t rs1 = bits(insn, 19, 15);
  const uint32_t rs2 = bits(insn, 24, 20);
  const uint32_t f7 = bits(insn, 31, 25);
  const uint32_t a = s.x[rs1];
  const uint32_t b = s.x[rs2];
  const uint32_t pc = s.pc;
  uint32_t next = pc + ilen;
  bool illegal = false;
  bool system_pc = false;
  bool has_result = false;
  uint32_t result = 0;
  auto set = [&](uint32_t v) {
    has_result = true;
    result = v;
  };

  switch (opc) {
    case kOpLui:
      set(imm_u(insn));
      break;
    case kOpAuipc:
      set(pc + imm_u(insn));
      break;
    case kOpJal:
      set(pc + ilen);
      next = pc + imm_j(insn);
      break;
    case kOpJalr:
      if (f3 != 0) {
        illegal = true;
        break;
      }
      next = (a + imm_i(insn)) & ~1u;
      set(pc + ilen);
      break;
    case kOpBranch: {
      bool take = false;
      switch (f3) {
        case 0: take = a == b; break;
        case 1: take = a != b; break;
        case 4: take = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 5: take = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case 6: take = a < b; break;
        case 7: take = a >= b; break;
        default: illegal = true; break;
      }
      if (take) next = pc + imm_b(insn);
      break;
    }
    case kOpLoad:
      exec_load(s, insn, in, o);
      break;
    case kOpStore:
      exec_store(s, insn, o);
      break;
    case kOpLoadFp:
      if (!fp_on(s)) {
        illegal = true;
        break;
      }
      exec_load(s, insn, in, o, true);
      break;
    case kOpStoreFp:
      if (!fp_on(s)) {
        illegal = true;
        break;
      }
      exec_store(s, insn, o, true);
      break;
    case kOpMadd:
    case kOpMsub:
    case kOpNmsub:
    case kOpNmadd:
    case kOpFp:
      illegal = !exec_fp(s, insn, o);
      break;
    case kOpAmo:
      exec_amo(s, insn, in, o);
      break;
    case kOpMiscMem:
      exec_misc_mem(s, insn, o);
      break;
    case kOpSystem:
      exec_system(s, insn, ilen, in, o);
      system_pc = true;  // MRET, MNRET and CSR instructions set the pc themselves
      break;
    case kOpImm: {
      const uint32_t imm = imm_i(insn);
      const uint32_t sh = rs2;  // shamt in [24:20]
      const uint32_t f12 = insn >> 20;
      switch (f3) {
        case 0: set(a + imm); break;
        case 2: set(static_cast<int32_t>(a) < static_cast<int32_t>(imm) ? 1u : 0u); break;
        case 3: set(a < imm ? 1u : 0u); break;
        case 4: set(a ^ imm); break;
        case 6: set(a | imm); break;
        case 7: set(a & imm); break;
        case 1:
          if (f7 == 0x00) {
            set(a << sh);  // SLLI
          } else if (f7 == 0x30) {
            switch (sh) {
              case 0: set(clz32(a)); break;
              case 1: set(ctz32(a)); break;
              case 2: set(cpop32(a)); break;
              case 4: set(sext(a, 8)); break;   // SEXT.B
              case 5: set(sext(a, 16)); break;  // SEXT.H
              default: illegal = true; break;
            }
          } else if (f7 == 0x14) {
            set(a | (1u << sh));  // BSETI
          } else if (f7 == 0x24) {
            set(a & ~(1u << sh));  // BCLRI
          } else if (f7 == 0x34) {
            set(a ^ (1u << sh));  // BINVI
          } else if (f12 == 0x08f) {
            set(zip32(a));
          } else {
            illegal = true;
          }
          break;
        default:  // 5
          if (f7 == 0x00) {
            set(a >> sh);  // SRLI
          } else if (f7 == 0x20) {
            set(static_cast<uint32_t>(static_cast<int32_t>(a) >> sh));  // SRAI
          } else if (f7 == 0x30) {
            set(ror32(a, sh));  // RORI
          } else if (f12 == 0x287) {
            set(orc_b(a));
          } else if (f12 == 0x698) {
            set(rev8(a));
          } else if (f12 == 0x687) {
            set(brev8(a));
          } else if (f12 == 0x08f) {
            set(unzip32(a));
          } else if (f7 == 0x24) {
            set((a >> sh) & 1u);  // BEXTI
          } else {
            illegal = true;
          }
          break;
      }
      break;
    }
    case kOpOp: {
      const uint32_t sh = b & 31u;
      const int32_t sa = static_cast<int32_t>(a);
      const int32_t sb = static_cast<int32_t>(b);
      switch ((f7 << 3) | f3) {
        // RV32I
        case (0x00 << 3) | 0: set(a + b); break;
        case (0x20 << 3) | 0: set(a - b); break;
        case (0x00 << 3) | 1: set(a << sh); break;
        case (0x00 << 3) | 2: set(sa < sb ? 1u : 0u); break;
        case (0x00 << 3) | 3: set(a < b ? 1u : 0u); break;
        case (0x00 << 3) | 4: set(a ^ b); break;
        case (0x00 << 3) | 5: set(a >> sh); break;
        case (0x20 << 3) | 5: set(static_cast<uint32_t>(sa >> sh)); break;
        case (0x00 << 3) | 6: set(a | b); break;
        case (0x00 << 3) | 7: set(a & b); break;
        // M
        case (0x01 << 3) | 0: set(a * b); break;
        case (0x01 << 3) | 1:
          set(static_cast<uint32_t>(
              (static_cast<int64_t>(sa) * static_cast<int64_t>(sb)) >> 32));
          break;
        case (0x01 << 3) | 2:  // MULHSU: signed rs1 times unsigned rs2
          set(static_cast<uint32_t>(
              static_cast<uint64_t>(static_cast<int64_t>(sa) * static_cast<int64_t>(b)) >> 32));
          break;
        case (0x01 << 3) | 3:
          set(static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32));
          break;
        case (0x01 << 3) | 4:  // DIV
          if (b == 0) {
            set(0xffffffffu);
          } else if (a == 0x80000000u && b == 0xffffffffu) {
            set(0x80000000u);
          } else {
            set(static_cast<uint32_t>(sa / sb));
          }
          break;
        case (0x01 << 3) | 5: set(b == 0 ? 0xffffffffu : a / b); break;
        case (0x01 << 3) | 6:  // REM
          if (b == 0) {
            set(a);
          } else if (a == 0x80000000u && b == 0xffffffffu) {
            set(0);
          } else {
            set(static_cast<uint32_t>(sa % sb));
          }
          break;
        case (0x01 << 3) | 7: set(b == 0 ? a : a % b); break;
        // Zba
        case (0x10 << 3) | 2: set((a << 1) + b); break;
        case (0x10 << 3) | 4: set((a << 2) + b); break;
        case (0x10 << 3) | 6: set((a << 3) + b); break;
        // Zbb / Zbkb logic with negate
        case (0x20 << 3) | 7: set(a & ~b); break;
        case (0x20 << 3) | 6: set(a | ~b); break;
        case (0x20 << 3) | 4: set(~(a ^ b)); break;
        // Zbb min / max
        case (0x05 << 3) | 4: set(sa < sb ? a : b); break;
        case (0x05 << 3) | 5: set(a < b ? a : b); break;
        case (0x05 << 3) | 6: set(sa < sb ? b : a); break;
        case (0x05 << 3) | 7: set(a < b ? b : a); break;
        // Zbb / Zbkb rotates
        case (0x30 << 3) | 1: set(rol32(a, b)); break;
        case (0x30 << 3) | 5: set(ror32(a, b)); break;
        // Zbs
        case (0x24 << 3) | 1: set(a & ~(1u << sh)); break;
        case (0x24 << 3) | 5: set((a >> sh) & 1u); break;
        case (0x14 << 3) | 1: set(a | (1u << sh)); break;
        case (0x34 << 3) | 1: set(a ^ (1u << sh)); break;
        // Zbkb pack (PACK with rs2 = x0 is Zbb ZEXT.H)
        case (0x04 << 3) | 4: set((b << 16) | (a & 0xffffu)); break;
        case (0x04 << 3) | 7: set(((b & 0xffu) << 8) | (a & 0xffu)); break;
        // Zicond
        case (0x07 << 3) | 5: set(b == 0 ? 0u : a); break;
        case (0x07 << 3) | 7: set(b != 0 ? 0u : a); break;
        default: illegal = true; break;
      }
      break;
    }
    default:
      illegal = true;
      break;
  }

  if (illegal) {
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  if (o.rec.kind != kRetInsn) return;  // exception raised by a unit
  if (has_result && rd != 0) {
    s.x[rd] = result;
    o.rec.rd_we = 1;
    o.rec.rd = rd;
    o.rec.rd_wdata = result;
  }
  if (!system_pc) s.pc = next;
}

void IbRef::exec_load(ArchState& s, uint32_t insn, const StepIn& in, StepOut& o,
                      bool fp) const {
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t addr = s.x[bits(insn, 19, 15)] + imm_i(insn);
  unsigned size = 0;
  if (fp && f3 != 2) {  // FLW only (FLD, FLH, FLQ are not implemented)
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  switch (f3) {
    case 0: case 4: size = 1; break;
    case 1: case 5: size = 2; break;
    case 2: size = 4; break;
    default:
      raise(s, o, kExcIllegal, o.rec.insn);
      return;
  }
  if (trig_take(s, o, kTctrlLoad, addr)) return;  // before misalignment and access faults
  if (addr & (size - 1)) {
    raise(s, o, kExcLoadMisaligned, addr);
    return;
  }
  const Region r = region_of(*cfg_, addr);
  if (r == kRegionNone || !pmp_allows(s, addr, size, Access::kLoad, data_priv(s)) ||
      (r == kRegionLocal && local_refused(*cfg_, addr, data_priv(s)))) {
    raise(s, o, kExcLoadAccess, addr);
    return;
  }
  const unsigned lane = addr & 3u;
  const uint32_t be = ((1u << size) - 1u) << lane;
  uint32_t word = 0;
  if (is_device(r)) {
    o.dev_load = true;
    if (in.dev_valid) {
      word = in.dev_rdata;
    } else if (rd != 0) {
      o.dev_data_missing = true;  // the loaded value cannot be checked
    }
  } else {
    word = load_word(addr, in);
    if (r == kRegionAxiMem) word = axi_view(s, addr, word, in);
    o.rec.mem_rdata = word & lane_mask(be);
  }
  o.rec.mem_valid = 1;
  o.rec.mem_we = 0;
  o.rec.mem_addr = addr;
  o.rec.mem_be = be;
  const uint32_t raw = word >> (8 * lane);
  uint32_t v = 0;
  switch (f3) {
    case 0: v = sext(raw, 8); break;
    case 1: v = sext(raw, 16); break;
    case 2: v = raw; break;
    case 4: v = raw & 0xffu; break;
    default: v = raw & 0xffffu; break;
  }
  if (fp) {
    if (is_device(r) && !in.dev_valid) o.dev_data_missing = true;  // f0 is a register
    s.f[rd] = v;
    o.rec.frd_we = 1;
    o.rec.frd = rd;
    o.rec.frd_wdata = v;
    fp_dirty(s);
    return;
  }
  if (rd != 0) {
    s.x[rd] = v;
    o.rec.rd_we = 1;
    o.rec.rd = rd;
    o.rec.rd_wdata = v;
  }
}

void IbRef::exec_store(ArchState& s, uint32_t insn, StepOut& o, bool fp) const {
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t addr = s.x[bits(insn, 19, 15)] + imm_s(insn);
  const uint32_t data = fp ? s.f[bits(insn, 24, 20)] : s.x[bits(insn, 24, 20)];
  if (f3 > 2 || (fp && f3 != 2)) {
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  const unsigned size = 1u << f3;
  if (trig_take(s, o, kTctrlStore, addr)) return;  // before misalignment and access faults
  if (addr & (size - 1)) {
    raise(s, o, kExcStoreMisaligned, addr);
    return;
  }
  const Region r = region_of(*cfg_, addr);
  if (r == kRegionNone || !pmp_allows(s, addr, size, Access::kStore, data_priv(s)) ||
      (r == kRegionLocal && local_refused(*cfg_, addr, data_priv(s)))) {
    raise(s, o, kExcStoreAccess, addr);
    return;
  }
  const unsigned lane = addr & 3u;
  const uint32_t be = ((1u << size) - 1u) << lane;
  const uint32_t wdata = (data << (8 * lane)) & lane_mask(be);
  o.rec.mem_valid = 1;
  o.rec.mem_we = 1;
  o.rec.mem_addr = addr;
  o.rec.mem_be = be;
  o.rec.mem_wdata = wdata;
  if (is_device(r)) {
    o.dev_store = true;
    o.dev = DevStore{addr, be, wdata};
    if (r == kRegionLocal) {
      // The machine timer lives in the core-local registers: a store there may set mtime,
      // so the lower bound on later reads of time is dropped.
      s.ctr[1] = CounterView{0, 0, false, false};
    }
  } else {
    o.has_write = true;
    o.write_addr = addr & ~3u;
    o.write_be = be;
    o.write_data = wdata;
  }
}

void IbRef::exec_amo(ArchState& s, uint32_t insn, const StepIn& in, StepOut& o) const {
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t f5 = bits(insn, 31, 27);
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t rs2 = bits(insn, 24, 20);
  const uint32_t addr = s.x[bits(insn, 19, 15)];
  const uint32_t b = s.x[rs2];
  bool known = f3 == 2;
  switch (f5) {
    case 0x02: known = known && rs2 == 0; break;  // LR.W
    case 0x03: case 0x01: case 0x00: case 0x04: case 0x0c: case 0x08:
    case 0x10: case 0x14: case 0x18: case 0x1c:
      break;
    default: known = false; break;
  }
  if (!known) {
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  const bool is_lr = f5 == 0x02;
  const uint32_t trig_kinds = is_lr ? kTctrlLoad
                                    : (f5 == 0x03 ? kTctrlStore : (kTctrlLoad | kTctrlStore));
  if (trig_take(s, o, trig_kinds, addr)) return;  // before misalignment and access faults
  if (addr & 3u) {
    raise(s, o, is_lr ? kExcLoadMisaligned : kExcStoreMisaligned, addr);
    return;
  }
  const Region r = region_of(*cfg_, addr);
  // AXI memory takes atomics on a D-cache line when cacheable, else as AXI exclusive accesses
  // (architecture, memory attributes and AXI exclusive accesses): with the D-cache disabled too.
  const bool region_ok = (atomic_mask_ & region_bit(r)) != 0;
  const bool pmp_ok = pmp_allows(s, addr, 4, Access::kLoad, data_priv(s)) &&
                      (is_lr || pmp_allows(s, addr, 4, Access::kStore, data_priv(s)));
  if (!region_ok || !pmp_ok) {
    raise(s, o, is_lr ? kExcLoadAccess : kExcStoreAccess, addr);
    return;
  }
  const uint32_t granule = addr & ~(cfg_->line_bytes - 1u);
  uint32_t result = 0;
  o.rec.mem_addr = addr;
  o.rec.mem_be = 0xf;
  if (is_lr) {
    uint32_t word = load_word(addr, in);
    if (r == kRegionAxiMem) word = axi_view(s, addr, word, in);
    s.resv_valid = true;
    s.resv_addr = granule;
    // A DMA write into the granule while the LR was in flight may invalidate the reservation.
    s.resv_dma_race = dma_recent_granule(granule);
    result = word;
    o.rec.mem_valid = 1;
    o.rec.mem_we = 0;
    o.rec.mem_rdata = word;
  } else if (f5 == 0x03) {  // SC.W
    bool success = s.resv_valid && s.resv_addr == granule;
    // In a cacheable region the reservation is also lost when the line is evicted, which the
    // model cannot see: a failure reported by the DUT is accepted there.
    if (success && r != kRegionDtcm && in.dut_sc_fail) success = false;
    if (success && s.resv_dma_race && in.dut_sc_fail) success = false;
    s.resv_valid = false;
    if (success) {
      o.rec.mem_valid = 1;
      o.rec.mem_we = 1;
      o.rec.mem_wdata = b;
      o.has_write = true;
      o.write_addr = addr;
      o.write_be = 0xf;
      o.write_data = b;
      result = 0;
    } else {
      o.rec.mem_addr = 0;
      o.rec.mem_be = 0;
      result = 1;
    }
  } else {
    const uint32_t old =
        r == kRegionAxiMem ? axi_view(s, addr, load_word(addr, in), in) : load_word(addr, in);
    const int32_t so = static_cast<int32_t>(old);
    const int32_t sb = static_cast<int32_t>(b);
    uint32_t nv = 0;
    switch (f5) {
      case 0x01: nv = b; break;                        // AMOSWAP
      case 0x00: nv = old + b; break;                  // AMOADD
      case 0x04: nv = old ^ b; break;                  // AMOXOR
      case 0x0c: nv = old & b; break;                  // AMOAND
      case 0x08: nv = old | b; break;                  // AMOOR
      case 0x10: nv = so < sb ? old : b; break;        // AMOMIN
      case 0x14: nv = so < sb ? b : old; break;        // AMOMAX
      case 0x18: nv = old < b ? old : b; break;        // AMOMINU
      default: nv = old < b ? b : old; break;          // AMOMAXU
    }
    result = old;
    o.rec.mem_valid = 1;
    o.rec.mem_we = 1;
    o.rec.mem_wdata = nv;
    o.rec.mem_rdata = old;
    o.has_write = true;
    o.write_addr = addr;
    o.write_be = 0xf;
    o.write_data = nv;
  }
  if (rd != 0) {
    s.x[rd] = result;
    o.rec.rd_we = 1;
    o.rec.rd = rd;
    o.rec.rd_wdata = result;
  }
}

void IbRef::exec_misc_mem(ArchState& s, uint32_t insn, StepOut& o) const {
  const uint32_t f3 = bits(insn, 14, 12);
  if (f3 == 0 || f3 == 1) return;  // FENCE (all fm, pred, succ), FENCE.I: no architectural effect
  const uint32_t op = insn >> 20;
  if (f3 != 2 || bits(insn, 11, 7) != 0 || op > 2) {  // CBO.ZERO and others not implemented
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  // CBO.INVAL (0), CBO.CLEAN (1), CBO.FLUSH (2). Below M-mode, CBO.CLEAN and CBO.FLUSH need
  // menvcfg.CBCFE; CBO.INVAL needs menvcfg.CBIE = 01 (performed as a flush) or 11 (invalidate),
  // other values make it illegal. In M-mode all three are performed as encoded.
  const uint32_t cbie = bits(s.menvcfg, 5, 4);
  uint32_t eff = op == 0 ? 3u : op;  // 1 clean, 2 flush, 3 invalidate
  if (s.priv != kPrivM) {
    const bool ok = op == 0 ? (cbie == 1 || cbie == 3) : bit(s.menvcfg, 6) != 0;
    if (!ok) {
      raise(s, o, kExcIllegal, o.rec.insn);
      return;
    }
    if (op == 0 && cbie == 1) eff = 2;
  }
  const uint32_t ea = s.x[bits(insn, 19, 15)];
  const uint32_t block = ea & ~(cfg_->line_bytes - 1u);
  const Region r = region_of(*cfg_, block);
  const uint32_t dp = data_priv(s);
  // PMP: the 4-byte granule of the address in rs1, with R or W (the PMP chapter).
  const uint32_t granule = ea & ~3u;
  const bool pmp_ok = pmp_allows(s, granule, 4, Access::kLoad, dp) ||
                      pmp_allows(s, granule, 4, Access::kStore, dp);
  if (r == kRegionNone || !pmp_ok) {
    raise(s, o, kExcStoreAccess, ea);
    return;
  }
  // Maintenance of the reserved line of a cacheable region clears the reservation.
  if (r == kRegionAxiMem && s.resv_valid && s.resv_addr == block) s.resv_valid = false;
  if (r == kRegionAxiMem) {
    o.cbo_op = eff;
    o.cbo_block = block;
  }
}

void IbRef::exec_system(ArchState& s, uint32_t insn, unsigned ilen, const StepIn& in,
                        StepOut& o) const {
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t pc = s.pc;
  if (f3 == 0) {
    if (insn == kInsnEcall) {
      raise(s, o, s.priv == kPrivU ? kExcEcallU : kExcEcallM, 0);
    } else if (insn == kInsnEbreak) {
      raise(s, o, kExcBreakpoint, pc);
    } else if (insn == kInsnMret && s.priv == kPrivM) {
      const uint32_t mpp = (s.mstatus & kMstatusMpp) >> kMstatusMppShift;
      uint32_t st = s.mstatus & ~(kMstatusMie | kMstatusMpie | kMstatusMpp);
      if (s.mstatus & kMstatusMpie) st |= kMstatusMie;
      st |= kMstatusMpie;  // MPIE = 1, MPP = U (least-privileged mode)
      if (mpp != kPrivM) st &= ~kMstatusMprv;
      s.mstatus = st;
      s.priv = mpp;
      s.resv_valid = false;
      s.pc = s.mepc & ~1u;
    } else if (insn == kInsnMnret && s.priv == kPrivM) {
      const uint32_t mnpp = (s.mnstatus & kMnstatusMnpp) >> kMnstatusMnppShift;
      if (mnpp != kPrivM) s.mstatus &= ~kMstatusMprv;
      s.mnstatus |= kMnstatusNmie;
      s.priv = mnpp;
      s.resv_valid = false;
      s.pc = s.mnepc & ~1u;
    } else if (insn == kInsnWfi && !(s.priv == kPrivU && (s.mstatus & kMstatusTw))) {
      s.pc = pc + ilen;  // retires as a no-op
    } else {
      raise(s, o, kExcIllegal, o.rec.insn);
    }
    return;
  }
  if (f3 == 4) {
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  const uint32_t csr = insn >> 20;
  const uint32_t rs1f = bits(insn, 19, 15);
  const uint32_t op = f3 & 3u;  // 1 RW, 2 RS, 3 RC
  const uint32_t src = (f3 & 4u) ? rs1f : s.x[rs1f];
  const bool write = op == 1 || rs1f != 0;
  const bool read = !(op == 1 && rd == 0);
  if (!csr_access_ok(s, csr, write)) {
    raise(s, o, kExcIllegal, o.rec.insn);
    return;
  }
  StepIn cin = in;
  cin.dut_rd_valid = in.dut_rd_valid && rd != 0;
  uint32_t old = 0;
  if (read || op != 1) old = csr_read(s, csr, cin, o);
  if (write) {
    const uint32_t nv = op == 1 ? src : (op == 2 ? (old | src) : (old & ~src));
    csr_write(s, csr, nv, o);
  }
  if (rd != 0) {
    s.x[rd] = old;
    o.rec.rd_we = 1;
    o.rec.rd = rd;
    o.rec.rd_wdata = old;
  }
  s.pc = pc + ilen;
}

}  // namespace ibref
