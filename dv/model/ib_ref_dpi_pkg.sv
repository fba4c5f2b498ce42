// ib_ref_dpi_pkg: DPI-C imports of the Ibadan-CPU ISA reference model (dv/model, C++).
// The testbench loads the program into the model (ib_ref_mem_write8), resets it with the DUT,
// reports each cycle's interrupt inputs (ib_ref_set_irq) and DMA writes (ib_ref_dma_write8), and
// passes every retirement record, slot 0 before slot 1, to ib_ref_check. A non-zero result is a
// mismatch; ib_ref_last_error() describes it. doc/refmodel.rst gives the full contract.
package ib_ref_dpi_pkg;

  // Instance handle: the model instance (0 or 1, one per hart) that every following call
  // addresses; instance 0 until it is called. Returns 0, or -1 for an instance out of range.
  import "DPI-C" function int ib_ref_select(input int unsigned inst);
  // Selects the configuration and resets the model: 0 = ftl, 1 = channel.
  import "DPI-C" function void ib_ref_init(input int cfg_id);
  // Architectural reset: pc = boot_pc, M-mode, CSR reset values; memory is kept.
  import "DPI-C" function void ib_ref_reset(
    input int unsigned boot_pc,
    input int unsigned hart_id
  );
  // Model memory (program and data loading, final-state comparison).
  import "DPI-C" function void ib_ref_mem_write8(
    input int unsigned  addr,
    input byte unsigned data
  );
  import "DPI-C" function byte unsigned ib_ref_mem_read8(input int unsigned addr);
  // A byte written into a TCM by the AXI slave port: memory plus LR/SC reservation clear.
  import "DPI-C" function void ib_ref_dma_write8(
    input int unsigned  addr,
    input byte unsigned data
  );
  // Interrupt inputs as driven to the core, once per cycle before that cycle's checks:
  // mip_ext bit 3 MSIP, 7 MTIP, 11 MEIP; ext_id the presented source number; nmi the request.
  import "DPI-C" function void ib_ref_set_irq(
    input int unsigned mip_ext,
    input int unsigned ext_id,
    input int unsigned nmi
  );
  // Regions that may be fetched from and that take AMO / LR / SC, as masks of bit
  // (1 << ib_pkg::ib_region_e). Defaults: fetch from ITCM only, atomics in DTCM and AXI memory.
  import "DPI-C" function void ib_ref_set_regions(
    input int unsigned fetch_mask,
    input int unsigned atomic_mask
  );
  // Non-zero while the testbench injects errors (ECC, bus errors, timeouts): an access fault the
  // DUT reports at the address the instruction accesses is then accepted. Default 0.
  import "DPI-C" function void ib_ref_set_fault_injection(input int unsigned enable);
  // Before the check of a read of AXI memory: the AXI memory model's word at addr (aligned). A
  // byte whose dirty cached copy may have been dropped (cbo.inval, invalidate-all, reset) or that
  // a disabled D-cache bypasses may return this value instead of the model's.
  import "DPI-C" function void ib_ref_set_backing32(
    input int unsigned addr,
    input int unsigned word
  );
  // Checks one retirement record (ib_pkg::ib_retire_t fields) and advances the model.
  // dev_rdata_valid / dev_rdata: the device bus read data seen by the bus monitor for a load
  // from a device region (lane-aligned 32-bit word). Returns 0 on match.
  import "DPI-C" function int ib_ref_check(
    input int unsigned kind,
    input int unsigned pc,
    input int unsigned insn,
    input int unsigned priv,
    input int unsigned cause,
    input int unsigned tval,
    input int unsigned nmi,
    input int unsigned rd_we,
    input int unsigned rd,
    input int unsigned rd_wdata,
    input int unsigned mem_valid,
    input int unsigned mem_we,
    input int unsigned mem_addr,
    input int unsigned mem_be,
    input int unsigned mem_wdata,
    input int unsigned mem_rdata,
    input int unsigned next_pc,
    input int unsigned dev_rdata_valid,
    input int unsigned dev_rdata
  );
  // FP fields of the next record passed to ib_ref_check (ib_pkg::ib_retire_t frd_we .. fflags);
  // without this call they are zero. Valid for the next ib_ref_check only.
  import "DPI-C" function void ib_ref_set_fp_record(
    input int unsigned frd_we,
    input int unsigned frd,
    input int unsigned frd_wdata,
    input int unsigned fp_late,
    input int unsigned fp_tag,
    input int unsigned fflags
  );
  // After ib_ref_check of a record with fp_late: 1 and the completion record the model expects
  // for it (FP register, value, flags); 0 when the record owes none.
  import "DPI-C" function int ib_ref_fp_done(
    output int unsigned frd,
    output int unsigned value,
    output int unsigned flags
  );
  // After ib_ref_check: 1 when the record was an FP-unit op, with its operation (ib_ref_fp's
  // operation codes, those of ib_fpu_pkg::ib_fpu_op_e), resolved rounding mode and operands.
  import "DPI-C" function int ib_ref_last_fp_op(
    output int unsigned op,
    output int unsigned rm,
    output int unsigned a,
    output int unsigned b,
    output int unsigned c
  );
  // The FP unit present (default: the configuration's HasFpu) or absent (F illegal, misa.F and
  // mstatus.FS zero); call after ib_ref_init.
  import "DPI-C" function void ib_ref_set_fpu(input int unsigned present);
  import "DPI-C" function int ib_ref_has_fpu();
  // FP register idx of the model; a debugger's abstract write and read of it: the ERR expected
  // (0, or 3 without the FP unit or with mstatus.FS = Off); a write makes FS Dirty.
  import "DPI-C" function int unsigned ib_ref_get_freg(input int unsigned idx);
  import "DPI-C" function int ib_ref_dbg_write_fpr(
    input int unsigned idx,
    input int unsigned val
  );
  import "DPI-C" function int ib_ref_dbg_read_fpr(
    input  int unsigned idx,
    output int unsigned val
  );
  // Non-zero when a read of the AXI-memory byte may return the model's or the AXI memory model's
  // value (dirty data possibly dropped); the model's byte is then not known to be in memory.
  import "DPI-C" function int ib_ref_axi_unknown(input int unsigned addr);
  // One-line description of the last mismatch (pc, field, expected, got).
  import "DPI-C" function string ib_ref_last_error();
  import "DPI-C" function int unsigned ib_ref_get_pc();
  import "DPI-C" function int unsigned ib_ref_get_reg(input int unsigned idx);
  // CSR value as an M-mode read would see it in the model (0 for a CSR that does not exist),
  // and the model's privilege (0 U, 3 M): the state after the last checked record.
  import "DPI-C" function int unsigned ib_ref_csr_peek(input int unsigned addr);
  import "DPI-C" function int unsigned ib_ref_get_priv();
  // PMP entry deciding an access (index; -1 no match; -2 partial match), the model's state.
  import "DPI-C" function int ib_ref_pmp_entry(
    input int unsigned addr,
    input int unsigned bytes
  );
  // Instructions retired by the model since reset.
  import "DPI-C" function longint unsigned ib_ref_retired();

  // Debug mode: what abstract commands change while the core is halted, and the triggers.
  // DPC written by the debugger: the model continues at pc.
  import "DPI-C" function void ib_ref_dbg_set_pc(input int unsigned pc);
  // Register access to GPR idx (x0 ignored).
  import "DPI-C" function void ib_ref_dbg_write_gpr(
    input int unsigned idx,
    input int unsigned val
  );
  // Register access to a CSR (M-mode, csrrw effects; 0x7b1 is DPC): the ABSSTATUS.ERR the model
  // expects (0, or 3 for a missing CSR or a read-only write). A read returns the expected value
  // in exp; for values taken from the DUT (counters, mip) ok = 0 when dut_val is not acceptable.
  import "DPI-C" function int ib_ref_dbg_csr_write(
    input int unsigned addr,
    input int unsigned val
  );
  import "DPI-C" function int ib_ref_dbg_csr_read(
    input  int unsigned addr,
    input  int unsigned dut_val,
    output int unsigned exp,
    output int unsigned ok
  );
  // Memory access of size bytes (1, 2, 4): the expected ERR (0, or 3 misaligned, unmapped, PMP).
  // A read returns the expected value (zero-extended) with predicted = 0 in device regions.
  import "DPI-C" function int ib_ref_dbg_mem_write(
    input int unsigned addr,
    input int unsigned size,
    input int unsigned data
  );
  import "DPI-C" function int ib_ref_dbg_mem_read(
    input  int unsigned addr,
    input  int unsigned size,
    input  int unsigned dut_val,
    output int unsigned exp,
    output int unsigned predicted
  );
  // Trigger n written over APB; TCTRLn as the model expects it read (HIT included).
  import "DPI-C" function void ib_ref_dbg_trigger_write(
    input int unsigned n,
    input int unsigned tctrl,
    input int unsigned taddr
  );
  import "DPI-C" function int unsigned ib_ref_dbg_trigger_tctrl(input int unsigned n);
  // What the triggers do to the next instruction: 0 nothing, 1 breakpoint exception, 2 halt.
  import "DPI-C" function int ib_ref_dbg_trigger_predict(output int unsigned fired);
  // The DUT halted with cause trigger at dpc: 1 when the model predicts it (sets HIT), else 0
  // with ib_ref_last_error().
  import "DPI-C" function int ib_ref_dbg_trigger_halt(input int unsigned dpc);

endpackage : ib_ref_dpi_pkg
