// ib_irq_tree: registered selection of the highest-priority eligible interrupt source.
// Function: stage 1 picks, per group of IrqGroupSize sources, the eligible source of highest
//   priority (lowest number among equals); stage 2 picks among the group winners (the
//   candidate); the check stage presents the candidate only while it is still eligible in the
//   current cycle and its current priority is above the running level. Each pick is a balanced
//   tree of two-way compares (three levels per stage in ftl).
// Latency: eligibility of cycle k reaches the candidate at Ek+2 and req_o at Ek+3; a candidate
//   that stops being eligible, or a running level raised, in cycle k removes req_o at Ek+1.
// Handshakes: none (level outputs, registered).
module ib_irq_tree
  import ib_pkg::*;
  import ib_irq_ctrl_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Source state (current cycle)
    input  logic [Cfg.IrqSources-1:0]                  elig_i,   // pending, enabled, prio > 0, ME
    input  logic [Cfg.IrqSources-1:0][IrqPrioBits-1:0] prio_i,
    input  logic [   IrqPrioBits-1:0]                  level_i,  // running level
    // Presented request (registered)
    output logic                                       req_o,    // a source above the level
    output logic [     IrqIdBits-1:0]                  id_o,
    output logic [   IrqPrioBits-1:0]                  prio_o
);

  localparam int unsigned N = Cfg.IrqSources;
  localparam int unsigned Groups = (N + IrqGroupSize - 1) / IrqGroupSize;
  // Leaves of the stage-2 tree, a power of two.
  localparam int unsigned Leaves2 = (Groups <= 1) ? 1 : (1 << $clog2(Groups));
  localparam int unsigned IdxBits = $clog2(IrqGroupSize);
  // Bits of a source number that index the N sources.
  localparam int unsigned SelBits = (N > 1) ? $clog2(N) : 1;

  if (N < 1 || N > (1 << IrqIdBits) || N > 64) begin : g_chk_n
    $error("ib_irq_tree: IrqSources must be 1..64");
  end
  if (IrqGroupSize != (1 << IdxBits)) begin : g_chk_group
    $error("ib_irq_tree: IrqGroupSize must be a power of two");
  end

  typedef struct packed {
    logic                   valid;
    logic [IrqPrioBits-1:0] prio;
    logic [IrqIdBits-1:0]   id;
  } cand_t;

  // Two-way pick: a holds the lower source numbers, so it wins a tie.
  function automatic cand_t pick(cand_t a, cand_t b);
    if (a.valid && (!b.valid || (a.prio >= b.prio))) begin
      return a;
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: winner per group
  // ---------------------------------------------------------------------------------------------
  cand_t [Groups-1:0] grp_d;
  cand_t [Groups-1:0] grp_q;

  for (genvar g = 0; g < Groups; g++) begin : g_grp
    cand_t [2*IrqGroupSize-1:1] node;

    always_comb begin
      for (int unsigned k = 0; k < IrqGroupSize; k++) begin
        node[IrqGroupSize+k] = '0;
        if (g * IrqGroupSize + k < N) begin
          node[IrqGroupSize+k].valid = elig_i[g*IrqGroupSize+k];
          node[IrqGroupSize+k].prio  = prio_i[g*IrqGroupSize+k];
          node[IrqGroupSize+k].id    = IrqIdBits'(g * IrqGroupSize + k);
        end
      end
      for (int i = IrqGroupSize - 1; i >= 1; i--) begin
        node[i] = pick(node[2*i], node[2*i+1]);
      end
    end

    assign grp_d[g] = node[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_q <= '0;
    end else begin
      grp_q <= grp_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: winner of the group winners (candidate)
  // ---------------------------------------------------------------------------------------------
  cand_t [2*Leaves2-1:1] node2;
  cand_t                 cand_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // The check stage reads the candidate's current priority, not the registered one.
  cand_t                 cand_q;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Leaves2 == 1) begin : g_one_group
    assign cand_d = grp_q[0];
    assign node2  = '0;
  end else begin : g_groups
    always_comb begin
      for (int unsigned k = 0; k < Leaves2; k++) begin
        node2[Leaves2+k] = (k < Groups) ? grp_q[k] : '0;
      end
      for (int i = Leaves2 - 1; i >= 1; i--) begin
        node2[i] = pick(node2[2*i], node2[2*i+1]);
      end
    end
    assign cand_d = node2[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Check stage: the candidate as it is now (a 64-to-1 select of its state)
  // ---------------------------------------------------------------------------------------------
  logic                   cand_elig;
  logic [IrqPrioBits-1:0] cand_prio;
  logic                   req_q;
  logic [  IrqIdBits-1:0] id_q;
  logic [IrqPrioBits-1:0] prio_q;

  always_comb begin
    cand_elig = 1'b0;
    cand_prio = '0;
    if (32'(cand_q.id) < N) begin
      cand_elig = elig_i[cand_q.id[SelBits-1:0]];
      cand_prio = prio_i[cand_q.id[SelBits-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      id_q   <= '0;
      prio_q <= '0;
    end else begin
      req_q  <= cand_q.valid && cand_elig && (cand_prio > level_i);
      id_q   <= cand_q.id;
      prio_q <= cand_prio;
    end
  end

  assign req_o  = req_q;
  assign id_o   = id_q;
  assign prio_o = prio_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A presented source is a connected one, and it was eligible and above the level in the cycle
  // before.
  a_req_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_q |-> 32'(id_q) < N);
  logic [          N-1:0]                  chk_elig_q;
  logic [          N-1:0][IrqPrioBits-1:0] chk_prio_q;
  logic [IrqPrioBits-1:0]                  chk_level_q;
  always_ff @(posedge clk_i) begin
    chk_elig_q  <= elig_i;
    chk_prio_q  <= prio_i;
    chk_level_q <= level_i;
  end
  a_req_was_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_q |-> chk_elig_q[id_q[SelBits-1:0]]
                && (chk_prio_q[id_q[SelBits-1:0]] > chk_level_q));
  // The candidate is valid exactly when a group had an eligible source.
  logic grp_any;
  always_comb begin
    grp_any = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      grp_any = grp_any || grp_q[g].valid;
    end
  end
  a_cand_from_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_q.valid == $past(grp_any));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req_q, cand_q.valid}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_irq_tree
