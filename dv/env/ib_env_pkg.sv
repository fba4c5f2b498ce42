// ib_env_pkg: the top-level verification environment (scoreboards, coverage, loader, monitors).
package ib_env_pkg;

  import ib_fault_pkg::*;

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
