// ib_csr_intr: interrupt and NMI request of the CSR file.
// Function: from the pending lines of irq_i and the next values of the enables (mie.MSIE, MTIE,
//   MEIE, mstatus.MIE, mnstatus.NMIE and the next privilege, as ib_csr computes them for the
//   clock edge), the enabled maskable interrupt (priority external, software, timer) with its
//   mcause code, mip bit and external ID, the enabled NMI, and the WFI wake-up ((mip & mie) != 0
//   or NMI, whatever mstatus.MIE). Registered from the next enables, so the request never lags a
//   CSR write, trap or return.
// Latency: every output is a register, one cycle after irq_i.
// Handshakes: none.
module ib_csr_intr
  import ib_pkg::*;
  import ib_isa_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // Interrupt lines and the next values of the enables and the privilege
    input  ib_irq_t        irq_i,
    input  logic           msie_d_i,
    input  logic           mtie_d_i,
    input  logic           meie_d_i,
    input  logic           mie_d_i,        // mstatus.MIE
    input  logic           nmie_d_i,       // mnstatus.NMIE
    input  ib_priv_e       priv_d_i,
    // Requests (registered)
    output logic           intr_valid_o,   // enabled maskable interrupt pending
    output logic     [7:0] intr_code_o,    // its mcause code (3, 7 or 16 + ext_id)
    output logic     [4:0] intr_cause_o,   // its mip bit (IRQ_M_SOFT, _TIMER or _EXT)
    output logic     [6:0] intr_ext_id_o,  // ext_id of the external one, else zero
    output logic           nmi_req_o,      // enabled NMI pending
    output logic           wfi_wake_o      // WFI wake-up
);

  logic       pend_ext;
  logic       pend_soft;
  logic       pend_timer;
  logic       intr_en;
  logic       intr_valid_q;
  logic [7:0] intr_code_q;
  logic [4:0] intr_cause_q;
  logic [6:0] intr_ext_id_q;
  logic       nmi_req_q;
  logic       wfi_wake_q;
  logic [7:0] intr_code_d;
  logic [4:0] intr_cause_d;
  logic [6:0] intr_ext_id_d;

  assign pend_ext   = irq_i.meip && meie_d_i;
  assign pend_soft  = irq_i.msip && msie_d_i;
  assign pend_timer = irq_i.mtip && mtie_d_i;
  assign intr_en    = nmie_d_i && ((priv_d_i == PRIV_U) || mie_d_i);

  // Priority: external, software, timer.
  always_comb begin
    intr_ext_id_d = '0;
    if (pend_ext) begin
      intr_code_d   = 8'(IRQ_LOCAL_BASE) + {1'b0, irq_i.ext_id};
      intr_cause_d  = IRQ_M_EXT;
      intr_ext_id_d = irq_i.ext_id;
    end else if (pend_soft) begin
      intr_code_d  = {3'd0, IRQ_M_SOFT};
      intr_cause_d = IRQ_M_SOFT;
    end else begin
      intr_code_d  = {3'd0, IRQ_M_TIMER};
      intr_cause_d = IRQ_M_TIMER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intr_valid_q  <= 1'b0;
      intr_code_q   <= '0;
      intr_cause_q  <= '0;
      intr_ext_id_q <= '0;
      nmi_req_q     <= 1'b0;
      wfi_wake_q    <= 1'b0;
    end else begin
      intr_valid_q  <= intr_en && (pend_ext || pend_soft || pend_timer);
      intr_code_q   <= intr_code_d;
      intr_cause_q  <= intr_cause_d;
      intr_ext_id_q <= intr_ext_id_d;
      nmi_req_q     <= irq_i.nmi && nmie_d_i;
      wfi_wake_q    <= pend_ext || pend_soft || pend_timer || irq_i.nmi;
    end
  end

  assign intr_valid_o  = intr_valid_q;
  assign intr_code_o   = intr_code_q;
  assign intr_cause_o  = intr_cause_q;
  assign intr_ext_id_o = intr_ext_id_q;
  assign nmi_req_o     = nmi_req_q;
  assign wfi_wake_o    = wfi_wake_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({intr_valid_q, nmi_req_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_csr_intr
