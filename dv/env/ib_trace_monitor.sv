// ib_trace_monitor: the retirement stream the trace checks compare with. Every core cycle it
// passes each retirement record (slot 0, then slot 1) to the expected stream of the trace
// checks (ib_trace_dpi_pkg::ib_trace_exp_push, where the filter model decides it) with its
// cycle and data access; a resume event when the core leaves debug mode, before the records of
// that cycle; a halt event after the records of the cycle in which the core entered debug mode
// (pc = DPC: the next PC of the last record, or the boot address before the first one; cause =
// DSTATUS.CAUSE, sampled a cycle later). Runs while enable is set (the trace tests).
class ib_trace_monitor;

  virtual ib_probe_if vif;
  bit enable;
  longint unsigned n_records;
  longint unsigned n_halts;

  local bit halted_q;
  local bit halt_due;
  local bit [31:0] halt_pc;
  local bit [31:0] next_pc;
  local bit seen_record;

  function new(virtual ib_probe_if vif);
    this.vif = vif;
  endfunction

  local function void push(int unsigned kind, ib_pkg::ib_retire_t r);
    ib_trace_dpi_pkg::ib_trace_exp_push(kind, r.pc, 32'(r.priv), r.cause, r.tval, 32'(r.nmi),
                                        32'(r.mem_valid), 32'(r.mem_we), r.mem_addr, vif.cycle);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        halted_q    = 1'b0;
        halt_due    = 1'b0;
        seen_record = 1'b0;
        continue;
      end
      if (!enable) begin
        halted_q = vif.dbg_halted === 1'b1;
        halt_due = 1'b0;
        continue;
      end
      if (halted_q && vif.dbg_halted !== 1'b1) begin
        ib_pkg::ib_retire_t r = '0;
        push(5, r);
      end
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vif.retire[s];
        if (r.kind == ib_pkg::RET_NONE) continue;
        push(32'(r.kind), r);
        n_records++;
        next_pc     = r.next_pc;
        seen_record = 1'b1;
      end
      if (halt_due) begin
        ib_pkg::ib_retire_t h = '0;
        h.pc    = halt_pc;
        h.priv  = ib_isa_pkg::PRIV_M;
        h.cause = 32'(vif.dbg_cause);
        push(4, h);
        n_halts++;
        halt_due = 1'b0;
      end
      if (vif.dbg_halted === 1'b1 && !halted_q) begin
        halt_due = 1'b1;
        halt_pc  = seen_record ? next_pc : vif.boot_addr;
      end
      halted_q = vif.dbg_halted === 1'b1;
    end
  endtask

endclass : ib_trace_monitor
