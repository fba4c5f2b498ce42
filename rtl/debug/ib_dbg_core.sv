// ib_dbg_core: debug-mode state of the core (core clock, core reset).
// Function: holds halted, the halt cause, the privilege at the halt, the resume PC (DPC) and
//   the step in progress. A debug entry from ib_commit (halt request, EBREAK or end of a step,
//   decided at WB) sets halted and loads DPC and the cause; a resume request while halted asks
//   ib_commit for a commit redirect to DPC and clears halted (starting a step when DCTRL.STEP
//   is set). Derives what the pipeline needs: the halt request towards WB, the interrupt mask
//   (halted, or stepping without STEPIE), the EBREAK enable of the current privilege, the fetch
//   stop and the counter stop.
// Latency: halted rises at the edge after the entry; a resume is requested to ib_commit in the
//   cycle it is seen (combinational from the registered request and halted), halted falls at
//   the edge after it.
// Handshakes: halt_req and resume_req of the register block are levels held until halted rises
//   or falls; dpc_we is a one-cycle pulse, accepted only while halted.
module ib_dbg_core
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_dbg_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Register block (levels from the debug-reset domain, same clock)
    input  ib_dbg_ctrl_t         ctrl_i,
    output ib_dbg_sts_t          sts_o,
    // Current privilege
    input  ib_priv_e             priv_i,
    // Commit (WB)
    output logic                 halt_req_o,     // take a halt at WB like an interrupt
    output ib_dbg_cause_e        halt_cause_o,   // its cause
    output logic                 resume_o,       // commit redirect to dpc_o this cycle
    output logic          [31:0] dpc_o,
    output logic                 step_o,         // a step is in progress: retire slot 0 only
    output logic                 intr_mask_o,    // interrupts and NMI are not taken
    output logic                 ebreak_en_o,    // EBREAK enters debug mode
    input  logic                 enter_i,        // debug entry decided at WB this cycle
    input  ib_dbg_cause_e        enter_cause_i,
    input  logic          [31:0] enter_pc_i,     // the PC to resume at
    // Pipeline
    output logic                 halted_o,       // fetch stops
    output logic                 count_stop_o    // performance counters stop
);

  if (Cfg.NmiVector[0] != 1'b0) begin : g_chk_cfg
    $error("ib_dbg_core: NmiVector must be 2-byte aligned");
  end

  logic                 halted_q;
  logic                 step_q;
  ib_dbg_cause_e        cause_q;
  logic          [ 1:0] prv_q;
  logic          [31:0] dpc_q;
  logic                 resume;
  logic                 resumed_q;

  assign resume = ctrl_i.resume_req && halted_q;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q  <= 1'b0;
      step_q    <= 1'b0;
      cause_q   <= DBG_CAUSE_NONE;
      prv_q     <= PRIV_M;
      resumed_q <= 1'b0;
    end else begin
      resumed_q <= resume;
      if (enter_i) begin
        halted_q <= 1'b1;
        step_q   <= 1'b0;
        cause_q  <= enter_cause_i;
        prv_q    <= priv_i;
      end else if (resume) begin
        halted_q <= 1'b0;
        step_q   <= ctrl_i.step;
      end
    end
  end

  // Datapath: the resume PC, loaded at the entry and by the debugger while halted.
  always_ff @(posedge clk_i) begin
    if (enter_i) begin
      dpc_q <= enter_pc_i;
    end else if (ctrl_i.dpc_we && halted_q) begin
      dpc_q <= {ctrl_i.dpc_wdata[31:1], 1'b0};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign halt_req_o    = ctrl_i.halt_req && !halted_q;
  assign halt_cause_o  = ctrl_i.halt_cause;
  assign resume_o      = resume;
  assign dpc_o         = dpc_q;
  assign step_o        = step_q;
  assign intr_mask_o   = halted_q || (step_q && !ctrl_i.step_ie);
  assign ebreak_en_o   = (priv_i == PRIV_M) ? ctrl_i.ebreak_m : ctrl_i.ebreak_u;
  assign halted_o      = halted_q;
  assign count_stop_o  = halted_q && ctrl_i.stop_count;

  assign sts_o.halted  = halted_q;
  assign sts_o.resumed = resumed_q;
  assign sts_o.cause   = cause_q;
  assign sts_o.prv     = prv_q;
  assign sts_o.dpc     = dpc_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Nothing reaches WB while halted, so no entry is decided then.
  a_no_entry_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> !enter_i);
  a_entry_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enter_i |-> (enter_cause_i != DBG_CAUSE_NONE));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {halted_q, step_q, resume, enter_i}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_core
