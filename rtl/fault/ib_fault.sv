// ib_fault: fault collector of Ibadan-CPU.
// Function: takes the error events of every detector of every source (one port per detector,
//   ib_fault_pkg port table, each event naming its source), counts them per class, logs them in
//   a queue of records read and popped through the core-local page LPAGE_FAULT, and applies the
//   programmed action of each event's class and kind: NMI request, fault output, safe state,
//   reset request. Holds the bus timeout limits of both AXI masters and the peripheral port, the
//   retire watchdog, the windowed watchdog's registers and the error-injection registers. The
//   windowed watchdog's crossing and counter (ib_fault_wdt, on wdt_clk) sit beside the
//   collector, outside its clock domain, on the wdt_* ports. The watchdogs' own events enter the
//   log like external ones on the ports FltPortRwdt and FltPortWdt; those entries of err_valid_i
//   are not used.
// Latency: an event pulsed in t is in the input register in t+1, its causes are set at the end
//   of t+1 (nmi_o, fault_o, safe_state_o, reset_req_o from registers in t+2), its record is
//   readable from t+3 at the earliest.
// Handshakes: err_valid_i one cycle per event; the page answers in the cycle of the access;
//   inject_o arms are held until the target's done pulse.
module ib_fault
  import ib_pkg::*;
  import ib_fault_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     reg_req_t = ib_reg_req_t,
    parameter type     reg_rsp_t = ib_reg_rsp_t
) (
    // Core clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Error events, one port per detector
    input  logic           [FltPorts-1:0] err_valid_i,
    input  ib_err_event_t  [FltPorts-1:0] err_i,
    // Core state for the retire watchdog
    input  logic           [         1:0] retire_valid_i,          // slot retired an instruction
    input  logic           [        31:0] retire_pc_i,             // pc of the youngest one
    input  logic                          fetch_enable_i,
    input  logic                          halted_i,                // debug halt
    input  logic                          wfi_i,                   // waiting in WFI
    input  logic                          nmi_ack_i,               // the core took an NMI
    // Windowed watchdog (ib_fault_wdt, core-domain side)
    output ib_wdt_cfg_t                   wdt_cfg_o,               // configuration registers
    output logic                          wdt_cfg_write_o,         // one of them was written
    output logic                          wdt_kick_o,              // kick written with the key
    input  logic                          wdt_cfg_busy_i,
    input  logic                          wdt_kick_busy_i,
    input  logic                          wdt_err_valid_i,         // expiry report
    input  ib_err_event_t                 wdt_err_i,
    input  ib_wdt_exp_t                   wdt_exp_i,
    // Register page LPAGE_FAULT
    input  logic                          reg_valid_i,
    input  reg_req_t                      reg_req_i,
    output reg_rsp_t                      reg_rsp_o,
    // Bus timeout limits
    output logic           [        31:0] axi_timeout_limit_o,
    output logic           [        31:0] periph_timeout_limit_o,
    // Error injection
    output ib_inject_t                    inject_o,
    input  ib_inject_ack_t                inject_ack_i,
    // Outputs
    output logic                          nmi_o,
    output logic                          fault_o,
    output logic                          safe_state_o,
    output logic                          reset_req_o
);

  if (FltSrcs != int'(ESRC_LOCKSTEP) + 1) begin : g_chk_srcs
    $error("ib_fault: FltSrcs must equal the number of ib_err_src_e values");
  end

  // ---------------------------------------------------------------------------------------------
  // Watchdogs
  // ---------------------------------------------------------------------------------------------
  logic                 rwdt_en;
  logic          [31:0] rwdt_limit;
  logic                 rwdt_err_valid;
  ib_err_event_t        rwdt_err;
  ib_wdt_cfg_t          wdt_cfg;
  logic                 wdt_cfg_write;
  logic                 wdt_kick;
  logic                 wdt_cfg_busy;
  logic                 wdt_kick_busy;
  logic                 wdt_err_valid;
  ib_err_event_t        wdt_err;
  ib_wdt_exp_t          wdt_exp;

  ib_fault_rwdt #(
      .Cfg(Cfg)
  ) u_rwdt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (rwdt_en),
      .limit_i       (rwdt_limit),
      .retire_valid_i(retire_valid_i),
      .retire_pc_i   (retire_pc_i),
      .fetch_enable_i(fetch_enable_i),
      .halted_i      (halted_i),
      .wfi_i         (wfi_i),
      .err_valid_o   (rwdt_err_valid),
      .err_o         (rwdt_err)
  );

  // Windowed watchdog: ib_fault_wdt outside the collector, on the wdt_* ports.
  assign wdt_cfg_o       = wdt_cfg;
  assign wdt_cfg_write_o = wdt_cfg_write;
  assign wdt_kick_o      = wdt_kick;
  assign wdt_cfg_busy    = wdt_cfg_busy_i;
  assign wdt_kick_busy   = wdt_kick_busy_i;
  assign wdt_err_valid   = wdt_err_valid_i;
  assign wdt_err         = wdt_err_i;
  assign wdt_exp         = wdt_exp_i;

  // ---------------------------------------------------------------------------------------------
  // Event ports: external sources and the watchdogs
  // ---------------------------------------------------------------------------------------------
  logic          [FltPorts-1:0] ev_valid;
  ib_err_event_t [FltPorts-1:0] ev;

  always_comb begin
    ev_valid              = err_valid_i;
    ev                    = err_i;
    ev_valid[FltPortRwdt] = rwdt_err_valid;
    ev[FltPortRwdt]       = rwdt_err;
    ev_valid[FltPortWdt]  = wdt_err_valid;
    ev[FltPortWdt]        = wdt_err;
  end

  // ---------------------------------------------------------------------------------------------
  // Log and registers
  // ---------------------------------------------------------------------------------------------
  logic          [  FltPorts-1:0]              in_valid;
  ib_err_event_t [  FltPorts-1:0]              in_ev;
  logic                                        head_valid;
  ib_fault_rec_t                               head;
  logic          [FltLogCntW-1:0]              count;
  logic                                        pop;
  logic          [FltClasses-1:0][FltCntW-1:0] cnt;
  logic          [FltClasses-1:0]              cnt_clr;
  logic          [   FltCntW-1:0]              drop;
  logic                                        drop_clr;
  logic                                        ovf;
  logic                                        ovf_clr;
  logic          [          31:0]              stamp;

  ib_fault_log #(
      .Cfg(Cfg)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ev_valid_i  (ev_valid),
      .ev_i        (ev),
      .in_valid_o  (in_valid),
      .in_ev_o     (in_ev),
      .head_valid_o(head_valid),
      .head_o      (head),
      .count_o     (count),
      .pop_i       (pop),
      .cnt_o       (cnt),
      .cnt_clr_i   (cnt_clr),
      .drop_o      (drop),
      .drop_clr_i  (drop_clr),
      .ovf_o       (ovf),
      .ovf_clr_i   (ovf_clr),
      .time_o      (stamp)
  );

  ib_fault_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .reg_valid_i           (reg_valid_i),
      .reg_req_i             (reg_req_i),
      .reg_rsp_o             (reg_rsp_o),
      .in_valid_i            (in_valid),
      .in_ev_i               (in_ev),
      .head_valid_i          (head_valid),
      .head_i                (head),
      .count_i               (count),
      .pop_o                 (pop),
      .cnt_i                 (cnt),
      .cnt_clr_o             (cnt_clr),
      .drop_i                (drop),
      .drop_clr_o            (drop_clr),
      .ovf_i                 (ovf),
      .ovf_clr_o             (ovf_clr),
      .time_i                (stamp),
      .rwdt_en_o             (rwdt_en),
      .rwdt_limit_o          (rwdt_limit),
      .wdt_cfg_o             (wdt_cfg),
      .wdt_cfg_write_o       (wdt_cfg_write),
      .wdt_kick_o            (wdt_kick),
      .wdt_cfg_busy_i        (wdt_cfg_busy),
      .wdt_kick_busy_i       (wdt_kick_busy),
      .wdt_exp_valid_i       (wdt_err_valid),
      .wdt_exp_i             (wdt_exp),
      .nmi_ack_i             (nmi_ack_i),
      .axi_timeout_limit_o   (axi_timeout_limit_o),
      .periph_timeout_limit_o(periph_timeout_limit_o),
      .inject_o              (inject_o),
      .inject_ack_i          (inject_ack_i),
      .nmi_o                 (nmi_o),
      .fault_o               (fault_o),
      .safe_state_o          (safe_state_o),
      .reset_req_o           (reset_req_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The watchdog entries of the external port are not used: they must be tied to zero.
  a_wdt_ports_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !err_valid_i[FltPortRwdt] && !err_valid_i[FltPortWdt])
  else $error("ib_fault: event on a watchdog entry of the external port");
  // Every external event names the source of its port.
  for (genvar s = 0; s < FltPorts; s++) begin : g_src_chk
    a_src_field :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_i[s] |-> (err_i[s].src == flt_port_src(
        s
    )))
    else $error("ib_fault: event on port %0d names source %0d", s, err_i[s].src);
  end
`endif

endmodule : ib_fault
