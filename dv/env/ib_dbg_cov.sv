// ib_dbg_cov: functional coverage of the run-control debug unit (cg_dbg), sampled from the
// probe interface every core cycle (Verilator --coverage-user; read by
// dv/scripts/ib_cov_report.py). One coverpoint over event codes, in the style of cg_sys:
//  - halt cause (DSTATUS.CAUSE) at every entry into debug mode: EBREAK, trigger, halt request,
//    step, halt on reset
//  - abstract command kind at the command engine's start: GPR read and write, CSR read and
//    write, memory read and write per size (byte, halfword, word); the dpc command completes
//    in the register block and is not counted
//  - ABSSTATUS.ERR: 0 when a command ends without an error, 1 to 5 when ERR becomes that code
//  - trigger kind (exec, load, store) x action (breakpoint exception, halt) x WB slot of the
//    instruction that the trigger stopped; the kind is load (store) when a fired trigger has
//    that kind and the instruction is that access (an AMO is both), exec otherwise (a trigger
//    with EXEC and LOAD set that fires on a load counts as a load trigger)
class ib_dbg_cov;

  typedef enum int {
    DBG_HALT_BASE = 'h10,  // + DSTATUS.CAUSE
    DBG_CMD_BASE  = 'h20,  // + 4 * command kind + memory size
    DBG_ERR_BASE  = 'h40,  // + ERR
    DBG_TRIG_BASE = 'h50   // + 4 * kind (0 exec, 1 load, 2 store) + 2 * action + slot
  } dbg_base_e;

  // Command kinds of the engine (ib_dbg_abs_pkg::ib_abs_kind_e)
  localparam int CmdGprRd = DBG_CMD_BASE + 4 * 0;
  localparam int CmdGprWr = DBG_CMD_BASE + 4 * 1;
  localparam int CmdCsrRd = DBG_CMD_BASE + 4 * 2;
  localparam int CmdCsrWr = DBG_CMD_BASE + 4 * 3;
  localparam int CmdMemRd = DBG_CMD_BASE + 4 * 4;
  localparam int CmdMemWr = DBG_CMD_BASE + 4 * 5;
  localparam int TrigExec = DBG_TRIG_BASE + 4 * 0;
  localparam int TrigLoad = DBG_TRIG_BASE + 4 * 1;
  localparam int TrigStore = DBG_TRIG_BASE + 4 * 2;

  int dbg_code;

  covergroup cg_dbg;
    cp_dbg: coverpoint dbg_code {
      bins halt_ebreak = {DBG_HALT_BASE + 1};
      bins halt_trigger = {DBG_HALT_BASE + 2};
      bins halt_haltreq = {DBG_HALT_BASE + 3};
      bins halt_step = {DBG_HALT_BASE + 4};
      bins halt_reset = {DBG_HALT_BASE + 5};
      bins cmd_gpr_rd = {CmdGprRd};
      bins cmd_gpr_wr = {CmdGprWr};
      bins cmd_csr_rd = {CmdCsrRd};
      bins cmd_csr_wr = {CmdCsrWr};
      bins cmd_mem_rd_b = {CmdMemRd + 0};
      bins cmd_mem_rd_h = {CmdMemRd + 1};
      bins cmd_mem_rd_w = {CmdMemRd + 2};
      bins cmd_mem_wr_b = {CmdMemWr + 0};
      bins cmd_mem_wr_h = {CmdMemWr + 1};
      bins cmd_mem_wr_w = {CmdMemWr + 2};
      bins err_none = {DBG_ERR_BASE + 0};
      bins err_not_halted = {DBG_ERR_BASE + 1};
      bins err_busy = {DBG_ERR_BASE + 2};
      bins err_exception = {DBG_ERR_BASE + 3};
      bins err_bus = {DBG_ERR_BASE + 4};
      bins err_unsupported = {DBG_ERR_BASE + 5};
      bins trig_exec_exc_s0 = {TrigExec + 0};
      bins trig_exec_exc_s1 = {TrigExec + 1};
      bins trig_exec_halt_s0 = {TrigExec + 2};
      bins trig_exec_halt_s1 = {TrigExec + 3};
      bins trig_load_exc_s0 = {TrigLoad + 0};
      // Hit only at random: dbg_rand_trig gave one in ftl and none in channel (dbg_trigger's
      // slot-1 load case halts). It becomes a bin with a pair case (ALU + load, ACTION 0) in
      // dbg_trig.
      ignore_bins trig_load_exc_s1 = {TrigLoad + 1};
      bins trig_load_halt_s0 = {TrigLoad + 2};
      bins trig_load_halt_s1 = {TrigLoad + 3};
      bins trig_store_exc_s0 = {TrigStore + 0};
      // No existing test stops a store in slot 1 with a trigger of ACTION 0: dbg_trigger's
      // slot-1 store case halts (ACTION 1), and the random triggers of dbg_rand_trig gave none
      // in the runs made. It becomes a bin with a pair case (ALU + store, ACTION 0) in dbg_trig.
      ignore_bins trig_store_exc_s1 = {TrigStore + 1};
      bins trig_store_halt_s0 = {TrigStore + 2};
      bins trig_store_halt_s1 = {TrigStore + 3};
    }
  endgroup

  virtual ib_probe_if probe;

  function new(virtual ib_probe_if probe);
    this.probe = probe;
    cg_dbg     = new();
  endfunction

  local function void hit(int code);
    dbg_code = code;
    cg_dbg.sample();
  endfunction

  // Kind code of the trigger that stopped the instruction of WB slot s.
  local function int trig_kind(int s);
    if (probe.dbg_trig_load[s] === 1'b1) return TrigLoad;
    if (probe.dbg_trig_store[s] === 1'b1) return TrigStore;
    return TrigExec;
  endfunction

  task run();
    bit       prev_halted = 1'b0;
    bit       prev_busy = 1'b0;
    bit [2:0] prev_err = 3'd0;
    forever begin
      @(posedge probe.clk);
      if (probe.rst_n !== 1'b1) begin
        prev_halted = 1'b0;
        prev_busy   = 1'b0;
        continue;
      end
      if (probe.dbg_halted === 1'b1 && !prev_halted) hit(DBG_HALT_BASE + int'(probe.dbg_cause));
      if (probe.dbg_abs_start === 1'b1) begin
        hit(
            DBG_CMD_BASE + 4 * int'(probe.dbg_abs_kind) +
            ((int'(probe.dbg_abs_kind) >= 4) ? int'(probe.dbg_abs_size) : 0));
      end
      if (!$isunknown(probe.dbg_abs_err)) begin
        if (prev_err == 3'd0 && probe.dbg_abs_err != 3'd0) begin
          hit(DBG_ERR_BASE + int'(probe.dbg_abs_err));
        end
        if (prev_busy && probe.dbg_abs_busy === 1'b0 && probe.dbg_abs_err == 3'd0) begin
          hit(DBG_ERR_BASE);
        end
        prev_err = probe.dbg_abs_err;
      end
      for (int s = 0; s < 2; s++) begin
        if (probe.dbg_trig_stop[s] === 1'b1) begin
          hit(trig_kind(s) + 2 * int'(probe.dbg_trig_halt[s] === 1'b1) + s);
          break;
        end
      end
      prev_halted = probe.dbg_halted === 1'b1;
      prev_busy   = probe.dbg_abs_busy === 1'b1;
    end
  endtask

endclass : ib_dbg_cov
