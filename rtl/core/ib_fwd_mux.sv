// ib_fwd_mux: forwarding multiplexer of one source operand at the EX input.
// Function: selects the register-file value captured in IS or the result of slot 0/1 in ME or
//   WB. The select is the one-hot form of the ib_fwd_sel_e that IS computed (decoded when EX
//   loads it, so the EX path is one AND-OR level). ib_fwd_onehot gives the encoding. No
//   configuration fields.
// Latency: combinational; clk_i and rst_ni only clock the assertions. Handshakes: none.
module ib_fwd_mux
  import ib_pkg::*;
(
    // Clock and reset of the assertions only (no state)
    input  logic        clk_i,
    input  logic        rst_ni,
    // One-hot select: [0] register file, [1] ME0, [2] ME1, [3] WB0, [4] WB1
    input  logic [ 4:0] sel_oh_i,
    // Sources
    input  logic [31:0] rf_i,      // value read in IS (or captured while EX held)
    input  logic [31:0] me0_i,     // result of ME slot 0
    input  logic [31:0] me1_i,     // result of ME slot 1
    input  logic [31:0] wb0_i,     // register-file write value of WB slot 0
    input  logic [31:0] wb1_i,     // register-file write value of WB slot 1
    // Operand
    output logic [31:0] operand_o
);

  assign operand_o = ({32{sel_oh_i[0]}} & rf_i) | ({32{sel_oh_i[1]}} & me0_i)
                   | ({32{sel_oh_i[2]}} & me1_i) | ({32{sel_oh_i[3]}} & wb0_i)
                   | ({32{sel_oh_i[4]}} & wb1_i);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The select is one-hot in every cycle (the EX stage resets it and loads only one-hot codes).
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(sel_oh_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fwd_mux
