// ib_core_clk_ctl: core clock gate for the WFI wait state.
// Function: stops the clock of ib_core while the core says it may be stopped (sleep_i: in the
//   WFI wait state, settled, store buffer empty) and none of its request ports is active; starts
//   it again in any cycle in which an interrupt request (meip, mtip, msip), the NMI, the debug
//   halt request or a DMA write (reservation clear) is present, so the core's next edge
//   registers that input as it would without gating. Everything outside ib_core stays on the
//   free clock.
// Latency: none: the enable of a cycle decides the core edge at its end (ib_clock_gate latches
//   it in the low phase).
// Handshakes: none. The enable is formed from flops of the core and of the free-running domain.
module ib_core_clk_ctl
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic    clk_i,           // free-running core clock
    input  logic    rst_ni,
    input  logic    test_en_i,       // scan: clock always on
    // Core state
    input  logic    sleep_i,         // ib_core may be stopped
    input  logic    req_active_i,    // any request port of ib_core is valid
    // Wake sources (free-running domain)
    /* verilator lint_off UNUSEDSIGNAL */
    // ext_id is not a wake condition.
    input  ib_irq_t irq_i,           // request inputs of the core
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    dbg_halt_req_i,
    input  logic    dma_wr_valid_i,
    // Gated clock
    output logic    clk_core_o,
    output logic    gated_o          // the core clock is stopped in this cycle
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_core_clk_ctl: IrqSources must be at least 1");
  end

  logic wake;
  logic en;

  assign wake = irq_i.meip || irq_i.mtip || irq_i.msip || irq_i.nmi || dbg_halt_req_i
             || dma_wr_valid_i;
  assign en = !sleep_i || req_active_i || wake;

  ib_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en),
      .test_en_i(test_en_i),
      .clk_o    (clk_core_o)
  );

  assign gated_o = !en && !test_en_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The clock stops only with every core request port idle.
  a_gate_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gated_o |-> !req_active_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(en));
  // The clock is stopped, and started again by a wake source.
  c_gated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gated_o);
  c_woken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $past(gated_o) && !gated_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_core_clk_ctl
