// ib_arb_formal: proof harness of ib_arb_rr and ib_arb_prio for SymbiYosys, N requesters, free
// requests and advance; the first cycle is in reset. Properties (one expression each; the same
// properties are concurrent SVA in ib_arb_rr and deferred assertions in ib_arb_prio):
//   one-hot grant, grant only with a request, a grant whenever there is a request, fixed
//   priority picks the lowest request, and round-robin fairness: a requester that keeps
//   requesting sees at most N - 1 used grants to others.
module ib_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,      // clock
    input logic         rst_ni,     // reset
    input logic [N-1:0] req_i,      // free requests (round robin)
    input logic         advance_i,  // free advance
    input logic [N-1:0] preq_i      // free requests (fixed priority)
);

  logic [N-1:0] gnt;
  logic [N-1:0] pgnt;
  logic         started = 1'b0;  // set after the first clock edge
  logic [  7:0] passed_over                                       [N];

  ib_arb_rr #(
      .N(N)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .advance_i(advance_i)
  );

  ib_arb_prio #(
      .N(N)
  ) u_prio (
      .req_i(preq_i),
      .gnt_o(pgnt)
  );

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over[i] <= '0;
      end else if (!req_i[i] || (gnt[i] && advance_i)) begin
        passed_over[i] <= '0;
      end else if (advance_i && gnt != '0 && passed_over[i] != 8'hff) begin
        passed_over[i] <= passed_over[i] + 8'd1;
      end
    end

    a_fair :
    assert property (@(posedge clk_i) !rst_ni || 32'(passed_over[i]) <= N - 1);
  end

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  a_rr_onehot :
  assert property (@(posedge clk_i) !rst_ni || (gnt & (gnt - N'(1))) == '0);
  a_rr_gnt_has_req :
  assert property (@(posedge clk_i) !rst_ni || (gnt & ~req_i) == '0);
  a_rr_req_has_gnt :
  assert property (@(posedge clk_i) !rst_ni || req_i == '0 || gnt != '0);
  a_prio_onehot :
  assert property (@(posedge clk_i) (pgnt & (pgnt - N'(1))) == '0);
  a_prio_gnt_has_req :
  assert property (@(posedge clk_i) (pgnt & ~preq_i) == '0);
  a_prio_req_has_gnt :
  assert property (@(posedge clk_i) preq_i == '0 || pgnt != '0);
  a_prio_lowest :
  assert property (@(posedge clk_i) ((pgnt - N'(1)) & preq_i) == '0 || pgnt == '0);

endmodule : ib_arb_formal
