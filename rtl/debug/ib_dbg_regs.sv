// ib_dbg_regs: debug registers (DCTRL, DSTATUS, DPC, DID) in the core clock domain, reset by
//   the debug reset only, so their state survives a core reset.
// Function: performs each register access arriving from the APB slave through the request
//   crossing and answers it in the same cycle into the response crossing: PSLVERR (err) for an
//   offset that is not built, a write to a read-only register, a write with partial strobes, a
//   DPC write while running, and any access while the core domain is in reset. Keeps the run
//   control state: the pending halt request, the pending halt-on-reset, the resume request, the
//   have-reset and resume-acknowledge flags and the DCTRL control bits, and drives them to the
//   core (ib_dbg_core) as levels. Accesses to the trace registers (byte offsets 0x100-0x13C)
//   pass to the trace unit as a register request, answered in the same cycle.
// Latency: a request is taken and answered in the cycle it is valid (when the response crossing
//   is idle); the control levels change at the next edge.
// Handshakes: req_valid_i/req_ready_o and rsp_valid_o/rsp_ready_i of the crossings; the halt
//   request is held until the core is halted, the resume request until it has resumed.
module ib_dbg_regs
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_trig_pkg::*;
#(
    parameter ib_cfg_t Cfg   = IbCfgDefault,
    parameter type     req_t = ib_dbg_req_t,
    parameter type     rsp_t = ib_dbg_rsp_t
) (
    input logic clk_i,  // free-running core clock
    input logic rst_ni,  // debug reset, released synchronously to clk_i
    input logic core_rst_ni,  // core reset (core domain)
    // Register access from the request crossing
    input logic req_valid_i,
    input req_t req_i,
    output logic req_ready_o,
    // Answer into the response crossing
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input logic rsp_ready_i,
    // Core domain out of reset (to the APB slave's synchronizer)
    output logic core_up_o,
    // Core (ib_dbg_core)
    output ib_dbg_ctrl_t ctrl_o,
    input ib_dbg_sts_t sts_i,
    // Abstract commands: command to the core's engine and its answer
    output ib_dbg_abs_pkg::ib_abs_cmd_t abs_cmd_o,
    input ib_dbg_abs_pkg::ib_abs_rsp_t abs_rsp_i,
    // Core: trigger configuration and the triggers that fired
    output ib_trig_cfg_t trig_cfg_o,
    input ib_trig_hit_t trig_fire_i,
    // Trace unit: register access, trigger configuration and the trace chains that fired
    output logic trc_valid_o,
    output ib_reg_req_t trc_req_o,
    input ib_reg_rsp_t trc_rsp_i,
    output ib_trig_cfg_t trc_trig_cfg_o,
    input ib_trig_hit_t trc_trig_fire_i
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_dbg_regs: IrqSources must be at least 1");
  end

  // ---------------------------------------------------------------------------------------------
  // Core-up flag: a flop of the core reset domain (its output is a plain level)
  // ---------------------------------------------------------------------------------------------
  logic core_up_q;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      core_up_q <= 1'b0;
    end else begin
      core_up_q <= 1'b1;
    end
  end

  assign core_up_o = core_up_q;

  // ---------------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------------
  logic        access;
  logic        sel_dctrl;
  logic        sel_dstatus;
  logic        sel_dpc;
  logic        sel_did;
  logic        sel_abs;
  logic        sel_trig;  // TCTRLn, TADDRn
  logic        sel_trc;  // trace registers
  logic [31:0] trig_rdata;
  logic        mapped;
  logic        wr_ro;
  logic        err;
  logic        wr_ok;
  logic        wr_dctrl;
  logic        wr_dpc;
  logic [31:0] rdata;
  logic [31:0] dctrl_rd;
  logic [31:0] dstatus_rd;

  assign access = req_valid_i && rsp_ready_i;
  assign req_ready_o = rsp_ready_i;
  assign rsp_valid_o = req_valid_i;

  assign sel_dctrl = req_i.offset == DbgOffDctrl;
  assign sel_dstatus = req_i.offset == DbgOffDstatus;
  assign sel_dpc = req_i.offset == DbgOffDpc;
  assign sel_did = req_i.offset == DbgOffDid;
  assign sel_trc = req_i.offset[DbgOffW-1:DbgTrcOffW] == DbgOffTrcBase[DbgOffW-1:DbgTrcOffW];
  assign mapped = sel_dctrl || sel_dstatus || sel_dpc || sel_did || sel_abs || sel_trig
               || (sel_trc && !trc_rsp_i.err);
  assign wr_ro = req_i.write && (sel_dstatus || sel_did);

  // DPC is written only while halted; a write carries all four bytes.
  assign err = !core_up_q || !mapped || wr_ro || (req_i.write && (req_i.strb != 4'hf))
            || (req_i.write && sel_dpc && !sts_i.halted);
  assign wr_ok = access && req_i.write && !err;
  assign wr_dctrl = wr_ok && sel_dctrl;
  assign wr_dpc = wr_ok && sel_dpc;

  // Trace registers: the trace unit decodes the offset and flags unmapped or read-only writes.
  assign trc_valid_o = access && sel_trc && !err;
  always_comb begin
    trc_req_o        = '0;
    trc_req_o.offset = IbLocalPageLog2'({req_i.offset[DbgTrcOffW-1:0], 2'b00});
    trc_req_o.we     = req_i.write;
    trc_req_o.be     = req_i.strb;
    trc_req_o.wdata  = req_i.wdata;
  end

  // Abstract-command registers
  logic [31:0] abs_rdata;
  logic        abs_dpc_we;
  logic [31:0] abs_dpc_wdata;
  logic        abs_busy;

  ib_dbg_abs_regs #(
      .Cfg(Cfg)
  ) u_abs_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .core_up_i  (core_up_q),
      .offset_i   (req_i.offset),
      .sel_o      (sel_abs),
      .rdata_o    (abs_rdata),
      .wr_i       (wr_ok && sel_abs),
      .wdata_i    (req_i.wdata),
      .halted_i   (sts_i.halted),
      .dpc_i      (sts_i.dpc),
      .dpc_we_o   (abs_dpc_we),
      .dpc_wdata_o(abs_dpc_wdata),
      .busy_o     (abs_busy),
      .cmd_o      (abs_cmd_o),
      .rsp_i      (abs_rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Control bits and run-control state
  // ---------------------------------------------------------------------------------------------
  logic halt_req_q;
  logic reset_halt_q;  // halt-on-reset pending
  logic resume_req_q;
  logic have_reset_q;
  logic resume_ack_q;
  logic step_q;
  logic step_ie_q;
  logic halt_reset_q;
  logic stop_count_q;
  logic ebreak_m_q;
  logic ebreak_u_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= 1'b0;
      step_ie_q    <= 1'b0;
      halt_reset_q <= 1'b0;
      stop_count_q <= 1'b0;
      ebreak_m_q   <= 1'b0;
      ebreak_u_q   <= 1'b0;
    end else if (wr_dctrl) begin
      step_q       <= req_i.wdata[DctrlStep];
      step_ie_q    <= req_i.wdata[DctrlStepIe];
      halt_reset_q <= req_i.wdata[DctrlHaltReset];
      stop_count_q <= req_i.wdata[DctrlStopCount];
      ebreak_m_q   <= req_i.wdata[DctrlEbreakM];
      ebreak_u_q   <= req_i.wdata[DctrlEbreakU];
    end
  end

  // Halt request: pending from the write until the core is halted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_req_q <= 1'b0;
    end else if (wr_dctrl && req_i.wdata[DctrlHaltReq]) begin
      halt_req_q <= 1'b1;
    end else if (sts_i.halted) begin
      halt_req_q <= 1'b0;
    end
  end

  // Halt-on-reset: pending from a core reset with HALTRESET set until the core is halted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_halt_q <= 1'b0;
    end else if (!core_up_q && halt_reset_q) begin
      reset_halt_q <= 1'b1;
    end else if (sts_i.halted) begin
      reset_halt_q <= 1'b0;
    end
  end

  // Resume request: accepted only while halted, pending until the core has resumed (or has
  // left debug mode by a core reset).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_req_q <= 1'b0;
    end else if (wr_dctrl && req_i.wdata[DctrlResumeReq] && sts_i.halted) begin
      resume_req_q <= 1'b1;
    end else if (sts_i.resumed || !sts_i.halted) begin
      resume_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_ack_q <= 1'b0;
    end else if (sts_i.resumed) begin
      resume_ack_q <= 1'b1;
    end else if (wr_dctrl && req_i.wdata[DctrlResumeReq]) begin
      resume_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_reset_q <= 1'b1;
    end else if (!core_up_q) begin
      have_reset_q <= 1'b1;
    end else if (wr_dctrl && req_i.wdata[DctrlAckHaveReset]) begin
      have_reset_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trigger registers
  // ---------------------------------------------------------------------------------------------
  ib_dbg_trig_regs #(
      .Cfg(Cfg)
  ) u_trig_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .offset_i    (req_i.offset),
      .wr_i        (wr_ok),
      .wdata_i     (req_i.wdata),
      .sel_o       (sel_trig),
      .rdata_o     (trig_rdata),
      .cfg_o       (trig_cfg_o),
      .fire_i      (trig_fire_i),
      .trace_cfg_o (trc_trig_cfg_o),
      .trace_fire_i(trc_trig_fire_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Read data and answer
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    dctrl_rd                 = '0;
    dctrl_rd[DctrlHaltReq]   = halt_req_q;
    dctrl_rd[DctrlStep]      = step_q;
    dctrl_rd[DctrlStepIe]    = step_ie_q;
    dctrl_rd[DctrlHaltReset] = halt_reset_q;
    dctrl_rd[DctrlStopCount] = stop_count_q;
    dctrl_rd[DctrlEbreakM]   = ebreak_m_q;
    dctrl_rd[DctrlEbreakU]   = ebreak_u_q;
  end

  always_comb begin
    dstatus_rd                     = '0;
    dstatus_rd[DstatusHalted]      = sts_i.halted;
    dstatus_rd[DstatusRunning]     = core_up_q && !sts_i.halted;
    dstatus_rd[DstatusHaveReset]   = have_reset_q;
    dstatus_rd[DstatusResumeAck]   = resume_ack_q;
    dstatus_rd[DstatusCauseLsb+:3] = sts_i.cause;
    dstatus_rd[DstatusPrvLsb+:2]   = sts_i.prv;
  end

  always_comb begin
    rdata = '0;
    if (!err && !req_i.write) begin
      unique case (1'b1)
        sel_dctrl:   rdata = dctrl_rd;
        sel_dstatus: rdata = dstatus_rd;
        sel_dpc:     rdata = sts_i.dpc;
        sel_did:     rdata = DbgIdValue;
        sel_abs:     rdata = abs_rdata;
        sel_trig:    rdata = trig_rdata;
        sel_trc:     rdata = trc_rsp_i.rdata;
        default:     rdata = '0;
      endcase
    end
  end

  assign rsp_o.rdata       = rdata;
  assign rsp_o.err         = err;

  // ---------------------------------------------------------------------------------------------
  // To the core
  // ---------------------------------------------------------------------------------------------
  assign ctrl_o.halt_req   = halt_req_q || reset_halt_q;
  assign ctrl_o.halt_cause = reset_halt_q ? DBG_CAUSE_RESETHALT : DBG_CAUSE_HALTREQ;
  // A resume waits for the running abstract command.
  assign ctrl_o.resume_req = resume_req_q && !abs_busy;
  assign ctrl_o.step       = step_q;
  assign ctrl_o.step_ie    = step_ie_q;
  assign ctrl_o.stop_count = stop_count_q;
  assign ctrl_o.ebreak_m   = ebreak_m_q;
  assign ctrl_o.ebreak_u   = ebreak_u_q;
  assign ctrl_o.dpc_we     = wr_dpc || abs_dpc_we;
  assign ctrl_o.dpc_wdata  = abs_dpc_we ? abs_dpc_wdata : req_i.wdata;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && rsp_ready_i |-> access)
  else $error("ib_dbg_regs: answer without access");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, rsp_ready_i, ctrl_o.halt_req, ctrl_o.resume_req}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_regs
