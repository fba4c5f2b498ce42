// ib_csr_trap: the trap CSRs of the CSR file (mepc, mcause, mtval and the Smrnmi mnepc,
//   mncause), mtvec, mcounteren and the scratch registers mscratch and mnscratch.
// Function: trap entry (exception or maskable interrupt) writes mepc, mcause and mtval, an NMI
//   writes mnepc and mncause (NMI cause); otherwise a committed CSR write of ib_csr writes the
//   register it addresses (mcounteren keeps only CY, TM, IR and the implemented event
//   counters). The values go to ib_csr's read port and to commit (mtvec, mepc, mnepc).
// Latency: every register changes at the clock edge of the trap or the write; outputs are the
//   registers.
// Handshakes: none. ib_csr gives at most one of CSR write, trap and NMI per cycle.
module ib_csr_trap
  import ib_pkg::*;
  import ib_isa_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // CSR write committed in WB
    input  logic [11:0] wr_addr_i,
    input  logic        we_i,
    input  logic [31:0] wdata_i,
    // Trap entry and NMI committed this cycle
    input  logic        trap_valid_i,  // exception or maskable interrupt
    input  logic [31:0] trap_cause_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 of a pc is zero (16-bit instruction alignment); mepc and mnepc do not store it.
    input  logic [31:0] trap_epc_i,
    input  logic [31:0] trap_tval_i,
    input  logic        nmi_valid_i,
    input  logic [31:0] nmi_epc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Register values
    output logic [31:0] mtvec_o,
    output logic [31:0] mcounteren_o,
    output logic [31:0] mscratch_o,
    output logic [31:0] mepc_o,
    output logic [31:0] mcause_o,
    output logic [31:0] mtval_o,
    output logic [31:0] mnscratch_o,
    output logic [31:0] mnepc_o,
    output logic [31:0] mncause_o
);

  localparam int unsigned NumHpm = Cfg.HpmCounters;

  if (Cfg.MtvecReset[1] != 1'b0) begin : g_chk_mtvec
    $error("ib_csr_trap: MtvecReset mode must be 0 (direct) or 1 (vectored)");
  end

  // mcounteren: CY, TM, IR and the implemented event counters.
  localparam logic [31:0] CounterenMask = 32'h7 | (((32'h1 << NumHpm) - 32'h1) << 3);
  localparam logic [31:0] NmiCause = 32'h8000_0000;

  logic [31:2] mtvec_base_q;
  logic        mtvec_mode_q;
  logic [31:0] mcounteren_q;
  logic [31:0] mscratch_q;
  logic [31:1] mepc_q;
  logic [31:0] mcause_q;
  logic [31:0] mtval_q;
  logic [31:0] mnscratch_q;
  logic [31:1] mnepc_q;
  logic [31:0] mncause_q;

  function automatic logic wr(logic we, logic [11:0] addr, ib_csr_addr_e target);
    return we && (addr == target);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Next state: trap CSRs (trap entry or CSR write)
  // ---------------------------------------------------------------------------------------------
  logic [31:1] mepc_d;
  logic [31:0] mcause_d;
  logic [31:0] mtval_d;
  logic [31:1] mnepc_d;
  logic [31:0] mncause_d;

  always_comb begin
    mepc_d   = mepc_q;
    mcause_d = mcause_q;
    mtval_d  = mtval_q;
    if (trap_valid_i) begin
      mepc_d   = trap_epc_i[31:1];
      mcause_d = trap_cause_i;
      mtval_d  = trap_tval_i;
    end else begin
      if (wr(we_i, wr_addr_i, CSR_MEPC)) begin
        mepc_d = wdata_i[31:1];
      end
      if (wr(we_i, wr_addr_i, CSR_MCAUSE)) begin
        mcause_d = wdata_i;
      end
      if (wr(we_i, wr_addr_i, CSR_MTVAL)) begin
        mtval_d = wdata_i;
      end
    end
  end

  always_comb begin
    mnepc_d   = mnepc_q;
    mncause_d = mncause_q;
    if (nmi_valid_i) begin
      mnepc_d   = nmi_epc_i[31:1];
      mncause_d = NmiCause;
    end else begin
      if (wr(we_i, wr_addr_i, CSR_MNEPC)) begin
        mnepc_d = wdata_i[31:1];
      end
      if (wr(we_i, wr_addr_i, CSR_MNCAUSE)) begin
        mncause_d = wdata_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: mtvec, mcounteren and the scratch registers (CSR write only)
  // ---------------------------------------------------------------------------------------------
  logic [31:2] mtvec_base_d;
  logic        mtvec_mode_d;
  logic [31:0] mcounteren_d;
  logic [31:0] mscratch_d;
  logic [31:0] mnscratch_d;

  always_comb begin
    mtvec_base_d = mtvec_base_q;
    mtvec_mode_d = mtvec_mode_q;
    mcounteren_d = mcounteren_q;
    mscratch_d   = mscratch_q;
    mnscratch_d  = mnscratch_q;
    if (wr(we_i, wr_addr_i, CSR_MTVEC)) begin
      mtvec_base_d = wdata_i[31:2];
      mtvec_mode_d = wdata_i[0];
    end
    if (wr(we_i, wr_addr_i, CSR_MCOUNTEREN)) begin
      mcounteren_d = wdata_i & CounterenMask;
    end
    if (wr(we_i, wr_addr_i, CSR_MSCRATCH)) begin
      mscratch_d = wdata_i;
    end
    if (wr(we_i, wr_addr_i, CSR_MNSCRATCH)) begin
      mnscratch_d = wdata_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers: trap CSRs, mtvec, mcounteren, scratch registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q       <= '0;
      mcause_q     <= '0;
      mtval_q      <= '0;
      mnepc_q      <= '0;
      mncause_q    <= '0;
      mtvec_base_q <= Cfg.MtvecReset[31:2];
      mtvec_mode_q <= Cfg.MtvecReset[0];
      mcounteren_q <= '0;
      mscratch_q   <= '0;
      mnscratch_q  <= '0;
    end else begin
      mepc_q       <= mepc_d;
      mcause_q     <= mcause_d;
      mtval_q      <= mtval_d;
      mnepc_q      <= mnepc_d;
      mncause_q    <= mncause_d;
      mtvec_base_q <= mtvec_base_d;
      mtvec_mode_q <= mtvec_mode_d;
      mcounteren_q <= mcounteren_d;
      mscratch_q   <= mscratch_d;
      mnscratch_q  <= mnscratch_d;
    end
  end

  assign mtvec_o      = {mtvec_base_q, 1'b0, mtvec_mode_q};
  assign mcounteren_o = mcounteren_q;
  assign mscratch_o   = mscratch_q;
  assign mepc_o       = {mepc_q, 1'b0};
  assign mcause_o     = mcause_q;
  assign mtval_o      = mtval_q;
  assign mnscratch_o  = mnscratch_q;
  assign mnepc_o      = {mnepc_q, 1'b0};
  assign mncause_o    = mncause_q;

endmodule : ib_csr_trap
