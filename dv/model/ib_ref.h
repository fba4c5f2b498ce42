// ib_ref.h: Ibadan-CPU transaction-level ISA reference model (C++17).
//
// One hart: RV32IMAC, Zba, Zbb, Zbs, Zbkb (pack, packh, brev8, rev8, zip, unzip, rol, ror, rori,
// andn, orn, xnor), Zicond, Zicsr, Zifencei, Zicbom, M and U mode, Smrnmi, the CSRs of the
// architecture (section 7), and RV32F with its compressed loads and stores where the
// configuration has the FP unit (fcsr, mstatus.FS/SD, misa.F; arithmetic in ib_ref_fp). It is
// stepped by retirement records of the DUT (check()) or on its own (step()), one instruction,
// exception or interrupt per call. It is written from the RISC-V
// Unprivileged and Privileged specifications and the Ibadan-CPU architecture, not from the RTL.
//
// Implementation choices (the RTL follows these; doc/refmodel.rst lists them all):
//  - mtval: faulting address for fetch, load, store and cache-block faults (the second halfword's
//    address when only that half of a 32-bit instruction faults); the instruction bits for an
//    illegal instruction (the 16-bit encoding, zero-extended, for a compressed one); pc for
//    EBREAK and C.EBREAK; 0 for ECALL and interrupts.
//  - Every misaligned load, store, AMO, LR and SC traps; misalignment has priority over an access
//    fault. LR reports load faults, SC and AMO store/AMO faults. CBO faults are store access
//    faults with mtval = rs1.
//  - WFI retires as a no-op; in U-mode with mstatus.TW = 1 it is an illegal instruction.
//  - Exceptions taken while mnstatus.NMIE = 0 go to mtvec (the RNMI exception handler address
//    of this implementation is mtvec, as the Smrnmi text allows).
//  - Values the model cannot predict are taken from the DUT: counter CSR reads (checked to be
//    monotonic, or exact while the counter is stopped), device loads (from the bus monitor), the
//    interrupt-pending bits of mip (checked against the recent inputs), NMI causes, SC failures
//    in a cacheable region (eviction), and, only while error injection is enabled, access faults
//    at the address an instruction accesses.
#ifndef IB_REF_H
#define IB_REF_H

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "ib_ref_cfg.h"

namespace ibref {

// Retirement record kinds (ib_pkg::ib_ret_kind_e).
enum RetKind : uint32_t { kRetNone = 0, kRetInsn = 1, kRetExc = 2, kRetIntr = 3 };

// Privilege levels (ib_isa_pkg::ib_priv_e).
enum Priv : uint32_t { kPrivU = 0, kPrivM = 3 };

// mseccfg fields (Smepmp, "mseccfg").
constexpr uint32_t kMseccfgMml = 1u << 0;
constexpr uint32_t kMseccfgMmwp = 1u << 1;
constexpr uint32_t kMseccfgRlb = 1u << 2;

// Exception causes (ib_isa_pkg::ib_exc_cause_e).
enum ExcCause : uint32_t {
  kExcInsnMisaligned = 0,
  kExcInsnAccess = 1,
  kExcIllegal = 2,
  kExcBreakpoint = 3,
  kExcLoadMisaligned = 4,
  kExcLoadAccess = 5,
  kExcStoreMisaligned = 6,
  kExcStoreAccess = 7,
  kExcEcallU = 8,
  kExcEcallM = 11
};

constexpr uint32_t kCauseIntr = 0x80000000u;
constexpr uint32_t kIrqMSoft = 3;
constexpr uint32_t kIrqMTimer = 7;
constexpr uint32_t kIrqMExt = 11;
constexpr uint32_t kIrqLocalBase = 16;  // cause of an interrupt-controller source: 16 + number

// misa: MXL = 1, extensions A, C, I, M, U (ib_isa_pkg::MISA_VALUE); F (bit 5) is added where
// the configuration has the FP unit.
constexpr uint32_t kMisaValue = (1u << 30) | (1u << 0) | (1u << 2) | (1u << 8) | (1u << 12) |
                                (1u << 20);
constexpr uint32_t kMisaF = 1u << 5;

// mstatus / mnstatus fields.
constexpr uint32_t kMstatusMie = 1u << 3;
constexpr uint32_t kMstatusMpie = 1u << 7;
constexpr uint32_t kMstatusMppShift = 11;
constexpr uint32_t kMstatusMpp = 3u << kMstatusMppShift;
constexpr uint32_t kMstatusMprv = 1u << 17;
constexpr uint32_t kMstatusTw = 1u << 21;
constexpr uint32_t kMstatusFsShift = 13;  // FS [14:13]: 0 Off, 1 Initial, 2 Clean, 3 Dirty
constexpr uint32_t kMstatusFs = 3u << kMstatusFsShift;
constexpr uint32_t kMstatusSd = 1u << 31;  // read-only: FS == Dirty
constexpr uint32_t kMnstatusNmie = 1u << 3;
constexpr uint32_t kMnstatusMnppShift = 11;
constexpr uint32_t kMnstatusMnpp = 3u << kMnstatusMnppShift;

// mip / mie bits.
constexpr uint32_t kMipMsip = 1u << 3;
constexpr uint32_t kMipMtip = 1u << 7;
constexpr uint32_t kMipMeip = 1u << 11;
constexpr uint32_t kMipMask = kMipMsip | kMipMtip | kMipMeip;

// mhpmevent: bits [4:0] are stored; selector n in 1..14 counts ib_perf_t event bit n - 1, any
// other value counts nothing.
constexpr uint32_t kHpmEventMask = 0x1f;
constexpr uint32_t kHpmEventMax = 15;

// One retirement record, as ib_pkg::ib_retire_t.
struct Retire {
  uint32_t kind = kRetNone;
  uint32_t pc = 0;
  uint32_t insn = 0;     // compressed instructions in [15:0], [31:16] zero
  uint32_t priv = 0;
  uint32_t cause = 0;    // mcause / mncause written (exceptions and interrupts)
  uint32_t tval = 0;     // mtval written (exceptions)
  uint32_t nmi = 0;      // the interrupt was an NMI
  uint32_t rd_we = 0;    // set only for rd != 0
  uint32_t rd = 0;
  uint32_t rd_wdata = 0;
  uint32_t mem_valid = 0;
  uint32_t mem_we = 0;
  uint32_t mem_addr = 0;   // byte address of the access
  uint32_t mem_be = 0;     // byte lanes of the word at mem_addr & ~3
  uint32_t mem_wdata = 0;  // lane-aligned
  uint32_t mem_rdata = 0;  // lane-aligned
  uint32_t next_pc = 0;
  // FP fields (all zero without the FP unit): FLW's FP register write; an FP-unit op whose FP
  // register write and flags come in a later completion record (fp_late, with the unit's
  // sequence number fp_tag); the flags of an FP-unit op with an integer destination.
  uint32_t frd_we = 0;
  uint32_t frd = 0;
  uint32_t frd_wdata = 0;
  uint32_t fp_late = 0;
  uint32_t fp_tag = 0;
  uint32_t fflags = 0;
};

// Completion record of an FP-unit op with an FP destination (ib_pkg::ib_fp_done_t) as the model
// predicts it at the op's retirement.
struct FpDone {
  uint32_t frd = 0;
  uint32_t value = 0;
  uint32_t flags = 0;
};

// A store into a device region: recorded, never stored.
struct DevStore {
  uint32_t addr;
  uint32_t be;
  uint32_t wdata;  // lane-aligned
};

// Memory access kinds for the PMP hook.
enum class Access { kFetch, kLoad, kStore };

// A counter whose reads come from the DUT (mcycle, time, mhpmcounter3..): the lower bound (or the
// exact value while the counter is stopped) of each half, from the last read or write.
struct CounterView {
  uint32_t lo = 0;
  uint32_t hi = 0;
  bool exact_lo = true;
  bool exact_hi = true;
};

// Architectural state of the hart (everything except memory).
struct ArchState {
  uint32_t x[32] = {};
  uint32_t f[32] = {};  // FP registers (undefined after reset in the ISA; zero in the model)
  uint32_t fflags = 0;  // fcsr.fflags {NV, DZ, OF, UF, NX}
  uint32_t frm = 0;     // fcsr.frm, all three bits held (5..7 make dynamic rounding illegal)
  uint32_t pc = 0;
  uint32_t priv = kPrivM;
  // CSRs (only implemented fields are held; reads add the constant ones)
  uint32_t mstatus = 0;  // MIE, MPIE, MPP, MPRV, TW, FS (SD is computed on reads)
  uint32_t mie = 0;
  uint32_t mtvec = 0;
  uint32_t mscratch = 0;
  uint32_t mepc = 0;
  uint32_t mcause = 0;
  uint32_t mtval = 0;
  uint32_t mcounteren = 0;
  uint32_t mcountinhibit = 0;
  uint32_t mhpmevent[32] = {};
  uint8_t pmpcfg[64] = {};
  uint32_t pmpaddr[64] = {};
  uint32_t mseccfg = 0;  // Smepmp: MML [0], MMWP [1], RLB [2]
  uint32_t mnscratch = 0;
  uint32_t mcachectl = 0x3;  // cache enables (bits 0 and 1), reset enabled
  uint32_t menvcfg = 0;      // CBIE [5:4], CBCFE [6]
  bool dc_walk = false;        // a whole D-cache operation may still run (DC_BUSY not seen 0)
  bool dc_walk_inval = false;  // ... and it is an invalidate-all
  uint32_t mnepc = 0;
  uint32_t mncause = 0;
  uint32_t mnstatus = 0;  // NMIE, MNPP
  uint32_t mhartid = 0;
  uint64_t minstret = 0;
  // Counters read from the DUT: index 0 cycle, 1 time, 3..31 hpm (2 = instret is unused)
  CounterView ctr[32];
  // LR/SC reservation
  bool resv_valid = false;
  uint32_t resv_addr = 0;        // granule address
  bool resv_dma_race = false;    // a DMA write hit the granule around the LR
};

// Inputs to one execution step besides the state.
struct StepIn {
  bool insn_valid = false;   // execute these bits instead of fetching (resynchronization)
  uint32_t insn = 0;
  bool dev_valid = false;    // device read data from the bus monitor
  uint32_t dev_rdata = 0;    // lane-aligned 32-bit word of the device bus
  bool dut_rd_valid = false; // the DUT's rd value, for CSR reads the model takes from the DUT
  uint32_t dut_rd = 0;
  bool dut_sc_fail = false;  // the DUT reported an SC failure (accepted in cacheable regions)
  bool dut_mem_valid = false;  // the DUT's read data, for bytes a recent DMA write changed
  uint32_t dut_mem_rdata = 0;
  bool no_triggers = false;  // execute without the trigger checks (resynchronization)
};

// Result of one execution step.
struct StepOut {
  Retire rec;                     // predicted record
  bool fetch_fault = false;       // the instruction could not be fetched (insn unknown)
  bool rd_lower_bound = false;    // rec.rd_wdata is a lower bound (modulo 2**31), not a value
  bool dev_load = false;          // load from a device region (mem_rdata not predicted)
  bool dev_data_missing = false;  // device load without bus-monitor data
  bool has_write = false;         // memory write to apply at commit (non-device)
  uint32_t write_addr = 0;        // word address
  uint32_t write_be = 0;
  uint32_t write_data = 0;        // lane-aligned
  bool dev_store = false;
  DevStore dev;
  bool suppress_instret = false;  // the instruction wrote minstret(h)
  uint32_t cbo_op = 0;            // cache-block operation on AXI memory: 1 clean, 2 flush, 3 inval
  uint32_t cbo_block = 0;         // its block address
  uint32_t dc_op = 0;             // whole D-cache operation written to mcachectl (2, 3, 4)
  bool trig_off = false;          // copy of StepIn::no_triggers for the execution units
  uint32_t trig_fired = 0;        // triggers that fired on this instruction (mask, bit n)
  bool trig_halt = false;         // a fired trigger halts: no record (debug mode, cause 2)
  bool fp_done = false;           // rec.fp_late: the completion record the op owes
  FpDone done;
  unsigned fp_op = 0;             // FP-unit op executed (ibfp::Op), valid with fp_exec
  bool fp_exec = false;
  unsigned fp_rm = 0;             // its resolved rounding mode
  uint32_t fp_a = 0, fp_b = 0, fp_c = 0;  // its operands (coverage)
};

// Debug triggers (run-control debug chapter, Triggers): TCTRLn fields.
constexpr unsigned kTriggers = 4;
constexpr uint32_t kTctrlExec = 1u << 0;
constexpr uint32_t kTctrlLoad = 1u << 1;
constexpr uint32_t kTctrlStore = 1u << 2;
constexpr uint32_t kTctrlM = 1u << 3;
constexpr uint32_t kTctrlU = 1u << 4;
constexpr unsigned kTctrlMatchShift = 5;  // [6:5] 0 exact, 1 mask, 2 >=, 3 <
constexpr uint32_t kTctrlChain = 1u << 7;
constexpr uint32_t kTctrlAction = 1u << 8;  // 0 breakpoint exception, 1 halt
constexpr uint32_t kTctrlHit = 1u << 9;
// [11:10] TRACE (trace chapter): 1 trace start, 2 trace stop; such a chain is checked by the
// trace unit on the records, never by the core (no breakpoint, no halt).
constexpr unsigned kTctrlTraceShift = 10;
constexpr uint32_t kTctrlMask = 0xfffu;  // other bits read 0

// Abstract-command error codes the model predicts (ABSSTATUS.ERR).
constexpr uint32_t kAbsErrNone = 0;
constexpr uint32_t kAbsErrException = 3;  // misaligned, unmapped, PMP, CSR missing / read-only
constexpr uint32_t kCsrDpc = 0x7b1;      // the resume PC as a register-access CSR number

class IbRef {
 public:
  explicit IbRef(int cfg_id = 0);
  virtual ~IbRef() = default;

  // Selects the configuration (0 = ftl, 1 = channel) and resets; false for an unknown id.
  bool init(int cfg_id);
  // Architectural reset: pc = boot_pc, M-mode, CSR reset values; memory is kept.
  void reset(uint32_t boot_pc, uint32_t hart_id);

  // Memory (sparse bytes, 0 where never written).
  void mem_write8(uint32_t addr, uint8_t data);
  uint8_t mem_read8(uint32_t addr) const;
  void mem_write32(uint32_t addr, uint32_t data);  // little-endian word
  uint32_t mem_read32(uint32_t addr) const;
  // Memory attribute regions: true when addr is non-cacheable AXI memory (the D-cache disabled,
  // or an enabled region covers it; its loads and stores take the uncached path, its LR, SC and
  // AMOs are AXI exclusive accesses); pma_covers: an enabled region covers addr (a region's
  // SIZE below 12 acts as 12, BASE bits below the size are ignored).
  bool noncacheable(uint32_t addr) const;
  // PMP entry that decides an access of `bytes` bytes at addr (the lowest-numbered entry that
  // matches any byte): its index, -1 when no entry matches, -2 when it matches only some bytes.
  int pmp_match_entry(uint32_t addr, unsigned bytes) const;
  bool pma_covers(uint32_t addr) const;
  // Write by the AXI slave port (DMA) into a TCM: memory plus LR/SC reservation clear on its
  // granule; into AXI memory (another master): memory only.
  // A load may still return the byte's value from before a DMA write reported within the last
  // kDmaWindow cycles (set_irq calls), and an SC may fail after an LR that raced such a write.
  void dma_write8(uint32_t addr, uint8_t data);

  // Interrupt inputs as driven to the core: mip_ext bits 3 MSIP, 7 MTIP, 11 MEIP; the external
  // source number; the NMI request. Call once per cycle before that cycle's checks.
  void set_irq(uint32_t mip_ext, uint32_t ext_id, uint32_t nmi);
  // Regions an instruction may be fetched from, and AMO / LR / SC target regions (masks of
  // region_bit()). Defaults: fetch from ITCM, the AXI device region (uncached) and AXI memory
  // (through the I-cache), as the architecture's memory map gives; atomics in DTCM and AXI memory
  // (on a D-cache line when cacheable, else as AXI exclusive accesses).
  void set_regions(uint32_t fetch_mask, uint32_t atomic_mask);
  // While error injection runs (ECC double-bit errors, bus errors, timeouts), an access fault
  // the DUT reports exactly where the instruction accesses memory is accepted: instruction access
  // fault at pc or pc + 2, load access fault at a load's address, store/AMO access fault at a
  // store's, AMO's or SC's address. Off by default: such a fault is then a mismatch.
  void set_fault_injection(bool enable) { fault_injection_ = enable; }
  // The AXI memory model's word at addr (word-aligned), read by the testbench before the check of
  // a read of AXI memory: a byte whose cached copy may have been dropped (see axi_unknown) may
  // return this value instead of the model's. Valid for the next check only.
  void set_backing32(uint32_t addr, uint32_t word);
  // True when a load of the AXI-memory byte may return either the model's value or the AXI
  // memory model's: its block was possibly dirty when it was invalidated (cbo.inval with
  // invalidate semantics, invalidate-all, reset) and the byte has not been read or written since.
  bool axi_unknown(uint32_t addr) const { return dc_unknown_.count(addr) != 0; }
  // True when the AXI-memory block holding addr may hold data not yet written back.
  bool axi_dirty(uint32_t addr) const { return dc_dirty_.count(addr & ~(cfg_->line_bytes - 1u)); }

  // Compares one retirement record of the DUT with the model's next step and advances.
  // Returns 0 on match, else the number of mismatching fields (see last_error()).
  int check(const Retire& dut, bool dev_rdata_valid, uint32_t dev_rdata);
  const std::string& last_error() const { return last_error_; }

  // The completion record the last checked record owes (rec.fp_late of the model's prediction):
  // false when it owes none.
  bool last_fp_done(FpDone* d) const {
    *d = last_done_;
    return last_done_valid_;
  }
  // The FP unit of the configuration is present (default) or absent: without it F instructions,
  // their compressed forms and fcsr are illegal, misa.F and mstatus.FS read 0. init() sets it
  // from the configuration (Config::has_fpu).
  void set_fpu(bool present);
  bool has_fpu() const { return fpu_; }
  // Operands and result class of the last FP-unit op checked or stepped (coverage): false when
  // the last instruction was not one.
  bool last_fp_op(unsigned* op, unsigned* rm, uint32_t* a, uint32_t* b, uint32_t* c) const;

  // Stand-alone stepping (unit tests): executes the next instruction and commits it.
  StepOut step(const StepIn& in = StepIn());
  // Takes an interrupt (cause without the interrupt bit) or an NMI (cause as mncause) before
  // the next instruction; returns the predicted record. Enable and pending are checked against
  // the model's view; a violation sets last_error() and returns with ok = false.
  Retire interrupt(uint32_t cause, bool nmi, bool* ok = nullptr);

  // Introspection.
  uint32_t pc() const { return s_.pc; }
  uint32_t reg(unsigned idx) const { return s_.x[idx & 31]; }
  void set_reg(unsigned idx, uint32_t v) {
    if ((idx & 31) != 0) s_.x[idx & 31] = v;
  }
  uint32_t freg(unsigned idx) const { return s_.f[idx & 31]; }
  void set_freg(unsigned idx, uint32_t v) { s_.f[idx & 31] = v; }
  uint32_t priv() const { return s_.priv; }
  uint64_t retired() const { return retired_; }
  const ArchState& state() const { return s_; }
  const Config& cfg() const { return *cfg_; }
  bool ok() const { return cfg_ok_; }
  // CSR value as a read in M-mode would return it, without side effects or checks; counters
  // read from the DUT give the model's last known value. False if the CSR does not exist.
  bool csr_peek(uint32_t addr, uint32_t* val) const;
  // Writes a CSR as an M-mode write would (WARL rules, locks), without an instruction (unit tests
  // set up PMP entries with it). False if the CSR does not exist.
  bool csr_poke(uint32_t addr, uint32_t val);
  const std::vector<DevStore>& dev_stores() const { return dev_stores_; }
  void clear_dev_stores() { dev_stores_.clear(); }

  // Debug mode (ib_ref_debug.cpp): what a debugger changes while the core is halted, and the
  // triggers. The hooks change the state directly: no record, no trap, no counter step.
  // DPC written: the core resumes at pc (bit 0 written as 0).
  void dbg_set_pc(uint32_t pc) { s_.pc = pc & ~1u; }
  // Register access to a GPR (x0: reads 0, a write is ignored).
  void dbg_write_gpr(unsigned idx, uint32_t v) { set_reg(idx, v); }
  // Register access to an FP register: kAbsErrException (nothing changes) without the FP unit
  // or with mstatus.FS = Off (the access moves the value with FMV.W.X / FMV.X.W), else
  // kAbsErrNone; a write makes FS Dirty, as the instruction does.
  uint32_t dbg_write_fpr(unsigned idx, uint32_t v);
  uint32_t dbg_read_fpr(unsigned idx, uint32_t* v) const;
  // Register access to a CSR with M-mode privilege and the effects of csrrw; 0x7b1 is DPC.
  // Returns kAbsErrException (nothing changes) for a CSR that does not exist or a write to a
  // read-only one, else kAbsErrNone.
  uint32_t dbg_csr_write(uint32_t addr, uint32_t val);
  // A read: *exp is the value expected; for values the model takes from the DUT (counters,
  // mip) dut_val is checked as for a CSR instruction and *ok is false when it is not
  // acceptable (last_error() says why).
  uint32_t dbg_csr_read(uint32_t addr, uint32_t dut_val, uint32_t* exp, bool* ok);
  // Memory access of size bytes (1, 2, 4) at addr, M-mode privilege, mstatus.MPRV not applied.
  // kAbsErrException for a misaligned or unmapped address or a PMP denial (no access). A write
  // goes to memory (a device region records a device store instead); a read gives the value in
  // *exp, zero-extended, with *predicted false in device regions (value not modelled). AXI
  // memory reads accept the AXI memory model's byte where a dropped dirty line allows it (the
  // word passed with set_backing32 before, dut_val the DUT's read).
  uint32_t dbg_mem_write(uint32_t addr, unsigned size, uint32_t data);
  uint32_t dbg_mem_read(uint32_t addr, unsigned size, uint32_t dut_val, uint32_t* exp,
                        bool* predicted);
  // Trigger n written over APB (TCTRLn, TADDRn); TCTRLn as read back (HIT included).
  void dbg_trigger_write(unsigned n, uint32_t tctrl, uint32_t taddr);
  uint32_t dbg_trigger_tctrl(unsigned n) const;
  // What the triggers do to the next instruction: 0 nothing, 1 breakpoint exception, 2 halt;
  // *fired the triggers that fire (mask). The model's state does not change.
  unsigned dbg_trigger_predict(uint32_t* fired) const;
  // The DUT halted with cause trigger at dpc: true when the model predicts that halt at its pc
  // (then the fired triggers' HIT bits are set), else false with last_error() set.
  bool dbg_trigger_halt(uint32_t dpc);

 protected:
  // PMP check (ib_ref_pmp.cpp): true when an access of `bytes` bytes at addr with privilege
  // priv is permitted (TOR, NA4, NAPOT, R/W/X, lock, lowest-numbered match, U denied without a
  // match, partial match denied).
  virtual bool pmp_allows(const ArchState& s, uint32_t addr, unsigned bytes, Access acc,
                          uint32_t priv) const;
  // pmpcfg byte after the WARL rules; pmpaddr as read (granularity); an entry's byte range
  // [lo, hi) as 34-bit addresses, false when the entry matches nothing.
  uint8_t pmp_legal_cfg(const ArchState& s, uint8_t val) const;
  // Smepmp truth table: an entry with configuration byte cfg under mseccfg.MML.
  bool pmp_mml_allows(uint8_t cfg, Access acc, bool m_mode) const;
  uint32_t pmp_addr_read(const ArchState& s, unsigned entry) const;
  bool pmp_range(const ArchState& s, unsigned entry, uint64_t* lo, uint64_t* hi) const;

 private:
  // Execution (ib_ref_exec.cpp)
  void exec(ArchState& s, const StepIn& in, StepOut& o) const;
  void exec_insn(ArchState& s, uint32_t insn, unsigned ilen, const StepIn& in, StepOut& o) const;
  // fp: FLW / FSW (the FP register file, word size only)
  void exec_load(ArchState& s, uint32_t insn, const StepIn& in, StepOut& o,
                 bool fp = false) const;
  void exec_store(ArchState& s, uint32_t insn, StepOut& o, bool fp = false) const;
  // FP (ib_ref_fexec.cpp): the FP state is accessible (FP unit present and mstatus.FS not Off);
  // FMADD..FNMADD and OP-FP; false when the encoding is illegal (nothing changed).
  bool fp_on(const ArchState& s) const;
  bool exec_fp(ArchState& s, uint32_t insn, StepOut& o) const;
  void fp_dirty(ArchState& s) const;
  void exec_amo(ArchState& s, uint32_t insn, const StepIn& in, StepOut& o) const;
  void exec_misc_mem(ArchState& s, uint32_t insn, StepOut& o) const;
  void exec_system(ArchState& s, uint32_t insn, unsigned ilen, const StepIn& in,
                   StepOut& o) const;
  bool fetchable(const ArchState& s, uint32_t addr) const;
  bool injected_fault_ok(const StepOut& o, const Retire& dut) const;
  void raise(ArchState& s, StepOut& o, uint32_t cause, uint32_t tval) const;
  uint32_t read_word(uint32_t word_addr) const;
  uint32_t load_word(uint32_t addr, const StepIn& in) const;
  bool dma_recent_old(uint32_t addr, uint8_t value) const;
  bool dma_recent_granule(uint32_t granule) const;

  // Triggers (ib_ref_debug.cpp): mask of the triggers of the kinds `kinds` (TCTRL bits) that
  // match addr at privilege priv on their own terms; the mask that fires after the chains; the
  // check of one address, which raises the breakpoint exception or marks the halt in o.
  uint32_t trig_match(uint32_t kinds, uint32_t addr, uint32_t priv) const;
  uint32_t trig_chain(uint32_t match) const;
  bool trig_take(ArchState& s, StepOut& o, uint32_t kinds, uint32_t addr) const;

  // CSRs (ib_ref_csr.cpp)
  bool csr_exists(uint32_t addr) const;
  bool csr_access_ok(const ArchState& s, uint32_t addr, bool write) const;
  uint32_t csr_read(ArchState& s, uint32_t addr, const StepIn& in, StepOut& o) const;
  void csr_write(ArchState& s, uint32_t addr, uint32_t val, StepOut& o) const;
  uint32_t csr_value(const ArchState& s, uint32_t addr) const;
  bool counter_counting(const ArchState& s, unsigned idx) const;
  void pmp_write_cfg(ArchState& s, unsigned entry, uint8_t val) const;
  bool pmp_addr_locked(const ArchState& s, unsigned entry) const;

  // Traps (ib_ref.cpp)
  void enter_trap(ArchState& s, uint32_t cause, uint32_t tval, bool intr) const;
  void enter_nmi(ArchState& s, uint32_t cause) const;
  void age_counters(ArchState& s) const;
  bool irq_seen(uint32_t bit) const;
  bool irq_seen_value(uint32_t bit, bool value) const;
  bool ext_id_seen(uint32_t id) const;
  bool nmi_seen() const;
  void commit_write(const StepOut& o);
  int check_interrupt(const Retire& dut);

  // Cacheable AXI memory as the D-cache makes it visible (ib_ref_dcache.cpp)
  uint32_t axi_view(const ArchState& s, uint32_t addr, uint32_t word, const StepIn& in) const;
  void dc_store(uint32_t addr);
  void pma_store(const DevStore& d);
  void dc_commit(const StepOut& o);
  void dc_adopt(const Retire& dut, const StepOut& o);
  void dc_reset();

  // Memory
  uint8_t* page(uint32_t addr, bool create);
  const uint8_t* page(uint32_t addr) const;

  const Config* cfg_;
  bool cfg_ok_ = true;
  ArchState s_;
  uint64_t retired_ = 0;
  uint32_t fetch_mask_ = kFetchRegionsDefault;
  uint32_t atomic_mask_ = region_bit(kRegionDtcm) | region_bit(kRegionAxiMem);
  bool fault_injection_ = false;
  static constexpr unsigned kIrqHistory = 8;
  struct IrqSample {
    uint32_t mip = 0;
    uint32_t ext_id = 0;
    uint32_t nmi = 0;
  };
  IrqSample irq_hist_[kIrqHistory];
  unsigned irq_head_ = 0;  // index of the newest sample
  uint64_t cycle_ = 0;     // set_irq calls: the testbench's cycle count
  static constexpr uint64_t kDmaWindow = 16;
  static constexpr size_t kDmaLogMax = 4096;
  struct DmaByte {
    uint32_t addr;
    uint8_t old_value;
    uint64_t cycle;
  };
  std::deque<DmaByte> dma_log_;  // DMA writes of the last kDmaWindow cycles
  uint32_t pma_base_[4] = {};  // PMA_BASEn, PMA_CFGn as written (fields only)
  uint32_t pma_cfg_[4] = {};
  std::unordered_map<uint32_t, std::unique_ptr<uint8_t[]>> mem_;
  std::vector<DevStore> dev_stores_;
  std::string last_error_;
  uint32_t trig_ctrl_[kTriggers] = {};  // TCTRLn as written, HIT as fired
  uint32_t trig_addr_[kTriggers] = {};
  std::unordered_set<uint32_t> dc_dirty_;    // AXI-memory blocks possibly dirty in the D-cache
  std::unordered_set<uint32_t> dc_unknown_;  // AXI-memory bytes: model's or backing value
  bool backing_valid_ = false;
  uint32_t backing_addr_ = 0;
  uint32_t backing_word_ = 0;
  bool fpu_ = true;  // the FP unit (Config::has_fpu unless set_fpu says otherwise)
  bool last_done_valid_ = false;
  FpDone last_done_;
  bool last_fp_valid_ = false;
  unsigned last_fp_op_ = 0;
  unsigned last_fp_rm_ = 0;
  uint32_t last_fp_a_ = 0, last_fp_b_ = 0, last_fp_c_ = 0;
};

}  // namespace ibref

#endif  // IB_REF_H
