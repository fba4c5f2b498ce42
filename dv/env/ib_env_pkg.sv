// ib_env_pkg: the top-level verification environment (scoreboards, coverage, loader, monitors).
package ib_env_pkg;

  import ib_fault_pkg::*;

  // Reference-model instance of a port set (the split-lock pair in split mode has one model
  // instance per complex, ib_ref_select). Instance 0 is selected whenever simulation time can
  // pass: a component of port set k selects k around its calls, with no time passing, and
  // restores the previous instance (ib_ref_enter, ib_ref_leave nest).
  int unsigned ib_ref_cur = 0;

  function automatic int unsigned ib_ref_enter(int unsigned inst);
    int unsigned prev = ib_ref_cur;
    if (inst != prev) begin
      void'(ib_ref_dpi_pkg::ib_ref_select(inst));
      ib_ref_cur = inst;
    end
    return prev;
  endfunction

  function automatic void ib_ref_leave(int unsigned prev);
    void'(ib_ref_enter(prev));
  endfunction

  function automatic int unsigned ib_ref_get_reg_at(int unsigned inst, int unsigned idx);
    int unsigned p = ib_ref_enter(inst);
    int unsigned v = ib_ref_dpi_pkg::ib_ref_get_reg(idx);
    ib_ref_leave(p);
    return v;
  endfunction

  function automatic byte unsigned ib_ref_mem_read8_at(int unsigned inst, int unsigned addr);
    int unsigned  p = ib_ref_enter(inst);
    byte unsigned v = ib_ref_dpi_pkg::ib_ref_mem_read8(addr);
    ib_ref_leave(p);
    return v;
  endfunction

  function automatic void ib_ref_mem_write8_at(int unsigned inst, int unsigned addr,
                                               byte unsigned data);
    int unsigned p = ib_ref_enter(inst);
    ib_ref_dpi_pkg::ib_ref_mem_write8(addr, data);
    ib_ref_leave(p);
  endfunction

  function automatic void ib_ref_dma_write8_at(int unsigned inst, int unsigned addr,
                                               byte unsigned data);
    int unsigned p = ib_ref_enter(inst);
    ib_ref_dpi_pkg::ib_ref_dma_write8(addr, data);
    ib_ref_leave(p);
  endfunction

  function automatic int ib_ref_axi_unknown_at(int unsigned inst, int unsigned addr);
    int unsigned p = ib_ref_enter(inst);
    int          v = ib_ref_dpi_pkg::ib_ref_axi_unknown(addr);
    ib_ref_leave(p);
    return v;
  endfunction

  function automatic void ib_ref_set_backing32_at(int unsigned inst, int unsigned addr,
                                                  int unsigned word);
    int unsigned p = ib_ref_enter(inst);
    ib_ref_dpi_pkg::ib_ref_set_backing32(addr, word);
    ib_ref_leave(p);
  endfunction

  function automatic int unsigned ib_ref_csr_peek_at(int unsigned inst, int unsigned addr);
    int unsigned p = ib_ref_enter(inst);
    int unsigned v = ib_ref_dpi_pkg::ib_ref_csr_peek(addr);
    ib_ref_leave(p);
    return v;
  endfunction

  function automatic int unsigned ib_ref_get_priv_at(int unsigned inst);
    int unsigned p = ib_ref_enter(inst);
    int unsigned v = ib_ref_dpi_pkg::ib_ref_get_priv();
    ib_ref_leave(p);
    return v;
  endfunction

  `include "ib_tb_vifs.sv"
  `include "ib_secded_model.sv"
  `include "ib_mem_image.sv"
  `include "ib_insn_info.sv"
  `include "ib_tcm_loader.sv"
  `include "ib_smepmp_cov.sv"
  `include "ib_coverage.sv"
  `include "ib_fp_cov.sv"
  `include "ib_dbg_cov.sv"
  `include "ib_dma_scoreboard.sv"
  `include "ib_dma_write_monitor.sv"
  `include "ib_excl_ref_monitor.sv"
  `include "ib_axi_peer_ref.sv"
  `include "ib_dc_checker.sv"
  `include "ib_local_monitor.sv"
  `include "ib_fault_model.sv"
  `include "ib_ifetch_monitor.sv"
  `include "ib_ifetch_region_monitor.sv"
  `include "ib_err_event_monitor.sv"
  `include "ib_scoreboard.sv"
  `include "ib_dtcm_wait_monitor.sv"
  `include "ib_branch_monitor.sv"
  `include "ib_nmi_stim.sv"
  `include "ib_irq_model.sv"
  `include "ib_irq_checker.sv"
  `include "ib_irq_stim.sv"
  `include "ib_fault_ref.sv"
  `include "ib_fault_checker.sv"
  `include "ib_fault_axi_tmo.sv"
  `include "ib_trace_monitor.sv"
  `include "ib_trace_cov.sv"
  `include "ib_env.sv"

endpackage : ib_env_pkg
