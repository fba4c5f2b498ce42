// ib_dbg_sub: the debug subsystem of the complex, on the free-running core clock and the debug
//   reset, so that it survives a core reset and answers while the core clock is gated: the debug
//   registers (ib_dbg_regs: run control, abstract commands, trigger registers), reached from the
//   shell's APB crossing, and the instruction trace (ib_trace: retirement port to the trace
//   buffer, its registers in the debug unit's map and in the core-local page LPAGE_TRACE).
// Latency: that of the units (the debug and trace chapters).
// Handshakes: debug register access req_valid_i/req_ready_o and rsp_valid_o/rsp_ready_i (the
//   core-side ends of the shell's ib_cdc_handshake cells); the trace page answers in the cycle
//   of its request.
module ib_dbg_sub
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Core clock (free-running), debug reset and core reset (core-up flag)
    input  logic               clk_i,
    input  logic               rst_ni,              // debug reset
    input  logic               core_rst_ni,         // core reset
    // Debug register access: core-side ends of the shell's APB crossing
    input  logic               req_valid_i,
    input  ib_dbg_req_t        req_i,
    output logic               req_ready_o,
    output logic               rsp_valid_o,
    output ib_dbg_rsp_t        rsp_o,
    input  logic               rsp_ready_i,
    output logic               core_up_o,           // core domain out of reset (register)
    // Run control: control levels to the core, its debug-mode state, abstract commands
    output ib_dbg_ctrl_t       ctrl_o,
    input  ib_dbg_sts_t        sts_i,
    output ib_abs_cmd_t        abs_cmd_o,
    input  ib_abs_rsp_t        abs_rsp_i,
    // Debug triggers: configuration to the core, the triggers that fired (HIT bits)
    output ib_trig_cfg_t       trig_cfg_o,
    input  ib_trig_hit_t       trig_fire_i,
    // Retirement port of the core (trace) and the trace page of the core-local block
    input  ib_retire_t   [1:0] retire_i,
    input  logic               trace_page_valid_i,
    input  ib_reg_req_t        trace_page_req_i,
    output ib_reg_rsp_t        trace_page_rsp_o
);

  // Trace registers through the debug unit, and the trace chains of the triggers
  logic         trc_dbg_valid;
  ib_reg_req_t  trc_dbg_req;
  ib_reg_rsp_t  trc_dbg_rsp;
  ib_trig_cfg_t trc_trig_cfg;  // trigger configuration with the trace chains
  ib_trig_hit_t trc_trig_fire;  // trace chains that fired (HIT)

  ib_dbg_regs #(
      .Cfg(Cfg)
  ) u_dbg_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_ni    (core_rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_ready_o    (req_ready_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .rsp_ready_i    (rsp_ready_i),
      .core_up_o      (core_up_o),
      .ctrl_o         (ctrl_o),
      .sts_i          (sts_i),
      .abs_cmd_o      (abs_cmd_o),
      .abs_rsp_i      (abs_rsp_i),
      .trig_cfg_o     (trig_cfg_o),
      .trig_fire_i    (trig_fire_i),
      .trc_valid_o    (trc_dbg_valid),
      .trc_req_o      (trc_dbg_req),
      .trc_rsp_i      (trc_dbg_rsp),
      .trc_trig_cfg_o (trc_trig_cfg),
      .trc_trig_fire_i(trc_trig_fire)
  );

  ib_trace #(
      .Cfg(Cfg)
  ) u_trace (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .retire_i   (retire_i),
      .core_up_i  (core_up_o),
      .dbg_sts_i  (sts_i),
      .trig_cfg_i (trc_trig_cfg),
      .trig_fire_o(trc_trig_fire),
      .dbg_valid_i(trc_dbg_valid),
      .dbg_req_i  (trc_dbg_req),
      .dbg_rsp_o  (trc_dbg_rsp),
      .loc_valid_i(trace_page_valid_i),
      .loc_req_i  (trace_page_req_i),
      .loc_rsp_o  (trace_page_rsp_o)
  );

endmodule : ib_dbg_sub
