// ib_core: the Ibadan-CPU pipeline (F1, F2, DE, IS, EX, ME, WB; two slots).
// Function: instantiates the front end (ib_core_fe: fetch, decode and issue, the decoder's
//   abstract-command input) and the back end (ib_core_be: EX stage, load-store unit, ME view
//   and WB register, WB side with commit, CSR file and abstract commands, with HasFpu the FP
//   issue, unit and completion), debug mode, triggers and WFI, and wires the redirects
//   (commit > EX > DE), the branch-predictor update, the flushes and the performance events.
// Latency: see the pipeline chapter of the specification; redirects are registered by their
//   producers and asserted for one cycle.
// Handshakes: memory ports valid/gnt (fetch, TCM, D-cache, drain) and valid/ready (device) as in
//   the interface contract; retire_o is valid every cycle (RET_NONE when nothing retired);
//   fp_done_o is valid when its valid bit is set (never without HasFpu); the interrupt-
//   controller acknowledges are registered one-cycle pulses.
module ib_core
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter ib_cfg_t Cfg           = IbCfgDefault,
    parameter type     imem_req_t    = ib_imem_req_t,
    parameter type     tcm_req_t     = ib_tcm_req_t,
    parameter type     mem_rsp_t     = ib_mem_rsp_t,
    parameter type     dev_req_t     = ib_dev_req_t,
    parameter type     dev_rsp_t     = ib_dev_rsp_t,
    parameter type     dcs_req_t     = ib_dcache_pkg::dcs_req_t,
    parameter type     dcs_rsp_t     = ib_dcache_pkg::dcs_rsp_t,
    parameter type     dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t  // D-cache set and row
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Static configuration
    input  logic          [31:0] hart_id_i,
    input  logic          [31:0] boot_addr_i,
    input  logic                 fetch_enable_i,
    // Instruction fetch port (valid/gnt, in-order responses)
    output logic                 imem_valid_o,
    output imem_req_t            imem_req_o,
    input  logic                 imem_gnt_i,
    input  logic                 imem_rsp_valid_i,
    input  mem_rsp_t             imem_rsp_i,
    // Core data port into the ITCM (loads)
    output logic                 itcm_valid_o,
    output tcm_req_t             itcm_req_o,
    input  logic                 itcm_gnt_i,
    input  logic                 itcm_rsp_valid_i,
    input  mem_rsp_t             itcm_rsp_i,
    // Core data port into the DTCM (loads, AMO read and write)
    output logic                 dtcm_valid_o,
    output tcm_req_t             dtcm_req_o,
    input  logic                 dtcm_gnt_i,
    input  logic                 dtcm_rsp_valid_i,
    input  mem_rsp_t             dtcm_rsp_i,
    // Core data port into the D-cache (cacheable loads)
    output logic                 dc_valid_o,
    output logic                 dc_spec_o,         // the request without the EX advance
    output dc_row_addr_t         dc_row_addr_o,     // its set and row (early)
    output tcm_req_t             dc_req_o,
    input  logic                 dc_gnt_i,
    input  logic                 dc_rsp_valid_i,
    input  mem_rsp_t             dc_rsp_i,
    // Store-buffer drain (writes, routed by address)
    output logic                 drain_valid_o,
    output tcm_req_t             drain_req_o,
    input  logic                 drain_gnt_i,
    // Device port (valid/ready request, response any cycle later)
    output logic                 dev_valid_o,
    output dev_req_t             dev_req_o,
    input  logic                 dev_ready_i,
    input  logic                 dev_rsp_valid_i,
    input  dev_rsp_t             dev_rsp_i,
    // AXI slave write into a TCM (LR/SC reservation clear)
    input  logic                 dma_wr_valid_i,
    input  ib_dma_wr_t           dma_wr_i,
    // Interrupts and machine timer
    input  ib_irq_t              irq_i,
    input  logic          [63:0] mtime_i,
    // Retirement port (per slot, every cycle)
    output ib_retire_t    [ 1:0] retire_o,
    // FP completion records (FP-unit ops with an FP destination, after their retirement)
    output ib_fp_done_t          fp_done_o,
    // Interrupt controller acknowledges (registered, one cycle per event)
    output logic                 irq_ack_o,         // a maskable interrupt was taken
    output logic          [ 6:0] irq_ack_id_o,      // its ext_id when external, else 0
    output logic          [ 4:0] irq_ack_cause_o,   // its mip bit: IRQ_M_SOFT, _TIMER or _EXT
    output logic                 nmi_ack_o,         // an NMI was taken
    output logic                 mret_o,            // an MRET committed
    // Cache control (mcachectl, micinval, FENCE.I) and status
    output ib_cache_ctl_t        cache_ctl_o,
    input  ib_cache_sts_t        cache_sts_i,
    // Running-level stack of the interrupt controller: exception taken (registered pulse)
    output logic                 exc_ack_o,
    // Wait for interrupt: debug halt request (wakes WFI), clock may be stopped
    input  logic                 dbg_halt_req_i,
    output logic                 sleep_o,
    // The core waits in WFI (no fetch request until an interrupt is pending)
    output logic                 wfi_o,
    // Fetch port flush (redirect or repair: unanswered requests are abandoned): the I-cache's
    // copy and the ITCM arbitration's copy; the fetch request's block is in the ITCM
    output logic                 imem_flush_o,
    output logic                 imem_flush_tcm_o,
    output logic                 imem_itcm_o,
    // I-cache performance events
    input  logic                 ic_miss_i,         // a demand miss took a fill buffer
    input  logic                 ic_fill_wait_i,    // fetch waits for a fill
    // D-cache sequenced port (AMO, SC, cache-block operations, FENCE.I clean), line evictions
    // and the miss event
    output logic                 dcs_valid_o,
    output dcs_req_t             dcs_req_o,
    input  logic                 dcs_gnt_i,
    input  logic                 dcs_done_i,
    input  dcs_rsp_t             dcs_rsp_i,
    input  logic                 dc_evict_valid_i,
    input  logic          [31:0] dc_evict_addr_i,
    input  logic                 dc_evict_set_i,    // only the set of the address is known
    input  logic                 dc_wr_idle_i,      // every drained store performed (FENCE)
    input  logic                 dc_miss_i,
    // The read in the D-cache's lookup stage is PMP-denied (no refill, answered with an error)
    output logic                 dc_deny_o,
    // Run-control debug: control levels of the debug registers (free-running clock) and the
    // debug-mode state of the core
    input  ib_dbg_ctrl_t         dbg_ctrl_i,
    output ib_dbg_sts_t          dbg_sts_o,
    // The read the D-cache answers next belongs to the live uop in ME; that uop is the oldest
    output logic                 dc_live_o,
    output logic                 dc_oldest_o,
    // Abstract commands: command of the debug registers and the engine's answer
    input  ib_abs_cmd_t          dbg_abs_cmd_i,
    output ib_abs_rsp_t          dbg_abs_rsp_o,
    // Double-width fetch (with the fetch port): the request also asks for the following block,
    // granted with imem_gnt_i, answered in imem_rsp_hi_i with the response (imem_hi_valid_i) or
    // as the next response; imem_dbl_use_o: the following block is used
    output logic                 imem_dbl_o,
    output logic                 imem_dbl_use_o,
    input  logic                 imem_dbl_gnt_i,
    input  mem_rsp_t             imem_rsp_hi_i,
    input  logic                 imem_hi_valid_i,
    // Debug triggers: configuration (debug registers) and the triggers that fired (registered)
    input  ib_trig_cfg_t         dbg_trig_cfg_i,
    output ib_trig_hit_t         dbg_trig_fire_o,
    // ITCM / DTCM: the data read granted in the last cycle was dropped (a load held in EX)
    output logic                 itcm_rd_drop_o,
    output logic                 dtcm_rd_drop_o,
    // ITCM / DTCM: the word of the data port's last granted read was written since (registered)
    input  logic                 itcm_stale_i,
    input  logic                 dtcm_stale_i,

    // I-cache speculation control: the fetch request's PMP result (no granule executable), no
    // older instruction in flight (from registered stage valids), the decoded PMP entries
    output logic imem_deny_o,
    output logic fetch_nonspec_o,
    output ib_pmp_pkg::ib_pmp_entry_t [((Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1)-1:0] pmp_entry_o
);

  // ---------------------------------------------------------------------------------------------
  // Redirects and flushes
  // ---------------------------------------------------------------------------------------------
  logic          commit_redirect_valid;
  ib_redirect_t  commit_redirect;
  logic          commit_ckpt_valid;
  ib_bp_info_t   commit_ckpt;
  logic          ex_redirect_valid;
  ib_redirect_t  ex_redirect;
  logic          de_redirect_valid;
  logic          bp_update_valid;
  ib_bp_update_t bp_update;
  logic          wfi_wait;  // wait state after WFI: fetch makes no request
  // Raw registered redirect valids, one copy per destination (ib_fetch_pkg Rdst*): each unit
  // takes its own copy, and the priority commit > EX > decode applies in the destinations.
  ib_rdst_cm_t   commit_redirect_dst;
  ib_rdst_ex_t   ex_redirect_dst;
  ib_rdst_fe_t   commit_redirect_fe;  // the fetch-side copies of the commit and EX valids
  ib_rdst_fe_t   ex_redirect_fe;
  logic          ex_flush;  // commit redirect asserted: drop EX and ME (and WB)
  logic          lsu_flush;  // the same for the LSU's speculation
  logic          idu_flush;  // commit or EX redirect asserted: drop DE and IS

  assign ex_flush           = commit_redirect_dst[RdstEx];
  assign lsu_flush          = commit_redirect_dst[RdstLsu];
  assign idu_flush          = commit_redirect_dst[RdstDe] || ex_redirect_dst[RdstDe];

  assign commit_redirect_fe = commit_redirect_dst[RdFeN-1:0];
  assign ex_redirect_fe     = ex_redirect_dst[RdFeN-1:0];

  // Debug mode (ib_dbg_core)
  logic                 dbg_halted;  // fetch stops
  logic                 dbg_step;  // a step is in progress: single issue
  logic                 dbg_intr_mask;  // interrupts and NMI held off
  logic                 dbg_halt_req;  // halt request towards WB
  logic                 dbg_count_stop;
  ib_dbg_cause_e        dbg_halt_cause;
  logic                 dbg_resume;
  logic          [31:0] dbg_dpc;
  logic                 dbg_ebreak_en;
  logic                 dbg_enter;
  ib_dbg_cause_e        dbg_enter_cause;
  logic          [31:0] dbg_enter_pc;

  // Debug triggers (ib_dbg_trig): fired triggers and action per execute check point (the DE
  // slots) and for the memory uop in EX
  ib_trig_vec_t  [ 1:0] trig_de_fire;
  logic          [ 1:0] trig_de_halt;
  ib_trig_vec_t         trig_ex_fire;
  logic                 trig_ex_halt;
  logic          [31:0] trig_ex_addr;

  // PMP state from the CSR file (ib_csr_pmp) to the fetch and load-store checkers, and the
  // privilege of fetches (current).
  localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1;

  ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0]       pmp_entry;
  ib_priv_e                                   priv;
  ib_priv_e                                   fetch_priv;

  // ---------------------------------------------------------------------------------------------
  // Front end: fetch (F1, F2, realignment buffer, instruction queue), decode and issue (DE, IS)
  // ---------------------------------------------------------------------------------------------
  logic                                       fe_avail;  // an instruction is offered to decode
  logic                      [     1:0][31:0] de_pc;
  logic                                       abs_insn_valid;
  ib_finstr_t                                 abs_insn;
  logic                                       abs_insn_take;
  logic                      [     1:0]       is_valid;
  ib_issue_t                 [     1:0]       is_pair;
  logic                                       ex_ready;
  ib_dst_t                   [     1:0]       ex_dst;
  ib_dst_t                   [     1:0]       me_dst;
  ib_dst_t                   [     1:0]       wb_dst;
  logic                      [     1:0]       rf_we;
  logic                      [     1:0][ 4:0] rf_waddr;
  logic                      [     1:0][31:0] rf_wdata;
  logic                                       perf_icache_miss;
  logic                                       perf_dual_issue;
  logic                                       perf_issue_stall;
  logic                                       perf_issue_empty;
  logic                                       perf_load_use;
  // RV32F (ib_core_be; constant without HasFpu)
  logic                                       fs_off;
  logic                      [     2:0]       frm;
  logic                      [     1:0]       fp_hold;

  ib_core_fe #(
      .Cfg       (Cfg),
      .imem_req_t(imem_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_fe (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .boot_addr_i          (boot_addr_i),
      .fetch_enable_i       (fetch_enable_i && !wfi_wait && !dbg_halted),
      .commit_redirect_dst_i(commit_redirect_fe),
      .commit_redirect_i    (commit_redirect),
      .ex_redirect_dst_i    (ex_redirect_fe),
      .ex_redirect_i        (ex_redirect),
      .bp_update_valid_i    (bp_update_valid),
      .bp_update_i          (bp_update),
      .commit_ckpt_valid_i  (commit_ckpt_valid),
      .commit_ckpt_i        (commit_ckpt),
      .de_redirect_valid_o  (de_redirect_valid),
      .flush_i              (idu_flush),
      .imem_valid_o         (imem_valid_o),
      .imem_req_o           (imem_req_o),
      .imem_gnt_i           (imem_gnt_i),
      .imem_rsp_valid_i     (imem_rsp_valid_i),
      .imem_rsp_i           (imem_rsp_i),
      .imem_flush_o         (imem_flush_o),
      .imem_flush_itcm_o    (imem_flush_tcm_o),
      .imem_itcm_o          (imem_itcm_o),
      .imem_dbl_o           (imem_dbl_o),
      .imem_dbl_use_o       (imem_dbl_use_o),
      .imem_dbl_gnt_i       (imem_dbl_gnt_i),
      .imem_rsp_hi_i        (imem_rsp_hi_i),
      .imem_hi_valid_i      (imem_hi_valid_i),
      .imem_deny_o          (imem_deny_o),
      .priv_i               (fetch_priv),
      .pmp_entry_i          (pmp_entry),
      .fe_avail_o           (fe_avail),
      .de_pc_o              (de_pc),
      .trig_fire_i          (trig_de_fire),
      .trig_halt_i          (trig_de_halt),
      .halted_i             (dbg_halted),
      .single_issue_i       (dbg_step || dbg_halted),
      .abs_insn_valid_i     (abs_insn_valid),
      .abs_insn_i           (abs_insn),
      .abs_insn_take_o      (abs_insn_take),
      .is_valid_o           (is_valid),
      .is_o                 (is_pair),
      .ex_ready_i           (ex_ready),
      .ex_dst_i             (ex_dst),
      .me_dst_i             (me_dst),
      .wb_dst_i             (wb_dst),
      .rf_we_i              (rf_we),
      .rf_waddr_i           (rf_waddr),
      .rf_wdata_i           (rf_wdata),
      .fs_off_i             (fs_off),
      .frm_i                (frm),
      .fp_hold_i            (fp_hold),
      .perf_icache_miss_o   (perf_icache_miss),
      .perf_dual_issue_o    (perf_dual_issue),
      .perf_issue_stall_o   (perf_issue_stall),
      .perf_issue_empty_o   (perf_issue_empty),
      .perf_load_use_o      (perf_load_use)
  );

  // ---------------------------------------------------------------------------------------------
  // Back end: EX, load-store unit, ME and WB registers, commit and CSR file, FP unit
  // ---------------------------------------------------------------------------------------------
  logic     [ 1:0] me_v;
  logic     [ 1:0] wb_v;
  logic            lsu_me_oldest;
  logic            intr_pending;  // interrupt or NMI request: taken before a new sequence
  logic            lsu_ex_valid;
  ib_uop_t         lsu_ex_uop;
  logic     [31:0] lsu_ex_rs1;
  logic            intr_valid;
  logic            nmi_req;
  logic            wfi_commit;
  logic            wfi_wake;
  logic            wfi_idle;  // store buffer empty, FP unit idle
  // Performance events of the back end, and those of every unit for the counters
  logic            perf_div_busy;
  logic            perf_mispredict;
  logic            perf_dev_wait;
  logic            perf_sb_full;
  logic            perf_intr;
  logic            perf_exc;
  ib_perf_t        perf;

  ib_core_be #(
      .Cfg          (Cfg),
      .tcm_req_t    (tcm_req_t),
      .mem_rsp_t    (mem_rsp_t),
      .dev_req_t    (dev_req_t),
      .dev_rsp_t    (dev_rsp_t),
      .dcs_req_t    (dcs_req_t),
      .dcs_rsp_t    (dcs_rsp_t),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_be (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .hart_id_i              (hart_id_i),
      .boot_addr_i            (boot_addr_i),
      .mtime_i                (mtime_i),
      .irq_i                  (irq_i),
      .cache_sts_i            (cache_sts_i),
      .dbg_abs_cmd_i          (dbg_abs_cmd_i),
      .is_valid_i             (is_valid),
      .is_i                   (is_pair),
      .ex_ready_o             (ex_ready),
      .ex_dst_o               (ex_dst),
      .me_dst_o               (me_dst),
      .wb_dst_o               (wb_dst),
      .rf_we_o                (rf_we),
      .rf_waddr_o             (rf_waddr),
      .rf_wdata_o             (rf_wdata),
      .me_v_o                 (me_v),
      .wb_v_o                 (wb_v),
      .ex_flush_i             (ex_flush),
      .lsu_flush_i            (lsu_flush),
      .me_oldest_i            (lsu_me_oldest),
      .commit_redirect_valid_o(commit_redirect_valid),
      .commit_redirect_o      (commit_redirect),
      .commit_redirect_dst_o  (commit_redirect_dst),
      .commit_ckpt_valid_o    (commit_ckpt_valid),
      .commit_ckpt_o          (commit_ckpt),
      .ex_redirect_valid_o    (ex_redirect_valid),
      .ex_redirect_o          (ex_redirect),
      .ex_redirect_dst_o      (ex_redirect_dst),
      .bp_update_valid_o      (bp_update_valid),
      .bp_update_o            (bp_update),
      .lsu_ex_valid_o         (lsu_ex_valid),
      .lsu_ex_uop_o           (lsu_ex_uop),
      .lsu_ex_rs1_o           (lsu_ex_rs1),
      .trig_ex_fire_i         (trig_ex_fire),
      .trig_ex_halt_i         (trig_ex_halt),
      .trig_ex_addr_i         (trig_ex_addr),
      .dbg_trig_fire_o        (dbg_trig_fire_o),
      .dbg_halt_req_i         (dbg_halt_req),
      .dbg_halt_cause_i       (dbg_halt_cause),
      .dbg_resume_i           (dbg_resume),
      .dbg_dpc_i              (dbg_dpc),
      .dbg_step_i             (dbg_step),
      .dbg_intr_mask_i        (dbg_intr_mask),
      .dbg_ebreak_en_i        (dbg_ebreak_en),
      .dbg_halted_i           (dbg_halted),
      .dbg_count_stop_i       (dbg_count_stop),
      .dbg_enter_o            (dbg_enter),
      .dbg_enter_cause_o      (dbg_enter_cause),
      .dbg_enter_pc_o         (dbg_enter_pc),
      .dbg_abs_rsp_o          (dbg_abs_rsp_o),
      .abs_insn_valid_o       (abs_insn_valid),
      .abs_insn_o             (abs_insn),
      .abs_insn_take_i        (abs_insn_take),
      .priv_o                 (priv),
      .pmp_entry_o            (pmp_entry),
      .intr_valid_o           (intr_valid),
      .nmi_req_o              (nmi_req),
      .wfi_commit_o           (wfi_commit),
      .wfi_wake_o             (wfi_wake),
      .wfi_idle_o             (wfi_idle),
      .fp_hold_o              (fp_hold),
      .fs_off_o               (fs_off),
      .frm_o                  (frm),
      .retire_o               (retire_o),
      .fp_done_o              (fp_done_o),
      .irq_ack_o              (irq_ack_o),
      .irq_ack_id_o           (irq_ack_id_o),
      .irq_ack_cause_o        (irq_ack_cause_o),
      .nmi_ack_o              (nmi_ack_o),
      .mret_o                 (mret_o),
      .exc_ack_o              (exc_ack_o),
      .cache_ctl_o            (cache_ctl_o),
      .perf_div_busy_o        (perf_div_busy),
      .perf_mispredict_o      (perf_mispredict),
      .perf_dev_wait_o        (perf_dev_wait),
      .perf_sb_full_o         (perf_sb_full),
      .perf_intr_o            (perf_intr),
      .perf_exc_o             (perf_exc),
      .perf_i                 (perf),
      .itcm_valid_o           (itcm_valid_o),
      .itcm_req_o             (itcm_req_o),
      .itcm_gnt_i             (itcm_gnt_i),
      .itcm_rsp_valid_i       (itcm_rsp_valid_i),
      .itcm_rsp_i             (itcm_rsp_i),
      .itcm_rd_drop_o         (itcm_rd_drop_o),
      .itcm_stale_i           (itcm_stale_i),
      .dtcm_valid_o           (dtcm_valid_o),
      .dtcm_req_o             (dtcm_req_o),
      .dtcm_gnt_i             (dtcm_gnt_i),
      .dtcm_rsp_valid_i       (dtcm_rsp_valid_i),
      .dtcm_rsp_i             (dtcm_rsp_i),
      .dtcm_rd_drop_o         (dtcm_rd_drop_o),
      .dtcm_stale_i           (dtcm_stale_i),
      .dc_valid_o             (dc_valid_o),
      .dc_spec_o              (dc_spec_o),
      .dc_row_addr_o          (dc_row_addr_o),
      .dc_req_o               (dc_req_o),
      .dc_gnt_i               (dc_gnt_i),
      .dc_rsp_valid_i         (dc_rsp_valid_i),
      .dc_rsp_i               (dc_rsp_i),
      .drain_valid_o          (drain_valid_o),
      .drain_req_o            (drain_req_o),
      .drain_gnt_i            (drain_gnt_i),
      .dev_valid_o            (dev_valid_o),
      .dev_req_o              (dev_req_o),
      .dev_ready_i            (dev_ready_i),
      .dev_rsp_valid_i        (dev_rsp_valid_i),
      .dev_rsp_i              (dev_rsp_i),
      .dma_wr_valid_i         (dma_wr_valid_i),
      .dma_wr_i               (dma_wr_i),
      .dcs_valid_o            (dcs_valid_o),
      .dcs_req_o              (dcs_req_o),
      .dcs_gnt_i              (dcs_gnt_i),
      .dcs_done_i             (dcs_done_i),
      .dcs_rsp_i              (dcs_rsp_i),
      .dc_evict_valid_i       (dc_evict_valid_i),
      .dc_evict_addr_i        (dc_evict_addr_i),
      .dc_evict_set_i         (dc_evict_set_i),
      .dc_wr_idle_i           (dc_wr_idle_i),
      .dc_deny_o              (dc_deny_o),
      .dc_live_o              (dc_live_o),
      .dc_oldest_o            (dc_oldest_o)
  );

  // Oldest uncommitted: WB is empty (a slot 0 paired with a memory slot 1 cannot trap). While an
  // interrupt is requested no device access, AMO or SC starts, so a stream of them cannot keep
  // the interrupt out (it is taken before the waiting one, which runs again after the handler).
  assign lsu_me_oldest = !(|wb_v) && !intr_pending;

  // Fields of the memory uop in EX the triggers do not read.
  logic unused_lsu_ex_uop;
  assign unused_lsu_ex_uop = ^lsu_ex_uop;

  // A request held off by debug (halted, or stepping without STEPIE) does not hold back device
  // accesses; a debug halt request does, like an interrupt.
  assign intr_pending      = ((intr_valid || nmi_req) && !dbg_intr_mask) || dbg_halt_req;

  // ---------------------------------------------------------------------------------------------
  // Debug mode
  // ---------------------------------------------------------------------------------------------

  ib_dbg_core #(
      .Cfg(Cfg)
  ) u_dbg_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (dbg_ctrl_i),
      .sts_o        (dbg_sts_o),
      .priv_i       (priv),
      .halt_req_o   (dbg_halt_req),
      .halt_cause_o (dbg_halt_cause),
      .resume_o     (dbg_resume),
      .dpc_o        (dbg_dpc),
      .step_o       (dbg_step),
      .intr_mask_o  (dbg_intr_mask),
      .ebreak_en_o  (dbg_ebreak_en),
      .enter_i      (dbg_enter),
      .enter_cause_i(dbg_enter_cause),
      .enter_pc_i   (dbg_enter_pc),
      .halted_o     (dbg_halted),
      .count_stop_o (dbg_count_stop)
  );

  // Abstract commands: instruction sequences fed to the decoder while halted. A debug-only CSR
  // is written by a committed csrrw (the only form the sequences use to write them).

  // Triggers: execute check on the PCs in DE, load/store check on the memory uop in EX (the slot
  // with FU_LSU; lsu_ex_valid qualifies it: another uop there is not a memory operation).
  ib_dbg_trig u_dbg_trig (
      .cfg_i      (dbg_trig_cfg_i),
      .priv_i     (priv),
      .halted_i   (dbg_halted),
      .de_pc_i    (de_pc),
      .de_fire_o  (trig_de_fire),
      .de_halt_o  (trig_de_halt),
      .ex_mem_op_i(lsu_ex_valid ? lsu_ex_uop.mem_op : MEM_NONE),
      .ex_exc_i   (lsu_ex_uop.exc),
      .ex_rs1_i   (lsu_ex_rs1),
      .ex_imm_i   (lsu_ex_uop.imm),
      .ex_fire_o  (trig_ex_fire),
      .ex_halt_o  (trig_ex_halt),
      .ex_addr_o  (trig_ex_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Wait for interrupt
  // ---------------------------------------------------------------------------------------------
  ib_wfi #(
      .Cfg(Cfg)
  ) u_wfi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wfi_i         (wfi_commit),
      .wake_i        (wfi_wake),
      .dbg_halt_req_i(dbg_halt_req_i),
      .sb_empty_i    (wfi_idle),
      .wait_o        (wfi_wait),
      .gate_ok_o     (sleep_o)
  );

  // Fetch requests carry the current privilege (ARPROT[0] of the instruction master), set by
  // fetch from fetch_priv. It changes at the commit of a trap or return, which redirects fetch
  // in the same cycle.
  assign fetch_priv = priv;
  assign wfi_o      = wfi_wait;

  // No older instruction in flight (a device fetch is made only then): nothing offered to decode
  // (instruction queue and realignment buffer), IS, EX, ME and WB empty, no redirect asserted.
  // ex_busy_q follows the EX register's valid (loaded on ex_ready, cleared by the EX kills).
  logic ex_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_busy_q <= 1'b0;
    end else if (ex_flush || ex_redirect_valid) begin
      ex_busy_q <= 1'b0;
    end else if (ex_ready) begin
      ex_busy_q <= |is_valid;
    end
  end

  assign fetch_nonspec_o = !fe_avail && perf_issue_empty && !ex_busy_q && !(|me_v) &&
                           !(|wb_v) && !commit_redirect_valid && !ex_redirect_valid &&
                           !de_redirect_valid;
  assign pmp_entry_o = pmp_entry;

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    perf                 = '0;
    perf.cycle           = 1'b1;
    perf.icache_miss     = perf_icache_miss || ic_miss_i;
    perf.dcache_miss     = dc_miss_i;
    perf.dual_issue      = perf_dual_issue;
    perf.issue_empty     = perf_issue_empty;
    perf.issue_stall     = perf_issue_stall;
    perf.branch_resolved = bp_update_valid;
    perf.mispredict      = perf_mispredict;
    perf.div_busy        = perf_div_busy;
    perf.load_use_stall  = perf_load_use;
    perf.dev_wait        = perf_dev_wait;
    perf.sb_full_stall   = perf_sb_full;
    perf.intr_taken      = perf_intr;
    perf.exc_taken       = perf_exc;
    perf.ic_fill_wait    = ic_fill_wait_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Fetch sees at most one redirect per cycle (commit > EX > DE: the lower ones are masked by
  // their producers in a flush cycle), and no decode redirect follows a flush.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit_redirect_valid, ex_redirect_valid, de_redirect_valid}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) idu_flush |=> !de_redirect_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {commit_redirect_valid, ex_redirect_valid, de_redirect_valid}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_core
