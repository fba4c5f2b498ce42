// ib_dbg_abs_regs: abstract-command registers (ABSCMD, ABSDATA0, ABSADDR, ABSSTATUS) of the
//   debug register block, core clock, debug reset.
// Function: decodes the four offsets for ib_dbg_regs and gives their read data; checks an
//   ABSCMD write (ERR sticky: ignored while ERR is set; ERR 2 while busy, ERR 1 while the core
//   is not halted, ERR 5 for an unsupported command, ERR 3 for a debug-only CSR), serves the
//   resume PC (CSR dpc) at once through the DPC write port, and starts every other command in
//   the core's command engine (ib_dbg_abs) with a one-cycle start pulse and the decoded command
//   held in registers. A write to ABSDATA0 or ABSADDR while busy is ignored and sets ERR 2. The
//   engine's answer ends BUSY, loads a read's value into ABSDATA0, increments ABSADDR
//   (POSTINC) or records the error. A core reset ends a running command (BUSY falls).
// Latency: BUSY and the start pulse at the edge after the ABSCMD write; BUSY falls at the edge
//   after the engine's done pulse. A dpc command completes at the edge after the write.
// Handshakes: wr_i is one accepted APB write (one cycle); cmd_o.start and rsp_i.done are
//   one-cycle pulses, at most one command in flight.
module ib_dbg_abs_regs
  import ib_pkg::*;
  import ib_dbg_abs_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                      clk_i,        // free-running core clock
    input  logic                      rst_ni,       // debug reset
    input  logic                      core_up_i,    // core domain out of reset
    // Register access from ib_dbg_regs
    input  logic        [AbsOffW-1:0] offset_i,     // word offset of the access
    output logic                      sel_o,        // it is one of these registers
    output logic        [       31:0] rdata_o,      // its read value
    input  logic                      wr_i,         // accepted write (full strobes)
    input  logic        [       31:0] wdata_i,
    // Run control
    input  logic                      halted_i,     // the core is in debug mode
    input  logic        [       31:0] dpc_i,        // the resume PC
    output logic                      dpc_we_o,     // dpc command write (one cycle)
    output logic        [       31:0] dpc_wdata_o,
    output logic                      busy_o,       // a command runs: a resume waits
    // Command engine (core)
    output ib_abs_cmd_t               cmd_o,
    input  ib_abs_rsp_t               rsp_i
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_dbg_abs_regs: IrqSources must be at least 1");
  end

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic sel_cmd;
  logic sel_data;
  logic sel_addr;
  logic sel_sts;

  assign sel_cmd  = offset_i == DbgOffAbsCmd;
  assign sel_data = offset_i == DbgOffAbsData0;
  assign sel_addr = offset_i == DbgOffAbsAddr;
  assign sel_sts  = offset_i == DbgOffAbsStatus;
  assign sel_o    = sel_cmd || sel_data || sel_addr || sel_sts;

  // ABSCMD fields of the write
  logic [ 3:0] w_type;
  logic        w_postinc;
  logic [ 1:0] w_size;
  logic        w_write;
  logic [15:0] w_regno;
  logic        w_rsvd;
  logic        w_gpr;
  logic        w_fpr;  // an FP register (only with HasFpu)
  logic        w_reg;  // a register the register access supports
  logic        w_csr;
  logic        w_dpc;
  logic        w_dbg_csr;
  logic        w_unsupp;

  assign w_type    = wdata_i[AbsCmdTypeLsb+:4];
  assign w_postinc = wdata_i[AbsCmdPostInc];
  assign w_size    = wdata_i[AbsCmdSizeLsb+:2];
  assign w_write   = wdata_i[AbsCmdWrite];
  assign w_regno   = wdata_i[AbsCmdRegnoLsb+:AbsCmdRegnoW];
  assign w_rsvd    = |wdata_i[AbsCmdRsvdLsb+:AbsCmdRsvdW];
  assign w_gpr     = w_regno[15:5] == AbsRegnoGprBase[15:5];
  assign w_fpr     = Cfg.HasFpu && (w_regno[15:5] == AbsRegnoFprBase[15:5]);
  assign w_reg     = w_gpr || w_fpr || w_csr;
  assign w_csr     = w_regno[15:12] == 4'h0;
  assign w_dpc     = w_csr && (w_regno[11:0] == CsrDpc);
  assign w_dbg_csr = w_csr && (w_regno[11:4] == CsrDbgPage) && !w_dpc;

  always_comb begin
    w_unsupp = w_rsvd;
    unique case (w_type)
      AbsTypeReg: w_unsupp = w_unsupp || !w_reg || (w_size != 2'd0) || w_postinc;
      AbsTypeMem: w_unsupp = w_unsupp || (w_size == 2'd3);
      default:    w_unsupp = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Command start
  // ---------------------------------------------------------------------------------------------
  ib_abs_err_e err_q;
  logic        busy_q;
  logic        wr_cmd;
  logic        cmd_ok;  // the command runs (or the dpc command completes)
  ib_abs_err_e cmd_err;  // the error an ABSCMD write records
  logic        run;  // start the engine
  logic        dpc_cmd;

  assign wr_cmd = wr_i && sel_cmd;

  always_comb begin
    cmd_err = ABS_ERR_NONE;
    if (busy_q) begin
      cmd_err = ABS_ERR_BUSY;
    end else if (!halted_i) begin
      cmd_err = ABS_ERR_RUNNING;
    end else if (w_unsupp) begin
      cmd_err = ABS_ERR_UNSUPP;
    end else if ((w_type == AbsTypeReg) && w_dbg_csr) begin
      cmd_err = ABS_ERR_EXC;
    end
  end

  assign cmd_ok  = wr_cmd && (err_q == ABS_ERR_NONE) && (cmd_err == ABS_ERR_NONE);
  assign dpc_cmd = cmd_ok && (w_type == AbsTypeReg) && w_dpc;
  assign run     = cmd_ok && !dpc_cmd;

  // Decoded command, held for the engine while it runs
  ib_abs_kind_e        kind_d;
  ib_abs_kind_e        kind_q;
  logic         [11:0] regno_q;
  logic         [ 1:0] size_q;
  logic                postinc_q;
  logic                start_q;

  always_comb begin
    if (w_type == AbsTypeMem) begin
      kind_d = w_write ? ABS_MEM_WR : ABS_MEM_RD;
    end else if (w_gpr) begin
      kind_d = w_write ? ABS_GPR_WR : ABS_GPR_RD;
    end else if (w_fpr) begin
      kind_d = w_write ? ABS_FPR_WR : ABS_FPR_RD;
    end else begin
      kind_d = w_write ? ABS_CSR_WR : ABS_CSR_RD;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run) begin
      kind_q    <= kind_d;
      regno_q   <= w_regno[11:0];
      size_q    <= w_size;
      postinc_q <= w_postinc && (w_type == AbsTypeMem);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      busy_q  <= 1'b0;
    end else begin
      start_q <= run;
      if (run) begin
        busy_q <= 1'b1;
      end else if (rsp_i.done || !core_up_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ABSCMD (the last command written), ABSDATA0, ABSADDR
  // ---------------------------------------------------------------------------------------------
  logic [31:0] abscmd_q;
  logic [31:0] data_q;
  logic [31:0] addr_q;
  logic        wr_data;
  logic        wr_addr;
  logic        done_ok;
  logic        rd_kind;
  logic [31:0] addr_inc;

  assign wr_data = wr_i && sel_data && !busy_q;
  assign wr_addr = wr_i && sel_addr && !busy_q;
  assign done_ok = busy_q && rsp_i.done && (rsp_i.err == ABS_ERR_NONE);
  assign rd_kind  = (kind_q == ABS_GPR_RD) || (kind_q == ABS_CSR_RD) || (kind_q == ABS_MEM_RD)
                 || (kind_q == ABS_FPR_RD);

  // ABSADDR += 1, 2 or 4 (SIZE is 0, 1 or 2)
  assign addr_inc = addr_q + (32'd1 << size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abscmd_q <= '0;
      data_q   <= '0;
      addr_q   <= '0;
    end else begin
      if (wr_cmd) begin
        abscmd_q <= wdata_i;
      end
      if (wr_data) begin
        data_q <= wdata_i;
      end else if (dpc_cmd && !w_write) begin
        data_q <= dpc_i;
      end else if (done_ok && rd_kind) begin
        data_q <= rsp_i.rdata;
      end
      if (wr_addr) begin
        addr_q <= wdata_i;
      end else if (done_ok && postinc_q) begin
        addr_q <= addr_inc;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ABSSTATUS.ERR: the first error since it was cleared
  // ---------------------------------------------------------------------------------------------
  ib_abs_err_e err_new;
  logic        err_clear;

  assign err_clear = wr_i && sel_sts && (|wdata_i[AbsStsErrLsb+:3]);

  always_comb begin
    err_new = ABS_ERR_NONE;
    if (busy_q && rsp_i.done) begin
      err_new = rsp_i.err;
    end else if (wr_cmd) begin
      err_new = cmd_err;
    end else if (wr_i && (sel_data || sel_addr) && busy_q) begin
      err_new = ABS_ERR_BUSY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= ABS_ERR_NONE;
    end else if ((err_q == ABS_ERR_NONE) || err_clear) begin
      err_q <= err_new;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata_o = '0;
    unique case (1'b1)
      sel_cmd:  rdata_o = abscmd_q;
      sel_data: rdata_o = data_q;
      sel_addr: rdata_o = addr_q;
      sel_sts: begin
        rdata_o[AbsStsBusy]      = busy_q;
        rdata_o[AbsStsErrLsb+:3] = err_q;
      end
      default:  rdata_o = '0;
    endcase
  end

  assign dpc_we_o    = dpc_cmd && w_write;
  assign dpc_wdata_o = data_q;
  assign busy_o      = busy_q;

  assign cmd_o.start = start_q;
  assign cmd_o.kind  = kind_q;
  assign cmd_o.regno = regno_q;
  assign cmd_o.size  = size_q;
  assign cmd_o.data  = data_q;
  assign cmd_o.addr  = addr_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // One command at a time: a start only while idle, an answer only while busy.
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> !busy_q && halted_i);
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_up_i && rsp_i.done |-> busy_q)
  else $error("ib_dbg_abs_regs: command answer without a running command");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({busy_q, start_q, err_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_abs_regs
