// ib_dbg_trig_pkg: definitions of the debug triggers: TCTRLn / TADDRn offsets and fields, the
// trigger configuration that the register block passes to the core, the fired-trigger report
// from commit back to the register block, and the pure functions that combine the matches of
// chained triggers and mark an instruction that a trigger stops.
// Types and functions only: no logic, no latency, no handshakes.
package ib_dbg_trig_pkg;

  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_dbg_pkg::*;

  localparam int unsigned TrigN = IbDbgTriggers;
  localparam int unsigned TrigIdxW = $clog2(TrigN);

  // Register offsets (word offsets): TCTRLn at byte 0x040 + 8n, TADDRn at 0x044 + 8n.
  localparam logic [DbgOffW-1:0] DbgOffTrigBase = 10'h010;

  // TCTRL bits and fields
  localparam int unsigned TctrlExec = 0;
  localparam int unsigned TctrlLoad = 1;
  localparam int unsigned TctrlStore = 2;
  localparam int unsigned TctrlM = 3;
  localparam int unsigned TctrlU = 4;
  localparam int unsigned TctrlMatchLsb = 5;
  localparam int unsigned TctrlChain = 7;
  localparam int unsigned TctrlAction = 8;
  localparam int unsigned TctrlHit = 9;
  localparam int unsigned TctrlTraceLsb = 10;

  // TCTRL.TRACE: a trace chain starts or stops the instruction trace instead of its ACTION
  typedef enum logic [1:0] {
    TRIG_TRACE_NONE  = 2'd0,  // the chain takes its ACTION (breakpoint or halt)
    TRIG_TRACE_START = 2'd1,
    TRIG_TRACE_STOP  = 2'd2,
    TRIG_TRACE_RSVD  = 2'd3   // reserved, behaves as TRIG_TRACE_NONE
  } ib_trig_trace_e;

  // TCTRL.MATCH: how the address is compared with TADDR
  typedef enum logic [1:0] {
    TRIG_MATCH_EQ   = 2'd0,  // equal
    TRIG_MATCH_MASK = 2'd1,  // equal outside the mask TADDR ^ (TADDR + 1)
    TRIG_MATCH_GE   = 2'd2,  // address >= TADDR (unsigned)
    TRIG_MATCH_LT   = 2'd3   // address < TADDR (unsigned)
  } ib_trig_match_e;

  // One trigger as programmed (HIT stays in the register block)
  typedef struct packed {
    logic           exec;
    logic           load;
    logic           store;
    logic           m;
    logic           u;
    ib_trig_match_e match;
    logic           chain;   // fires only together with trigger n + 1 (ignored for the last)
    logic           action;  // 0 breakpoint exception, 1 debug halt
    ib_trig_trace_e trace;   // trace start or stop instead of the action
    logic [31:0]    addr;
  } ib_trig_t;

  // All triggers, register block -> core (levels of the debug-reset domain, same clock)
  typedef ib_trig_t [TrigN-1:0] ib_trig_cfg_t;

  // Triggers that fired, commit -> register block (registered one-cycle pulse)
  typedef struct packed {
    logic             valid;
    logic [TrigN-1:0] hit;
  } ib_trig_hit_t;

  // Chain groups: a run of triggers whose CHAIN bits are set, ended by one with CHAIN clear (or
  // the last trigger). A trigger fires when every trigger of its group matches at this check
  // point; the whole group fires together.
  function automatic logic [TrigN-1:0] ib_trig_fire(logic [TrigN-1:0] match, ib_trig_cfg_t cfg);
    logic [TrigN-1:0] chain;
    logic [TrigN-1:0] up;  // this trigger and all of its group before it match
    logic [TrigN-1:0] down;  // this trigger and all of its group after it match
    for (int unsigned i = 0; i < TrigN; i++) begin
      chain[i] = cfg[i].chain && (i != TrigN - 1);
    end
    up[0] = match[0];
    for (int unsigned i = 1; i < TrigN; i++) begin
      up[i] = match[i] && (!chain[i-1] || up[i-1]);
    end
    down[TrigN-1] = match[TrigN-1];
    for (int i = TrigN - 2; i >= 0; i--) begin
      down[i] = match[i] && (!chain[i] || down[i+1]);
    end
    return up & down;
  endfunction

  // The action of a fired group is that of its last trigger; halt wins over the exception.
  function automatic logic ib_trig_halt(logic [TrigN-1:0] fire, ib_trig_cfg_t cfg);
    logic halt;
    halt = 1'b0;
    for (int unsigned i = 0; i < TrigN; i++) begin
      if (fire[i] && cfg[i].action && (!cfg[i].chain || (i == TrigN - 1))) halt = 1'b1;
    end
    return halt;
  endfunction

  // TRACE of the chain of each trigger (that of the chain's last trigger), reserved read as none.
  function automatic ib_trig_trace_e [TrigN-1:0] ib_trig_group_trace(ib_trig_cfg_t cfg);
    ib_trig_trace_e [TrigN-1:0] t;
    for (int i = TrigN - 1; i >= 0; i--) begin
      if (cfg[i].chain && (i != TrigN - 1)) begin
        t[i] = t[i+1];
      end else if (cfg[i].trace == TRIG_TRACE_RSVD) begin
        t[i] = TRIG_TRACE_NONE;
      end else begin
        t[i] = cfg[i].trace;
      end
    end
    return t;
  endfunction

  // The configuration the core checks: the triggers of trace chains match nothing there (the
  // trace unit checks them on the retired records).
  function automatic ib_trig_cfg_t ib_trig_core_cfg(ib_trig_cfg_t cfg);
    ib_trig_cfg_t               c;
    ib_trig_trace_e [TrigN-1:0] t;
    c = cfg;
    t = ib_trig_group_trace(cfg);
    for (int unsigned i = 0; i < TrigN; i++) begin
      if (t[i] != TRIG_TRACE_NONE) begin
        c[i].exec  = 1'b0;
        c[i].load  = 1'b0;
        c[i].store = 1'b0;
      end
    end
    return c;
  endfunction

  // Mark an instruction that fired triggers: it does not execute and takes, at WB, the
  // breakpoint exception (mtval = tval) or the debug halt. This exception has priority over
  // every other exception of the instruction, so it replaces them.
  function automatic ib_uop_t ib_trig_mark(ib_uop_t uop, logic [TrigN-1:0] fire, logic halt,
                                           logic [31:0] tval);
    ib_uop_t u;
    u = uop;
    if (|fire) begin
      u.exc       = 1'b1;
      u.exc_cause = EXC_BREAKPOINT;
      u.exc_tval  = tval;
      u.trig_hit  = fire;
      u.trig_halt = halt;
    end
    return u;
  endfunction

endpackage : ib_dbg_trig_pkg
