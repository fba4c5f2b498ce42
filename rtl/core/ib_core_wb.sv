// ib_core_wb: the WB side of the pipeline: commit (ib_commit), the CSR file (ib_csr) and the
// abstract-command engine of debug (ib_dbg_abs), which exchange the CSR access, trap entry and
// return, interrupt request and debug CSR signals among themselves.
// Function: instantiates and connects the three units; ib_core connects the rest of the core.
// Latency: that of the units (commit decision in WB, registered redirect, retirement port and
//   acknowledges; CSR read in ME registered into WB, written in WB).
// Handshakes: those of the units (retire_o every cycle; one-cycle pulses per event).
// Combinational from inputs: the outputs the units make combinational (ib_commit: the register-
//   file write, the LSU WB controls and the CSR access of the WB slot; ib_dbg_abs: the decoder
//   input of an abstract command).
module ib_core_wb
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Static configuration, interrupts, timer, cache status, abstract command
    input  logic                      [    31:0]       boot_addr_i,
    input  logic                      [    31:0]       hart_id_i,
    input  logic                      [    63:0]       mtime_i,
    input  ib_irq_t                                    irq_i,
    input  ib_cache_sts_t                              cache_sts_i,
    input  ib_abs_cmd_t                                dbg_abs_cmd_i,
    // WB stage (flush applied) and the memory uop in ME under way
    input  logic                      [     1:0]       wb_v_i,
    input  ib_pipe_t                  [     1:0]       wb_i,
    input  logic                      [    31:0]       wb_mul_i,
    input  logic                      [    31:0]       wb_fpu_i,
    input  logic                                       me_mem_valid_i,
    // LSU, WB side
    output logic                                       lsu_wb_valid_o,
    output logic                                       lsu_wb_commit_o,
    output logic                                       lsu_resv_clear_o,
    input  logic                                       lsu_wb_exc_i,
    input  ib_exc_cause_e                              lsu_wb_exc_cause_i,
    input  logic                      [    31:0]       lsu_wb_exc_tval_i,
    input  logic                      [    31:0]       lsu_wb_result_i,
    input  logic                                       lsu_wb_noint_i,
    input  logic                                       lsu_wb_mem_valid_i,
    input  logic                                       lsu_wb_mem_we_i,
    input  logic                      [    31:0]       lsu_wb_mem_addr_i,
    input  logic                      [     3:0]       lsu_wb_mem_be_i,
    input  logic                      [    31:0]       lsu_wb_mem_wdata_i,
    input  logic                      [    31:0]       lsu_wb_mem_rdata_i,
    input  logic                                       lsu_wb_bus_err_i,
    // Every store of the core performed (the abstract-command engine's completion)
    input  logic                                       stores_done_i,
    // CSR read of the CSR instruction in ME slot 0
    input  logic                                       csr_rd_valid_i,
    input  logic                      [    11:0]       csr_rd_addr_i,
    input  logic                                       csr_rd_write_i,
    // Performance events
    input  ib_perf_t                                   perf_i,
    output logic                                       perf_intr_o,
    output logic                                       perf_exc_o,
    // Register-file write, commit redirect with its checkpoint, retirement port
    output logic                      [     1:0]       commit_o,
    output logic                      [     1:0]       rf_we_o,
    output logic                      [     1:0][ 4:0] rf_waddr_o,
    output logic                      [     1:0][31:0] rf_wdata_o,
    output logic                                       commit_redirect_valid_o,
    output ib_redirect_t                               commit_redirect_o,
    output ib_rdst_cm_t                                commit_redirect_dst_o,
    output logic                                       commit_ckpt_valid_o,
    output ib_bp_info_t                                commit_ckpt_o,
    output ib_retire_t                [     1:0]       retire_o,
    // Interrupt controller acknowledges and the running-level stack's exception pulse
    output logic                                       irq_ack_o,
    output logic                      [     6:0]       irq_ack_id_o,
    output logic                      [     4:0]       irq_ack_cause_o,
    output logic                                       nmi_ack_o,
    output logic                                       mret_o,
    output logic                                       exc_ack_o,
    // CSR state for the rest of the core: privilege, PMP, menvcfg, cache control, WFI, requests
    output ib_priv_e                                   priv_o,
    output ib_priv_e                                   data_priv_o,
    output ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0]       pmp_entry_o,
    output logic                      [     1:0]       menvcfg_cbie_o,
    output logic                                       menvcfg_cbcfe_o,
    output ib_cache_ctl_t                              cache_ctl_o,
    output logic                                       wfi_commit_o,
    output logic                                       wfi_wake_o,
    output logic                                       intr_valid_o,
    output logic                                       nmi_req_o,
    // Debug mode (ib_dbg_core), triggers, abstract commands
    input  logic                                       dbg_halt_req_i,
    input  ib_dbg_cause_e                              dbg_halt_cause_i,
    input  logic                                       dbg_resume_i,
    input  logic                      [    31:0]       dbg_dpc_i,
    input  logic                                       dbg_step_i,
    input  logic                                       dbg_intr_mask_i,
    input  logic                                       dbg_ebreak_en_i,
    input  logic                                       dbg_halted_i,
    input  logic                                       dbg_count_stop_i,
    output logic                                       dbg_enter_o,
    output ib_dbg_cause_e                              dbg_enter_cause_o,
    output logic                      [    31:0]       dbg_enter_pc_o,
    output ib_trig_hit_t                               dbg_trig_fire_o,
    output ib_abs_rsp_t                                dbg_abs_rsp_o,
    output logic                                       abs_insn_valid_o,
    output ib_finstr_t                                 abs_insn_o,
    input  logic                                       abs_insn_take_i,
    // RV32F state (ib_csr): FP-unit flags and the Dirty pulse in, FS Off and frm out
    input  logic                      [     4:0]       fp_fflags_i,
    input  logic                                       fp_dirty_i,
    output logic                                       fs_off_o,
    output logic                      [     2:0]       frm_o
);

  // Signals among the three units: CSR access of the WB slot, trap entry and return, CSR state
  // for commit, interrupt request, debug-only CSRs and the abstract command's WB view.
  logic              abs_csr_hit;
  logic       [31:0] abs_csr_rdata;
  logic              abs_exc;
  logic              abs_wb;
  logic       [11:0] csr_addr;
  logic              csr_commit;
  logic              csr_flush;
  logic              csr_illegal;
  ib_csr_op_e        csr_op;
  logic       [31:0] csr_rdata;
  logic       [31:0] csr_src;
  logic              csr_valid;
  logic              csr_write;
  logic              fence_i_commit;
  logic       [ 1:0] instret;
  logic       [ 4:0] intr_cause;
  logic       [ 7:0] intr_code;
  logic       [ 6:0] intr_ext_id;
  logic       [31:0] mepc;
  logic       [31:0] mnepc;
  logic              mnret;
  logic              mret;
  logic       [31:0] mtvec;
  logic       [31:0] nmi_epc;
  logic              nmi_valid;
  logic       [31:0] trap_cause;
  logic       [31:0] trap_epc;
  logic       [31:0] trap_tval;
  logic              trap_valid;
  logic              tw;

  ib_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .boot_addr_i            (boot_addr_i),
      .wb_v_i                 (wb_v_i),
      .wb_i                   (wb_i),
      .wb_mul_i               (wb_mul_i),
      .wb_fpu_i               (wb_fpu_i),
      .me_mem_valid_i         (me_mem_valid_i),
      .lsu_wb_valid_o         (lsu_wb_valid_o),
      .lsu_wb_commit_o        (lsu_wb_commit_o),
      .lsu_resv_clear_o       (lsu_resv_clear_o),
      .lsu_wb_exc_i           (lsu_wb_exc_i),
      .lsu_wb_exc_cause_i     (lsu_wb_exc_cause_i),
      .lsu_wb_exc_tval_i      (lsu_wb_exc_tval_i),
      .lsu_wb_result_i        (lsu_wb_result_i),
      .lsu_wb_noint_i         (lsu_wb_noint_i),
      .lsu_wb_mem_valid_i     (lsu_wb_mem_valid_i),
      .lsu_wb_mem_we_i        (lsu_wb_mem_we_i),
      .lsu_wb_mem_addr_i      (lsu_wb_mem_addr_i),
      .lsu_wb_mem_be_i        (lsu_wb_mem_be_i),
      .lsu_wb_mem_wdata_i     (lsu_wb_mem_wdata_i),
      .lsu_wb_mem_rdata_i     (lsu_wb_mem_rdata_i),
      .priv_i                 (priv_o),
      .tw_i                   (tw),
      .mtvec_i                (mtvec),
      .mepc_i                 (mepc),
      .mnepc_i                (mnepc),
      .intr_valid_i           (intr_valid_o),
      .intr_code_i            (intr_code),
      .intr_cause_i           (intr_cause),
      .intr_ext_id_i          (intr_ext_id),
      .nmi_req_i              (nmi_req_o),
      .csr_valid_o            (csr_valid),
      .csr_addr_o             (csr_addr),
      .csr_op_o               (csr_op),
      .csr_write_o            (csr_write),
      .csr_src_o              (csr_src),
      .csr_commit_o           (csr_commit),
      .csr_rdata_i            (csr_rdata),
      .csr_illegal_i          (csr_illegal),
      .csr_flush_i            (csr_flush),
      .trap_valid_o           (trap_valid),
      .trap_cause_o           (trap_cause),
      .trap_epc_o             (trap_epc),
      .trap_tval_o            (trap_tval),
      .nmi_valid_o            (nmi_valid),
      .nmi_epc_o              (nmi_epc),
      .mret_o                 (mret),
      .mnret_o                (mnret),
      .instret_o              (instret),
      .commit_o               (commit_o),
      .rf_we_o                (rf_we_o),
      .rf_waddr_o             (rf_waddr_o),
      .rf_wdata_o             (rf_wdata_o),
      .commit_redirect_valid_o(commit_redirect_valid_o),
      .commit_redirect_o      (commit_redirect_o),
      .commit_redirect_dst_o  (commit_redirect_dst_o),
      .retire_o               (retire_o),
      .irq_ack_o              (irq_ack_o),
      .irq_ack_id_o           (irq_ack_id_o),
      .irq_ack_cause_o        (irq_ack_cause_o),
      .nmi_ack_o              (nmi_ack_o),
      .mret_done_o            (mret_o),
      .fence_i_o              (fence_i_commit),
      .redirect_ckpt_valid_o  (commit_ckpt_valid_o),
      .redirect_ckpt_o        (commit_ckpt_o),
      .perf_intr_o            (perf_intr_o),
      .perf_exc_o             (perf_exc_o),
      .wfi_o                  (wfi_commit_o),
      .exc_ack_o              (exc_ack_o),
      .menvcfg_cbie_i         (menvcfg_cbie_o),
      .menvcfg_cbcfe_i        (menvcfg_cbcfe_o),
      .dbg_halt_req_i         (dbg_halt_req_i),
      .dbg_halt_cause_i       (dbg_halt_cause_i),
      .dbg_resume_i           (dbg_resume_i),
      .dbg_dpc_i              (dbg_dpc_i),
      .dbg_step_i             (dbg_step_i),
      .dbg_intr_mask_i        (dbg_intr_mask_i),
      .dbg_ebreak_en_i        (dbg_ebreak_en_i),
      .dbg_enter_o            (dbg_enter_o),
      .dbg_enter_cause_o      (dbg_enter_cause_o),
      .dbg_enter_pc_o         (dbg_enter_pc_o),
      .dbg_mode_i             (dbg_halted_i),
      .dbg_abs_wb_o           (abs_wb),
      .dbg_abs_exc_o          (abs_exc),
      .dbg_trig_fire_o        (dbg_trig_fire_o)
  );
  ib_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .mtime_i      (mtime_i),
      .irq_i        (irq_i),
      .rd_valid_i   (csr_rd_valid_i),
      .rd_addr_i    (csr_rd_addr_i),
      .rd_write_i   (csr_rd_write_i),
      .csr_valid_i  (csr_valid),
      .csr_addr_i   (csr_addr),
      .csr_op_i     (csr_op),
      .csr_write_i  (csr_write),
      .csr_src_i    (csr_src),
      .csr_commit_i (csr_commit),
      .csr_rdata_o  (csr_rdata),
      .csr_illegal_o(csr_illegal),
      .csr_flush_o  (csr_flush),
      .trap_valid_i (trap_valid),
      .trap_cause_i (trap_cause),
      .trap_epc_i   (trap_epc),
      .trap_tval_i  (trap_tval),
      .nmi_valid_i  (nmi_valid),
      .nmi_epc_i    (nmi_epc),
      .mret_i       (mret),
      .mnret_i      (mnret),
      .instret_i    (instret),
      .perf_i       (perf_i),
      .priv_o       (priv_o),
      .tw_o         (tw),
      .mtvec_o      (mtvec),
      .mepc_o       (mepc),
      .mnepc_o      (mnepc),
      .intr_valid_o (intr_valid_o),
      .intr_code_o  (intr_code),
      .intr_cause_o (intr_cause),
      .intr_ext_id_o(intr_ext_id),
      .nmi_req_o    (nmi_req_o),
      .fence_i_i    (fence_i_commit),
      .cache_ctl_o  (cache_ctl_o),
      .cache_sts_i  (cache_sts_i),
      .wfi_wake_o   (wfi_wake_o),
      .pmp_entry_o  (pmp_entry_o),
      .data_priv_o  (data_priv_o),
      .cbie_o       (menvcfg_cbie_o),
      .cbcfe_o      (menvcfg_cbcfe_o),
      .count_stop_i (dbg_count_stop_i),
      .dbg_mode_i   (dbg_halted_i),
      .dbg_hit_i    (abs_csr_hit),
      .dbg_rdata_i  (abs_csr_rdata),
      .fp_fflags_i  (fp_fflags_i),
      .fp_dirty_i   (fp_dirty_i),
      .fs_off_o     (fs_off_o),
      .frm_o        (frm_o)
  );
  ib_dbg_abs #(
      .Cfg(Cfg)
  ) u_dbg_abs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_i        (dbg_abs_cmd_i),
      .rsp_o        (dbg_abs_rsp_o),
      .halted_i     (dbg_halted_i),
      .dpc_i        (dbg_dpc_i),
      .insn_valid_o (abs_insn_valid_o),
      .insn_o       (abs_insn_o),
      .insn_take_i  (abs_insn_take_i),
      .wb_valid_i   (abs_wb),
      .wb_exc_i     (abs_exc),
      .wb_bus_err_i (lsu_wb_valid_o && lsu_wb_exc_i && lsu_wb_bus_err_i),
      .csr_rd_addr_i(csr_rd_addr_i),
      .csr_rd_hit_o (abs_csr_hit),
      .csr_rd_data_o(abs_csr_rdata),
      .csr_we_i     (csr_commit && csr_write && !csr_illegal && (csr_op == CSR_OP_RW)),
      .csr_wr_addr_i(csr_addr),
      .csr_wr_data_i(csr_src),
      .stores_done_i(stores_done_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A trap entry, an NMI entry and a return never commit in the same cycle.
  a_one_trap_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {trap_valid, nmi_valid, mret, mnret}
  ));
  a_redirect_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(commit_redirect_valid_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_core_wb
