// ib_dbg_trig_regs: trigger registers TCTRL0..3 and TADDR0..3 of the debug register block
//   (core clock, debug reset only: they survive a core reset).
// Function: decodes the trigger offsets of a register access, gives their read data, takes a
//   write (the caller has checked the access: full strobes, core out of reset) and keeps the
//   fields of every trigger. HIT is set by the fired-trigger report of commit, and takes the
//   written value on a TCTRL write (0 clears it); a report in the cycle of the write wins.
//   Drives the configuration of all triggers to the core as levels (trace chains with their
//   kinds cleared: the core does not check them) and unchanged to the trace unit, whose fired
//   trace chains set HIT as the core's report does.
// Latency: a write takes effect at the next edge; the read data is combinational.
// Handshakes: none (wr_i is a one-cycle strobe of an accepted write; fire_i a one-cycle report).
module ib_dbg_trig_regs
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_trig_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,       // debug reset
    // Register access (decoded by ib_dbg_regs)
    input  logic         [DbgOffW-1:0] offset_i,     // word offset
    input  logic                       wr_i,         // accepted write to offset_i
    input  logic         [       31:0] wdata_i,
    output logic                       sel_o,        // offset_i is a trigger register
    output logic         [       31:0] rdata_o,
    // Core: configuration and the triggers that fired
    output ib_trig_cfg_t               cfg_o,
    input  ib_trig_hit_t               fire_i,
    // Trace unit: configuration of every trigger and the trace chains that fired
    output ib_trig_cfg_t               trace_cfg_o,
    input  ib_trig_hit_t               trace_fire_i
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_dbg_trig_regs: IrqSources must be at least 1");
  end
  // The register pairs are decoded from the low offset bits: the base is aligned to them.
  if (DbgOffTrigBase[TrigIdxW:0] != '0) begin : g_chk_base
    $error("ib_dbg_trig_regs: the trigger registers must be aligned to their block");
  end

  // Offsets: trigger n at word offsets base + 2n (TCTRL) and base + 2n + 1 (TADDR).
  logic [TrigIdxW-1:0] idx;
  logic                is_addr;

  assign sel_o   = offset_i[DbgOffW-1:TrigIdxW+1] == DbgOffTrigBase[DbgOffW-1:TrigIdxW+1];
  assign idx     = offset_i[1+:TrigIdxW];
  assign is_addr = offset_i[0];

  ib_trig_cfg_t             cfg_q;
  logic         [TrigN-1:0] hit_q;

  for (genvar i = 0; i < TrigN; i++) begin : g_trig
    logic wr_ctrl;
    logic wr_addr;

    assign wr_ctrl = wr_i && sel_o && (idx == TrigIdxW'(i)) && !is_addr;
    assign wr_addr = wr_i && sel_o && (idx == TrigIdxW'(i)) && is_addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i] <= '0;
      end else begin
        if (wr_ctrl) begin
          cfg_q[i].exec   <= wdata_i[TctrlExec];
          cfg_q[i].load   <= wdata_i[TctrlLoad];
          cfg_q[i].store  <= wdata_i[TctrlStore];
          cfg_q[i].m      <= wdata_i[TctrlM];
          cfg_q[i].u      <= wdata_i[TctrlU];
          cfg_q[i].match  <= ib_trig_match_e'(wdata_i[TctrlMatchLsb+:2]);
          cfg_q[i].chain  <= wdata_i[TctrlChain];
          cfg_q[i].action <= wdata_i[TctrlAction];
          cfg_q[i].trace  <= ib_trig_trace_e'(wdata_i[TctrlTraceLsb+:2]);
        end
        if (wr_addr) begin
          cfg_q[i].addr <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q[i] <= 1'b0;
      end else if ((fire_i.valid && fire_i.hit[i]) || (trace_fire_i.valid && trace_fire_i.hit[i]))
      begin
        hit_q[i] <= 1'b1;
      end else if (wr_ctrl) begin
        hit_q[i] <= wdata_i[TctrlHit];
      end
    end
  end

  // Read data of the selected register.
  always_comb begin
    ib_trig_t t;
    t       = cfg_q[idx];
    rdata_o = '0;
    if (sel_o && is_addr) begin
      rdata_o = t.addr;
    end else if (sel_o) begin
      rdata_o[TctrlExec]        = t.exec;
      rdata_o[TctrlLoad]        = t.load;
      rdata_o[TctrlStore]       = t.store;
      rdata_o[TctrlM]           = t.m;
      rdata_o[TctrlU]           = t.u;
      rdata_o[TctrlMatchLsb+:2] = t.match;
      rdata_o[TctrlChain]       = t.chain;
      rdata_o[TctrlAction]      = t.action;
      rdata_o[TctrlHit]         = hit_q[idx];
      rdata_o[TctrlTraceLsb+:2] = t.trace;
    end
  end

  assign cfg_o       = ib_trig_core_cfg(cfg_q);
  assign trace_cfg_o = cfg_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_fire_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i.valid |-> (fire_i.hit != '0))
  else $error("ib_dbg_trig_regs: fired-trigger report without a trigger");
  a_hit_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i.valid |=> ((hit_q & $past(
      fire_i.hit
  )) == $past(
      fire_i.hit
  )))
  else $error("ib_dbg_trig_regs: HIT not set by a report");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({fire_i.valid, hit_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_trig_regs
