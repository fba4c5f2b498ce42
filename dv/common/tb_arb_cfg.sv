// tb_arb_cfg: test of ib_arb_prio and ib_arb_rr with N requesters.
// ib_arb_prio: all 2**N request vectors (N <= 10) against the lowest-set-bit rule.
// ib_arb_rr: requesters that hold their request until served (plus random single-cycle
// requests), advance_i on most grants, resets in the middle of traffic; every cycle the grant is
// compared with ib_rr_model, and a held request must be served within N - 1 used grants to
// others.
module tb_arb_cfg #(
    parameter int unsigned N      = 4,
    parameter int unsigned Cycles = 20000,
    parameter string       Name   = "arb"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] prio_req;
  logic [N-1:0] prio_gnt;
  logic [N-1:0] rr_req;
  logic [N-1:0] rr_gnt;
  logic         rr_advance;

  ib_arb_prio #(
      .N(N)
  ) u_prio (
      .req_i(prio_req),
      .gnt_o(prio_gnt)
  );

  ib_arb_rr #(
      .N(N)
  ) u_rr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (rr_req),
      .gnt_o    (rr_gnt),
      .advance_i(rr_advance)
  );

  ib_rr_model model;
  int unsigned lost[N];  // used grants to others while requester i held its request
  int unsigned grants[N];
  logic [N-1:0] held;  // requests that stay until served

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic test_prio();
    for (int unsigned v = 0; v < (1 << N); v++) begin
      logic [N-1:0] exp;
      prio_req = N'(v);
      #1;
      exp = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (prio_req[i]) begin
          exp[i] = 1'b1;
          break;
        end
      end
      if (prio_gnt !== exp) begin
        tb_fail(Name, $sformatf("prio: req %b gnt %b, expected %b", prio_req, prio_gnt, exp));
      end
    end
  endtask

  initial begin : main
    done_o     = 1'b0;
    model      = new(N);
    rst_n      = 1'b0;
    rr_req     = '0;
    rr_advance = 1'b0;
    held       = '0;
    foreach (lost[i]) begin
      lost[i]   = 0;
      grants[i] = 0;
    end
    test_prio();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      logic [N-1:0] exp;
      logic         used;
      // New requests: held ones stay; some requesters ask for a single cycle only.
      for (int unsigned i = 0; i < N; i++) begin
        if (!held[i] && $urandom_range(3) == 0) held[i] = 1'b1;
      end
      rr_req     = held | (N'($urandom()) & N'($urandom()));
      rr_advance = ($urandom_range(7) != 0);
      @(negedge clk);
      exp = N'(model.grant(64'(rr_req)));
      if (rr_gnt !== exp) begin
        tb_fail(Name, $sformatf(
                "rr: req %b gnt %b, expected %b (pointer %0d)", rr_req, rr_gnt, exp, model.ptr));
      end
      used = rr_advance && (rr_gnt != '0);
      if (used) begin
        for (int unsigned i = 0; i < N; i++) begin
          if (rr_gnt[i]) begin
            grants[i]++;
            lost[i] = 0;
            held[i] = 1'b0;
          end else if (held[i]) begin
            lost[i]++;
            if (lost[i] > N - 1) begin
              tb_fail(Name, $sformatf("rr: requester %0d passed over %0d times", i, lost[i]));
            end
          end
        end
        model.advance(64'(rr_req));
      end
      @(posedge clk);
      #1;
      if (cyc % 4000 == 3999) begin
        // Reset in the middle of traffic, asserted between clock edges.
        #2;
        rst_n = 1'b0;
        model.reset();
        foreach (lost[i]) lost[i] = 0;
        #10;
        rst_n = 1'b1;
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (grants[i] < Cycles / (4 * N)) tb_fail(Name, $sformatf("requester %0d starved", i));
    end
    done_o = 1'b1;
  end

endmodule : tb_arb_cfg
