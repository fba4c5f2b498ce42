// ib_ls_checker: lockstep checks of the testbench top in the IB_TB_LS build (ib_top_ls in lock
// mode behind ib_tb_ls_wrap). Checks, every test: ls_err_o stays low (the two complexes never
// diverge; the fault-injection test ls_inject checks it itself); after each release of the main
// complex's core reset the comparator self-test ends within SelfTestCycles cycles with every
// group seen and no failure, and at least one self-test completes. The final line, printed at
// the end of the simulation, is "LS PASS: ..." or "LS FAIL: <first error>"; the make rule of the
// lockstep tests needs both it and the test's own PASS line.
module ib_ls_checker #(
    parameter int unsigned LsDelay = 2,
    parameter int unsigned Groups  = 8
) (
    input logic              clk_i,
    input logic              rst_core_ni,  // main complex's core reset (synchronized)
    input logic              ls_err_i,
    input logic              st_done_i,    // LS_STATUS.ST_DONE
    input logic              st_fail_i,    // LS_STATUS.ST_FAIL
    input logic [Groups-1:0] st_seen_i,    // LS_STATUS.SEEN_GROUPS
    input logic [Groups-1:0] err_groups_i  // LS_STATUS.ERR_GROUPS
);

  // Compare enable LsDelay + 1 cycles after the release, then one cycle per group and one more
  // for the last flag, with a margin of two.
  localparam int unsigned SelfTestCycles = LsDelay + 1 + Groups + 1 + 2;

  longint unsigned cycle = 0;
  longint unsigned released_at = 0;
  int unsigned     n_selftest = 0;
  bit              waiting = 1'b0;
  bit              err_seen = 1'b0;
  string           first_error = "";
  bit              allow_err;

  initial allow_err = $test$plusargs("TEST=ls_inject");

  function automatic void error(string msg);
    $display("[%0d] ls_checker: error: %s", cycle, msg);
    if (first_error == "") first_error = msg;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_core_ni) begin
      waiting     <= 1'b1;
      released_at <= cycle;
    end else if (waiting) begin
      if (st_done_i) begin
        waiting <= 1'b0;
        if (st_fail_i || st_seen_i != {Groups{1'b1}}) begin
          error($sformatf("self-test after reset: fail %0b, groups seen %b", st_fail_i, st_seen_i));
        end else begin
          n_selftest <= n_selftest + 1;
        end
      end else if (cycle - released_at > SelfTestCycles) begin
        waiting <= 1'b0;
        error($sformatf("self-test not done %0d cycles after the reset release", SelfTestCycles));
      end
    end
    if (rst_core_ni && ls_err_i && !err_seen && !allow_err) begin
      err_seen <= 1'b1;
      error($sformatf(
            "ls_err_o: the complexes diverged (groups %b, self-test fail %0b)",
            err_groups_i,
            st_fail_i
            ));
    end
  end

  final begin
    if (first_error == "" && n_selftest == 0) begin
      $display("LS FAIL: no self-test completed");
    end else if (first_error == "") begin
      $display("LS PASS: no mismatch, %0d self-tests passed", n_selftest);
    end else begin
      $display("LS FAIL: %s", first_error);
    end
  end

endmodule : ib_ls_checker
