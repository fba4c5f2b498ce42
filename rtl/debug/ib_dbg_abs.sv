// ib_dbg_abs: abstract-command engine of the core (core clock, core reset).
// Function: runs a register or memory command of the debug register block while the core is
//   halted by feeding the decoder a fixed sequence of real instructions (slot 0, in place of
//   the instruction queue, single issue) that the pipeline executes with M-mode privilege.
//   Data moves through the debug-only CSRs that this module holds: CsrDbgData (reads ABSDATA0,
//   a write is the command's result), CsrDbgAddr (reads ABSADDR), CsrDbgSave1 and CsrDbgSave2
//   (the GPRs x1 and x2 the sequence borrows, restored by its last instructions). Commit retires
//   each instruction of the sequence without a retirement record and reports its exception
//   here instead of trapping; the first exception is the command's error (a bus error ERR 4,
//   any other ERR 3), and from then on the sequence no longer writes the result (its restores
//   still run). The command is done when every instruction has left WB and every store of the
//   core is performed (written to a TCM or a unique D-cache line, or answered on B).
// Latency: the first instruction is offered in the cycle after the start pulse; one
//   instruction per decoder take; done one cycle after the last instruction left WB with every
//   store performed. Figures per command kind: see the run-control debug chapter.
// Handshakes: cmd_i.start and rsp_o.done are one-cycle pulses; insn_valid_o is held until
//   insn_take_i; wb_valid_i marks a sequence instruction leaving WB (committed or excepted).
module ib_dbg_abs
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_dbg_abs_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Register block (same clock, debug reset)
    input  ib_abs_cmd_t        cmd_i,
    output ib_abs_rsp_t        rsp_o,
    // Debug mode state
    input  logic               halted_i,
    input  logic        [31:0] dpc_i,          // the pc the sequence carries
    // Decoder input (slot 0)
    output logic               insn_valid_o,
    output ib_finstr_t         insn_o,
    input  logic               insn_take_i,
    // WB: a sequence instruction leaves WB, with an exception, a bus error
    input  logic               wb_valid_i,
    input  logic               wb_exc_i,
    input  logic               wb_bus_err_i,
    // Debug-only CSRs: read in ME (address of the CSR instruction there)
    input  logic        [11:0] csr_rd_addr_i,
    output logic               csr_rd_hit_o,   // a debug-only CSR, in debug mode
    output logic        [31:0] csr_rd_data_o,
    // Debug-only CSRs: write at WB (csrrw committed)
    input  logic               csr_we_i,
    input  logic        [11:0] csr_wr_addr_i,
    input  logic        [31:0] csr_wr_data_i,
    // Every store of the core performed: the store buffer is empty, and the D-cache holds no
    // drained store (none waits for its replay or in an MSHR) and owes no posted B
    input  logic               stores_done_i
);

  if (Cfg.IqEntries < 2) begin : g_chk_cfg
    $error("ib_dbg_abs: IqEntries must be at least 2");
  end

  // Sequence length and instruction index
  localparam int unsigned IdxW = 3;
  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [6:0] OpcLoad = 7'b0000011;
  localparam logic [6:0] OpcStore = 7'b0100011;
  localparam logic [6:0] OpcOpFp = 7'b1010011;
  localparam logic [6:0] F7FmvXW = 7'b1110000;
  localparam logic [6:0] F7FmvWX = 7'b1111000;
  localparam logic [2:0] F3Csrrw = 3'b001;
  localparam logic [2:0] F3Csrrs = 3'b010;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegX1 = 5'd1;
  localparam logic [4:0] RegX2 = 5'd2;

  // csrrw x0, csr, rs1 (write only: no read side effect)
  function automatic logic [31:0] csr_write(logic [11:0] csr, logic [4:0] rs1);
    return {csr, rs1, F3Csrrw, RegZero, OpcSystem};
  endfunction

  // csrrs rd, csr, x0 (read only: no write, so a read-only CSR is legal)
  function automatic logic [31:0] csr_read(logic [4:0] rd, logic [11:0] csr);
    return {csr, RegZero, F3Csrrs, rd, OpcSystem};
  endfunction

  // lbu/lhu/lw x1, 0(x1): funct3 is {unsigned, size}; a word load has funct3 010
  function automatic logic [31:0] load_x1(logic [1:0] size);
    logic [2:0] f3;
    f3 = (size == AbsSizeWord) ? 3'b010 : {1'b1, size};
    return {12'd0, RegX1, f3, RegX1, OpcLoad};
  endfunction

  // fmv.x.w x1, fn and fmv.w.x fn, x1 (FP register access, HasFpu)
  function automatic logic [31:0] fmv_x1_from(logic [4:0] fn);
    return {F7FmvXW, RegZero, fn, 3'b000, RegX1, OpcOpFp};
  endfunction

  function automatic logic [31:0] fmv_x1_to(logic [4:0] fn);
    return {F7FmvWX, RegZero, RegX1, 3'b000, fn, OpcOpFp};
  endfunction

  // sb/sh/sw x2, 0(x1)
  function automatic logic [31:0] store_x2(logic [1:0] size);
    return {7'd0, RegX2, RegX1, {1'b0, size}, 5'd0, OpcStore};
  endfunction

  // The sequences. GPR read: csrw data, xn. GPR write: csrr xn, data. CSR read: save x1,
  // x1 = csr, data = x1, restore x1. CSR write: save x1, x1 = data, csr = x1, restore x1.
  // FP register read: save x1, x1 = fn, data = x1, restore x1. FP register write: save x1,
  // x1 = data, fn = x1, restore x1 (the FP write completes after the commit of fmv.w.x; the FP
  // scoreboard orders every later reader behind it).
  // Memory read: save x1, x1 = addr, load x1, data = x1, restore x1. Memory write: save x1 and
  // x2, x1 = addr, x2 = data, store, restore x1 and x2. A CSR written by the sequence is read
  // back at least three instructions later, so no read in ME sees a write still in WB.
  function automatic logic [31:0] seq_insn(ib_abs_kind_e kind, logic [11:0] regno, logic [1:0] size,
                                           logic [IdxW-1:0] idx);
    logic [31:0] i;
    logic [11:0] src;
    logic [11:0] dst;
    i = csr_write(CsrDbgSave1, RegX1);
    unique case (kind)
      ABS_GPR_RD: i = csr_write(CsrDbgData, regno[4:0]);
      ABS_GPR_WR: i = csr_read(regno[4:0], CsrDbgData);
      ABS_CSR_RD, ABS_CSR_WR: begin
        // x1 = the source (the CSR or the data CSR), then x1 into the destination
        src = (kind == ABS_CSR_WR) ? CsrDbgData : regno;
        dst = (kind == ABS_CSR_WR) ? regno : CsrDbgData;
        unique case (idx)
          3'd1:    i = csr_read(RegX1, src);
          3'd2:    i = csr_write(dst, RegX1);
          3'd3:    i = csr_read(RegX1, CsrDbgSave1);
          default: i = csr_write(CsrDbgSave1, RegX1);
        endcase
      end
      ABS_FPR_RD: begin
        unique case (idx)
          3'd1:    i = fmv_x1_from(regno[4:0]);
          3'd2:    i = csr_write(CsrDbgData, RegX1);
          3'd3:    i = csr_read(RegX1, CsrDbgSave1);
          default: i = csr_write(CsrDbgSave1, RegX1);
        endcase
      end
      ABS_FPR_WR: begin
        unique case (idx)
          3'd1:    i = csr_read(RegX1, CsrDbgData);
          3'd2:    i = fmv_x1_to(regno[4:0]);
          3'd3:    i = csr_read(RegX1, CsrDbgSave1);
          default: i = csr_write(CsrDbgSave1, RegX1);
        endcase
      end
      ABS_MEM_RD: begin
        unique case (idx)
          3'd1:    i = csr_read(RegX1, CsrDbgAddr);
          3'd2:    i = load_x1(size);
          3'd3:    i = csr_write(CsrDbgData, RegX1);
          3'd4:    i = csr_read(RegX1, CsrDbgSave1);
          default: i = csr_write(CsrDbgSave1, RegX1);
        endcase
      end
      default: begin  // ABS_MEM_WR
        unique case (idx)
          3'd1:    i = csr_write(CsrDbgSave2, RegX2);
          3'd2:    i = csr_read(RegX1, CsrDbgAddr);
          3'd3:    i = csr_read(RegX2, CsrDbgData);
          3'd4:    i = store_x2(size);
          3'd5:    i = csr_read(RegX1, CsrDbgSave1);
          3'd6:    i = csr_read(RegX2, CsrDbgSave2);
          default: i = csr_write(CsrDbgSave1, RegX1);
        endcase
      end
    endcase
    return i;
  endfunction

  function automatic logic [IdxW-1:0] seq_last(ib_abs_kind_e kind);
    logic [IdxW-1:0] n;
    unique case (kind)
      ABS_GPR_RD, ABS_GPR_WR: n = 3'd0;
      ABS_CSR_RD, ABS_CSR_WR: n = 3'd3;
      ABS_FPR_RD, ABS_FPR_WR: n = 3'd3;
      ABS_MEM_RD:             n = 3'd4;
      default:                n = 3'd6;
    endcase
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sequence state
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ABS_IDLE,   // no command
    ABS_FEED,   // offering the sequence to the decoder
    ABS_DRAIN,  // all offered: waiting for WB and for the stores to be performed
    ABS_DONE    // answer (one cycle)
  } abs_state_e;

  abs_state_e             state_q;
  abs_state_e             state_d;
  logic        [IdxW-1:0] feed_idx_q;  // instruction offered
  logic        [IdxW-1:0] wb_idx_q;  // instructions that have left WB
  logic        [IdxW-1:0] last;
  logic                   fed_last;
  ib_abs_err_e            err_q;
  logic                   insn_valid_q;
  logic        [    31:0] insn_q;

  assign last     = seq_last(cmd_i.kind);
  assign fed_last = insn_take_i && (feed_idx_q == last);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ABS_IDLE:  if (cmd_i.start && halted_i) state_d = ABS_FEED;
      ABS_FEED:  if (fed_last) state_d = ABS_DRAIN;
      ABS_DRAIN: if ((wb_idx_q > last) && stores_done_i) state_d = ABS_DONE;
      default:   state_d = ABS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ABS_IDLE;
      feed_idx_q   <= '0;
      wb_idx_q     <= '0;
      insn_valid_q <= 1'b0;
      err_q        <= ABS_ERR_NONE;
    end else begin
      state_q <= state_d;
      if (state_q == ABS_IDLE) begin
        feed_idx_q <= '0;
        wb_idx_q   <= '0;
        err_q      <= ABS_ERR_NONE;
      end else begin
        if (insn_take_i) begin
          feed_idx_q <= feed_idx_q + 1'b1;
        end
        if (wb_valid_i) begin
          wb_idx_q <= wb_idx_q + 1'b1;
        end
        if (wb_valid_i && wb_exc_i && (err_q == ABS_ERR_NONE)) begin
          err_q <= wb_bus_err_i ? ABS_ERR_BUS : ABS_ERR_EXC;
        end
      end
      insn_valid_q <= (state_d == ABS_FEED) && !fed_last;
    end
  end

  // Datapath: the instruction offered, loaded at the start and at each take.
  always_ff @(posedge clk_i) begin
    if ((state_q == ABS_IDLE) || insn_take_i) begin
      insn_q <= seq_insn(cmd_i.kind, cmd_i.regno, cmd_i.size,
                         (state_q == ABS_IDLE) ? '0 : feed_idx_q + 1'b1);
    end
  end

  always_comb begin
    insn_o        = '0;
    insn_o.pc     = dpc_i;
    insn_o.insn   = insn_q;
    insn_o.is_rvc = 1'b0;
  end

  assign insn_valid_o = insn_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Debug-only CSRs
  // ---------------------------------------------------------------------------------------------
  logic [31:0] data_q;
  logic [31:0] save1_q;
  logic [31:0] save2_q;
  logic        wr_data;

  // After an exception the sequence no longer writes the result.
  assign wr_data = csr_we_i && (csr_wr_addr_i == CsrDbgData) && (err_q == ABS_ERR_NONE);

  always_ff @(posedge clk_i) begin
    if (wr_data) begin
      data_q <= csr_wr_data_i;
    end
    if (csr_we_i && (csr_wr_addr_i == CsrDbgSave1)) begin
      save1_q <= csr_wr_data_i;
    end
    if (csr_we_i && (csr_wr_addr_i == CsrDbgSave2)) begin
      save2_q <= csr_wr_data_i;
    end
  end

  always_comb begin
    csr_rd_hit_o  = halted_i;
    csr_rd_data_o = '0;
    unique case (csr_rd_addr_i)
      CsrDbgData:  csr_rd_data_o = cmd_i.data;
      CsrDbgSave1: csr_rd_data_o = save1_q;
      CsrDbgAddr:  csr_rd_data_o = cmd_i.addr;
      CsrDbgSave2: csr_rd_data_o = save2_q;
      default:     csr_rd_hit_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------------------------
  assign rsp_o.done  = state_q == ABS_DONE;
  assign rsp_o.err   = err_q;
  assign rsp_o.rdata = data_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The decoder takes only what is offered; nothing of a sequence leaves WB outside a command.
  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insn_take_i |-> insn_valid_q);
  a_wb_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_valid_i |-> (state_q inside {ABS_FEED, ABS_DRAIN}));
  // A command runs only in debug mode.
  a_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != ABS_IDLE) |-> halted_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, insn_valid_q, rsp_o.done}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_abs
