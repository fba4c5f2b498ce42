// ib_csr: control and status registers, privilege mode, trap entry and return, interrupt
//   request.
// Function: the CSR map of the CSR chapter of the specification (machine information, mstatus,
//   misa, mie, mip, mtvec, mscratch, mepc, mcause, mtval, mcounteren, menvcfg, counters in
//   ib_counters, PMP registers in ib_csr_pmp, Smrnmi CSRs). Read and illegal check of the CSR
//   instruction in WB slot 0; write, trap entry (exception, interrupt, NMI), MRET and MNRET at
//   the end of the WB cycle. The interrupt request is registered from the next values of the
//   enables, so it never lags a CSR write, trap or return.
// Latency: read and illegal combinational; state updates at the clock edge; intr_valid_o,
//   intr_code_o and nmi_req_o one cycle after irq_i.
// Handshakes: none. At most one of CSR write, trap, NMI, MRET and MNRET per cycle.
module ib_csr
  import ib_pkg::*;
  import ib_isa_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Static and external state
    input  logic       [31:0] hart_id_i,
    input  logic       [63:0] mtime_i,
    input  ib_irq_t           irq_i,
    // CSR instruction in WB slot 0
    input  logic              csr_valid_i,
    input  logic       [11:0] csr_addr_i,
    input  ib_csr_op_e        csr_op_i,
    input  logic              csr_write_i,    // the instruction writes
    input  logic       [31:0] csr_src_i,
    input  logic              csr_commit_i,   // it commits this cycle
    output logic       [31:0] csr_rdata_o,
    output logic              csr_illegal_o,
    // Trap entry and return (committed this cycle)
    input  logic              trap_valid_i,   // exception or maskable interrupt
    input  logic       [31:0] trap_cause_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 of a pc is zero (16-bit instruction alignment); mepc and mnepc do not store it.
    input  logic       [31:0] trap_epc_i,
    input  logic       [31:0] trap_tval_i,
    input  logic              nmi_valid_i,
    input  logic       [31:0] nmi_epc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              mret_i,
    input  logic              mnret_i,
    // Counting
    input  logic       [ 1:0] instret_i,
    input  ib_perf_t          perf_i,
    // State
    output ib_priv_e          priv_o,
    output logic              tw_o,
    output logic       [31:0] mtvec_o,
    output logic       [31:0] mepc_o,
    output logic       [31:0] mnepc_o,
    output logic              intr_valid_o,   // enabled maskable interrupt pending
    output logic       [ 7:0] intr_code_o,    // its cause code
    output logic              nmi_req_o       // enabled NMI pending
);

  localparam int unsigned NumHpm = Cfg.HpmCounters;

  if (NumHpm > 29) begin : g_chk_hpm
    $error("ib_csr: HpmCounters must be 0..29");
  end
  if (Cfg.MtvecReset[1] != 1'b0) begin : g_chk_mtvec
    $error("ib_csr: MtvecReset mode must be 0 (direct) or 1 (vectored)");
  end

  // mcounteren: CY, TM, IR and the implemented event counters.
  localparam logic [31:0] CounterenMask = 32'h7 | (((32'h1 << NumHpm) - 32'h1) << 3);
  localparam logic [31:0] NmiCause = 32'h8000_0000;
  localparam int unsigned MnstatusNmieBit = 3;
  localparam int unsigned MnstatusMnppLsb = 11;
  // CSR address fields (Privileged specification, CSR address mapping conventions)
  localparam logic [1:0] AddrReadOnly = 2'b11;  // bits [11:10]: read-only
  localparam logic [1:0] AddrUserLevel = 2'b00;  // bits [9:8]: lowest privilege U
  localparam logic [6:0] AddrUserCnt = 7'h60;  // bits [11:5]: 0xC00-0xC1F
  localparam logic [6:0] AddrUserCntH = 7'h64;  // bits [11:5]: 0xC80-0xC9F

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  ib_priv_e        priv_q;
  logic            mie_q;  // mstatus.MIE
  logic            mpie_q;
  ib_priv_e        mpp_q;
  logic            mprv_q;
  logic            tw_q;
  logic            msie_q;  // mie.MSIE
  logic            mtie_q;
  logic            meie_q;
  logic     [31:2] mtvec_base_q;
  logic            mtvec_mode_q;
  logic     [31:0] mcounteren_q;
  logic     [31:0] mscratch_q;
  logic     [31:1] mepc_q;
  logic     [31:0] mcause_q;
  logic     [31:0] mtval_q;
  logic     [31:0] mnscratch_q;
  logic     [31:1] mnepc_q;
  logic     [31:0] mncause_q;
  logic            nmie_q;  // mnstatus.NMIE
  ib_priv_e        mnpp_q;

  // ---------------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------------
  logic            cnt_hit;
  logic     [31:0] cnt_rdata;
  logic            pmp_hit;
  logic     [31:0] pmp_rdata;
  logic            own_hit;
  logic     [31:0] own_rdata;
  logic     [31:0] rdata;

  always_comb begin
    own_hit   = 1'b1;
    own_rdata = '0;
    unique case (csr_addr_i)
      CSR_MVENDORID:  own_rdata = Cfg.MvendorId;
      CSR_MARCHID:    own_rdata = Cfg.MarchId;
      CSR_MIMPID:     own_rdata = Cfg.MimpId;
      CSR_MHARTID:    own_rdata = hart_id_i;
      CSR_MCONFIGPTR: own_rdata = '0;
      CSR_MSTATUS: begin
        own_rdata[MSTATUS_MIE_BIT]    = mie_q;
        own_rdata[MSTATUS_MPIE_BIT]   = mpie_q;
        own_rdata[MSTATUS_MPP_LSB+:2] = mpp_q;
        own_rdata[MSTATUS_MPRV_BIT]   = mprv_q;
        own_rdata[MSTATUS_TW_BIT]     = tw_q;
      end
      CSR_MISA:       own_rdata = MISA_VALUE;
      CSR_MIE: begin
        own_rdata[MIP_MSIP_BIT] = msie_q;
        own_rdata[MIP_MTIP_BIT] = mtie_q;
        own_rdata[MIP_MEIP_BIT] = meie_q;
      end
      CSR_MTVEC:      own_rdata = {mtvec_base_q, 1'b0, mtvec_mode_q};
      CSR_MCOUNTEREN: own_rdata = mcounteren_q;
      CSR_MENVCFG:    own_rdata = '0;
      CSR_MSTATUSH:   own_rdata = '0;
      CSR_MENVCFGH:   own_rdata = '0;
      CSR_MSCRATCH:   own_rdata = mscratch_q;
      CSR_MEPC:       own_rdata = {mepc_q, 1'b0};
      CSR_MCAUSE:     own_rdata = mcause_q;
      CSR_MTVAL:      own_rdata = mtval_q;
      CSR_MIP: begin
        own_rdata[MIP_MSIP_BIT] = irq_i.msip;
        own_rdata[MIP_MTIP_BIT] = irq_i.mtip;
        own_rdata[MIP_MEIP_BIT] = irq_i.meip;
      end
      CSR_MNSCRATCH:  own_rdata = mnscratch_q;
      CSR_MNEPC:      own_rdata = {mnepc_q, 1'b0};
      CSR_MNCAUSE:    own_rdata = mncause_q;
      CSR_MNSTATUS: begin
        own_rdata[MnstatusNmieBit]    = nmie_q;
        own_rdata[MnstatusMnppLsb+:2] = mnpp_q;
      end
      CSR_MCACHECTL:  own_rdata = '0;
      CSR_MICINVAL:   own_rdata = '0;
      CSR_TIME:       own_rdata = mtime_i[31:0];
      CSR_TIMEH:      own_rdata = mtime_i[63:32];
      default:        own_hit = 1'b0;
    endcase
  end

  assign rdata       = own_hit ? own_rdata : cnt_hit ? cnt_rdata : pmp_rdata;
  assign csr_rdata_o = rdata;

  // ---------------------------------------------------------------------------------------------
  // Illegal access
  // ---------------------------------------------------------------------------------------------
  logic exists;
  logic read_only;
  logic priv_ok;
  logic user_cnt;
  logic cnt_ok;

  assign exists = own_hit || cnt_hit || pmp_hit;
  assign read_only = csr_addr_i[11:10] == AddrReadOnly;
  assign priv_ok = (priv_q == PRIV_M) || (csr_addr_i[9:8] == AddrUserLevel);
  assign user_cnt = (csr_addr_i[11:5] == AddrUserCnt) || (csr_addr_i[11:5] == AddrUserCntH);
  assign cnt_ok = (priv_q == PRIV_M) || !user_cnt || mcounteren_q[csr_addr_i[4:0]];

  assign csr_illegal_o = csr_valid_i
                      && (!exists || (csr_write_i && read_only) || !priv_ok || !cnt_ok);

  // ---------------------------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------------------------
  logic        csr_we;
  logic [31:0] wdata;

  assign csr_we = csr_valid_i && csr_commit_i && csr_write_i && !csr_illegal_o;

  always_comb begin
    unique case (csr_op_i)
      CSR_OP_RS: wdata = rdata | csr_src_i;
      CSR_OP_RC: wdata = rdata & ~csr_src_i;
      default:   wdata = csr_src_i;
    endcase
  end

  function automatic ib_priv_e legal_priv(logic [1:0] p);
    return (p == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  function automatic logic wr(logic we, logic [11:0] addr, ib_csr_addr_e target);
    return we && (addr == target);
  endfunction

  ib_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .addr_i   (csr_addr_i),
      .we_i     (csr_we),
      .wdata_i  (wdata),
      .rd_hit_o (cnt_hit),
      .rd_data_o(cnt_rdata),
      .instret_i(instret_i),
      .perf_i   (perf_i)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The PMP state is used by the PMP checks, which come with the PMP unit.
  ib_csr_pmp #(
      .Cfg(Cfg)
  ) u_pmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .addr_i    (csr_addr_i),
      .we_i      (csr_we),
      .wdata_i   (wdata),
      .rd_hit_o  (pmp_hit),
      .rd_data_o (pmp_rdata),
      .pmp_cfg_o (),
      .pmp_addr_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Next state: privilege and status (trap entry, returns, CSR writes)
  // ---------------------------------------------------------------------------------------------
  ib_priv_e priv_d;
  logic     mie_d;
  logic     mpie_d;
  ib_priv_e mpp_d;
  logic     mprv_d;
  logic     tw_d;
  logic     nmie_d;
  ib_priv_e mnpp_d;
  logic     msie_d;
  logic     mtie_d;
  logic     meie_d;

  always_comb begin
    priv_d = priv_q;
    mie_d  = mie_q;
    mpie_d = mpie_q;
    mpp_d  = mpp_q;
    mprv_d = mprv_q;
    tw_d   = tw_q;
    nmie_d = nmie_q;
    mnpp_d = mnpp_q;
    if (nmi_valid_i) begin
      mnpp_d = priv_q;
      nmie_d = 1'b0;
      priv_d = PRIV_M;
    end else if (trap_valid_i) begin
      mpie_d = mie_q;
      mie_d  = 1'b0;
      mpp_d  = priv_q;
      priv_d = PRIV_M;
    end else if (mret_i) begin
      mie_d  = mpie_q;
      mpie_d = 1'b1;
      priv_d = mpp_q;
      mpp_d  = PRIV_U;
      if (mpp_q != PRIV_M) begin
        mprv_d = 1'b0;
      end
    end else if (mnret_i) begin
      nmie_d = 1'b1;
      priv_d = mnpp_q;
      if (mnpp_q != PRIV_M) begin
        mprv_d = 1'b0;
      end
    end else if (wr(csr_we, csr_addr_i, CSR_MSTATUS)) begin
      mie_d  = wdata[MSTATUS_MIE_BIT];
      mpie_d = wdata[MSTATUS_MPIE_BIT];
      mpp_d  = legal_priv(wdata[MSTATUS_MPP_LSB+:2]);
      mprv_d = wdata[MSTATUS_MPRV_BIT];
      tw_d   = wdata[MSTATUS_TW_BIT];
    end else if (wr(csr_we, csr_addr_i, CSR_MNSTATUS)) begin
      // NMIE can be set but not cleared by software.
      nmie_d = nmie_q || wdata[MnstatusNmieBit];
      mnpp_d = legal_priv(wdata[MnstatusMnppLsb+:2]);
    end
  end

  always_comb begin
    msie_d = msie_q;
    mtie_d = mtie_q;
    meie_d = meie_q;
    if (wr(csr_we, csr_addr_i, CSR_MIE)) begin
      msie_d = wdata[MIP_MSIP_BIT];
      mtie_d = wdata[MIP_MTIP_BIT];
      meie_d = wdata[MIP_MEIP_BIT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      mie_q  <= 1'b0;
      mpie_q <= 1'b0;
      mpp_q  <= PRIV_U;
      mprv_q <= 1'b0;
      tw_q   <= 1'b0;
      nmie_q <= 1'b0;
      mnpp_q <= PRIV_U;
      msie_q <= 1'b0;
      mtie_q <= 1'b0;
      meie_q <= 1'b0;
    end else begin
      priv_q <= priv_d;
      mie_q  <= mie_d;
      mpie_q <= mpie_d;
      mpp_q  <= mpp_d;
      mprv_q <= mprv_d;
      tw_q   <= tw_d;
      nmie_q <= nmie_d;
      mnpp_q <= mnpp_d;
      msie_q <= msie_d;
      mtie_q <= mtie_d;
      meie_q <= meie_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trap CSRs and scratch registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q   <= '0;
      mcause_q <= '0;
      mtval_q  <= '0;
    end else if (trap_valid_i) begin
      mepc_q   <= trap_epc_i[31:1];
      mcause_q <= trap_cause_i;
      mtval_q  <= trap_tval_i;
    end else begin
      if (wr(csr_we, csr_addr_i, CSR_MEPC)) begin
        mepc_q <= wdata[31:1];
      end
      if (wr(csr_we, csr_addr_i, CSR_MCAUSE)) begin
        mcause_q <= wdata;
      end
      if (wr(csr_we, csr_addr_i, CSR_MTVAL)) begin
        mtval_q <= wdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnepc_q   <= '0;
      mncause_q <= '0;
    end else if (nmi_valid_i) begin
      mnepc_q   <= nmi_epc_i[31:1];
      mncause_q <= NmiCause;
    end else begin
      if (wr(csr_we, csr_addr_i, CSR_MNEPC)) begin
        mnepc_q <= wdata[31:1];
      end
      if (wr(csr_we, csr_addr_i, CSR_MNCAUSE)) begin
        mncause_q <= wdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtvec_base_q <= Cfg.MtvecReset[31:2];
      mtvec_mode_q <= Cfg.MtvecReset[0];
      mcounteren_q <= '0;
      mscratch_q   <= '0;
      mnscratch_q  <= '0;
    end else begin
      if (wr(csr_we, csr_addr_i, CSR_MTVEC)) begin
        mtvec_base_q <= wdata[31:2];
        mtvec_mode_q <= wdata[0];
      end
      if (wr(csr_we, csr_addr_i, CSR_MCOUNTEREN)) begin
        mcounteren_q <= wdata & CounterenMask;
      end
      if (wr(csr_we, csr_addr_i, CSR_MSCRATCH)) begin
        mscratch_q <= wdata;
      end
      if (wr(csr_we, csr_addr_i, CSR_MNSCRATCH)) begin
        mnscratch_q <= wdata;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt request (registered from the next enables)
  // ---------------------------------------------------------------------------------------------
  logic       pend_ext;
  logic       pend_soft;
  logic       pend_timer;
  logic       intr_en;
  logic       intr_valid_q;
  logic [7:0] intr_code_q;
  logic       nmi_req_q;
  logic [7:0] intr_code_d;

  assign pend_ext   = irq_i.meip && meie_d;
  assign pend_soft  = irq_i.msip && msie_d;
  assign pend_timer = irq_i.mtip && mtie_d;
  assign intr_en    = nmie_d && ((priv_d == PRIV_U) || mie_d);

  // Priority: external, software, timer.
  always_comb begin
    if (pend_ext) begin
      intr_code_d = 8'(IRQ_LOCAL_BASE) + {1'b0, irq_i.ext_id};
    end else if (pend_soft) begin
      intr_code_d = {3'd0, IRQ_M_SOFT};
    end else begin
      intr_code_d = {3'd0, IRQ_M_TIMER};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intr_valid_q <= 1'b0;
      intr_code_q  <= '0;
      nmi_req_q    <= 1'b0;
    end else begin
      intr_valid_q <= intr_en && (pend_ext || pend_soft || pend_timer);
      intr_code_q  <= intr_code_d;
      nmi_req_q    <= irq_i.nmi && nmie_d;
    end
  end

  assign priv_o       = priv_q;
  assign tw_o         = tw_q;
  assign mtvec_o      = {mtvec_base_q, 1'b0, mtvec_mode_q};
  assign mepc_o       = {mepc_q, 1'b0};
  assign mnepc_o      = {mnepc_q, 1'b0};
  assign intr_valid_o = intr_valid_q;
  assign intr_code_o  = intr_code_q;
  assign nmi_req_o    = nmi_req_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // One state-changing event per cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {csr_we, trap_valid_i, nmi_valid_i, mret_i, mnret_i}
  ));
  // A CSR commit only for an access that is not illegal; returns only from M-mode.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_commit_i |-> csr_valid_i && !csr_illegal_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mret_i || mnret_i) |-> priv_q == PRIV_M);
  // No trap is taken while the request it needs is disabled.
  assert property (@(posedge clk_i) disable iff (!rst_ni) nmi_valid_i |-> nmie_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trap_valid_i && trap_cause_i[31]) |-> nmie_q && ((priv_q == PRIV_U) || mie_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {priv_q, mie_q, nmie_q, intr_valid_q, nmi_req_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_csr
