// ib_irq_tree_formal: proof harness of ib_irq_tree for SymbiYosys, free eligibility, priorities
// and running level, ftl (64 sources) or channel (16). The reference is the interrupt
// controller chapter's selection written plainly: a scan of every source for the eligible one of
// highest priority, the lowest number among equals, on the inputs of two cycles before (the
// candidate); it is presented when it is still eligible and its current priority is above the
// current running level, one cycle later (req_o, id_o, prio_o are registered). Properties (one
// expression each; the same as concurrent SVA follow for Verilator): req_o equals the
// reference request; with a request, id_o and prio_o equal the reference source and priority.
module ib_irq_tree_formal
  import ib_pkg::*;
  import ib_irq_ctrl_pkg::*;
#(
    parameter bit Channel = 1'b0  // configuration: channel (1) or ftl (0)
) (
    input logic                                            clk_i,   // clock
    input logic                                            rst_ni,  // reset (first cycle)
    input logic [IbCfgFtl.IrqSources-1:0]                  elig_i,  // free; the low N used
    input logic [IbCfgFtl.IrqSources-1:0][IrqPrioBits-1:0] prio_i,  // free
    input logic [        IrqPrioBits-1:0]                  level_i  // free running level
);

  localparam ib_cfg_t Cfg = Channel ? IbCfgChannel : IbCfgFtl;
  localparam int unsigned N = Cfg.IrqSources;

  logic                   req;
  logic [  IrqIdBits-1:0] id;
  logic [IrqPrioBits-1:0] prio;
  logic                   started = 1'b0;  // set after the first clock edge

  ib_irq_tree #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (elig_i[N-1:0]),
      .prio_i (prio_i[N-1:0]),
      .level_i(level_i),
      .req_o  (req),
      .id_o   (id),
      .prio_o (prio)
  );

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // Inputs of one and two cycles before; cycles since reset (saturating at 3).
  logic [N-1:0]                  elig_q1;
  logic [N-1:0]                  elig_q2;
  logic [N-1:0][IrqPrioBits-1:0] prio_q1;
  logic [N-1:0][IrqPrioBits-1:0] prio_q2;
  logic [  1:0]                  age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q1 <= '0;
      elig_q2 <= '0;
      prio_q1 <= '0;
      prio_q2 <= '0;
      age_q   <= '0;
    end else begin
      elig_q1 <= elig_i[N-1:0];
      elig_q2 <= elig_q1;
      prio_q1 <= prio_i[N-1:0];
      prio_q2 <= prio_q1;
      if (age_q != 2'd3) age_q <= age_q + 2'd1;
    end
  end

  // Plain reference: highest priority, lowest number among equals (strict compare in a scan).
  logic                   best_valid;
  logic [  IrqIdBits-1:0] best_id;
  logic [IrqPrioBits-1:0] best_prio;

  always_comb begin
    best_valid = 1'b0;
    best_id    = '0;
    best_prio  = '0;
    for (int unsigned n = 0; n < N; n++) begin
      if (elig_q2[n] && (!best_valid || prio_q2[n] > best_prio)) begin
        best_valid = 1'b1;
        best_id    = IrqIdBits'(n);
        best_prio  = prio_q2[n];
      end
    end
  end

  logic [$clog2(IbCfgFtl.IrqSources)-1:0] best_sel;  // best_id as an index of the inputs
  assign best_sel = best_id[$clog2(IbCfgFtl.IrqSources)-1:0];

  logic                   ref_req_q;
  logic [  IrqIdBits-1:0] ref_id_q;
  logic [IrqPrioBits-1:0] ref_prio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_req_q  <= 1'b0;
      ref_id_q   <= '0;
      ref_prio_q <= '0;
    end else begin
      ref_req_q  <= best_valid && elig_i[best_sel] && (prio_i[best_sel] > level_i);
      ref_id_q   <= best_id;
      ref_prio_q <= prio_i[best_sel];
    end
  end

  logic warm;  // the reference's inputs lie after the reset
  assign warm = (age_q == 2'd3);

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  p_req :
  assert property (@(posedge clk_i) !rst_ni || !warm || req == ref_req_q);
  p_id :
  assert property (@(posedge clk_i) !rst_ni || !warm || !req || id == ref_id_q);
  p_prio :
  assert property (@(posedge clk_i) !rst_ni || !warm || !req || prio == ref_prio_q);

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  s_req_when_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm && ref_req_q |-> req);
  s_no_req_without_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm && !ref_req_q |-> !req);
  s_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm && req |->
                   id == ref_id_q && prio == ref_prio_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_irq_tree_formal
