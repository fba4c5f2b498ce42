// ib_wfi: wait-for-interrupt state of the core.
// Function: a committed WFI (which refetches the next instruction) enters the wait state unless
//   a wake condition is already registered; in the wait state fetch makes no request, so nothing
//   issues. The state ends when the CSR file's registered wake condition ((mip & mie) != 0 or
//   NMI, whatever mstatus.MIE) or the debug halt request is high; an enabled interrupt is then
//   taken at WB before the instruction after WFI. gate_ok_o tells the clock control that the
//   core may be stopped: in the wait state for two cycles (the WFI's retirement record and
//   acknowledge pulses are over, the flushed fetch and loads have no response left) and the
//   store buffer empty.
// Latency: the wait state starts at the edge after the WFI's commit (with its refetch redirect)
//   and ends at the edge after the wake condition; fetch restarts in that cycle.
// Handshakes: none.
module ib_wfi
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Events
    input  logic wfi_i,           // WFI commits in WB this cycle
    input  logic wake_i,          // registered wake condition of the CSR file
    input  logic dbg_halt_req_i,  // debug halt request (level)
    input  logic sb_empty_i,      // store buffer empty
    // State
    output logic wait_o,          // in the wait state: fetch holds
    output logic gate_ok_o        // the core clock may be stopped
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_wfi: IrqSources must be at least 1");
  end

  localparam logic [1:0] SettleCycles = 2'd2;

  logic       wait_q;
  logic [1:0] age_q;  // cycles in the wait state, saturating
  logic       wake;
  logic       wait_d;
  logic [1:0] age_d;

  assign wake   = wake_i || dbg_halt_req_i;
  assign wait_d = (wait_q || wfi_i) && !wake;
  assign age_d  = !wait_d ? 2'd0 : (!wait_q ? 2'd0 : ((age_q == 2'd3) ? age_q : age_q + 2'd1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      age_q  <= 2'd0;
    end else begin
      wait_q <= wait_d;
      age_q  <= age_d;
    end
  end

  assign wait_o    = wait_q;
  assign gate_ok_o = wait_q && (age_q >= SettleCycles) && sb_empty_i && !wake;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // No WFI commits while waiting (fetch holds, so nothing younger can reach WB).
  a_no_wfi_in_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q |-> !wfi_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wait_q, age_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_wfi
