// ib_fault_regs: register page LPAGE_FAULT of the fault collector, event actions and outputs.
// Function: holds the configuration (class and timeout actions, bus timeout limits, retire and
//   windowed watchdog settings, injection), the lock bits, the NMI and fault cause registers and
//   the sticky safe-state and reset-request flags. The events of the collector's input stage
//   set the cause bits and flags through their action; software reads the log head, counters
//   and status and clears causes, counters and flags.
// Latency: register reads are combinational from registers in the cycle of the access; a write
//   takes effect at the end of that cycle. An event in the input stage (cycle t+1) sets its
//   cause bits at the end of t+1, so nmi_o and fault_o rise in t+2.
// Handshakes: reg_valid_i is a one-cycle access answered in the same cycle; pop_o, the clear
//   outputs, wdt_cfg_write_o and wdt_kick_o are one-cycle pulses.
module ib_fault_regs
  import ib_pkg::*;
  import ib_fault_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     reg_req_t = ib_reg_req_t,
    parameter type     reg_rsp_t = ib_reg_rsp_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Register page
    input  logic                                         reg_valid_i,
    input  reg_req_t                                     reg_req_i,
    output reg_rsp_t                                     reg_rsp_o,
    // Input stage of the log (events of this cycle, one per port)
    input  logic           [  FltPorts-1:0]              in_valid_i,
    input  ib_err_event_t  [  FltPorts-1:0]              in_ev_i,
    // Log queue, counters, overflow, time
    input  logic                                         head_valid_i,
    input  ib_fault_rec_t                                head_i,
    input  logic           [FltLogCntW-1:0]              count_i,
    output logic                                         pop_o,
    input  logic           [FltClasses-1:0][FltCntW-1:0] cnt_i,
    output logic           [FltClasses-1:0]              cnt_clr_o,
    input  logic           [   FltCntW-1:0]              drop_i,
    output logic                                         drop_clr_o,
    input  logic                                         ovf_i,
    output logic                                         ovf_clr_o,
    input  logic           [          31:0]              time_i,
    // Retire watchdog configuration
    output logic                                         rwdt_en_o,
    output logic           [          31:0]              rwdt_limit_o,
    // Windowed watchdog
    output ib_wdt_cfg_t                                  wdt_cfg_o,
    output logic                                         wdt_cfg_write_o,
    output logic                                         wdt_kick_o,
    input  logic                                         wdt_cfg_busy_i,
    input  logic                                         wdt_kick_busy_i,
    input  logic                                         wdt_exp_valid_i,
    input  ib_wdt_exp_t                                  wdt_exp_i,
    // NMI taken by the core (registered pulse)
    input  logic                                         nmi_ack_i,
    // Bus timeout limits
    output logic           [          31:0]              axi_timeout_limit_o,
    output logic           [          31:0]              periph_timeout_limit_o,
    // Error injection
    output ib_inject_t                                   inject_o,
    input  ib_inject_ack_t                               inject_ack_i,
    // Outputs
    output logic                                         nmi_o,
    output logic                                         fault_o,
    output logic                                         safe_state_o,
    output logic                                         reset_req_o
);

  // ---------------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------------
  logic                       wr;
  logic                       rd;
  logic [IbLocalPageLog2-1:0] off;
  logic [               31:0] wmask;
  logic [               31:0] wdata;
  logic                       known;  // offset of a register
  logic                       ro;  // read-only register
  logic                       wo;  // write-only register
  logic                       acc_err;
  logic                       wr_ok;  // a write that reaches a register
  logic                       locked_l;  // offset locked by CTRL.LOCK
  logic                       locked_wl;  // offset locked by WDT_CTRL.LOCK
  logic                       lock_q;
  logic                       wdt_lock_q;
  logic                       wr_cfg;  // write to an unlocked configuration register

  assign wr = reg_valid_i && reg_req_i.we;
  assign rd = reg_valid_i && !reg_req_i.we;
  assign off = reg_req_i.offset;
  assign wdata = reg_req_i.wdata;
  assign wmask = {
    {8{reg_req_i.be[3]}}, {8{reg_req_i.be[2]}}, {8{reg_req_i.be[1]}}, {8{reg_req_i.be[0]}}
  };

  always_comb begin
    known     = 1'b1;
    ro        = 1'b0;
    wo        = 1'b0;
    locked_l  = 1'b0;
    locked_wl = 1'b0;
    unique case (off)
      FLT_CTRL, FLT_STATUS, FLT_NMI_CAUSE, FLT_FAULT_CAUSE: ;
      FLT_ACT_CORRECTED, FLT_ACT_UNCORRECTED, FLT_ACT_FATAL, FLT_ACT_LATENT, FLT_ACT_TIMEOUT,
          FLT_AXI_TIMEOUT, FLT_PERIPH_TIMEOUT, FLT_RWDT_CTRL, FLT_RWDT_LIMIT, FLT_INJ_CTRL,
          FLT_INJ_MASK_LO, FLT_INJ_MASK_HI:
      locked_l = lock_q;
      FLT_WDT_CTRL, FLT_WDT_OPEN, FLT_WDT_LIMIT: locked_wl = wdt_lock_q;
      FLT_CNT_CORRECTED, FLT_CNT_UNCORRECTED, FLT_CNT_FATAL, FLT_CNT_LATENT, FLT_CNT_DROP: ;
      FLT_NMI_TAKEN, FLT_LOG_INFO, FLT_LOG_ADDR, FLT_LOG_TIME, FLT_TIME, FLT_WDT_STATUS: ro = 1'b1;
      FLT_LOG_POP: wo = 1'b1;
      FLT_WDT_KICK: ;
      default: known = 1'b0;
    endcase
  end

  assign acc_err = !known || (wr && ro) || (rd && wo);
  assign wr_ok   = wr && !acc_err && !locked_l && !locked_wl;
  assign wr_cfg  = wr_ok;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] val, logic [31:0] mask);
    return (old & ~mask) | (val & mask);
  endfunction

  // Limits are at least 1.
  function automatic logic [31:0] limit_val(logic [31:0] v);
    return (v == 32'd0) ? 32'd1 : v;
  endfunction

  function automatic logic hit(logic ok, logic [IbLocalPageLog2-1:0] a,
                               logic [IbLocalPageLog2-1:0] reg_off);
    return ok && (a == reg_off);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------
  ib_fault_act_t [FltClasses-1:0] act_q;
  ib_fault_act_t                  act_to_q;
  logic          [          31:0] axi_to_q;
  logic          [          31:0] per_to_q;
  logic          [           2:0] rwdt_ctrl_q;
  logic          [          31:0] rwdt_limit_q;
  logic                           wdt_en_q;
  logic          [          31:0] wdt_open_q;
  logic          [          31:0] wdt_limit_q;
  logic                           lock_viol_q;
  logic          [          31:0] m;  // merged write value of the addressed register
  logic          [          31:0] old;  // its current value (read mux)

  assign m = merge(old, wdata, wmask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q            <= 1'b0;
      act_q             <= '0;
      act_q[ECLS_FATAL] <= ib_fault_act_t'(FltActFatalReset);
      act_to_q          <= ib_fault_act_t'(FltActTimeoutReset);
      axi_to_q          <= limit_val(Cfg.AxiTimeoutReset);
      per_to_q          <= limit_val(Cfg.PeriphTimeoutReset);
      rwdt_ctrl_q       <= 3'b001;
      rwdt_limit_q      <= limit_val(Cfg.RetireWdtReset);
      wdt_en_q          <= 1'b0;
      wdt_lock_q        <= 1'b0;
      wdt_open_q        <= '0;
      wdt_limit_q       <= FltWdtLimitReset;
    end else begin
      if (hit(wr_ok, off, FLT_CTRL) && m[FLT_CTRL_LOCK_BIT]) lock_q <= 1'b1;
      for (int unsigned c = 0; c < FltClasses; c++) begin
        if (hit(wr_cfg, off, FLT_ACT_CORRECTED + IbLocalPageLog2'(4 * c))) begin
          act_q[c] <= ib_fault_act_t'(m[3:0]);
        end
      end
      if (hit(wr_cfg, off, FLT_ACT_TIMEOUT)) act_to_q <= ib_fault_act_t'(m[3:0]);
      if (hit(wr_cfg, off, FLT_AXI_TIMEOUT)) axi_to_q <= limit_val(m);
      if (hit(wr_cfg, off, FLT_PERIPH_TIMEOUT)) per_to_q <= limit_val(m);
      if (hit(wr_cfg, off, FLT_RWDT_CTRL)) rwdt_ctrl_q <= m[2:0];
      if (hit(wr_cfg, off, FLT_RWDT_LIMIT)) rwdt_limit_q <= limit_val(m);
      if (hit(wr_cfg, off, FLT_WDT_CTRL)) begin
        wdt_en_q <= m[FLT_WDT_EN_BIT];
        if (m[FLT_WDT_LOCK_BIT]) wdt_lock_q <= 1'b1;
      end
      if (hit(wr_cfg, off, FLT_WDT_OPEN)) wdt_open_q <= m;
      if (hit(wr_cfg, off, FLT_WDT_LIMIT)) wdt_limit_q <= limit_val(m);
    end
  end

  // Lock violation: a write to a locked register (ignored). Set wins over the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_viol_q <= 1'b0;
    end else if (wr && !acc_err && (locked_l || locked_wl)) begin
      lock_viol_q <= 1'b1;
    end else if (hit(
            wr_ok, off, FLT_STATUS
        ) && wdata[FLT_STATUS_LOCK_VIOL_BIT] && wmask[FLT_STATUS_LOCK_VIOL_BIT]) begin
      lock_viol_q <= 1'b0;
    end
  end

  assign rwdt_en_o = rwdt_ctrl_q[FLT_RWDT_EN_BIT];
  assign rwdt_limit_o = rwdt_limit_q;
  assign axi_timeout_limit_o = axi_to_q;
  assign periph_timeout_limit_o = per_to_q;
  assign wdt_cfg_o.en = wdt_en_q;
  assign wdt_cfg_o.open = wdt_open_q;
  assign wdt_cfg_o.limit = wdt_limit_q;
  assign wdt_cfg_write_o        = wr_ok && (off == FLT_WDT_CTRL || off == FLT_WDT_OPEN
                                         || off == FLT_WDT_LIMIT);
  assign wdt_kick_o = hit(wr_ok, off, FLT_WDT_KICK) && (m == WdtKickKey);

  // ---------------------------------------------------------------------------------------------
  // Actions of the input-stage events
  // ---------------------------------------------------------------------------------------------
  logic [FltCauseW-1:0] nmi_set;
  logic [FltCauseW-1:0] fault_set;
  logic                 safe_set;
  logic                 reset_set;

  always_comb begin
    nmi_set   = '0;
    fault_set = '0;
    safe_set  = 1'b0;
    reset_set = 1'b0;
    for (int unsigned s = 0; s < FltPorts; s++) begin
      if (in_valid_i[s]) begin
        if (s == FltPortRwdt) begin
          nmi_set[FLT_CAUSE_RWDT_BIT] = 1'b1;
          if (in_ev_i[s].syndrome[1:0] == 2'd2) begin
            safe_set  = safe_set || rwdt_ctrl_q[FLT_RWDT_SAFE_BIT];
            reset_set = reset_set || rwdt_ctrl_q[FLT_RWDT_RESET_BIT];
          end
        end else if (s == FltPortWdt) begin
          nmi_set[FLT_CAUSE_WDT_BIT] = 1'b1;
          if (in_ev_i[s].syndrome[1:0] == 2'd2) begin
            safe_set  = 1'b1;
            reset_set = 1'b1;
          end
        end else begin
          nmi_set[3'(in_ev_i[s].cls)] = nmi_set[3'(in_ev_i[s].cls)] || act_q[in_ev_i[s].cls].nmi;
          fault_set[3'(in_ev_i[s].cls)] = fault_set[3'(in_ev_i[s].cls)]
                                        || act_q[in_ev_i[s].cls].fault;
          safe_set = safe_set || act_q[in_ev_i[s].cls].safe;
          reset_set = reset_set || act_q[in_ev_i[s].cls].reset;
          if (in_ev_i[s].kind == EKIND_TIMEOUT) begin
            nmi_set[FLT_CAUSE_TIMEOUT_BIT]   = nmi_set[FLT_CAUSE_TIMEOUT_BIT] || act_to_q.nmi;
            fault_set[FLT_CAUSE_TIMEOUT_BIT] = fault_set[FLT_CAUSE_TIMEOUT_BIT] || act_to_q.fault;
            safe_set                         = safe_set || act_to_q.safe;
            reset_set                        = reset_set || act_to_q.reset;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Causes, sticky flags, NMI snapshot, watchdog status
  // ---------------------------------------------------------------------------------------------
  logic [FltCauseW-1:0] nmi_cause_q;
  logic [FltCauseW-1:0] fault_cause_q;
  logic [FltCauseW-1:0] nmi_clr;
  logic [FltCauseW-1:0] fault_clr;
  logic [FltCauseW-1:0] nmi_taken_q;
  logic                 safe_q;
  logic                 reset_q;
  logic [          1:0] wdt_num_q;
  logic                 wdt_early_q;

  assign nmi_clr   = hit(wr_ok, off, FLT_NMI_CAUSE) ? FltCauseW'(wdata & wmask) : '0;
  assign fault_clr = hit(wr_ok, off, FLT_FAULT_CAUSE) ? FltCauseW'(wdata & wmask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nmi_cause_q   <= '0;
      fault_cause_q <= '0;
      nmi_taken_q   <= '0;
      safe_q        <= 1'b0;
      reset_q       <= 1'b0;
      wdt_num_q     <= 2'd0;
      wdt_early_q   <= 1'b0;
    end else begin
      nmi_cause_q   <= (nmi_cause_q & ~nmi_clr) | nmi_set;
      fault_cause_q <= (fault_cause_q & ~fault_clr) | fault_set;
      if (nmi_ack_i) nmi_taken_q <= nmi_cause_q;
      if (safe_set) safe_q <= 1'b1;
      if (reset_set) reset_q <= 1'b1;
      if (wdt_exp_valid_i) begin
        wdt_num_q   <= wdt_exp_i.num;
        wdt_early_q <= wdt_exp_i.early;
      end
    end
  end

  assign nmi_o        = |nmi_cause_q;
  assign fault_o      = |fault_cause_q;
  assign safe_state_o = safe_q;
  assign reset_req_o  = reset_q;

  // ---------------------------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------------------------
  logic [FltInjArmW-1:0] inj_arm_q;
  logic [FltInjArmW-1:0] inj_done;
  logic [IbEccWordW-1:0] inj_mask_q;
  logic                  inj_axi_i_q;
  logic                  inj_axi_d_q;
  logic                  inj_ctrl_wr;

  assign inj_ctrl_wr = hit(wr_cfg, off, FLT_INJ_CTRL);
  assign inj_done = {
    inject_ack_i.dc_tag_done,
    inject_ack_i.ic_tag_done,
    inject_ack_i.dc_done,
    inject_ack_i.dtcm_done,
    inject_ack_i.itcm_done
  };

  // A write of INJ_CTRL wins over a done pulse of the same cycle (it re-arms or disarms).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_arm_q   <= '0;
      inj_mask_q  <= '0;
      inj_axi_i_q <= 1'b0;
      inj_axi_d_q <= 1'b0;
    end else begin
      if (inj_ctrl_wr) begin
        inj_arm_q <= m[FltInjArmW-1:0];
      end else begin
        inj_arm_q <= inj_arm_q & ~inj_done;
      end
      inj_axi_i_q <= inj_ctrl_wr && m[FLT_INJ_AXI_I_TIMEOUT_BIT];
      inj_axi_d_q <= inj_ctrl_wr && m[FLT_INJ_AXI_D_TIMEOUT_BIT];
      if (hit(wr_cfg, off, FLT_INJ_MASK_LO)) inj_mask_q[31:0] <= m;
      if (hit(wr_cfg, off, FLT_INJ_MASK_HI)) inj_mask_q[IbEccWordW-1:32] <= m[IbSyndW-1:0];
    end
  end

  always_comb begin
    inject_o               = '0;
    inject_o.itcm_arm      = inj_arm_q[FLT_INJ_ITCM_BIT];
    inject_o.dtcm_arm      = inj_arm_q[FLT_INJ_DTCM_BIT];
    inject_o.dc_arm        = inj_arm_q[FLT_INJ_DC_BIT];
    inject_o.flip_mask     = inj_mask_q;
    inject_o.ic_tag_arm    = inj_arm_q[FLT_INJ_IC_TAG_BIT];
    inject_o.dc_tag_arm    = inj_arm_q[FLT_INJ_DC_TAG_BIT];
    inject_o.axi_i_timeout = inj_axi_i_q;
    inject_o.axi_d_timeout = inj_axi_d_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Log, counter and status clears
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < FltClasses; c++) begin
      cnt_clr_o[c] = hit(wr_ok, off, FLT_CNT_CORRECTED + IbLocalPageLog2'(4 * c));
    end
  end

  assign drop_clr_o = hit(wr_ok, off, FLT_CNT_DROP);
  assign ovf_clr_o = hit(
      wr_ok, off, FLT_STATUS
  ) && wdata[FLT_STATUS_OVERFLOW_BIT] && wmask[FLT_STATUS_OVERFLOW_BIT];
  assign pop_o = hit(wr_ok, off, FLT_LOG_POP);

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    old = '0;
    unique case (off)
      FLT_CTRL:            old[FLT_CTRL_LOCK_BIT] = lock_q;
      FLT_STATUS: begin
        old[FLT_STATUS_LOG_VALID_BIT]             = head_valid_i;
        old[FLT_STATUS_OVERFLOW_BIT]              = ovf_i;
        old[FLT_STATUS_LOCK_VIOL_BIT]             = lock_viol_q;
        old[FLT_STATUS_SAFE_BIT]                  = safe_q;
        old[FLT_STATUS_FAULT_BIT]                 = |fault_cause_q;
        old[FLT_STATUS_RESET_REQ_BIT]             = reset_q;
        old[FLT_STATUS_LOG_COUNT_LSB+:FltLogCntW] = count_i;
      end
      FLT_NMI_CAUSE:       old[FltCauseW-1:0] = nmi_cause_q;
      FLT_FAULT_CAUSE:     old[FltCauseW-1:0] = fault_cause_q;
      FLT_ACT_CORRECTED:   old[3:0] = act_q[ECLS_CORRECTED];
      FLT_ACT_UNCORRECTED: old[3:0] = act_q[ECLS_UNCORRECTED];
      FLT_ACT_FATAL:       old[3:0] = act_q[ECLS_FATAL];
      FLT_ACT_LATENT:      old[3:0] = act_q[ECLS_LATENT];
      FLT_ACT_TIMEOUT:     old[3:0] = act_to_q;
      FLT_NMI_TAKEN:       old[FltCauseW-1:0] = nmi_taken_q;
      FLT_CNT_CORRECTED:   old[FltCntW-1:0] = cnt_i[ECLS_CORRECTED];
      FLT_CNT_UNCORRECTED: old[FltCntW-1:0] = cnt_i[ECLS_UNCORRECTED];
      FLT_CNT_FATAL:       old[FltCntW-1:0] = cnt_i[ECLS_FATAL];
      FLT_CNT_LATENT:      old[FltCntW-1:0] = cnt_i[ECLS_LATENT];
      FLT_CNT_DROP:        old[FltCntW-1:0] = drop_i;
      FLT_LOG_INFO: begin
        if (head_valid_i) begin
          old[FLT_INFO_SRC_LSB+:4]        = head_i.ev.src;
          old[FLT_INFO_KIND_LSB+:3]       = head_i.ev.kind;
          old[FLT_INFO_CLS_LSB+:2]        = head_i.ev.cls;
          old[FLT_INFO_REQ_LSB+:3]        = head_i.ev.requester;
          old[FLT_INFO_SYND_LSB+:IbSyndW] = head_i.ev.syndrome;
          old[FLT_INFO_VALID_BIT]         = 1'b1;
        end
      end
      FLT_LOG_ADDR:        old = head_valid_i ? head_i.ev.addr : '0;
      FLT_LOG_TIME:        old = head_valid_i ? head_i.stamp : '0;
      FLT_TIME:            old = time_i;
      FLT_AXI_TIMEOUT:     old = axi_to_q;
      FLT_PERIPH_TIMEOUT:  old = per_to_q;
      FLT_RWDT_CTRL:       old[2:0] = rwdt_ctrl_q;
      FLT_RWDT_LIMIT:      old = rwdt_limit_q;
      FLT_WDT_CTRL: begin
        old[FLT_WDT_EN_BIT]       = wdt_en_q;
        old[FLT_WDT_LOCK_BIT]     = wdt_lock_q;
        old[FLT_WDT_CFG_BUSY_BIT] = wdt_cfg_busy_i;
      end
      FLT_WDT_OPEN:        old = wdt_open_q;
      FLT_WDT_LIMIT:       old = wdt_limit_q;
      FLT_WDT_STATUS: begin
        old[FLT_WDTS_NUM_LSB+:2]    = wdt_num_q;
        old[FLT_WDTS_EARLY_BIT]     = wdt_early_q;
        old[FLT_WDTS_KICK_BUSY_BIT] = wdt_kick_busy_i;
      end
      FLT_INJ_CTRL:        old[FltInjArmW-1:0] = inj_arm_q;
      FLT_INJ_MASK_LO:     old = inj_mask_q[31:0];
      FLT_INJ_MASK_HI:     old[IbSyndW-1:0] = inj_mask_q[IbEccWordW-1:32];
      default:             old = '0;
    endcase
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.rdata = old;
    reg_rsp_o.err   = acc_err;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Locks hold until reset.
  a_lock_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |=> lock_q)
  else $error("ib_fault_regs: CTRL.LOCK cleared");
  a_wdt_lock_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wdt_lock_q |=> wdt_lock_q)
  else $error("ib_fault_regs: WDT_CTRL.LOCK cleared");
  // Safe state and reset request are sticky.
  a_safe_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_q |=> safe_q)
  else $error("ib_fault_regs: safe state cleared");
  a_reset_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reset_q |=> reset_q)
  else $error("ib_fault_regs: reset request cleared");
  // A locked register keeps its value.
  a_locked_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |=> $stable(
      {act_q, act_to_q, axi_to_q, per_to_q, rwdt_ctrl_q, rwdt_limit_q, inj_mask_q}
  ))
  else $error("ib_fault_regs: locked register changed");
  // Limits are never zero.
  a_limits_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_to_q != '0 && per_to_q != '0 && rwdt_limit_q != '0 && wdt_limit_q != '0)
  else $error("ib_fault_regs: a limit is zero");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {reg_valid_i, in_valid_i, nmi_ack_i, inject_ack_i, wdt_exp_valid_i}
  ))
  else $error("ib_fault_regs: control input unknown");
`endif

endmodule : ib_fault_regs
