// ib_me_stage: ME stage view and WB stage register of both slots.
// Function: the ME register is ib_ex_stage's (the EX side of the boundary); this module masks
//   its valid bits with the flush, takes the slots that leave ME into the WB register, passes
//   the multiplier's WB result (registered in ib_ex_stage) and gives the scoreboard the ME and
//   WB destinations. The LSU does the memory work of ME and WB from its own registers. No
//   configuration fields.
// Latency: one cycle (WB register). ME holds while me_stall_i (from the LSU); WB never stalls.
// Handshakes: me_adv_o = !me_stall_i. A flush (commit redirect asserted) drops ME and WB
//   contents: the valid outputs are masked in that cycle and cleared at its end.
// Combinational from inputs: me_adv_o, me_v_o, me_o, me_dst_o (the ME register and the flush),
//   wb_mul_o.
module ib_me_stage
  import ib_pkg::*;
  import ib_core_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // Commit redirect asserted
    input  logic            flush_i,
    // ME register (in ib_ex_stage)
    input  logic     [ 1:0] me_valid_i,    // valid bits, not masked by the flush
    input  ib_pipe_t [ 1:0] me_i,
    input  logic     [31:0] mul_result_i,  // multiply result for WB (registered in ib_ex_stage)
    // ME stall from the LSU
    input  logic            me_stall_i,
    // ME stage
    output logic            me_adv_o,
    output logic     [ 1:0] me_v_o,        // valid ME slots (flush applied)
    output ib_pipe_t [ 1:0] me_o,
    output ib_dst_t  [ 1:0] me_dst_o,
    // WB stage
    output logic     [ 1:0] wb_v_o,        // valid WB slots (flush applied)
    output ib_pipe_t [ 1:0] wb_o,
    output logic     [31:0] wb_mul_o,      // multiply result of the WB slot with FU_MUL
    output ib_dst_t  [ 1:0] wb_dst_o
);

  logic     [1:0] me_valid_q;
  ib_pipe_t [1:0] me_q;
  logic     [1:0] wb_valid_q;
  ib_pipe_t [1:0] wb_q;

  logic     [1:0] me_v;
  logic           me_adv;

  assign me_valid_q = me_valid_i;
  assign me_q       = me_i;
  assign me_v       = me_valid_q & {2{!flush_i}};
  assign me_adv     = !me_stall_i;

  // ---------------------------------------------------------------------------------------------
  // WB register (loaded every cycle: WB never stalls)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
    end else begin
      wb_valid_q <= me_v & {2{me_adv}};
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_wb_reg
    always_ff @(posedge clk_i) begin
      if (me_adv && me_v[s]) begin
        wb_q[s] <= me_q[s];
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign me_adv_o = me_adv;
  assign me_v_o   = me_v;
  assign me_o     = me_q;
  assign wb_v_o   = wb_valid_q & {2{!flush_i}};
  assign wb_o     = wb_q;
  assign wb_mul_o = mul_result_i;

  for (genvar s = 0; s < 2; s++) begin : g_dst
    assign me_dst_o[s].valid = me_v[s] && me_q[s].uop.rd_en;
    assign me_dst_o[s].rd = me_q[s].uop.rd;
    assign me_dst_o[s].late  = (me_q[s].uop.fu == FU_LSU) || (me_q[s].uop.fu == FU_MUL)
                            || (me_q[s].uop.fu == FU_CSR) || (me_q[s].uop.fu == FU_FPU);
    assign wb_dst_o[s].valid = wb_v_o[s] && wb_q[s].uop.rd_en;
    assign wb_dst_o[s].rd = wb_q[s].uop.rd;
    assign wb_dst_o[s].late  = (wb_q[s].uop.fu == FU_LSU) || (wb_q[s].uop.fu == FU_MUL)
                            || (wb_q[s].uop.fu == FU_CSR) || (wb_q[s].uop.fu == FU_FPU);
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Slot 1 valid implies slot 0 valid in ME and WB.
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_valid_q[1] |-> me_valid_q[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q[1] |-> wb_valid_q[0]);
  // The LSU stalls ME only for a memory uop there.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      me_stall_i |-> (me_valid_q[0] && (me_q[0].uop.fu == FU_LSU))
                  || (me_valid_q[1] && (me_q[1].uop.fu == FU_LSU)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {me_valid_q, wb_valid_q, me_stall_i}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_me_stage
