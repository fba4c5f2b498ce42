// ib_branch_unit: resolution of one EX slot's control flow.
// Function: compares rs1 and rs2 for conditional branches (JAL and JALR are always taken),
//   computes the target (pc + imm, or rs1 + imm for JALR, bit 0 cleared) with its own adder,
//   the sequential pc (pc + 2/4, also the link value), the next pc in program order and the
//   mispredict flag against the prediction carried in uop.bp. A slot that is not a control
//   transfer (is_ct_i low) is never taken; it mispredicts when fetch predicted it taken (a BTB
//   alias). The target check for the mispredict does not wait for the adder (carry-free
//   compare of base + imm with the predicted target). No configuration fields.
// Latency: combinational (forwarded operands -> compare/add -> mispredict); clk_i and rst_ni
//   only clock the assertions. Handshakes: none.
module ib_branch_unit
  import ib_pkg::*;
(
    // Clock and reset of the assertions only (no state)
    input  logic             clk_i,
    input  logic             rst_ni,
    // Instruction
    input  logic             is_ct_i,        // FU_BR
    input  ib_br_op_e        br_op_i,
    input  logic      [31:0] pc_i,
    input  logic             is_rvc_i,
    input  logic      [31:0] imm_i,
    input  logic             pred_taken_i,   // prediction made in F1 (uop.bp)
    input  logic      [31:0] pred_target_i,
    // Forwarded operands
    input  logic      [31:0] rs1_i,
    input  logic      [31:0] rs2_i,
    // Resolution
    output logic             taken_o,
    output logic      [31:0] target_o,       // taken target (valid for FU_BR)
    output logic      [31:0] seq_pc_o,       // pc + 2/4, link value
    output logic      [31:0] next_pc_o,      // target when taken, else pc + 2/4
    output logic             mispredict_o
);

  logic        eq;
  logic        lt;
  logic        ltu;
  logic [31:0] base;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 of the sum is dropped: targets have bit 0 cleared (JALR rule; even for the others).
  logic [31:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare: signed less-than from the unsigned one and the sign bits.
  assign eq  = rs1_i == rs2_i;
  assign ltu = rs1_i < rs2_i;
  assign lt  = (rs1_i[31] != rs2_i[31]) ? rs1_i[31] : ltu;

  always_comb begin
    unique case (br_op_i)
      BR_BEQ:  taken_o = eq;
      BR_BNE:  taken_o = !eq;
      BR_BLT:  taken_o = lt;
      BR_BGE:  taken_o = !lt;
      BR_BLTU: taken_o = ltu;
      BR_BGEU: taken_o = !ltu;
      BR_JAL:  taken_o = 1'b1;
      BR_JALR: taken_o = 1'b1;
      default: taken_o = 1'b0;
    endcase
    if (!is_ct_i) begin
      taken_o = 1'b0;
    end
  end

  assign base      = (br_op_i == BR_JALR) ? rs1_i : pc_i;
  assign sum       = base + imm_i;
  assign target_o  = {sum[31:1], 1'b0};
  assign seq_pc_o  = pc_i + (is_rvc_i ? 32'd2 : 32'd4);
  assign next_pc_o = taken_o ? target_o : seq_pc_o;

  // Target check without the carry chain: base + imm equals p (bits 31:1; bit 0 of the sum is
  // dropped) exactly when, with c = {p[31:1], base[0] ^ imm[0]}, every carry implied by the sum
  // bits (base ^ imm ^ c) matches the carry generated one bit lower, and bit 0 takes no carry
  // in. Bit 0 of a predicted target is zero.
  logic [31:0] c_want;
  logic [31:0] carry_in;
  logic [30:0] carry_gen;  // carry out of bits 30:0 (into bits 31:1)
  logic        target_hit;

  assign c_want       = {pred_target_i[31:1], base[0] ^ imm_i[0]};
  assign carry_in     = base ^ imm_i ^ c_want;
  assign carry_gen    = (base[30:0] & imm_i[30:0]) | ((base[30:0] ^ imm_i[30:0]) & ~c_want[30:0]);
  assign target_hit   = (carry_in == {carry_gen, 1'b0}) && !pred_target_i[0];

  // Direction differs, or both taken and the target differs.
  assign mispredict_o = (taken_o != pred_taken_i) || (taken_o && !target_hit);

  // ---------------------------------------------------------------------------------------------
  // Assertions (hold for every input, also for an empty slot's operands)
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The carry-free target check equals the comparison of the adder's target.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_hit == (target_o == pred_target_i));
  // Only a control transfer is taken; JAL and JALR always are.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !is_ct_i |-> !taken_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_ct_i && (br_op_i inside {BR_JAL, BR_JALR}) |-> taken_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_branch_unit
