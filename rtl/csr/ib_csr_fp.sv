// ib_csr_fp: the RV32F state of the CSR file: fcsr (frm, fflags) and mstatus.FS.
// Function: reads fflags, frm and fcsr for the CSR instruction in ME (refused while FS is Off);
//   writes them and the FS field of mstatus with a committed CSR write; ORs the flags of each
//   FP-unit response into fflags; sets FS to Dirty when an FP register or fcsr is written (a
//   CSR write of fflags, frm or fcsr, or the pulse of ib_core_fp). flush_o marks the writes
//   that refetch: frm and fcsr (the rounding mode of DYN is resolved at decode) and mstatus
//   when FS changes (FS Off makes F instructions illegal at decode). Instantiated by ib_csr
//   only with Cfg.HasFpu.
// Latency: read combinational (ib_csr registers it into WB); state updates at the clock edge.
// Handshakes: none. A CSR access to these registers issues with no FP op in flight (ib_core_fp),
//   so a flag accrual or a Dirty pulse never meets a CSR write of them.
module ib_csr_fp
  import ib_pkg::*;
  import ib_isa_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Read (ME): hit and value; the access is refused (FS Off)
    input  logic [11:0] rd_addr_i,
    output logic        rd_hit_o,
    output logic [31:0] rd_data_o,
    output logic        rd_off_o,
    // Committed CSR write (WB) and whether it refetches (combinational)
    input  logic [11:0] wr_addr_i,
    input  logic        we_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fcsr bits and mstatus.FS are read.
    input  logic [31:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        flush_o,
    // FP unit: flags of a response (zero when none), FP state written (pulse)
    input  logic [ 4:0] fflags_set_i,
    input  logic        dirty_i,
    // State
    output logic [ 1:0] fs_o,
    output logic [ 2:0] frm_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_csr_fp: the configuration has no FPU (HasFpu off): do not instantiate it");
  end

  localparam int unsigned FflagsW = 5;
  localparam int unsigned FrmW = 3;

  logic [        1:0] fs_q;
  logic [        1:0] fs_d;
  logic [   FrmW-1:0] frm_q;
  logic [   FrmW-1:0] frm_d;
  logic [FflagsW-1:0] fflags_q;
  logic [FflagsW-1:0] fflags_d;

  // ---------------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      CSR_FFLAGS: rd_data_o[FflagsW-1:0] = fflags_q;
      CSR_FRM:    rd_data_o[FrmW-1:0] = frm_q;
      CSR_FCSR:   rd_data_o[FCSR_FRM_LSB+FrmW-1:0] = {frm_q, fflags_q};
      default:    rd_hit_o = 1'b0;
    endcase
  end

  assign rd_off_o = rd_hit_o && (fs_q == FS_OFF);

  // ---------------------------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------------------------
  logic wr_fflags;
  logic wr_frm;
  logic wr_fcsr;
  logic wr_mstatus;

  assign wr_fflags = we_i && (wr_addr_i == CSR_FFLAGS);
  assign wr_frm = we_i && (wr_addr_i == CSR_FRM);
  assign wr_fcsr = we_i && (wr_addr_i == CSR_FCSR);
  assign wr_mstatus = we_i && (wr_addr_i == CSR_MSTATUS);

  assign flush_o    = (wr_addr_i == CSR_FRM) || (wr_addr_i == CSR_FCSR)
                   || ((wr_addr_i == CSR_MSTATUS) && (wdata_i[MSTATUS_FS_LSB+:2] != fs_q));

  always_comb begin
    fflags_d = fflags_q | fflags_set_i;
    frm_d    = frm_q;
    if (wr_fflags) begin
      fflags_d = wdata_i[FflagsW-1:0] | fflags_set_i;
    end
    if (wr_frm) begin
      frm_d = wdata_i[FrmW-1:0];
    end
    if (wr_fcsr) begin
      fflags_d = wdata_i[FflagsW-1:0] | fflags_set_i;
      frm_d    = wdata_i[FCSR_FRM_LSB+:FrmW];
    end
  end

  // FS: a write of mstatus sets any value (WARL: all four are legal); Dirty after any write of FP
  // state. The two never meet (see Handshakes).
  always_comb begin
    fs_d = fs_q;
    if (wr_mstatus) begin
      fs_d = wdata_i[MSTATUS_FS_LSB+:2];
    end else if (dirty_i || wr_fflags || wr_frm || wr_fcsr || (fflags_set_i != '0)) begin
      fs_d = FS_DIRTY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_q     <= FS_OFF;
      frm_q    <= '0;
      fflags_q <= '0;
    end else begin
      fs_q     <= fs_d;
      frm_q    <= frm_d;
      fflags_q <= fflags_d;
    end
  end

  assign fs_o  = fs_q;
  assign frm_o = frm_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The FP unit's results and the CSR writes of FP state are ordered (see Handshakes).
  a_no_write_with_accrual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_fflags || wr_frm || wr_fcsr || wr_mstatus) |-> (fflags_set_i == '0) && !dirty_i)
  else $error("ib_csr_fp: a CSR write of FP state meets an FP-unit result");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({fs_q, frm_q, fflags_q}))
  else $error("ib_csr_fp: unknown FP state");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_csr_fp
