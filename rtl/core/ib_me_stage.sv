// ib_me_stage: ME and WB stage registers of both slots.
// Function: the ME register takes the slots that leave EX; the WB register takes the slots
//   that leave ME, and the multiplier's stage-2 result of the slot with FU_MUL. The LSU does the
//   memory work of ME and WB from its own registers; this module holds the rest of the payload
//   and the valid bits, and gives the scoreboard the ME and WB destinations. No configuration
//   fields.
// Latency: one cycle per stage. ME holds while me_stall_i (from the LSU); WB never stalls.
// Handshakes: me_adv_o = !me_stall_i. A flush (commit redirect asserted) drops ME and WB
//   contents: the valid outputs are masked in that cycle and cleared at its end.
module ib_me_stage
  import ib_pkg::*;
  import ib_core_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // Commit redirect asserted
    input  logic            flush_i,
    // EX -> ME
    input  logic            ex_adv_i,
    input  logic     [ 1:0] me_valid_i,    // slots leaving EX this cycle
    input  ib_pipe_t [ 1:0] me_i,
    input  logic     [31:0] mul_result_i,  // ib_mul stage-2 result (combinational in ME)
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

  logic     [ 1:0] me_valid_q;
  ib_pipe_t [ 1:0] me_q;
  logic     [ 1:0] wb_valid_q;
  ib_pipe_t [ 1:0] wb_q;
  logic     [31:0] wb_mul_q;

  logic     [ 1:0] me_v;
  logic            me_adv;
  logic            me_mul;

  assign me_v = me_valid_q & {2{!flush_i}};
  assign me_adv = !me_stall_i;
  assign me_mul = (me_v[0] && (me_q[0].uop.fu == FU_MUL))
               || (me_v[1] && (me_q[1].uop.fu == FU_MUL));

  // ---------------------------------------------------------------------------------------------
  // ME register
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_valid_q <= '0;
    end else if (flush_i) begin
      me_valid_q <= '0;
    end else if (me_adv) begin
      me_valid_q <= me_valid_i;
    end
  end

  // Payload: enabled by ex_adv alone. The same-cycle kill of slot 1 behind a mispredicting
  // slot 0 (a late branch compare) only reaches the valid bit, not the enable of the payload.
  always_ff @(posedge clk_i) begin
    if (ex_adv_i) begin
      me_q <= me_i;
    end
  end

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

  always_ff @(posedge clk_i) begin
    if (me_adv && me_mul) begin
      wb_mul_q <= mul_result_i;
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
  assign wb_mul_o = wb_mul_q;

  for (genvar s = 0; s < 2; s++) begin : g_dst
    assign me_dst_o[s].valid = me_v[s] && me_q[s].uop.rd_en;
    assign me_dst_o[s].rd = me_q[s].uop.rd;
    assign me_dst_o[s].late  = (me_q[s].uop.fu == FU_LSU) || (me_q[s].uop.fu == FU_MUL)
                            || (me_q[s].uop.fu == FU_CSR);
    assign wb_dst_o[s].valid = wb_v_o[s] && wb_q[s].uop.rd_en;
    assign wb_dst_o[s].rd = wb_q[s].uop.rd;
    assign wb_dst_o[s].late  = (wb_q[s].uop.fu == FU_LSU) || (wb_q[s].uop.fu == FU_MUL)
                            || (wb_q[s].uop.fu == FU_CSR);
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
  // EX only advances when ME does (ex_adv includes !me_stall).
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_adv_i |-> me_adv);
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
