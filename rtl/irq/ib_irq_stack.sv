// ib_irq_stack: running priority level of the interrupt controller and its nesting stack.
// Function: a push saves the running level and loads push_level_i (a trap entry); a pop restores
//   the last saved level (MRET). The stack is a shift register of IrqStackDepth levels; a push
//   onto a full stack drops the oldest entry and sets the sticky overflow flag, a pop of an empty
//   stack loads level 0 and sets the sticky underflow flag. Both flags clear by clr_*_i.
// Latency: level_o changes at the clock edge after the push or pop.
// Handshakes: push_i and pop_i are one-cycle pulses, never together (asserted).
module ib_irq_stack
  import ib_pkg::*;
  import ib_irq_ctrl_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned CountW = $clog2(IrqStackDepth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Trap entry and return
    input  logic                   push_i,
    input  logic [IrqPrioBits-1:0] push_level_i,  // running level after the push
    input  logic                   pop_i,
    // Sticky flag clear (register write)
    input  logic                   clr_ovf_i,
    input  logic                   clr_unf_i,
    // State
    output logic [IrqPrioBits-1:0] level_o,
    output logic [     CountW-1:0] count_o,       // entries in use
    output logic                   ovf_o,
    output logic                   unf_o
);

  if (IrqStackDepth < 2) begin : g_chk_depth
    $error("ib_irq_stack: IrqStackDepth must be at least 2");
  end
  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_irq_stack: IrqSources must be at least 1");
  end

  localparam logic [CountW-1:0] Full = CountW'(IrqStackDepth);

  logic [  IrqPrioBits-1:0]                  level_q;
  logic [IrqStackDepth-1:0][IrqPrioBits-1:0] stk_q;  // entry 0: the last saved level
  logic [       CountW-1:0]                  count_q;
  logic                                      ovf_q;
  logic                                      unf_q;

  logic [  IrqPrioBits-1:0]                  level_d;
  logic [IrqStackDepth-1:0][IrqPrioBits-1:0] stk_d;
  logic [       CountW-1:0]                  count_d;

  // Level and entries
  always_comb begin
    level_d = level_q;
    stk_d   = stk_q;
    count_d = count_q;
    if (push_i) begin
      level_d  = push_level_i;
      stk_d[0] = level_q;
      for (int unsigned i = 1; i < IrqStackDepth; i++) begin
        stk_d[i] = stk_q[i-1];
      end
      if (count_q != Full) begin
        count_d = count_q + CountW'(1);
      end
    end else if (pop_i) begin
      level_d = (count_q != '0) ? stk_q[0] : '0;
      for (int unsigned i = 0; i + 1 < IrqStackDepth; i++) begin
        stk_d[i] = stk_q[i+1];
      end
      stk_d[IrqStackDepth-1] = '0;
      if (count_q != '0) begin
        count_d = count_q - CountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      stk_q   <= '0;
      count_q <= '0;
    end else begin
      level_q <= level_d;
      stk_q   <= stk_d;
      count_q <= count_d;
    end
  end

  // Sticky flags: a new event wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q <= 1'b0;
      unf_q <= 1'b0;
    end else begin
      ovf_q <= (push_i && (count_q == Full)) || (ovf_q && !clr_ovf_i);
      unf_q <= (pop_i && (count_q == '0)) || (unf_q && !clr_unf_i);
    end
  end

  assign level_o = level_q;
  assign count_o = count_q;
  assign ovf_o   = ovf_q;
  assign unf_o   = unf_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_push_pop_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && pop_i));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);
  // A push never lowers the running level.
  a_push_not_lower :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_level_i >= level_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_irq_stack
