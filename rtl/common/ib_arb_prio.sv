// ib_arb_prio: fixed-priority arbiter, requester 0 highest.
// Function: gnt_o is one-hot with the lowest-numbered bit of req_i, or zero without requests.
// Combinational, no latency, no state (a prefix-OR chain over N bits).
// Assertions: the cell has no clock, so it carries deferred immediate assertions.
module ib_arb_prio #(
    parameter int unsigned N = 4
) (
    // Requests
    input  logic [N-1:0] req_i,  // request per requester
    // Grant
    output logic [N-1:0] gnt_o   // one-hot grant, zero when no request
);

  if (N < 1) begin : g_n_err
    $error("ib_arb_prio: N must be at least 1");
  end

  logic [N-1:0] lower_req;  // lower_req[i]: some requester below i requests

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      lower_req[i] = seen;
      seen         = seen || req_i[i];
    end
  end

  assign gnt_o = req_i & ~lower_req;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(req_i)) begin
      a_gnt_onehot :
      assert final ($onehot0(gnt_o))
      else $error("ib_arb_prio: grant not one-hot");
      a_gnt_has_req :
      assert final ((gnt_o & ~req_i) == '0)
      else $error("ib_arb_prio: grant without request");
      a_req_has_gnt :
      assert final ((req_i == '0) || (gnt_o != '0))
      else $error("ib_arb_prio: request without grant");
      a_lowest :
      assert final ((gnt_o == '0) || (((gnt_o - N'(1)) & req_i) == '0))
      else $error("ib_arb_prio: grant is not the lowest request");
    end
  end
`endif

endmodule : ib_arb_prio
