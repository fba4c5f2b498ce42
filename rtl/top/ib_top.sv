// ib_top: Ibadan-CPU core complex, the shell around ib_complex.
// Function: dual-issue RV32IMAC core with ITCM, DTCM, an AXI4 slave port into the TCMs, an AXI4
//   instruction master, an AXI4 data master, a 32-bit peripheral port, interrupt inputs, an APB4
//   debug port and fault outputs. The shell holds what samples an asynchronous input or runs on
//   another clock: the reset synchronizers, the synchronizers of irq_i, nmi_i and fetch_enable_i,
//   the debug APB domain with its crossing (ib_dbg_apb) and the windowed watchdog (ib_fault_wdt);
//   ib_complex holds everything else, on the core clock alone.
// Clocks: clk_i (core), dbg_pclk_i (debug APB), wdt_clk_i (watchdog); each with its own
//   active-low asynchronous reset, released synchronously inside.
// Handshakes: AXI4 valid/ready on every channel; APB4 psel/penable/pready; peripheral port: a
//   one-cycle request (periph_req_o), a response (periph_rvalid_i) one or more cycles later.
`include "ib_axi_typedef.svh"

module ib_top
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw = Cfg.AxiIdWidth,
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned IrqN  = Cfg.IrqSources
) (
    // Core clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Static configuration
    input  logic [     31:0] hart_id_i,
    input  logic [     31:0] boot_addr_i,
    input  logic             fetch_enable_i,
    // AXI4 instruction master (read only)
    output logic [AxiIw-1:0] m_axi_i_arid_o,
    output logic [     31:0] m_axi_i_araddr_o,
    output logic [      7:0] m_axi_i_arlen_o,
    output logic [      2:0] m_axi_i_arsize_o,
    output logic [      1:0] m_axi_i_arburst_o,
    output logic             m_axi_i_arlock_o,
    output logic [      3:0] m_axi_i_arcache_o,
    output logic [      2:0] m_axi_i_arprot_o,
    output logic [      3:0] m_axi_i_arqos_o,
    output logic             m_axi_i_arvalid_o,
    input  logic             m_axi_i_arready_i,
    input  logic [AxiIw-1:0] m_axi_i_rid_i,
    input  logic [AxiDw-1:0] m_axi_i_rdata_i,
    input  logic [      1:0] m_axi_i_rresp_i,
    input  logic             m_axi_i_rlast_i,
    input  logic             m_axi_i_rvalid_i,
    output logic             m_axi_i_rready_o,
    // AXI4 data master
    output logic [AxiIw-1:0] m_axi_d_awid_o,
    output logic [     31:0] m_axi_d_awaddr_o,
    output logic [      7:0] m_axi_d_awlen_o,
    output logic [      2:0] m_axi_d_awsize_o,
    output logic [      1:0] m_axi_d_awburst_o,
    output logic             m_axi_d_awlock_o,
    output logic [      3:0] m_axi_d_awcache_o,
    output logic [      2:0] m_axi_d_awprot_o,
    output logic [      3:0] m_axi_d_awqos_o,
    output logic             m_axi_d_awvalid_o,
    input  logic             m_axi_d_awready_i,
    output logic [AxiDw-1:0] m_axi_d_wdata_o,
    output logic [AxiSw-1:0] m_axi_d_wstrb_o,
    output logic             m_axi_d_wlast_o,
    output logic             m_axi_d_wvalid_o,
    input  logic             m_axi_d_wready_i,
    input  logic [AxiIw-1:0] m_axi_d_bid_i,
    input  logic [      1:0] m_axi_d_bresp_i,
    input  logic             m_axi_d_bvalid_i,
    output logic             m_axi_d_bready_o,
    output logic [AxiIw-1:0] m_axi_d_arid_o,
    output logic [     31:0] m_axi_d_araddr_o,
    output logic [      7:0] m_axi_d_arlen_o,
    output logic [      2:0] m_axi_d_arsize_o,
    output logic [      1:0] m_axi_d_arburst_o,
    output logic             m_axi_d_arlock_o,
    output logic [      3:0] m_axi_d_arcache_o,
    output logic [      2:0] m_axi_d_arprot_o,
    output logic [      3:0] m_axi_d_arqos_o,
    output logic             m_axi_d_arvalid_o,
    input  logic             m_axi_d_arready_i,
    input  logic [AxiIw-1:0] m_axi_d_rid_i,
    input  logic [AxiDw-1:0] m_axi_d_rdata_i,
    input  logic [      1:0] m_axi_d_rresp_i,
    input  logic             m_axi_d_rlast_i,
    input  logic             m_axi_d_rvalid_i,
    output logic             m_axi_d_rready_o,
    // AXI4 slave into ITCM and DTCM
    input  logic [AxiIw-1:0] s_axi_awid_i,
    input  logic [     31:0] s_axi_awaddr_i,
    input  logic [      7:0] s_axi_awlen_i,
    input  logic [      2:0] s_axi_awsize_i,
    input  logic [      1:0] s_axi_awburst_i,
    input  logic             s_axi_awlock_i,
    input  logic [      3:0] s_axi_awcache_i,
    input  logic [      2:0] s_axi_awprot_i,
    input  logic [      3:0] s_axi_awqos_i,
    input  logic             s_axi_awvalid_i,
    output logic             s_axi_awready_o,
    input  logic [AxiDw-1:0] s_axi_wdata_i,
    input  logic [AxiSw-1:0] s_axi_wstrb_i,
    input  logic             s_axi_wlast_i,
    input  logic             s_axi_wvalid_i,
    output logic             s_axi_wready_o,
    output logic [AxiIw-1:0] s_axi_bid_o,
    output logic [      1:0] s_axi_bresp_o,
    output logic             s_axi_bvalid_o,
    input  logic             s_axi_bready_i,
    input  logic [AxiIw-1:0] s_axi_arid_i,
    input  logic [     31:0] s_axi_araddr_i,
    input  logic [      7:0] s_axi_arlen_i,
    input  logic [      2:0] s_axi_arsize_i,
    input  logic [      1:0] s_axi_arburst_i,
    input  logic             s_axi_arlock_i,
    input  logic [      3:0] s_axi_arcache_i,
    input  logic [      2:0] s_axi_arprot_i,
    input  logic [      3:0] s_axi_arqos_i,
    input  logic             s_axi_arvalid_i,
    output logic             s_axi_arready_o,
    output logic [AxiIw-1:0] s_axi_rid_o,
    output logic [AxiDw-1:0] s_axi_rdata_o,
    output logic [      1:0] s_axi_rresp_o,
    output logic             s_axi_rlast_o,
    output logic             s_axi_rvalid_o,
    input  logic             s_axi_rready_i,
    // Peripheral port (32-bit, single cycle request, non-posted)
    output logic             periph_req_o,
    output logic             periph_we_o,
    output logic [     31:0] periph_addr_o,
    output logic [      3:0] periph_be_o,
    output logic [     31:0] periph_wdata_o,
    input  logic             periph_rvalid_i,
    input  logic [     31:0] periph_rdata_i,
    input  logic             periph_err_i,
    // Interrupts (level or rising edge per source, as programmed) and non-maskable interrupt
    input  logic [ IrqN-1:0] irq_i,
    input  logic             nmi_i,
    // APB4 debug port (own clock and reset)
    input  logic             dbg_pclk_i,
    input  logic             dbg_presetn_i,
    input  logic             dbg_psel_i,
    input  logic             dbg_penable_i,
    input  logic [     11:0] dbg_paddr_i,
    input  logic             dbg_pwrite_i,
    input  logic [     31:0] dbg_pwdata_i,
    input  logic [      3:0] dbg_pstrb_i,
    input  logic [      2:0] dbg_pprot_i,
    output logic             dbg_pready_o,
    output logic [     31:0] dbg_prdata_o,
    output logic             dbg_pslverr_o,
    // Watchdog clock and reset
    input  logic             wdt_clk_i,
    input  logic             wdt_rst_ni,
    // Fault outputs
    output logic             fault_o,
    output logic             safe_state_o,
    output logic             reset_req_o
);

  // ---------------------------------------------------------------------------------------------
  // Reset synchronization (core domain)
  // ---------------------------------------------------------------------------------------------
  logic rst_core_n;

  ib_rst_sync u_rst_sync_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_core_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch enable: a static input that may change in any clock domain; synchronized, so the first
  // fetch starts from a register (two cycles after the input rises). The boot address is
  // registered in the complex.
  // ---------------------------------------------------------------------------------------------
  logic fetch_enable_sync;

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_fetch_enable (
      .clk_i (clk_i),
      .rst_ni(rst_core_n),
      .d_i   (fetch_enable_i),
      .q_o   (fetch_enable_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt and NMI synchronizers
  // ---------------------------------------------------------------------------------------------
  // The NMI input may come from another clock domain: it is synchronized (level, held by its
  // source until the handler clears the cause).
  logic nmi_sync;

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_nmi (
      .clk_i (clk_i),
      .rst_ni(rst_core_n),
      .d_i   (nmi_i),
      .q_o   (nmi_sync)
  );

  // Interrupt inputs (level or rising edge as programmed in the interrupt controller): two-flop
  // synchronizers, then edge detection in the controller.
  logic [IrqN-1:0] irq_sync;

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (IrqN)
  ) u_sync_irq (
      .clk_i (clk_i),
      .rst_ni(rst_core_n),
      .d_i   (irq_i),
      .q_o   (irq_sync)
  );

  // Inputs not used: the APB protection bits.
  logic unused_inputs;
  assign unused_inputs = ^dbg_pprot_i;

  // ---------------------------------------------------------------------------------------------
  // Run-control debug: APB4 slave (debug clock) crossing into the debug registers (free-running
  // core clock, debug reset), so the registers survive a core reset and answer while the core
  // clock is gated.
  // ---------------------------------------------------------------------------------------------
  logic        rst_dbg_core_n;  // debug reset released in the core clock domain
  logic        rst_dbg_n;  // debug reset released in the debug clock domain
  logic        dbg_req_valid;
  ib_dbg_req_t dbg_req;
  logic        dbg_req_ready;
  logic        dbg_rsp_valid;
  ib_dbg_rsp_t dbg_rsp;
  logic        dbg_rsp_ready;
  logic        dbg_core_up;

  ib_rst_sync u_rst_sync_dbg (
      .clk_i      (dbg_pclk_i),
      .rst_ni     (dbg_presetn_i),
      .test_mode_i(1'b0),
      .rst_no     (rst_dbg_n)
  );

  ib_rst_sync u_rst_sync_dbg_core (
      .clk_i      (clk_i),
      .rst_ni     (dbg_presetn_i),
      .test_mode_i(1'b0),
      .rst_no     (rst_dbg_core_n)
  );

  ib_dbg_apb #(
      .Cfg(Cfg)
  ) u_dbg_apb (
      .pclk_i         (dbg_pclk_i),
      .presetn_i      (rst_dbg_n),
      .psel_i         (dbg_psel_i),
      .penable_i      (dbg_penable_i),
      .paddr_i        (dbg_paddr_i),
      .pwrite_i       (dbg_pwrite_i),
      .pwdata_i       (dbg_pwdata_i),
      .pstrb_i        (dbg_pstrb_i),
      .pready_o       (dbg_pready_o),
      .prdata_o       (dbg_prdata_o),
      .pslverr_o      (dbg_pslverr_o),
      .clk_i          (clk_i),
      .core_dbg_rst_ni(rst_dbg_core_n),
      .core_up_i      (dbg_core_up),
      .req_valid_o    (dbg_req_valid),
      .req_o          (dbg_req),
      .req_ready_i    (dbg_req_ready),
      .rsp_valid_i    (dbg_rsp_valid),
      .rsp_i          (dbg_rsp),
      .rsp_ready_o    (dbg_rsp_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Windowed watchdog: its crossings and its counter on wdt_clk_i; the configuration registers
  // and the expiry's log entry are in the complex's fault collector.
  // ---------------------------------------------------------------------------------------------
  ib_fault_pkg::ib_wdt_cfg_t wdt_cfg;
  logic                      wdt_cfg_write;
  logic                      wdt_kick;
  logic                      wdt_cfg_busy;
  logic                      wdt_kick_busy;
  logic                      wdt_err_valid;
  ib_err_event_t             wdt_err;
  ib_fault_pkg::ib_wdt_exp_t wdt_exp;

  ib_fault_wdt #(
      .Cfg(Cfg)
  ) u_wdt (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .cfg_i      (wdt_cfg),
      .cfg_write_i(wdt_cfg_write),
      .kick_i     (wdt_kick),
      .cfg_busy_o (wdt_cfg_busy),
      .kick_busy_o(wdt_kick_busy),
      .err_valid_o(wdt_err_valid),
      .err_o      (wdt_err),
      .exp_o      (wdt_exp),
      .wdt_clk_i  (wdt_clk_i),
      .wdt_rst_ni (wdt_rst_ni)
  );

  // ---------------------------------------------------------------------------------------------
  // Core complex (core clock only)
  // ---------------------------------------------------------------------------------------------
  ib_complex #(
      .Cfg(Cfg)
  ) u_complex (
      .clk_i              (clk_i),
      .rst_core_ni        (rst_core_n),
      .rst_dbg_core_ni    (rst_dbg_core_n),
      .hart_id_i          (hart_id_i),
      .boot_addr_i        (boot_addr_i),
      .fetch_enable_sync_i(fetch_enable_sync),
      .m_axi_i_arid_o     (m_axi_i_arid_o),
      .m_axi_i_araddr_o   (m_axi_i_araddr_o),
      .m_axi_i_arlen_o    (m_axi_i_arlen_o),
      .m_axi_i_arsize_o   (m_axi_i_arsize_o),
      .m_axi_i_arburst_o  (m_axi_i_arburst_o),
      .m_axi_i_arlock_o   (m_axi_i_arlock_o),
      .m_axi_i_arcache_o  (m_axi_i_arcache_o),
      .m_axi_i_arprot_o   (m_axi_i_arprot_o),
      .m_axi_i_arqos_o    (m_axi_i_arqos_o),
      .m_axi_i_arvalid_o  (m_axi_i_arvalid_o),
      .m_axi_i_arready_i  (m_axi_i_arready_i),
      .m_axi_i_rid_i      (m_axi_i_rid_i),
      .m_axi_i_rdata_i    (m_axi_i_rdata_i),
      .m_axi_i_rresp_i    (m_axi_i_rresp_i),
      .m_axi_i_rlast_i    (m_axi_i_rlast_i),
      .m_axi_i_rvalid_i   (m_axi_i_rvalid_i),
      .m_axi_i_rready_o   (m_axi_i_rready_o),
      .m_axi_d_awid_o     (m_axi_d_awid_o),
      .m_axi_d_awaddr_o   (m_axi_d_awaddr_o),
      .m_axi_d_awlen_o    (m_axi_d_awlen_o),
      .m_axi_d_awsize_o   (m_axi_d_awsize_o),
      .m_axi_d_awburst_o  (m_axi_d_awburst_o),
      .m_axi_d_awlock_o   (m_axi_d_awlock_o),
      .m_axi_d_awcache_o  (m_axi_d_awcache_o),
      .m_axi_d_awprot_o   (m_axi_d_awprot_o),
      .m_axi_d_awqos_o    (m_axi_d_awqos_o),
      .m_axi_d_awvalid_o  (m_axi_d_awvalid_o),
      .m_axi_d_awready_i  (m_axi_d_awready_i),
      .m_axi_d_wdata_o    (m_axi_d_wdata_o),
      .m_axi_d_wstrb_o    (m_axi_d_wstrb_o),
      .m_axi_d_wlast_o    (m_axi_d_wlast_o),
      .m_axi_d_wvalid_o   (m_axi_d_wvalid_o),
      .m_axi_d_wready_i   (m_axi_d_wready_i),
      .m_axi_d_bid_i      (m_axi_d_bid_i),
      .m_axi_d_bresp_i    (m_axi_d_bresp_i),
      .m_axi_d_bvalid_i   (m_axi_d_bvalid_i),
      .m_axi_d_bready_o   (m_axi_d_bready_o),
      .m_axi_d_arid_o     (m_axi_d_arid_o),
      .m_axi_d_araddr_o   (m_axi_d_araddr_o),
      .m_axi_d_arlen_o    (m_axi_d_arlen_o),
      .m_axi_d_arsize_o   (m_axi_d_arsize_o),
      .m_axi_d_arburst_o  (m_axi_d_arburst_o),
      .m_axi_d_arlock_o   (m_axi_d_arlock_o),
      .m_axi_d_arcache_o  (m_axi_d_arcache_o),
      .m_axi_d_arprot_o   (m_axi_d_arprot_o),
      .m_axi_d_arqos_o    (m_axi_d_arqos_o),
      .m_axi_d_arvalid_o  (m_axi_d_arvalid_o),
      .m_axi_d_arready_i  (m_axi_d_arready_i),
      .m_axi_d_rid_i      (m_axi_d_rid_i),
      .m_axi_d_rdata_i    (m_axi_d_rdata_i),
      .m_axi_d_rresp_i    (m_axi_d_rresp_i),
      .m_axi_d_rlast_i    (m_axi_d_rlast_i),
      .m_axi_d_rvalid_i   (m_axi_d_rvalid_i),
      .m_axi_d_rready_o   (m_axi_d_rready_o),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awlock_i     (s_axi_awlock_i),
      .s_axi_awcache_i    (s_axi_awcache_i),
      .s_axi_awprot_i     (s_axi_awprot_i),
      .s_axi_awqos_i      (s_axi_awqos_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arsize_i     (s_axi_arsize_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_arlock_i     (s_axi_arlock_i),
      .s_axi_arcache_i    (s_axi_arcache_i),
      .s_axi_arprot_i     (s_axi_arprot_i),
      .s_axi_arqos_i      (s_axi_arqos_i),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .periph_req_o       (periph_req_o),
      .periph_we_o        (periph_we_o),
      .periph_addr_o      (periph_addr_o),
      .periph_be_o        (periph_be_o),
      .periph_wdata_o     (periph_wdata_o),
      .periph_rvalid_i    (periph_rvalid_i),
      .periph_rdata_i     (periph_rdata_i),
      .periph_err_i       (periph_err_i),
      .irq_sync_i         (irq_sync),
      .nmi_sync_i         (nmi_sync),
      .dbg_req_valid_i    (dbg_req_valid),
      .dbg_req_i          (dbg_req),
      .dbg_req_ready_o    (dbg_req_ready),
      .dbg_rsp_valid_o    (dbg_rsp_valid),
      .dbg_rsp_o          (dbg_rsp),
      .dbg_rsp_ready_i    (dbg_rsp_ready),
      .dbg_core_up_o      (dbg_core_up),
      .wdt_cfg_o          (wdt_cfg),
      .wdt_cfg_write_o    (wdt_cfg_write),
      .wdt_kick_o         (wdt_kick),
      .wdt_cfg_busy_i     (wdt_cfg_busy),
      .wdt_kick_busy_i    (wdt_kick_busy),
      .wdt_err_valid_i    (wdt_err_valid),
      .wdt_err_i          (wdt_err),
      .wdt_exp_i          (wdt_exp),
      .fault_o            (fault_o),
      .safe_state_o       (safe_state_o),
      .reset_req_o        (reset_req_o)
  );

endmodule : ib_top
