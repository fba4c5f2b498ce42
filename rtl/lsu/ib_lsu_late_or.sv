// ib_lsu_late_or: out_o = base_i | (sel_i & term_i), the late input sel_i in the last gate.
// Function: a request valid of the load-store unit whose late term (the base register's region,
//   the EX advance) enables an early term (registers, early inputs) beside an early valid. The
//   caller forms base_i and term_i from early terms. Synthesis keeps the cell as a module of its
//   own (keep_hierarchy): logic optimization does not know the arrival of a port and would
//   otherwise merge the late input into the data cones, several gates from the output.
// Latency: combinational.
// Handshakes: none.
(* keep_hierarchy *)
module ib_lsu_late_or (
    input  logic sel_i,   // late
    input  logic term_i,  // early: the request made when sel_i is high
    input  logic base_i,  // early: the request made whatever sel_i
    output logic out_o
);

  assign out_o = base_i | (sel_i & term_i);

`ifndef SYNTHESIS
  // The select is known whenever it decides the output.
  always_comb begin
    if (!$isunknown({base_i, term_i}) && !base_i && term_i) begin
      a_sel_known :
      assert final (!$isunknown(sel_i))
      else $error("ib_lsu_late_or: select unknown while it decides the output");
    end
  end
`endif

endmodule : ib_lsu_late_or
