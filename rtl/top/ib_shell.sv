// ib_shell: the shell of one core complex: everything of ib_top that samples an asynchronous
//   input or runs on another clock.
// Function: core reset synchronizer; debug reset synchronizers (debug and core clock domains);
//   two-flop synchronizers of fetch_enable_i, nmi_i and irq_i; the debug APB4 slave with its
//   crossings into the core clock domain (ib_dbg_apb); the windowed watchdog's crossings and
//   counter (ib_fault_wdt). Its core-domain outputs go to ib_complex.
// Latency: resets and synchronized inputs two core cycles (ib_rst_sync, ib_sync); the debug
//   crossing and the watchdog as ib_dbg_apb and ib_fault_wdt give them.
// Handshakes: APB4 psel/penable/pready; dbg_req_valid_o/dbg_req_ready_i and
//   dbg_rsp_valid_i/dbg_rsp_ready_o (ib_cdc_handshake ends); watchdog configuration write and
//   kick one-cycle pulses, expiry report one cycle of wdt_err_valid_o.
module ib_shell
  import ib_pkg::*;
  import ib_dbg_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned IrqN = Cfg.IrqSources
) (
    // Core clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Static input and interrupts (asynchronous)
    input  logic                                 fetch_enable_i,
    input  logic                      [IrqN-1:0] irq_i,
    input  logic                                 nmi_i,
    // APB4 debug port (own clock and reset)
    input  logic                                 dbg_pclk_i,
    input  logic                                 dbg_presetn_i,
    input  logic                                 dbg_psel_i,
    input  logic                                 dbg_penable_i,
    input  logic                      [    11:0] dbg_paddr_i,
    input  logic                                 dbg_pwrite_i,
    input  logic                      [    31:0] dbg_pwdata_i,
    input  logic                      [     3:0] dbg_pstrb_i,
    input  logic                      [     2:0] dbg_pprot_i,
    output logic                                 dbg_pready_o,
    output logic                      [    31:0] dbg_prdata_o,
    output logic                                 dbg_pslverr_o,
    // Watchdog clock and reset
    input  logic                                 wdt_clk_i,
    input  logic                                 wdt_rst_ni,
    // Core domain, to the complex: resets and synchronized inputs
    output logic                                 rst_core_no,          // core reset
    output logic                                 rst_dbg_core_no,      // debug reset
    output logic                                 fetch_enable_sync_o,
    output logic                      [IrqN-1:0] irq_sync_o,
    output logic                                 nmi_sync_o,
    // Core domain: debug register access (ends of the APB crossing)
    output logic                                 dbg_req_valid_o,
    output ib_dbg_req_t                          dbg_req_o,
    input  logic                                 dbg_req_ready_i,
    input  logic                                 dbg_rsp_valid_i,
    input  ib_dbg_rsp_t                          dbg_rsp_i,
    output logic                                 dbg_rsp_ready_o,
    input  logic                                 dbg_core_up_i,
    // Core domain: windowed watchdog (the fault collector's side)
    input  ib_fault_pkg::ib_wdt_cfg_t            wdt_cfg_i,
    input  logic                                 wdt_cfg_write_i,
    input  logic                                 wdt_kick_i,
    output logic                                 wdt_cfg_busy_o,
    output logic                                 wdt_kick_busy_o,
    output logic                                 wdt_err_valid_o,
    output ib_err_event_t                        wdt_err_o,
    output ib_fault_pkg::ib_wdt_exp_t            wdt_exp_o
);

  // ---------------------------------------------------------------------------------------------
  // Reset synchronization (core domain)
  // ---------------------------------------------------------------------------------------------

  ib_rst_sync u_rst_sync_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_core_no)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch enable: a static input that may change in any clock domain; synchronized, so the first
  // fetch starts from a register (two cycles after the input rises). The boot address is
  // registered in the complex.
  // ---------------------------------------------------------------------------------------------

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_fetch_enable (
      .clk_i (clk_i),
      .rst_ni(rst_core_no),
      .d_i   (fetch_enable_i),
      .q_o   (fetch_enable_sync_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt and NMI synchronizers
  // ---------------------------------------------------------------------------------------------
  // The NMI input may come from another clock domain: it is synchronized (level, held by its
  // source until the handler clears the cause).

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_nmi (
      .clk_i (clk_i),
      .rst_ni(rst_core_no),
      .d_i   (nmi_i),
      .q_o   (nmi_sync_o)
  );

  // Interrupt inputs (level or rising edge as programmed in the interrupt controller): two-flop
  // synchronizers, then edge detection in the controller.

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (IrqN)
  ) u_sync_irq (
      .clk_i (clk_i),
      .rst_ni(rst_core_no),
      .d_i   (irq_i),
      .q_o   (irq_sync_o)
  );

  // Inputs not used: the APB protection bits.
  logic unused_inputs;
  assign unused_inputs = ^dbg_pprot_i;

  // ---------------------------------------------------------------------------------------------
  // Run-control debug: APB4 slave (debug clock) crossing into the debug registers (free-running
  // core clock, debug reset), so the registers survive a core reset and answer while the core
  // clock is gated.
  // ---------------------------------------------------------------------------------------------
  logic rst_dbg_n;  // debug reset released in the debug clock domain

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
      .rst_no     (rst_dbg_core_no)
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
      .core_dbg_rst_ni(rst_dbg_core_no),
      .core_up_i      (dbg_core_up_i),
      .req_valid_o    (dbg_req_valid_o),
      .req_o          (dbg_req_o),
      .req_ready_i    (dbg_req_ready_i),
      .rsp_valid_i    (dbg_rsp_valid_i),
      .rsp_i          (dbg_rsp_i),
      .rsp_ready_o    (dbg_rsp_ready_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Windowed watchdog: its crossings and its counter on wdt_clk_i; the configuration registers
  // and the expiry's log entry are in the complex's fault collector.
  // ---------------------------------------------------------------------------------------------
  ib_fault_wdt #(
      .Cfg(Cfg)
  ) u_wdt (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_no),
      .cfg_i      (wdt_cfg_i),
      .cfg_write_i(wdt_cfg_write_i),
      .kick_i     (wdt_kick_i),
      .cfg_busy_o (wdt_cfg_busy_o),
      .kick_busy_o(wdt_kick_busy_o),
      .err_valid_o(wdt_err_valid_o),
      .err_o      (wdt_err_o),
      .exp_o      (wdt_exp_o),
      .wdt_clk_i  (wdt_clk_i),
      .wdt_rst_ni (wdt_rst_ni)
  );

endmodule : ib_shell
