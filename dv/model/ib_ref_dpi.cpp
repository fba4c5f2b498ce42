// ib_ref_dpi.cpp: DPI-C functions of the reference model (declared in ib_ref_dpi_pkg.sv).
// One model instance per hart (kInstances; the split-lock pair has two harts): ib_ref_select
// chooses the instance that every following call addresses (instance 0 until it is called).
// An instance is created with the ftl configuration on first use and reconfigured by
// ib_ref_init. Argument types follow the SystemVerilog DPI mapping: int unsigned
// is unsigned int, byte unsigned is unsigned char, longint unsigned is unsigned long long and a
// string result is a const char * that stays valid until the next call of ib_ref_check.
#include <memory>

#include "ib_ref.h"

namespace {

constexpr unsigned kInstances = 2;
std::unique_ptr<ibref::IbRef> g_ref[kInstances];
unsigned g_cur = 0;
// FP fields of the next record passed to ib_ref_check (ib_ref_set_fp_record), zero otherwise.
ibref::Retire g_fp_fields;

ibref::IbRef& ref() {
  if (!g_ref[g_cur]) g_ref[g_cur].reset(new ibref::IbRef(0));
  return *g_ref[g_cur];
}

}  // namespace

extern "C" {

// Instance handle: returns 0, or -1 (and keeps the current instance) when inst is out of range.
int ib_ref_select(unsigned int inst) {
  if (inst >= kInstances) return -1;
  g_cur = inst;
  return 0;
}

void ib_ref_init(int cfg_id) { ref().init(cfg_id); }

void ib_ref_reset(unsigned int boot_pc, unsigned int hart_id) { ref().reset(boot_pc, hart_id); }

void ib_ref_mem_write8(unsigned int addr, unsigned char data) { ref().mem_write8(addr, data); }

unsigned char ib_ref_mem_read8(unsigned int addr) { return ref().mem_read8(addr); }

void ib_ref_dma_write8(unsigned int addr, unsigned char data) { ref().dma_write8(addr, data); }

void ib_ref_set_irq(unsigned int mip_ext, unsigned int ext_id, unsigned int nmi) {
  ref().set_irq(mip_ext, ext_id, nmi);
}

void ib_ref_set_regions(unsigned int fetch_mask, unsigned int atomic_mask) {
  ref().set_regions(fetch_mask, atomic_mask);
}

void ib_ref_set_fault_injection(unsigned int enable) { ref().set_fault_injection(enable != 0); }

void ib_ref_set_backing32(unsigned int addr, unsigned int word) { ref().set_backing32(addr, word); }

int ib_ref_axi_unknown(unsigned int addr) { return ref().axi_unknown(addr) ? 1 : 0; }

int ib_ref_check(unsigned int kind, unsigned int pc, unsigned int insn, unsigned int priv,
                 unsigned int cause, unsigned int tval, unsigned int nmi, unsigned int rd_we,
                 unsigned int rd, unsigned int rd_wdata, unsigned int mem_valid,
                 unsigned int mem_we, unsigned int mem_addr, unsigned int mem_be,
                 unsigned int mem_wdata, unsigned int mem_rdata, unsigned int next_pc,
                 unsigned int dev_rdata_valid, unsigned int dev_rdata) {
  ibref::Retire r;
  r.kind = kind;
  r.pc = pc;
  r.insn = insn;
  r.priv = priv;
  r.cause = cause;
  r.tval = tval;
  r.nmi = nmi;
  r.rd_we = rd_we;
  r.rd = rd;
  r.rd_wdata = rd_wdata;
  r.mem_valid = mem_valid;
  r.mem_we = mem_we;
  r.mem_addr = mem_addr;
  r.mem_be = mem_be;
  r.mem_wdata = mem_wdata;
  r.mem_rdata = mem_rdata;
  r.next_pc = next_pc;
  r.frd_we = g_fp_fields.frd_we;
  r.frd = g_fp_fields.frd;
  r.frd_wdata = g_fp_fields.frd_wdata;
  r.fp_late = g_fp_fields.fp_late;
  r.fp_tag = g_fp_fields.fp_tag;
  r.fflags = g_fp_fields.fflags;
  g_fp_fields = ibref::Retire();
  return ref().check(r, dev_rdata_valid != 0, dev_rdata);
}

void ib_ref_set_fp_record(unsigned int frd_we, unsigned int frd, unsigned int frd_wdata,
                          unsigned int fp_late, unsigned int fp_tag, unsigned int fflags) {
  g_fp_fields.frd_we = frd_we;
  g_fp_fields.frd = frd;
  g_fp_fields.frd_wdata = frd_wdata;
  g_fp_fields.fp_late = fp_late;
  g_fp_fields.fp_tag = fp_tag;
  g_fp_fields.fflags = fflags;
}

int ib_ref_fp_done(unsigned int* frd, unsigned int* value, unsigned int* flags) {
  ibref::FpDone d;
  const bool v = ref().last_fp_done(&d);
  *frd = d.frd;
  *value = d.value;
  *flags = d.flags;
  return v ? 1 : 0;
}

int ib_ref_last_fp_op(unsigned int* op, unsigned int* rm, unsigned int* a, unsigned int* b,
                      unsigned int* c) {
  unsigned o = 0, m = 0;
  uint32_t x = 0, y = 0, z = 0;
  const bool v = ref().last_fp_op(&o, &m, &x, &y, &z);
  *op = o;
  *rm = m;
  *a = x;
  *b = y;
  *c = z;
  return v ? 1 : 0;
}

void ib_ref_set_fpu(unsigned int present) { ref().set_fpu(present != 0); }

int ib_ref_has_fpu() { return ref().has_fpu() ? 1 : 0; }

unsigned int ib_ref_get_freg(unsigned int idx) { return ref().freg(idx); }

int ib_ref_dbg_write_fpr(unsigned int idx, unsigned int val) {
  return static_cast<int>(ref().dbg_write_fpr(idx, val));
}

int ib_ref_dbg_read_fpr(unsigned int idx, unsigned int* val) {
  uint32_t v = 0;
  const uint32_t err = ref().dbg_read_fpr(idx, &v);
  *val = v;
  return static_cast<int>(err);
}

const char* ib_ref_last_error() { return ref().last_error().c_str(); }

unsigned int ib_ref_get_pc() { return ref().pc(); }

unsigned int ib_ref_get_reg(unsigned int idx) { return ref().reg(idx); }

unsigned long long ib_ref_retired() { return ref().retired(); }

unsigned int ib_ref_csr_peek(unsigned int addr) {
  uint32_t v = 0;
  return ref().csr_peek(addr, &v) ? v : 0u;
}

unsigned int ib_ref_get_priv() { return ref().priv(); }
int ib_ref_pmp_entry(unsigned int addr, unsigned int bytes) {
  return ref().pmp_match_entry(addr, bytes);
}

// Debug mode (doc/refmodel.rst, Debug mode)
void ib_ref_dbg_set_pc(unsigned int pc) { ref().dbg_set_pc(pc); }

void ib_ref_dbg_write_gpr(unsigned int idx, unsigned int val) { ref().dbg_write_gpr(idx, val); }

int ib_ref_dbg_csr_write(unsigned int addr, unsigned int val) {
  return static_cast<int>(ref().dbg_csr_write(addr, val));
}

int ib_ref_dbg_csr_read(unsigned int addr, unsigned int dut_val, unsigned int* exp,
                        unsigned int* ok) {
  bool good = true;
  uint32_t e = 0;
  const uint32_t err = ref().dbg_csr_read(addr, dut_val, &e, &good);
  *exp = e;
  *ok = good ? 1u : 0u;
  return static_cast<int>(err);
}

int ib_ref_dbg_mem_write(unsigned int addr, unsigned int size, unsigned int data) {
  return static_cast<int>(ref().dbg_mem_write(addr, size, data));
}

int ib_ref_dbg_mem_read(unsigned int addr, unsigned int size, unsigned int dut_val,
                        unsigned int* exp, unsigned int* predicted) {
  bool p = false;
  uint32_t e = 0;
  const uint32_t err = ref().dbg_mem_read(addr, size, dut_val, &e, &p);
  *exp = e;
  *predicted = p ? 1u : 0u;
  return static_cast<int>(err);
}

void ib_ref_dbg_trigger_write(unsigned int n, unsigned int tctrl, unsigned int taddr) {
  ref().dbg_trigger_write(n, tctrl, taddr);
}

unsigned int ib_ref_dbg_trigger_tctrl(unsigned int n) { return ref().dbg_trigger_tctrl(n); }

int ib_ref_dbg_trigger_predict(unsigned int* fired) {
  uint32_t f = 0;
  const unsigned what = ref().dbg_trigger_predict(&f);
  *fired = f;
  return static_cast<int>(what);
}

int ib_ref_dbg_trigger_halt(unsigned int dpc) { return ref().dbg_trigger_halt(dpc) ? 1 : 0; }

}  // extern "C"
