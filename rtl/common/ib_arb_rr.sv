// ib_arb_rr: round-robin arbiter.
// Function: gnt_o (one-hot, combinational from req_i and the pointer) goes to the first
// requester at or above the pointer, wrapping to requester 0. advance_i moves the pointer to the
// requester after the granted one (call it when the grant is used). The pointer is held as a
// mask of the requesters at or above it; reset starts at requester 0.
// Latency: grant in the cycle of the request; pointer update at the next clock edge.
// Fairness: with advance_i on every used grant, a requester that keeps requesting is granted
// within N grants.
module ib_arb_rr #(
    parameter int unsigned N = 4
) (
    // Clock and reset
    input  logic         clk_i,     // clock
    input  logic         rst_ni,    // asynchronous reset, active low
    // Requests and grant
    input  logic [N-1:0] req_i,     // request per requester
    output logic [N-1:0] gnt_o,     // one-hot grant, zero when no request
    input  logic         advance_i  // grant used: move the pointer past the granted requester
);

  if (N < 1) begin : g_n_err
    $error("ib_arb_rr: N must be at least 1");
  end

  logic [N-1:0] mask_q;  // requesters at or above the pointer
  logic [N-1:0] mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_any;

  assign req_masked = req_i & mask_q;

  ib_arb_prio #(
      .N(N)
  ) u_prio_masked (
      .req_i(req_masked),
      .gnt_o(gnt_masked)
  );

  ib_arb_prio #(
      .N(N)
  ) u_prio_any (
      .req_i(req_i),
      .gnt_o(gnt_any)
  );

  assign gnt_o = (req_masked != '0) ? gnt_masked : gnt_any;

  // New mask: the requesters strictly above the granted one (empty after requester N-1, which
  // makes the next grant start again from requester 0).
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      mask_d[i] = seen;
      seen      = seen || gnt_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (gnt_o != '0)) begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("ib_arb_rr: grant not one-hot");
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("ib_arb_rr: grant without request");
  a_req_has_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("ib_arb_rr: request without grant");
  // Fairness: a requester that keeps requesting sees at most N - 1 used grants to others.
  logic [N-1:0][31:0] passed_over;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (gnt_o[i] && advance_i)) begin
          passed_over[i] <= '0;
        end else if (advance_i && (gnt_o != '0)) begin
          passed_over[i] <= passed_over[i] + 32'd1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over[i] <= 32'(N - 1))
    else $error("ib_arb_rr: requester %0d passed over %0d times", i, passed_over[i]);
  end

  // The mask is a thermometer code: its complement is a run of ones from bit 0.
  a_mask_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((~mask_q + N'(1)) & ~mask_q) == '0)
  else $error("ib_arb_rr: pointer mask is not a thermometer code");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req_i, advance_i}))
  else $error("ib_arb_rr: input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_arb_rr
