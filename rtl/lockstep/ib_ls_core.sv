// ib_ls_core: one core of ib_top_ls: a shell (ib_shell) and a core complex (ib_complex), with
//   the complex's ports as the structs of the lockstep unit (ib_ls_pkg).
// Function: the shell takes the port set's asynchronous inputs (core reset, fetch enable,
//   interrupts, NMI), its part of the APB4 debug port and the watchdog clock; src_o is
//   port_in_i (the port set's synchronous inputs, the hart ID and the lockstep page and event)
//   with the shell's core-domain outputs filled in: what this shell and port set give a complex.
//   The complex takes cplx_in_i (src_o, or in lock mode the lockstep unit's delayed copy of the
//   main's) and drives cplx_out_o; the shell sees shell_out_i (the complex's outputs as the port
//   set gives them: idle for the checker in lock mode).
// Latency: as ib_shell and ib_complex; src_o's port-set fields are combinational from
//   port_in_i.
// Handshakes: as ib_shell and ib_complex.
module ib_ls_core
  import ib_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned IrqN = Cfg.IrqSources
) (
    // Core clock
    input  logic                  clk_i,
    // Asynchronous inputs of the port set: core reset, fetch enable, interrupts
    input  logic                  rst_ni,
    input  logic                  fetch_enable_i,
    input  logic       [IrqN-1:0] irq_i,
    input  logic                  nmi_i,
    // APB4 debug port of this core (own clock and reset)
    input  logic                  dbg_pclk_i,
    input  logic                  dbg_presetn_i,
    input  logic                  dbg_psel_i,
    input  logic                  dbg_penable_i,
    input  logic       [    11:0] dbg_paddr_i,
    input  logic                  dbg_pwrite_i,
    input  logic       [    31:0] dbg_pwdata_i,
    input  logic       [     3:0] dbg_pstrb_i,
    input  logic       [     2:0] dbg_pprot_i,
    output logic                  dbg_pready_o,
    output logic       [    31:0] dbg_prdata_o,
    output logic                  dbg_pslverr_o,
    // Watchdog clock and reset
    input  logic                  wdt_clk_i,
    input  logic                  wdt_rst_ni,
    // Core domain: the port set's inputs, the shell's added (src_o), the complex's ports
    input  ib_ls_in_t             port_in_i,
    output ib_ls_in_t             src_o,
    input  ib_ls_in_t             cplx_in_i,
    output ib_ls_out_t            cplx_out_o,
    input  ib_ls_out_t            shell_out_i
);

  if (Cfg.AxiDataWidth != LsAxiDw || Cfg.AxiIdWidth != LsAxiIw || IrqN != LsIrqN) begin : g_chk_cfg
    $error("ib_ls_core: the port structs of ib_ls_pkg are those of IbCfgDefault");
  end

  // ---------------------------------------------------------------------------------------------
  // Shell: resets and synchronized inputs, debug crossing, watchdog
  // ---------------------------------------------------------------------------------------------
  logic                                 sh_rst_core_n;
  logic                                 sh_rst_dbg_core_n;
  logic                                 sh_fetch_enable;
  logic                      [IrqN-1:0] sh_irq;
  logic                                 sh_nmi;
  logic                                 sh_dbg_req_valid;
  ib_dbg_pkg::ib_dbg_req_t              sh_dbg_req;
  logic                                 sh_dbg_rsp_ready;
  logic                                 sh_wdt_cfg_busy;
  logic                                 sh_wdt_kick_busy;
  logic                                 sh_wdt_err_valid;
  ib_err_event_t                        sh_wdt_err;
  ib_fault_pkg::ib_wdt_exp_t            sh_wdt_exp;

  ib_shell #(
      .Cfg(Cfg)
  ) u_shell (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fetch_enable_i     (fetch_enable_i),
      .irq_i              (irq_i),
      .nmi_i              (nmi_i),
      .dbg_pclk_i         (dbg_pclk_i),
      .dbg_presetn_i      (dbg_presetn_i),
      .dbg_psel_i         (dbg_psel_i),
      .dbg_penable_i      (dbg_penable_i),
      .dbg_paddr_i        (dbg_paddr_i),
      .dbg_pwrite_i       (dbg_pwrite_i),
      .dbg_pwdata_i       (dbg_pwdata_i),
      .dbg_pstrb_i        (dbg_pstrb_i),
      .dbg_pprot_i        (dbg_pprot_i),
      .dbg_pready_o       (dbg_pready_o),
      .dbg_prdata_o       (dbg_prdata_o),
      .dbg_pslverr_o      (dbg_pslverr_o),
      .wdt_clk_i          (wdt_clk_i),
      .wdt_rst_ni         (wdt_rst_ni),
      .rst_core_no        (sh_rst_core_n),
      .rst_dbg_core_no    (sh_rst_dbg_core_n),
      .fetch_enable_sync_o(sh_fetch_enable),
      .irq_sync_o         (sh_irq),
      .nmi_sync_o         (sh_nmi),
      .dbg_req_valid_o    (sh_dbg_req_valid),
      .dbg_req_o          (sh_dbg_req),
      .dbg_req_ready_i    (shell_out_i.dbg_req_ready),
      .dbg_rsp_valid_i    (shell_out_i.dbg_rsp_valid),
      .dbg_rsp_i          (shell_out_i.dbg_rsp),
      .dbg_rsp_ready_o    (sh_dbg_rsp_ready),
      .dbg_core_up_i      (shell_out_i.dbg_core_up),
      .wdt_cfg_i          (shell_out_i.wdt_cfg),
      .wdt_cfg_write_i    (shell_out_i.wdt_cfg_write),
      .wdt_kick_i         (shell_out_i.wdt_kick),
      .wdt_cfg_busy_o     (sh_wdt_cfg_busy),
      .wdt_kick_busy_o    (sh_wdt_kick_busy),
      .wdt_err_valid_o    (sh_wdt_err_valid),
      .wdt_err_o          (sh_wdt_err),
      .wdt_exp_o          (sh_wdt_exp)
  );

  // ---------------------------------------------------------------------------------------------
  // Core complex
  // ---------------------------------------------------------------------------------------------
  ib_complex #(
      .Cfg(Cfg)
  ) u_complex (
      .clk_i              (clk_i),
      .rst_core_ni        (cplx_in_i.rst_core_n),
      .rst_dbg_core_ni    (cplx_in_i.rst_dbg_core_n),
      .hart_id_i          (cplx_in_i.hart_id),
      .boot_addr_i        (cplx_in_i.boot_addr),
      .fetch_enable_sync_i(cplx_in_i.fetch_enable),
      .m_axi_i_arid_o     (cplx_out_o.i_ar.id),
      .m_axi_i_araddr_o   (cplx_out_o.i_ar.addr),
      .m_axi_i_arlen_o    (cplx_out_o.i_ar.len),
      .m_axi_i_arsize_o   (cplx_out_o.i_ar.size),
      .m_axi_i_arburst_o  (cplx_out_o.i_ar.burst),
      .m_axi_i_arlock_o   (cplx_out_o.i_ar.lock),
      .m_axi_i_arcache_o  (cplx_out_o.i_ar.cache),
      .m_axi_i_arprot_o   (cplx_out_o.i_ar.prot),
      .m_axi_i_arqos_o    (cplx_out_o.i_ar.qos),
      .m_axi_i_arvalid_o  (cplx_out_o.i_arvalid),
      .m_axi_i_arready_i  (cplx_in_i.i_arready),
      .m_axi_i_rid_i      (cplx_in_i.i_r.id),
      .m_axi_i_rdata_i    (cplx_in_i.i_r.data),
      .m_axi_i_rresp_i    (cplx_in_i.i_r.resp),
      .m_axi_i_rlast_i    (cplx_in_i.i_r.last),
      .m_axi_i_rvalid_i   (cplx_in_i.i_rvalid),
      .m_axi_i_rready_o   (cplx_out_o.i_rready),
      .m_axi_d_awid_o     (cplx_out_o.d_aw.id),
      .m_axi_d_awaddr_o   (cplx_out_o.d_aw.addr),
      .m_axi_d_awlen_o    (cplx_out_o.d_aw.len),
      .m_axi_d_awsize_o   (cplx_out_o.d_aw.size),
      .m_axi_d_awburst_o  (cplx_out_o.d_aw.burst),
      .m_axi_d_awlock_o   (cplx_out_o.d_aw.lock),
      .m_axi_d_awcache_o  (cplx_out_o.d_aw.cache),
      .m_axi_d_awprot_o   (cplx_out_o.d_aw.prot),
      .m_axi_d_awqos_o    (cplx_out_o.d_aw.qos),
      .m_axi_d_awvalid_o  (cplx_out_o.d_awvalid),
      .m_axi_d_awready_i  (cplx_in_i.d_awready),
      .m_axi_d_wdata_o    (cplx_out_o.d_w.data),
      .m_axi_d_wstrb_o    (cplx_out_o.d_w.strb),
      .m_axi_d_wlast_o    (cplx_out_o.d_w.last),
      .m_axi_d_wvalid_o   (cplx_out_o.d_wvalid),
      .m_axi_d_wready_i   (cplx_in_i.d_wready),
      .m_axi_d_bid_i      (cplx_in_i.d_b.id),
      .m_axi_d_bresp_i    (cplx_in_i.d_b.resp),
      .m_axi_d_bvalid_i   (cplx_in_i.d_bvalid),
      .m_axi_d_bready_o   (cplx_out_o.d_bready),
      .m_axi_d_arid_o     (cplx_out_o.d_ar.id),
      .m_axi_d_araddr_o   (cplx_out_o.d_ar.addr),
      .m_axi_d_arlen_o    (cplx_out_o.d_ar.len),
      .m_axi_d_arsize_o   (cplx_out_o.d_ar.size),
      .m_axi_d_arburst_o  (cplx_out_o.d_ar.burst),
      .m_axi_d_arlock_o   (cplx_out_o.d_ar.lock),
      .m_axi_d_arcache_o  (cplx_out_o.d_ar.cache),
      .m_axi_d_arprot_o   (cplx_out_o.d_ar.prot),
      .m_axi_d_arqos_o    (cplx_out_o.d_ar.qos),
      .m_axi_d_arvalid_o  (cplx_out_o.d_arvalid),
      .m_axi_d_arready_i  (cplx_in_i.d_arready),
      .m_axi_d_rid_i      (cplx_in_i.d_r.id),
      .m_axi_d_rdata_i    (cplx_in_i.d_r.data),
      .m_axi_d_rresp_i    (cplx_in_i.d_r.resp),
      .m_axi_d_rlast_i    (cplx_in_i.d_r.last),
      .m_axi_d_rvalid_i   (cplx_in_i.d_rvalid),
      .m_axi_d_rready_o   (cplx_out_o.d_rready),
      /* verilator lint_off PINCONNECTEMPTY */
      // The coherent L1 ports of the cluster variant: not used (AXI4 masters).
      .ic_coh_req_valid_o (),
      .ic_coh_req_o       (),
      .ic_coh_req_ready_i ('0),
      .ic_coh_rsp_valid_i ('0),
      .ic_coh_rsp_i       ('0),
      .ic_coh_rsp_ready_o (),
      .dc_coh_req_valid_o (),
      .dc_coh_req_o       (),
      .dc_coh_req_ready_i ('0),
      .dc_coh_wdat_valid_o(),
      .dc_coh_wdat_o      (),
      .dc_coh_wdat_ready_i('0),
      .dc_coh_rsp_valid_i ('0),
      .dc_coh_rsp_i       ('0),
      .dc_coh_rsp_ready_o (),
      .dc_coh_snp_valid_i ('0),
      .dc_coh_snp_i       ('0),
      .dc_coh_snp_ready_o (),
      .dc_coh_srsp_valid_o(),
      .dc_coh_srsp_o      (),
      .dc_coh_srsp_ready_i('0),
      .dc_coh_ack_valid_o (),
      .dc_coh_ack_o       (),
      .dc_coh_ack_ready_i ('0),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_axi_awid_i       (cplx_in_i.s_aw.id),
      .s_axi_awaddr_i     (cplx_in_i.s_aw.addr),
      .s_axi_awlen_i      (cplx_in_i.s_aw.len),
      .s_axi_awsize_i     (cplx_in_i.s_aw.size),
      .s_axi_awburst_i    (cplx_in_i.s_aw.burst),
      .s_axi_awlock_i     (cplx_in_i.s_aw.lock),
      .s_axi_awcache_i    (cplx_in_i.s_aw.cache),
      .s_axi_awprot_i     (cplx_in_i.s_aw.prot),
      .s_axi_awqos_i      (cplx_in_i.s_aw.qos),
      .s_axi_awvalid_i    (cplx_in_i.s_awvalid),
      .s_axi_awready_o    (cplx_out_o.s_awready),
      .s_axi_wdata_i      (cplx_in_i.s_w.data),
      .s_axi_wstrb_i      (cplx_in_i.s_w.strb),
      .s_axi_wlast_i      (cplx_in_i.s_w.last),
      .s_axi_wvalid_i     (cplx_in_i.s_wvalid),
      .s_axi_wready_o     (cplx_out_o.s_wready),
      .s_axi_bid_o        (cplx_out_o.s_b.id),
      .s_axi_bresp_o      (cplx_out_o.s_b.resp),
      .s_axi_bvalid_o     (cplx_out_o.s_bvalid),
      .s_axi_bready_i     (cplx_in_i.s_bready),
      .s_axi_arid_i       (cplx_in_i.s_ar.id),
      .s_axi_araddr_i     (cplx_in_i.s_ar.addr),
      .s_axi_arlen_i      (cplx_in_i.s_ar.len),
      .s_axi_arsize_i     (cplx_in_i.s_ar.size),
      .s_axi_arburst_i    (cplx_in_i.s_ar.burst),
      .s_axi_arlock_i     (cplx_in_i.s_ar.lock),
      .s_axi_arcache_i    (cplx_in_i.s_ar.cache),
      .s_axi_arprot_i     (cplx_in_i.s_ar.prot),
      .s_axi_arqos_i      (cplx_in_i.s_ar.qos),
      .s_axi_arvalid_i    (cplx_in_i.s_arvalid),
      .s_axi_arready_o    (cplx_out_o.s_arready),
      .s_axi_rid_o        (cplx_out_o.s_r.id),
      .s_axi_rdata_o      (cplx_out_o.s_r.data),
      .s_axi_rresp_o      (cplx_out_o.s_r.resp),
      .s_axi_rlast_o      (cplx_out_o.s_r.last),
      .s_axi_rvalid_o     (cplx_out_o.s_rvalid),
      .s_axi_rready_i     (cplx_in_i.s_rready),
      .periph_req_o       (cplx_out_o.periph_req),
      .periph_we_o        (cplx_out_o.periph_we),
      .periph_addr_o      (cplx_out_o.periph_addr),
      .periph_be_o        (cplx_out_o.periph_be),
      .periph_wdata_o     (cplx_out_o.periph_wdata),
      .periph_rvalid_i    (cplx_in_i.periph_rvalid),
      .periph_rdata_i     (cplx_in_i.periph_rdata),
      .periph_err_i       (cplx_in_i.periph_err),
      .irq_sync_i         (cplx_in_i.irq),
      .nmi_sync_i         (cplx_in_i.nmi),
      .dbg_req_valid_i    (cplx_in_i.dbg_req_valid),
      .dbg_req_i          (cplx_in_i.dbg_req),
      .dbg_req_ready_o    (cplx_out_o.dbg_req_ready),
      .dbg_rsp_valid_o    (cplx_out_o.dbg_rsp_valid),
      .dbg_rsp_o          (cplx_out_o.dbg_rsp),
      .dbg_rsp_ready_i    (cplx_in_i.dbg_rsp_ready),
      .dbg_core_up_o      (cplx_out_o.dbg_core_up),
      .wdt_cfg_o          (cplx_out_o.wdt_cfg),
      .wdt_cfg_write_o    (cplx_out_o.wdt_cfg_write),
      .wdt_kick_o         (cplx_out_o.wdt_kick),
      .wdt_cfg_busy_i     (cplx_in_i.wdt_cfg_busy),
      .wdt_kick_busy_i    (cplx_in_i.wdt_kick_busy),
      .wdt_err_valid_i    (cplx_in_i.wdt_err_valid),
      .wdt_err_i          (cplx_in_i.wdt_err),
      .wdt_exp_i          (cplx_in_i.wdt_exp),
      // The cluster's timer and halt group: not used (the complex's own timer).
      .cl_mtime_i         ('0),
      .cl_mtip_i          (1'b0),
      .cl_msip_i          (1'b0),
      .cl_halt_req_i      (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .cl_halted_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .fault_o            (cplx_out_o.fault),
      .safe_state_o       (cplx_out_o.safe_state),
      .reset_req_o        (cplx_out_o.reset_req),
      .ls_page_present_i  (cplx_in_i.ls_page_present),
      .ls_page_valid_o    (cplx_out_o.ls_page_valid),
      .ls_page_req_o      (cplx_out_o.ls_page_req),
      .ls_page_rsp_i      (cplx_in_i.ls_page_rsp),
      .ls_err_valid_i     (cplx_in_i.ls_err_valid),
      .ls_err_i           (cplx_in_i.ls_err),
      .retire_o           (cplx_out_o.retire),
      /* verilator lint_off PINCONNECTEMPTY */
      // The FP completion records are not compared (their retirement records are).
      .fp_done_o          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .irq_ack_o          (cplx_out_o.irq_ack),
      .irq_ack_id_o       (cplx_out_o.irq_ack_id),
      .irq_ack_cause_o    (cplx_out_o.irq_ack_cause),
      .nmi_ack_o          (cplx_out_o.nmi_ack),
      .exc_ack_o          (cplx_out_o.exc_ack),
      .mret_o             (cplx_out_o.mret)
  );

  // The shell sees the debug and watchdog fields of the complex's outputs only.
  logic unused_shell_out;
  assign unused_shell_out = ^shell_out_i;

  // What this shell and port set give a complex.
  always_comb begin
    src_o                = port_in_i;
    src_o.rst_core_n     = sh_rst_core_n;
    src_o.rst_dbg_core_n = sh_rst_dbg_core_n;
    src_o.fetch_enable   = sh_fetch_enable;
    src_o.irq            = sh_irq;
    src_o.nmi            = sh_nmi;
    src_o.dbg_req_valid  = sh_dbg_req_valid;
    src_o.dbg_req        = sh_dbg_req;
    src_o.dbg_rsp_ready  = sh_dbg_rsp_ready;
    src_o.wdt_cfg_busy   = sh_wdt_cfg_busy;
    src_o.wdt_kick_busy  = sh_wdt_kick_busy;
    src_o.wdt_err_valid  = sh_wdt_err_valid;
    src_o.wdt_err        = sh_wdt_err;
    src_o.wdt_exp        = sh_wdt_exp;
  end

endmodule : ib_ls_core
