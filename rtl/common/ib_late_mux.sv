// ib_late_mux: 2:1 multiplexer whose select arrives late in the cycle: out_o = sel_i ? d1_i : d0_i.
// The caller forms both data inputs from early terms (registers), so that the late select is the
// last gate of the path. Synthesis keeps the cell as a module of its own (keep_hierarchy): logic
// optimization does not know the arrival of a port and would otherwise merge the select into
// the data cones, several gates from the output. Combinational, no latency, no handshake.
// Assertions: the cell has no clock, so it carries a deferred immediate assertion.
(* keep_hierarchy *)
module ib_late_mux (
    // Select (late)
    input  logic sel_i,  // 1: d1_i, 0: d0_i
    // Data (early)
    input  logic d1_i,   // the output when sel_i is high
    input  logic d0_i,   // the output when sel_i is low
    // Output
    output logic out_o
);

  assign out_o = sel_i ? d1_i : d0_i;

`ifndef SYNTHESIS
  // The select is known whenever the two known inputs differ (an unknown select would pass an
  // unknown output on).
  always_comb begin
    if (!$isunknown({d1_i, d0_i}) && (d1_i != d0_i)) begin
      a_sel_known :
      assert final (!$isunknown(sel_i))
      else $error("ib_late_mux: select unknown between differing inputs");
    end
  end
`endif

endmodule : ib_late_mux
