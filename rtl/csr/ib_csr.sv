// ib_csr: control and status registers, privilege mode, trap entry and return, interrupt
//   request.
// Function: the CSR map of the CSR chapter of the specification (machine information, mstatus,
//   misa, mie, mip, menvcfg, Smrnmi status; mtvec, mscratch, mepc, mcause, mtval, mcounteren
//   and the Smrnmi scratch, epc and cause in ib_csr_trap, counters in ib_counters, PMP
//   registers in ib_csr_pmp; with HasFpu fcsr, frm, fflags and mstatus.FS/SD in ib_csr_fp;
//   the interrupt request in ib_csr_intr). The CSR instruction (issued
//   alone) is read and checked in ME slot 0 and both results are registered into WB; write,
//   trap entry (exception, interrupt, NMI), MRET and MNRET at the end of the WB cycle. A CSR
//   changes between ME and WB through a trap or return (they refetch and flush the reader), a
//   CSR write (no CSR instruction is in ME behind one: the issue stage holds it a cycle) or
//   counting (counters are read with the increment of the ME cycle). csr_flush_o tells commit
//   which writes refetch: those that change fetch, PMP, privilege or cache behaviour. The
//   interrupt request is registered from the next values of the enables, so it never lags a CSR
//   write, trap or return.
// Latency: read value and illegal flag one cycle after the ME read (in WB); state updates at the
//   clock edge; the interrupt and NMI requests one cycle after irq_i. csr_flush_o is
//   combinational from the WB inputs and the CSR state.
// Handshakes: none. At most one of CSR write, trap, NMI, MRET and MNRET per cycle.
module ib_csr
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Static and external state
    input logic [31:0] hart_id_i,
    input logic [63:0] mtime_i,
    input ib_irq_t irq_i,
    // CSR instruction in ME slot 0: read and access check
    input logic rd_valid_i,  // it is valid and moves to WB at the clock edge
    input logic [11:0] rd_addr_i,
    input logic rd_write_i,  // the instruction writes
    // CSR instruction in WB slot 0
    input logic csr_valid_i,
    input logic [11:0] csr_addr_i,
    input ib_csr_op_e csr_op_i,
    input logic csr_write_i,  // the instruction writes
    input logic [31:0] csr_src_i,
    input logic csr_commit_i,  // it commits this cycle
    output logic [31:0] csr_rdata_o,  // old value (registered in ME)
    output logic csr_illegal_o,  // access refused (registered in ME)
    output logic csr_flush_o,  // the write of WB needs a refetch behind it
    // Trap entry and return (committed this cycle)
    input logic trap_valid_i,  // exception or maskable interrupt
    input logic [31:0] trap_cause_i,
    input logic [31:0] trap_epc_i,
    input logic [31:0] trap_tval_i,
    input logic nmi_valid_i,
    input logic [31:0] nmi_epc_i,
    input logic mret_i,
    input logic mnret_i,
    // Counting
    input logic [1:0] instret_i,
    input ib_perf_t perf_i,
    // State
    output ib_priv_e priv_o,
    output logic tw_o,
    output logic [31:0] mtvec_o,
    output logic [31:0] mepc_o,
    output logic [31:0] mnepc_o,
    output logic intr_valid_o,  // enabled maskable interrupt pending
    output logic [7:0] intr_code_o,  // its mcause code (3, 7 or 16 + ext_id)
    output logic [4:0] intr_cause_o,  // its mip bit (IRQ_M_SOFT, _TIMER or _EXT)
    output logic [6:0] intr_ext_id_o,  // ext_id of the external one, else zero
    output logic nmi_req_o,  // enabled NMI pending
    // Cache control (mcachectl, micinval, FENCE.I)
    input logic fence_i_i,  // FENCE.I committed in WB
    output ib_cache_ctl_t cache_ctl_o,
    input ib_cache_sts_t cache_sts_i,
    // Wait for interrupt: (mip & mie) != 0 or NMI, whatever mstatus.MIE (registered)
    output logic wfi_wake_o,
    // PMP: decoded entries and the effective privilege of loads and stores (MPRV, MPP)
    output ib_pmp_entry_t [PmpW-1:0] pmp_entry_o,
    output ib_priv_e data_priv_o,
    // menvcfg cache-block fields (Zicbom, for U-mode)
    output logic [1:0] cbie_o,  // 00 illegal, 01 flush, 11 invalidate
    output logic cbcfe_o,  // cbo.clean and cbo.flush allowed
    // Debug: the performance counters stop (halted with DCTRL.STOPCOUNT)
    input logic count_stop_i,
    // Debug mode: the abstract-command sequences run with M-mode privilege (CSR checks and
    // data accesses, MPRV not applied) and read the debug-only CSRs of the command engine
    input logic dbg_mode_i,
    input logic dbg_hit_i,  // rd_addr_i is a debug-only CSR (debug mode only)
    input logic [31:0] dbg_rdata_i,
    // RV32F (HasFpu): flags of an FP-unit response, FP state written (pulse); FS Off and frm
    // for decode
    input logic [4:0] fp_fflags_i,
    input logic fp_dirty_i,
    output logic fs_off_o,
    output logic [2:0] frm_o
);

  localparam int unsigned NumHpm = Cfg.HpmCounters;

  if (NumHpm > 29) begin : g_chk_hpm
    $error("ib_csr: HpmCounters must be 0..29");
  end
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
  // menvcfg cache-block fields
  localparam int unsigned MenvcfgCbieLsb = 4;
  localparam int unsigned MenvcfgCbcfeBit = 6;
  logic     [ 1:0] menvcfg_cbie_q;
  logic            menvcfg_cbcfe_q;

  ib_priv_e        priv_q;
  logic            mie_q;  // mstatus.MIE
  logic            mpie_q;
  ib_priv_e        mpp_q;
  logic            mprv_q;
  logic            tw_q;
  logic            msie_q;  // mie.MSIE
  logic            mtie_q;
  logic            meie_q;
  logic            nmie_q;  // mnstatus.NMIE
  ib_priv_e        mnpp_q;
  // Trap CSRs, mtvec, mcounteren, scratch registers (ib_csr_trap)
  logic     [31:0] mtvec;
  logic     [31:0] mcounteren;
  logic     [31:0] mscratch;
  logic     [31:0] mepc;
  logic     [31:0] mcause;
  logic     [31:0] mtval;
  logic     [31:0] mnscratch;
  logic     [31:0] mnepc;
  logic     [31:0] mncause;

  // ---------------------------------------------------------------------------------------------
  // Read (ME)
  // ---------------------------------------------------------------------------------------------
  logic            cnt_hit;
  logic     [31:0] cnt_rdata;
  logic            pmp_hit;
  logic     [31:0] pmp_rdata;
  logic            cache_hit;
  logic     [31:0] cache_rdata;
  logic            fp_hit;
  logic     [31:0] fp_rdata;
  logic            fp_off;  // an FP CSR while mstatus.FS is Off
  logic            fp_flush;
  logic     [ 1:0] fs;
  logic            own_hit;
  logic     [31:0] own_rdata;
  logic     [31:0] rdata;

  always_comb begin
    own_hit   = 1'b1;
    own_rdata = '0;
    unique case (rd_addr_i)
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
        own_rdata[MSTATUS_FS_LSB+:2]  = fs;
        own_rdata[MSTATUS_SD_BIT]     = (fs == FS_DIRTY);
      end
      CSR_MISA:       own_rdata = MISA_VALUE | (32'(Cfg.HasFpu) << MISA_F_BIT);
      CSR_MIE: begin
        own_rdata[MIP_MSIP_BIT] = msie_q;
        own_rdata[MIP_MTIP_BIT] = mtie_q;
        own_rdata[MIP_MEIP_BIT] = meie_q;
      end
      CSR_MTVEC:      own_rdata = mtvec;
      CSR_MCOUNTEREN: own_rdata = mcounteren;
      CSR_MENVCFG: begin
        own_rdata[MenvcfgCbieLsb+:2] = menvcfg_cbie_q;
        own_rdata[MenvcfgCbcfeBit]   = menvcfg_cbcfe_q;
      end
      CSR_MSTATUSH:   own_rdata = '0;
      CSR_MENVCFGH:   own_rdata = '0;
      CSR_MSCRATCH:   own_rdata = mscratch;
      CSR_MEPC:       own_rdata = mepc;
      CSR_MCAUSE:     own_rdata = mcause;
      CSR_MTVAL:      own_rdata = mtval;
      CSR_MIP: begin
        own_rdata[MIP_MSIP_BIT] = irq_i.msip;
        own_rdata[MIP_MTIP_BIT] = irq_i.mtip;
        own_rdata[MIP_MEIP_BIT] = irq_i.meip;
      end
      CSR_MNSCRATCH:  own_rdata = mnscratch;
      CSR_MNEPC:      own_rdata = mnepc;
      CSR_MNCAUSE:    own_rdata = mncause;
      CSR_MNSTATUS: begin
        own_rdata[MnstatusNmieBit]    = nmie_q;
        own_rdata[MnstatusMnppLsb+:2] = mnpp_q;
      end
      CSR_TIME:       own_rdata = mtime_i[31:0];
      CSR_TIMEH:      own_rdata = mtime_i[63:32];
      default:        own_hit = 1'b0;
    endcase
  end

  assign rdata = dbg_hit_i ? dbg_rdata_i : own_hit ? own_rdata : cnt_hit ? cnt_rdata
               : cache_hit ? cache_rdata : fp_hit ? fp_rdata : pmp_rdata;

  // ---------------------------------------------------------------------------------------------
  // Illegal access (ME)
  // ---------------------------------------------------------------------------------------------
  logic exists;
  logic read_only;
  logic priv_ok;
  logic user_cnt;
  logic cnt_ok;
  logic illegal;
  logic check_m;  // checked as M-mode: M-mode or debug mode

  assign check_m   = (priv_q == PRIV_M) || dbg_mode_i;
  assign exists    = own_hit || cnt_hit || pmp_hit || cache_hit || fp_hit || dbg_hit_i;
  assign read_only = rd_addr_i[11:10] == AddrReadOnly;
  assign priv_ok   = check_m || (rd_addr_i[9:8] == AddrUserLevel);
  assign user_cnt  = (rd_addr_i[11:5] == AddrUserCnt) || (rd_addr_i[11:5] == AddrUserCntH);
  assign cnt_ok    = check_m || !user_cnt || mcounteren[rd_addr_i[4:0]];
  assign illegal   = !exists || (rd_write_i && read_only) || !priv_ok || !cnt_ok || fp_off;

  // ---------------------------------------------------------------------------------------------
  // ME -> WB register of the read value and the check (datapath: loaded for every CSR uop that
  // enters WB, so a valid CSR instruction in WB always finds its own values)
  // ---------------------------------------------------------------------------------------------
  logic [31:0] rdata_q;
  logic        illegal_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rdata_q   <= rdata;
      illegal_q <= illegal;
    end
  end

  assign csr_rdata_o   = rdata_q;
  assign csr_illegal_o = csr_valid_i && illegal_q;

  // ---------------------------------------------------------------------------------------------
  // Write (WB)
  // ---------------------------------------------------------------------------------------------
  logic        csr_we;
  logic [31:0] wdata;

  assign csr_we = csr_valid_i && csr_commit_i && csr_write_i && !csr_illegal_o;

  always_comb begin
    unique case (csr_op_i)
      CSR_OP_RS: wdata = rdata_q | csr_src_i;
      CSR_OP_RC: wdata = rdata_q & ~csr_src_i;
      default:   wdata = csr_src_i;
    endcase
  end

  function automatic ib_priv_e legal_priv(logic [1:0] p);
    return (p == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  function automatic logic wr(logic we, logic [11:0] addr, ib_csr_addr_e target);
    return we && (addr == target);
  endfunction

  // Writes that refetch: the instructions behind them in the pipeline were fetched, PMP-checked
  // or run against the old value. mstatus when MPP or MPRV changes (the privilege of loads and
  // stores, read in EX and ME); mnstatus (NMIE gates MPRV; MNPP); menvcfg (cache-block operations
  // in U-mode); PMP registers and mseccfg (checked in F1 and EX/ME); mcachectl and micinval
  // (cache enables and operations). The others (mscratch, mepc, mcause, mtval, mtvec, mie,
  // mcounteren, the counters and selectors, the Smrnmi scratch, epc and cause, the registers
  // whose writes are ignored) take effect in order: their readers are WB (trap entry, MRET,
  // MNRET, the interrupt request from the next values) and CSR instructions, read in ME after
  // the write.
  localparam logic [11:0] PmpFirst = 12'h3A0;  // pmpcfg0
  localparam logic [11:0] PmpLast = 12'h3EF;  // pmpaddr63
  localparam logic [11:0] PmpSeccfg = 12'h747;  // mseccfg (Smepmp)

  logic     flush_pmp;
  logic     flush_mstatus;
  ib_priv_e wr_mpp;  // MPP as a write of mstatus would store it

  assign flush_pmp = ((csr_addr_i >= PmpFirst) && (csr_addr_i <= PmpLast))
                  || (csr_addr_i == PmpSeccfg);
  assign wr_mpp = legal_priv(wdata[MSTATUS_MPP_LSB+:2]);
  assign flush_mstatus = (csr_addr_i == CSR_MSTATUS)
                      && ((wr_mpp != mpp_q) || (wdata[MSTATUS_MPRV_BIT] != mprv_q));
  assign csr_flush_o = flush_pmp || flush_mstatus || (csr_addr_i == CSR_MNSTATUS)
                    || (csr_addr_i == CSR_MENVCFG) || (csr_addr_i == CSR_MCACHECTL)
                    || (csr_addr_i == CSR_MICINVAL) || fp_flush;

  ib_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_addr_i(rd_addr_i),
      .rd_hit_o (cnt_hit),
      .rd_data_o(cnt_rdata),
      .wr_addr_i(csr_addr_i),
      .we_i     (csr_we),
      .wdata_i  (wdata),
      .instret_i(instret_i),
      .perf_i   (perf_i),
      .stop_i   (count_stop_i)
  );

  ib_csr_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_addr_i(rd_addr_i),
      .rd_hit_o (cache_hit),
      .rd_data_o(cache_rdata),
      .wr_addr_i(csr_addr_i),
      .we_i     (csr_we),
      .wdata_i  (wdata),
      .fence_i_i(fence_i_i),
      .ctl_o    (cache_ctl_o),
      .sts_i    (cache_sts_i)
  );

  // RV32F state: only with HasFpu (channel builds none of it: no FP CSR, FS reads Off).
  if (Cfg.HasFpu) begin : g_fp
    logic [2:0] frm;
    ib_csr_fp #(
        .Cfg(Cfg)
    ) u_fp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_addr_i   (rd_addr_i),
        .rd_hit_o    (fp_hit),
        .rd_data_o   (fp_rdata),
        .rd_off_o    (fp_off),
        .wr_addr_i   (csr_addr_i),
        .we_i        (csr_we),
        .wdata_i     (wdata),
        .flush_o     (fp_flush),
        .fflags_set_i(fp_fflags_i),
        .dirty_i     (fp_dirty_i),
        .fs_o        (fs),
        .frm_o       (frm)
    );
    assign frm_o = frm;
  end else begin : g_no_fp
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_fp;
    assign unused_fp = ^{fp_fflags_i, fp_dirty_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign fp_hit    = 1'b0;
    assign fp_rdata  = '0;
    assign fp_off    = 1'b0;
    assign fp_flush  = 1'b0;
    assign fs        = FS_OFF;
    assign frm_o     = '0;
  end

  assign fs_off_o = (fs == FS_OFF);

  /* verilator lint_off PINCONNECTEMPTY */
  // The checkers use the decoded entries; the raw register outputs are left open.
  ib_csr_pmp #(
      .Cfg(Cfg)
  ) u_pmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_addr_i (rd_addr_i),
      .rd_hit_o  (pmp_hit),
      .rd_data_o (pmp_rdata),
      .wr_addr_i (csr_addr_i),
      .we_i      (csr_we),
      .wdata_i   (wdata),
      .pmp_cfg_o (),
      .pmp_addr_o(),
      .entry_o   (pmp_entry_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Effective privilege of loads and stores: MPP while MPRV is set in M-mode, unless NMIE is
  // clear (Smrnmi: MPRV acts as clear while NMIE is 0); M-mode in debug mode. Registered state
  // only.
  assign data_priv_o = dbg_mode_i ? PRIV_M : (mprv_q && nmie_q && (priv_q == PRIV_M)) ? mpp_q
                     : priv_q;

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

  // menvcfg: CBIE (the reserved value 10 is written as 00) and CBCFE; FIOM and CBZE read zero.
  logic [1:0] menvcfg_cbie_d;
  logic       menvcfg_cbcfe_d;

  always_comb begin
    menvcfg_cbie_d  = menvcfg_cbie_q;
    menvcfg_cbcfe_d = menvcfg_cbcfe_q;
    if (wr(csr_we, csr_addr_i, CSR_MENVCFG)) begin
      menvcfg_cbie_d  = (wdata[MenvcfgCbieLsb+:2] == 2'b10) ? 2'b00 : wdata[MenvcfgCbieLsb+:2];
      menvcfg_cbcfe_d = wdata[MenvcfgCbcfeBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      menvcfg_cbie_q  <= 2'b00;
      menvcfg_cbcfe_q <= 1'b0;
    end else begin
      menvcfg_cbie_q  <= menvcfg_cbie_d;
      menvcfg_cbcfe_q <= menvcfg_cbcfe_d;
    end
  end

  assign cbie_o  = menvcfg_cbie_q;
  assign cbcfe_o = menvcfg_cbcfe_q;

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
  // Trap CSRs, mtvec, mcounteren, scratch registers (trap entry, NMI or CSR write)
  // ---------------------------------------------------------------------------------------------
  ib_csr_trap #(
      .Cfg(Cfg)
  ) u_trap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_addr_i   (csr_addr_i),
      .we_i        (csr_we),
      .wdata_i     (wdata),
      .trap_valid_i(trap_valid_i),
      .trap_cause_i(trap_cause_i),
      .trap_epc_i  (trap_epc_i),
      .trap_tval_i (trap_tval_i),
      .nmi_valid_i (nmi_valid_i),
      .nmi_epc_i   (nmi_epc_i),
      .mtvec_o     (mtvec),
      .mcounteren_o(mcounteren),
      .mscratch_o  (mscratch),
      .mepc_o      (mepc),
      .mcause_o    (mcause),
      .mtval_o     (mtval),
      .mnscratch_o (mnscratch),
      .mnepc_o     (mnepc),
      .mncause_o   (mncause)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt request (registered from the next enables)
  // ---------------------------------------------------------------------------------------------
  ib_csr_intr u_intr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_i        (irq_i),
      .msie_d_i     (msie_d),
      .mtie_d_i     (mtie_d),
      .meie_d_i     (meie_d),
      .mie_d_i      (mie_d),
      .nmie_d_i     (nmie_d),
      .priv_d_i     (priv_d),
      .intr_valid_o (intr_valid_o),
      .intr_code_o  (intr_code_o),
      .intr_cause_o (intr_cause_o),
      .intr_ext_id_o(intr_ext_id_o),
      .nmi_req_o    (nmi_req_o),
      .wfi_wake_o   (wfi_wake_o)
  );

  assign priv_o  = priv_q;
  assign tw_o    = tw_q;
  assign mtvec_o = mtvec;
  assign mepc_o  = mepc;
  assign mnepc_o = mnepc;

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
  // The CSR instruction in WB was read in ME in the cycle before (ME does not hold a CSR uop),
  // at its own address.
  logic        chk_rd_valid_q;
  logic [11:0] chk_rd_addr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_rd_valid_q <= 1'b0;
    end else begin
      chk_rd_valid_q <= rd_valid_i;
    end
  end
  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      chk_rd_addr_q <= rd_addr_i;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_valid_i |-> chk_rd_valid_q && (chk_rd_addr_q == csr_addr_i));
  // No CSR is read in ME while a CSR instruction that writes is in WB (the read would miss the
  // write when it does not refetch).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> !(csr_valid_i && csr_write_i));
  // No trap is taken while the request it needs is disabled.
  assert property (@(posedge clk_i) disable iff (!rst_ni) nmi_valid_i |-> nmie_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trap_valid_i && trap_cause_i[31]) |-> nmie_q && ((priv_q == PRIV_U) || mie_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({priv_q, mie_q, nmie_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_csr
