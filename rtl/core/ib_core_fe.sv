// ib_core_fe: the front end of the pipeline: fetch (ib_fetch: F1, F2, branch prediction, PMP,
//   realignment buffer, instruction queue) and decode and issue (ib_idu: DE, IS, register file,
//   scoreboard, pairing); while the core is halted in debug mode the decoder takes the abstract
//   command's instruction sequence instead of the instruction queue.
// Latency: that of fetch and decode (the pipeline chapter); the redirects of commit and EX reach
//   fetch through their registered valids (one copy per destination), the decode redirect is
//   registered in ib_idu.
// Handshakes: the fetch port valid/gnt with in-order responses (and the double-width fetch);
//   the instruction queue offers fe_valid and decode takes with de_take; IS offers is_valid_o,
//   EX takes the pair with ex_ready_i; the abstract command's instruction is taken with
//   abs_insn_take_o.
module ib_core_fe
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         imem_req_t = ib_imem_req_t,
    parameter  type         mem_rsp_t  = ib_mem_rsp_t,
    localparam int unsigned PmpW       = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Boot address; fetch enable (off while halted or waiting in WFI)
    input  logic                      [    31:0]       boot_addr_i,
    input  logic                                       fetch_enable_i,
    // Redirects of commit and EX (fetch-side copies of their valids), predictor update and the
    // commit checkpoint; the decode redirect; flush of DE and IS
    input  ib_rdst_fe_t                                commit_redirect_dst_i,
    input  ib_redirect_t                               commit_redirect_i,
    input  ib_rdst_fe_t                                ex_redirect_dst_i,
    input  ib_redirect_t                               ex_redirect_i,
    input  logic                                       bp_update_valid_i,
    input  ib_bp_update_t                              bp_update_i,
    input  logic                                       commit_ckpt_valid_i,
    input  ib_bp_info_t                                commit_ckpt_i,
    output logic                                       de_redirect_valid_o,
    input  logic                                       flush_i,
    // Fetch port (valid/gnt, in-order responses) with the double-width fetch, its flush copies,
    // the ITCM region of the request and its PMP result
    output logic                                       imem_valid_o,
    output imem_req_t                                  imem_req_o,
    input  logic                                       imem_gnt_i,
    input  logic                                       imem_rsp_valid_i,
    input  mem_rsp_t                                   imem_rsp_i,
    output logic                                       imem_flush_o,
    output logic                                       imem_flush_itcm_o,
    output logic                                       imem_itcm_o,
    output logic                                       imem_dbl_o,
    output logic                                       imem_dbl_use_o,
    input  logic                                       imem_dbl_gnt_i,
    input  mem_rsp_t                                   imem_rsp_hi_i,
    input  logic                                       imem_hi_valid_i,
    output logic                                       imem_deny_o,
    // Privilege and PMP entries of fetch
    input  ib_priv_e                                   priv_i,
    input  ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0]       pmp_entry_i,
    // An instruction is offered to decode; the PCs in DE and their debug-trigger checks
    output logic                                       fe_avail_o,
    output logic                      [     1:0][31:0] de_pc_o,
    input  ib_trig_vec_t              [     1:0]       trig_fire_i,
    input  logic                      [     1:0]       trig_halt_i,
    // Debug mode: halted (abstract-command sequence into decode), single issue, the sequence's
    // instruction and its take
    input  logic                                       halted_i,
    input  logic                                       single_issue_i,
    input  logic                                       abs_insn_valid_i,
    input  ib_finstr_t                                 abs_insn_i,
    output logic                                       abs_insn_take_o,
    // Issue to EX; destinations in EX, ME and WB; register-file write port (WB)
    output logic                      [     1:0]       is_valid_o,
    output ib_issue_t                 [     1:0]       is_o,
    input  logic                                       ex_ready_i,
    input  ib_dst_t                   [     1:0]       ex_dst_i,
    input  ib_dst_t                   [     1:0]       me_dst_i,
    input  ib_dst_t                   [     1:0]       wb_dst_i,
    input  logic                      [     1:0]       rf_we_i,
    input  logic                      [     1:0][ 4:0] rf_waddr_i,
    input  logic                      [     1:0][31:0] rf_wdata_i,
    // RV32F: FS Off, rounding mode, IS slots held by the FP scoreboard
    input  logic                                       fs_off_i,
    input  logic                      [     2:0]       frm_i,
    input  logic                      [     1:0]       fp_hold_i,
    // Performance events
    output logic                                       perf_icache_miss_o,
    output logic                                       perf_dual_issue_o,
    output logic                                       perf_issue_stall_o,
    output logic                                       perf_issue_empty_o,
    output logic                                       perf_load_use_o
);

  // ---------------------------------------------------------------------------------------------
  // Fetch (F1, F2, realignment buffer, instruction queue)
  // ---------------------------------------------------------------------------------------------
  logic            [1:0] fe_valid;
  ib_finstr_t      [1:0] fe_instr;
  logic            [1:0] de_take;
  ib_de_redirect_t       de_redirect;
  ib_rdst_fe_t           de_redirect_dst;

  ib_fetch #(
      .Cfg       (Cfg),
      .imem_req_t(imem_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .boot_addr_i          (boot_addr_i),
      .fetch_enable_i       (fetch_enable_i),
      .commit_redirect_dst_i(commit_redirect_dst_i),
      .commit_redirect_i    (commit_redirect_i),
      .ex_redirect_dst_i    (ex_redirect_dst_i),
      .ex_redirect_i        (ex_redirect_i),
      .de_redirect_dst_i    (de_redirect_dst),
      .de_redirect_i        (de_redirect),
      .bp_update_valid_i    (bp_update_valid_i),
      .bp_update_i          (bp_update_i),
      .imem_valid_o         (imem_valid_o),
      .imem_req_o           (imem_req_o),
      .imem_gnt_i           (imem_gnt_i),
      .imem_rsp_valid_i     (imem_rsp_valid_i),
      .imem_rsp_i           (imem_rsp_i),
      .imem_flush_o         (imem_flush_o),
      .imem_flush_itcm_o    (imem_flush_itcm_o),
      .imem_itcm_o          (imem_itcm_o),
      .fe_valid_o           (fe_valid),
      .fe_instr_o           (fe_instr),
      .de_take_i            (de_take),
      .icache_miss_o        (perf_icache_miss_o),
      .commit_ckpt_valid_i  (commit_ckpt_valid_i),
      .commit_ckpt_i        (commit_ckpt_i),
      .priv_i               (priv_i),
      .pmp_entry_i          (pmp_entry_i),
      .imem_dbl_o           (imem_dbl_o),
      .imem_dbl_use_o       (imem_dbl_use_o),
      .imem_dbl_gnt_i       (imem_dbl_gnt_i),
      .imem_rsp_hi_i        (imem_rsp_hi_i),
      .imem_hi_valid_i      (imem_hi_valid_i),
      .imem_deny_o          (imem_deny_o)
  );

  assign fe_avail_o = fe_valid[0];
  assign de_pc_o    = {fe_instr[1].pc, fe_instr[0].pc};

  // Decoder input: the instruction queue, or while halted the abstract-command sequence
  logic       [1:0] idu_fe_valid;
  ib_finstr_t [1:0] idu_fe_instr;
  logic       [1:0] idu_take;

  assign idu_fe_valid    = halted_i ? {1'b0, abs_insn_valid_i} : fe_valid;
  assign idu_fe_instr[0] = halted_i ? abs_insn_i : fe_instr[0];
  assign idu_fe_instr[1] = fe_instr[1];
  assign de_take         = halted_i ? 2'b00 : idu_take;
  assign abs_insn_take_o = halted_i && idu_take[0];

  // ---------------------------------------------------------------------------------------------
  // Decode and issue (DE, IS)
  // ---------------------------------------------------------------------------------------------
  ib_idu #(
      .Cfg(Cfg)
  ) u_idu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fe_valid_i         (idu_fe_valid),
      .fe_instr_i         (idu_fe_instr),
      .de_take_o          (idu_take),
      .de_redirect_valid_o(de_redirect_valid_o),
      .de_redirect_o      (de_redirect),
      .de_redirect_dst_o  (de_redirect_dst),
      .flush_i            (flush_i),
      .single_issue_i     (single_issue_i),
      .is_valid_o         (is_valid_o),
      .is_o               (is_o),
      .ex_ready_i         (ex_ready_i),
      .ex_dst_i           (ex_dst_i),
      .me_dst_i           (me_dst_i),
      .wb_dst_i           (wb_dst_i),
      .rf_we_i            (rf_we_i),
      .rf_waddr_i         (rf_waddr_i),
      .rf_wdata_i         (rf_wdata_i),
      .perf_dual_issue_o  (perf_dual_issue_o),
      .perf_issue_stall_o (perf_issue_stall_o),
      .perf_issue_empty_o (perf_issue_empty_o),
      .perf_load_use_o    (perf_load_use_o),
      .trig_fire_i        (trig_fire_i),
      .trig_halt_i        (trig_halt_i),
      .fs_off_i           (fs_off_i),
      .frm_i              (frm_i),
      .fp_hold_i          (fp_hold_i)
  );

endmodule : ib_core_fe
