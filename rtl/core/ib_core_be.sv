// ib_core_be: the back end of the pipeline (EX, ME, WB): the EX stage (ib_ex_stage: ALUs,
//   branch units, multiplier, divider, the LSU's EX operands, the ME register), the load-store
//   unit (ib_lsu), the ME view and WB register (ib_me_stage), the WB side (ib_core_wb: commit,
//   CSR file, abstract commands) and, with HasFpu, the FP issue, unit and completion
//   (ib_core_fp).
// Latency: that of the stages (the pipeline chapter); the ME results forward to EX from the ME
//   register, the WB results from the register-file write port; the redirects of EX and commit
//   and the predictor update are registered one-cycle pulses.
// Handshakes: IS offers is_valid_i, EX takes it with ex_ready_o; memory ports valid/gnt (TCM,
//   D-cache, drain) and valid/ready (device) as in the interface contract; retire_o is valid
//   every cycle; the interrupt-controller acknowledges are registered one-cycle pulses.
module ib_core_be
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter  ib_cfg_t     Cfg           = IbCfgDefault,
    parameter  type         tcm_req_t     = ib_tcm_req_t,
    parameter  type         mem_rsp_t     = ib_mem_rsp_t,
    parameter  type         dev_req_t     = ib_dev_req_t,
    parameter  type         dev_rsp_t     = ib_dev_rsp_t,
    parameter  type         dcs_req_t     = ib_dcache_pkg::dcs_req_t,
    parameter  type         dcs_rsp_t     = ib_dcache_pkg::dcs_rsp_t,
    parameter  type         dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t,
    localparam int unsigned PmpW          = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Static configuration, machine time, interrupts, cache status, abstract command
    input  logic                      [    31:0]       hart_id_i,
    input  logic                      [    31:0]       boot_addr_i,
    input  logic                      [    63:0]       mtime_i,
    input  ib_irq_t                                    irq_i,
    input  ib_cache_sts_t                              cache_sts_i,
    input  ib_abs_cmd_t                                dbg_abs_cmd_i,
    // Issue: offered pair, taken by EX; destinations in EX, ME and WB; register-file writes
    input  logic                      [     1:0]       is_valid_i,
    input  ib_issue_t                 [     1:0]       is_i,
    output logic                                       ex_ready_o,
    output ib_dst_t                   [     1:0]       ex_dst_o,
    output ib_dst_t                   [     1:0]       me_dst_o,
    output ib_dst_t                   [     1:0]       wb_dst_o,
    output logic                      [     1:0]       rf_we_o,
    output logic                      [     1:0][ 4:0] rf_waddr_o,
    output logic                      [     1:0][31:0] rf_wdata_o,
    // ME and WB valids (speculation state of fetch)
    output logic                      [     1:0]       me_v_o,
    output logic                      [     1:0]       wb_v_o,
    // Flushes (commit redirect asserted: EX, ME, WB and the LSU's speculation); the memory uop in
    // ME is the oldest and no interrupt is requested
    input  logic                                       ex_flush_i,
    input  logic                                       lsu_flush_i,
    input  logic                                       me_oldest_i,
    // Commit redirect and checkpoint, EX redirect and the branch-predictor update
    output logic                                       commit_redirect_valid_o,
    output ib_redirect_t                               commit_redirect_o,
    output ib_rdst_cm_t                                commit_redirect_dst_o,
    output logic                                       commit_ckpt_valid_o,
    output ib_bp_info_t                                commit_ckpt_o,
    output logic                                       ex_redirect_valid_o,
    output ib_redirect_t                               ex_redirect_o,
    output ib_rdst_ex_t                                ex_redirect_dst_o,
    output logic                                       bp_update_valid_o,
    output ib_bp_update_t                              bp_update_o,
    // Debug triggers: the memory uop in EX and its trigger checks
    output logic                                       lsu_ex_valid_o,
    output ib_uop_t                                    lsu_ex_uop_o,
    output logic                      [    31:0]       lsu_ex_rs1_o,
    input  ib_trig_vec_t                               trig_ex_fire_i,
    input  logic                                       trig_ex_halt_i,
    input  logic                      [    31:0]       trig_ex_addr_i,
    output ib_trig_hit_t                               dbg_trig_fire_o,
    // Debug mode (ib_dbg_core) and its entry from WB; abstract-command sequence for decode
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
    output ib_abs_rsp_t                                dbg_abs_rsp_o,
    output logic                                       abs_insn_valid_o,
    output ib_finstr_t                                 abs_insn_o,
    input  logic                                       abs_insn_take_i,
    // Privilege, PMP entries, interrupt and NMI requests, WFI commit and wake-up; the store
    // buffer is empty and the FP unit idle (the clock may stop)
    output ib_priv_e                                   priv_o,
    output ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0]       pmp_entry_o,
    output logic                                       intr_valid_o,
    output logic                                       nmi_req_o,
    output logic                                       wfi_commit_o,
    output logic                                       wfi_wake_o,
    output logic                                       wfi_idle_o,
    // RV32F: IS slots held by the FP scoreboard, FS Off and the rounding mode for decode
    output logic                      [     1:0]       fp_hold_o,
    output logic                                       fs_off_o,
    output logic                      [     2:0]       frm_o,
    // Retirement port, FP completion records, interrupt-controller acknowledges, cache control
    output ib_retire_t                [     1:0]       retire_o,
    output ib_fp_done_t                                fp_done_o,
    output logic                                       irq_ack_o,
    output logic                      [     6:0]       irq_ack_id_o,
    output logic                      [     4:0]       irq_ack_cause_o,
    output logic                                       nmi_ack_o,
    output logic                                       mret_o,
    output logic                                       exc_ack_o,
    output ib_cache_ctl_t                              cache_ctl_o,
    // Performance events of the back end, and those of every unit for the counters
    output logic                                       perf_div_busy_o,
    output logic                                       perf_mispredict_o,
    output logic                                       perf_dev_wait_o,
    output logic                                       perf_sb_full_o,
    output logic                                       perf_intr_o,
    output logic                                       perf_exc_o,
    input  ib_perf_t                                   perf_i,
    // Core data ports into the ITCM and DTCM (dropped reads, stale words), the D-cache, the
    // store-buffer drain, the device port; AXI slave writes into a TCM (reservation clear)
    output logic                                       itcm_valid_o,
    output tcm_req_t                                   itcm_req_o,
    input  logic                                       itcm_gnt_i,
    input  logic                                       itcm_rsp_valid_i,
    input  mem_rsp_t                                   itcm_rsp_i,
    output logic                                       itcm_rd_drop_o,
    input  logic                                       itcm_stale_i,
    output logic                                       dtcm_valid_o,
    output tcm_req_t                                   dtcm_req_o,
    input  logic                                       dtcm_gnt_i,
    input  logic                                       dtcm_rsp_valid_i,
    input  mem_rsp_t                                   dtcm_rsp_i,
    output logic                                       dtcm_rd_drop_o,
    input  logic                                       dtcm_stale_i,
    output logic                                       dc_valid_o,
    // The read without the EX advance and its set and row (early)
    output logic                                       dc_spec_o,
    output dc_row_addr_t                               dc_row_addr_o,
    output tcm_req_t                                   dc_req_o,
    input  logic                                       dc_gnt_i,
    input  logic                                       dc_rsp_valid_i,
    input  mem_rsp_t                                   dc_rsp_i,
    output logic                                       drain_valid_o,
    output tcm_req_t                                   drain_req_o,
    input  logic                                       drain_gnt_i,
    output logic                                       dev_valid_o,
    output dev_req_t                                   dev_req_o,
    input  logic                                       dev_ready_i,
    input  logic                                       dev_rsp_valid_i,
    input  dev_rsp_t                                   dev_rsp_i,
    input  logic                                       dma_wr_valid_i,
    input  ib_dma_wr_t                                 dma_wr_i,
    // D-cache sequenced port, line evictions, posted-store idle; the read in the D-cache's
    // lookup: PMP-denied, of the live uop in ME, which is the oldest
    output logic                                       dcs_valid_o,
    output dcs_req_t                                   dcs_req_o,
    input  logic                                       dcs_gnt_i,
    input  logic                                       dcs_done_i,
    input  dcs_rsp_t                                   dcs_rsp_i,
    input  logic                                       dc_evict_valid_i,
    input  logic                      [    31:0]       dc_evict_addr_i,
    input  logic                                       dc_evict_set_i,
    input  logic                                       dc_wr_idle_i,
    output logic                                       dc_deny_o,
    output logic                                       dc_live_o,
    output logic                                       dc_oldest_o
);

  // ---------------------------------------------------------------------------------------------
  // EX
  // ---------------------------------------------------------------------------------------------
  logic                    ex_adv;
  logic                    me_stall;
  logic       [ 1:0]       ex_me_valid;
  ib_pipe_t   [ 1:0]       ex_me;
  logic       [31:0]       lsu_ex_rs2_d;  // store data: rs2, or the FP register of an FSW
  logic                    me_adv;
  ib_pipe_t   [ 1:0]       me_q;
  ib_pipe_t   [ 1:0]       wb_q;
  logic       [31:0]       wb_mul;
  // RV32F (ib_core_fp; constant without HasFpu) and the retirement records before its fields
  logic       [31:0]       wb_fpu;
  logic       [ 4:0]       fp_fflags;
  logic                    fp_dirty;
  logic       [ 1:0]       wb_commit;
  logic                    fp_idle;  // FP unit idle, no FP output pending (WFI clock stop)
  ib_retire_t [ 1:0]       wb_retire;
  ib_priv_e                data_priv;  // privilege of loads and stores (MPRV)
  logic       [31:0]       lsu_wb_result;  // the LSU's WB result (load data)
  logic       [31:0]       lsu_ex_rs2;  // rs2 of the memory uop (store data but for an FSW)
  logic       [31:0]       mul_result;
  logic       [ 1:0][31:0] me_fwd;
  logic                    fpu_req;
  ib_uop_t                 fpu_uop;
  logic       [31:0]       fpu_rs1;
  logic                    fpu_ready;

  ib_ex_stage #(
      .Cfg(Cfg)
  ) u_ex (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .is_valid_i         (is_valid_i),
      .is_i               (is_i),
      .ex_ready_o         (ex_ready_o),
      .flush_i            (ex_flush_i),
      .me_fwd_i           (me_fwd),
      .wb_fwd_i           (rf_wdata_o),
      .me_stall_i         (me_stall),
      .ex_adv_o           (ex_adv),
      .trig_fire_i        (trig_ex_fire_i),
      .trig_halt_i        (trig_ex_halt_i),
      .trig_addr_i        (trig_ex_addr_i),
      .me_valid_o         (ex_me_valid),
      .me_o               (ex_me),
      .ex_dst_o           (ex_dst_o),
      .lsu_valid_o        (lsu_ex_valid_o),
      .lsu_uop_o          (lsu_ex_uop_o),
      .lsu_rs1_o          (lsu_ex_rs1_o),
      .lsu_rs2_o          (lsu_ex_rs2),
      .mul_result_o       (mul_result),
      .ex_redirect_valid_o(ex_redirect_valid_o),
      .ex_redirect_o      (ex_redirect_o),
      .ex_redirect_dst_o  (ex_redirect_dst_o),
      .bp_update_valid_o  (bp_update_valid_o),
      .bp_update_o        (bp_update_o),
      .perf_div_busy_o    (perf_div_busy_o),
      .perf_mispredict_o  (perf_mispredict_o),
      .fpu_req_o          (fpu_req),
      .fpu_uop_o          (fpu_uop),
      .fpu_rs1_o          (fpu_rs1),
      .fpu_ready_i        (fpu_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // ME and WB stage registers
  // ---------------------------------------------------------------------------------------------
  ib_me_stage u_me (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ex_flush_i),
      .me_valid_i  (ex_me_valid),
      .me_i        (ex_me),
      .mul_result_i(mul_result),
      .me_stall_i  (me_stall),
      .me_adv_o    (me_adv),
      .me_v_o      (me_v_o),
      .me_o        (me_q),
      .me_dst_o    (me_dst_o),
      .wb_v_o      (wb_v_o),
      .wb_o        (wb_q),
      .wb_mul_o    (wb_mul),
      .wb_dst_o    (wb_dst_o)
  );

  assign me_fwd[0] = me_q[0].result;
  assign me_fwd[1] = me_q[1].result;

  // ---------------------------------------------------------------------------------------------
  // RV32F: FP register file, scoreboard, unit, completion (only with HasFpu)
  // ---------------------------------------------------------------------------------------------
  // The FSW data is the FP register read in IS (no forwarding: the FP scoreboard holds the store
  // until its source is written); the retirement records get the FP fields of ib_core_fp.
  if (Cfg.HasFpu) begin : g_fp
    ib_core_fp #(
        .Cfg(Cfg)
    ) u_core_fp (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .is_i           (is_i),
        .is_valid_i     (is_valid_i),
        .ex_ready_i     (ex_ready_o),
        .fp_hold_o      (fp_hold_o),
        .flush_i        (ex_flush_i),
        .ex_redirect_i  (ex_redirect_valid_o),
        .dbg_mode_i     (dbg_halted_i),
        .fpu_req_i      (fpu_req),
        .fpu_uop_i      (fpu_uop),
        .fpu_rs1_i      (fpu_rs1),
        .fpu_ready_o    (fpu_ready),
        .lsu_uop_i      (lsu_ex_uop_o),
        .lsu_rs2_i      (lsu_ex_rs2),
        .lsu_rs2_o      (lsu_ex_rs2_d),
        .me_v_i         (me_v_o),
        .me_i           (me_q),
        .wb_v_i         (wb_v_o),
        .wb_i           (wb_q),
        .commit_i       (wb_commit),
        .lsu_wb_result_i(lsu_wb_result),
        .wb_fpu_o       (wb_fpu),
        .fflags_o       (fp_fflags),
        .dirty_o        (fp_dirty),
        .retire_i       (wb_retire),
        .retire_o       (retire_o),
        .fp_done_o      (fp_done_o),
        .idle_o         (fp_idle)
    );
  end else begin : g_no_fp
    // No FP logic: no uop has FU_FPU or an FP register, so these are never used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_fp;
    assign unused_fp    = ^{fpu_req, fpu_uop, fpu_rs1, wb_commit};
    /* verilator lint_on UNUSEDSIGNAL */
    assign fp_hold_o    = '0;
    assign fpu_ready    = 1'b1;
    assign lsu_ex_rs2_d = lsu_ex_rs2;
    assign wb_fpu       = '0;
    assign fp_fflags    = '0;
    assign fp_dirty     = 1'b0;
    assign retire_o     = wb_retire;
    assign fp_done_o    = '0;
    assign fp_idle      = 1'b1;
  end

  // Memory uop in ME (at most one per pair).
  logic me_lslot;
  logic lsu_me_valid;

  assign me_lslot     = me_q[0].uop.fu != FU_LSU;
  assign lsu_me_valid = me_v_o[me_lslot] && (me_q[me_lslot].uop.fu == FU_LSU);

  // CSR instruction in ME (slot 0 only: it issues alone): read and checked there, registered
  // into WB by ib_csr.
  logic csr_rd_valid;

  assign csr_rd_valid = me_v_o[0] && (me_q[0].uop.fu == FU_CSR) && me_adv;

  // ---------------------------------------------------------------------------------------------
  // Load-store unit
  // ---------------------------------------------------------------------------------------------
  logic                 lsu_wb_valid;
  logic                 lsu_wb_commit;
  logic                 lsu_resv_clear;
  logic                 lsu_wb_exc;
  ib_exc_cause_e        lsu_wb_exc_cause;
  logic          [31:0] lsu_wb_exc_tval;
  logic                 lsu_wb_noint;
  logic                 lsu_me_noint;  // ME: device access, AMO or SC under way
  logic                 lsu_wb_mem_valid;
  logic                 lsu_wb_mem_we;
  logic          [31:0] lsu_wb_mem_addr;
  logic          [ 3:0] lsu_wb_mem_be;
  logic          [31:0] lsu_wb_mem_wdata;
  logic          [31:0] lsu_wb_mem_rdata;
  logic                 lsu_sb_empty;
  // Every store of the core performed: the store buffer empty (a drained TCM store is written)
  // and every store drained to the D-cache written to a unique line or answered on B
  logic                 stores_done;
  // Privilege and menvcfg cache-block fields (commit: U-mode legality of cache-block operations;
  // LSU: whether they are performed and whether a cbo.inval flushes)
  logic                 lsu_priv_user;
  logic          [ 1:0] menvcfg_cbie;
  logic                 menvcfg_cbcfe;
  logic                 lsu_wb_bus_err;  // the WB uop's exception is a bus error

  ib_lsu #(
      .Cfg          (Cfg),
      .tcm_req_t    (tcm_req_t),
      .mem_rsp_t    (mem_rsp_t),
      .dev_req_t    (dev_req_t),
      .dev_rsp_t    (dev_rsp_t),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_lsu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex_valid_i      (lsu_ex_valid_o),
      .ex_uop_i        (lsu_ex_uop_o),
      .ex_rs1_i        (lsu_ex_rs1_o),
      .ex_rs2_i        (lsu_ex_rs2_d),
      .ex_adv_i        (ex_adv),
      .me_valid_i      (lsu_me_valid),
      .me_oldest_i     (me_oldest_i),
      .me_stall_o      (me_stall),
      .me_adv_i        (me_adv),
      .wb_valid_i      (lsu_wb_valid),
      .wb_commit_i     (lsu_wb_commit),
      .wb_exc_o        (lsu_wb_exc),
      .wb_exc_cause_o  (lsu_wb_exc_cause),
      .wb_exc_tval_o   (lsu_wb_exc_tval),
      .wb_result_o     (lsu_wb_result),
      .wb_noint_o      (lsu_wb_noint),
      .wb_mem_valid_o  (lsu_wb_mem_valid),
      .wb_mem_we_o     (lsu_wb_mem_we),
      .wb_mem_addr_o   (lsu_wb_mem_addr),
      .wb_mem_be_o     (lsu_wb_mem_be),
      .wb_mem_wdata_o  (lsu_wb_mem_wdata),
      .wb_mem_rdata_o  (lsu_wb_mem_rdata),
      .flush_i         (lsu_flush_i),
      .resv_clear_i    (lsu_resv_clear),
      .dma_wr_valid_i  (dma_wr_valid_i),
      .dma_wr_i        (dma_wr_i),
      .sb_empty_o      (lsu_sb_empty),
      .itcm_valid_o    (itcm_valid_o),
      .itcm_req_o      (itcm_req_o),
      .itcm_gnt_i      (itcm_gnt_i),
      .itcm_rsp_valid_i(itcm_rsp_valid_i),
      .itcm_rsp_i      (itcm_rsp_i),
      .dtcm_valid_o    (dtcm_valid_o),
      .dtcm_req_o      (dtcm_req_o),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rsp_i      (dtcm_rsp_i),
      .dc_valid_o      (dc_valid_o),
      .dc_spec_o       (dc_spec_o),
      .dc_row_addr_o   (dc_row_addr_o),
      .dc_req_o        (dc_req_o),
      .dc_gnt_i        (dc_gnt_i),
      .dc_rsp_valid_i  (dc_rsp_valid_i),
      .dc_rsp_i        (dc_rsp_i),
      .drain_valid_o   (drain_valid_o),
      .drain_req_o     (drain_req_o),
      .drain_gnt_i     (drain_gnt_i),
      .dev_valid_o     (dev_valid_o),
      .dev_req_o       (dev_req_o),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rsp_i       (dev_rsp_i),
      .perf_sb_full_o  (perf_sb_full_o),
      .perf_dev_wait_o (perf_dev_wait_o),
      .me_noint_o      (lsu_me_noint),
      .data_priv_i     (data_priv),
      .pmp_entry_i     (pmp_entry_o),
      .dcs_valid_o     (dcs_valid_o),
      .dcs_req_o       (dcs_req_o),
      .dcs_gnt_i       (dcs_gnt_i),
      .dcs_done_i      (dcs_done_i),
      .dcs_rsp_i       (dcs_rsp_i),
      .dc_evict_valid_i(dc_evict_valid_i),
      .dc_evict_addr_i (dc_evict_addr_i),
      .dc_evict_set_i  (dc_evict_set_i),
      .dc_wr_idle_i    (dc_wr_idle_i),
      .dc_op_clear_i   (cache_ctl_o.dc_op_valid),
      .priv_user_i     (lsu_priv_user),
      .menvcfg_cbie_i  (menvcfg_cbie),
      .menvcfg_cbcfe_i (menvcfg_cbcfe),
      .dc_deny_o       (dc_deny_o),
      .wb_bus_err_o    (lsu_wb_bus_err),
      .dc_live_o       (dc_live_o),
      .dc_oldest_o     (dc_oldest_o),
      .me_trig_i       (me_q[me_lslot].uop.trig_hit != '0),
      .itcm_rd_drop_o  (itcm_rd_drop_o),
      .dtcm_rd_drop_o  (dtcm_rd_drop_o),
      .itcm_stale_i    (itcm_stale_i),
      .dtcm_stale_i    (dtcm_stale_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Commit and CSR file
  // ---------------------------------------------------------------------------------------------

  // Abstract-command engine: sequence instructions leaving WB and its debug-only CSRs
  ib_core_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .boot_addr_i            (boot_addr_i),
      .hart_id_i              (hart_id_i),
      .mtime_i                (mtime_i),
      .irq_i                  (irq_i),
      .cache_sts_i            (cache_sts_i),
      .dbg_abs_cmd_i          (dbg_abs_cmd_i),
      .wb_v_i                 (wb_v_o),
      .wb_i                   (wb_q),
      .wb_mul_i               (wb_mul),
      .wb_fpu_i               (wb_fpu),
      .me_mem_valid_i         (lsu_me_valid && lsu_me_noint),
      .lsu_wb_valid_o         (lsu_wb_valid),
      .lsu_wb_commit_o        (lsu_wb_commit),
      .lsu_resv_clear_o       (lsu_resv_clear),
      .lsu_wb_exc_i           (lsu_wb_exc),
      .lsu_wb_exc_cause_i     (lsu_wb_exc_cause),
      .lsu_wb_exc_tval_i      (lsu_wb_exc_tval),
      .lsu_wb_result_i        (lsu_wb_result),
      .lsu_wb_noint_i         (lsu_wb_noint),
      .lsu_wb_mem_valid_i     (lsu_wb_mem_valid),
      .lsu_wb_mem_we_i        (lsu_wb_mem_we),
      .lsu_wb_mem_addr_i      (lsu_wb_mem_addr),
      .lsu_wb_mem_be_i        (lsu_wb_mem_be),
      .lsu_wb_mem_wdata_i     (lsu_wb_mem_wdata),
      .lsu_wb_mem_rdata_i     (lsu_wb_mem_rdata),
      .lsu_wb_bus_err_i       (lsu_wb_bus_err),
      .stores_done_i          (stores_done),
      .csr_rd_valid_i         (csr_rd_valid),
      .csr_rd_addr_i          (me_q[0].uop.csr_addr),
      .csr_rd_write_i         (ib_csr_writes(me_q[0].uop.csr_op, me_q[0].uop.rs1)),
      .perf_i                 (perf_i),
      .perf_intr_o            (perf_intr_o),
      .perf_exc_o             (perf_exc_o),
      .commit_o               (wb_commit),
      .rf_we_o                (rf_we_o),
      .rf_waddr_o             (rf_waddr_o),
      .rf_wdata_o             (rf_wdata_o),
      .commit_redirect_valid_o(commit_redirect_valid_o),
      .commit_redirect_o      (commit_redirect_o),
      .commit_redirect_dst_o  (commit_redirect_dst_o),
      .commit_ckpt_valid_o    (commit_ckpt_valid_o),
      .commit_ckpt_o          (commit_ckpt_o),
      .retire_o               (wb_retire),
      .irq_ack_o              (irq_ack_o),
      .irq_ack_id_o           (irq_ack_id_o),
      .irq_ack_cause_o        (irq_ack_cause_o),
      .nmi_ack_o              (nmi_ack_o),
      .mret_o                 (mret_o),
      .exc_ack_o              (exc_ack_o),
      .priv_o                 (priv_o),
      .data_priv_o            (data_priv),
      .pmp_entry_o            (pmp_entry_o),
      .menvcfg_cbie_o         (menvcfg_cbie),
      .menvcfg_cbcfe_o        (menvcfg_cbcfe),
      .cache_ctl_o            (cache_ctl_o),
      .wfi_commit_o           (wfi_commit_o),
      .wfi_wake_o             (wfi_wake_o),
      .intr_valid_o           (intr_valid_o),
      .nmi_req_o              (nmi_req_o),
      .dbg_halt_req_i         (dbg_halt_req_i),
      .dbg_halt_cause_i       (dbg_halt_cause_i),
      .dbg_resume_i           (dbg_resume_i),
      .dbg_dpc_i              (dbg_dpc_i),
      .dbg_step_i             (dbg_step_i),
      .dbg_intr_mask_i        (dbg_intr_mask_i),
      .dbg_ebreak_en_i        (dbg_ebreak_en_i),
      .dbg_halted_i           (dbg_halted_i),
      .dbg_count_stop_i       (dbg_count_stop_i),
      .dbg_enter_o            (dbg_enter_o),
      .dbg_enter_cause_o      (dbg_enter_cause_o),
      .dbg_enter_pc_o         (dbg_enter_pc_o),
      .dbg_trig_fire_o        (dbg_trig_fire_o),
      .dbg_abs_rsp_o          (dbg_abs_rsp_o),
      .abs_insn_valid_o       (abs_insn_valid_o),
      .abs_insn_o             (abs_insn_o),
      .abs_insn_take_i        (abs_insn_take_i),
      .fp_fflags_i            (fp_fflags),
      .fp_dirty_i             (fp_dirty),
      .fs_off_o               (fs_off_o),
      .frm_o                  (frm_o)
  );

  assign lsu_priv_user = (priv_o == PRIV_U);
  assign stores_done   = lsu_sb_empty && dc_wr_idle_i;
  // The clock gate needs the store buffer drained only: the D-cache, which performs the drained
  // stores, stays on the free clock and keeps the core clock running while it holds one.
  assign wfi_idle_o    = lsu_sb_empty && fp_idle;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // An abstract command answers with the store buffer empty: nothing issues between its
  // sequence's last instruction and the answer. (The D-cache's flag of performed stores, the
  // other half of stores_done, can fall again meanwhile without a store of the command: in the
  // coherent L1 a refill granted Modified holds it low until the line is written.)
  a_abs_done_sb_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_abs_rsp_o.done |-> lsu_sb_empty);
  // The bp update of a mispredict comes with its redirect.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_redirect_valid_o |-> bp_update_valid_o && bp_update_o.mispredict);
  // Register-file writes only to valid WB destinations.
  for (genvar s = 0; s < 2; s++) begin : g_chk_rf
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rf_we_o[s] |-> wb_dst_o[s].valid && (wb_dst_o[s].rd == rf_waddr_o[s])
                       && (rf_waddr_o[s] != 5'd0));
  end
  // The memory slot: at most one memory uop per ME pair.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &me_v_o |-> !((me_q[0].uop.fu == FU_LSU) && (me_q[1].uop.fu == FU_LSU)));
  // A slot 0 paired with a memory slot 1 cannot trap at WB (me_oldest_i relies on it).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (me_v_o[1] && (me_q[1].uop.fu == FU_LSU)) |-> !me_q[0].uop.exc
                                                    && (me_q[0].uop.fu inside {FU_ALU, FU_BR,
                                                                               FU_MUL, FU_DIV,
                                                                               FU_FPU}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(me_stall));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_core_be
