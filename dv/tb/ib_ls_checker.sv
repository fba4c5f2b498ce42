// ib_ls_checker: lockstep checks of the testbench top in the IB_TB_LS build (ib_top_ls in lock
// mode behind ib_tb_ls_wrap). Checks, every test: ls_err_o stays low (the two complexes never
// diverge; the fault-injection test ls_inject checks it itself); after each release of the main
// complex's core reset the comparator self-test ends within SelfTestCycles cycles with every
// group seen and no failure, and at least one self-test completes; every self-test (after a
// reset or requested by software) is busy for CmpW + 1 cycles (CmpW forced bit positions, the
// widest group's width as the lockstep chapter gives it, and the last check) and passes. The
// final line, printed at the end of the simulation, is "LS PASS: ..." or "LS FAIL: <first
// error>"; the make rule of the lockstep tests needs both it and the test's own PASS line. In
// split mode (split_i, the split-mode tests) the lockstep unit must report LOCK 0 after every
// reset, run no self-test and never raise ls_err_o.
module ib_ls_checker #(
    parameter int unsigned LsDelay = 2,
    parameter int unsigned Groups  = 8,
    parameter int unsigned CmpW    = 8   // widest compare group (bits)
) (
    input logic              clk_i,
    input logic              rst_core_ni,  // main complex's core reset (synchronized)
    input logic              split_i,      // the testbench runs the pair in split mode
    input logic              lock_i,       // the pair's mode (LS_STATUS.LOCK)
    input logic              ls_err_i,
    input logic              st_busy_i,    // LS_STATUS.ST_BUSY
    input logic              st_done_i,    // LS_STATUS.ST_DONE
    input logic              st_fail_i,    // LS_STATUS.ST_FAIL
    input logic [Groups-1:0] st_seen_i,    // LS_STATUS.SEEN_GROUPS
    input logic [Groups-1:0] err_groups_i  // LS_STATUS.ERR_GROUPS
);

  // Compare enable LsDelay + 1 cycles after the release, then one cycle per bit position of the
  // widest group and one more for the last flag, with a margin of two.
  localparam int unsigned SelfTestCycles = LsDelay + 1 + CmpW + 1 + 2;

  longint unsigned cycle = 0;
  longint unsigned released_at = 0;
  int unsigned     n_selftest = 0;
  bit              waiting = 1'b0;
  bit              err_seen = 1'b0;
  string           first_error = "";
  bit              allow_err;
  int unsigned     busy_cycles = 0;
  int unsigned     n_runs = 0;  // self-tests seen busy to their end

  initial allow_err = $test$plusargs("TEST=ls_inject");

  function automatic void error(string msg);
    $display("[%0d] ls_checker: error: %s", cycle, msg);
    if (first_error == "") first_error = msg;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (split_i) begin
      if (rst_core_ni && lock_i !== 1'b0) error("split mode: the pair is not in split mode");
      // (the status flops start random in simulation and take their reset at the first edge
      // when the reset starts low: checked out of reset)
      if (rst_core_ni === 1'b1 && (st_busy_i || st_done_i)) error("split mode: a self-test ran");
    end else if (!rst_core_ni) begin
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
    // Duration and verdict of every self-test, after a reset or requested by software.
    if (!rst_core_ni) begin
      busy_cycles <= 0;
    end else if (st_busy_i) begin
      busy_cycles <= busy_cycles + 1;
    end else if (busy_cycles != 0) begin
      busy_cycles <= 0;
      n_runs      <= n_runs + 1;
      $display("[%0d] ls_checker: self-test %0d: %0d cycles busy, groups seen %b, fail %0b", cycle,
               n_runs, busy_cycles, st_seen_i, st_fail_i);
      if (busy_cycles != CmpW + 1) begin
        error($sformatf("self-test busy %0d cycles, expected %0d", busy_cycles, CmpW + 1));
      end
      if (!allow_err && (st_fail_i || st_seen_i != {Groups{1'b1}})) begin
        error($sformatf("self-test: fail %0b, groups seen %b", st_fail_i, st_seen_i));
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
    if (split_i && first_error == "") begin
      $display("LS PASS: split mode, no self-test, no mismatch");
    end else if (first_error == "" && n_selftest == 0) begin
      $display("LS FAIL: no self-test completed");
    end else if (first_error == "") begin
      $display(
          "LS PASS: no mismatch, %0d self-tests after reset passed, %0d self-tests of %0d cycles",
          n_selftest, n_runs, CmpW + 1);
    end else begin
      $display("LS FAIL: %s", first_error);
    end
  end

endmodule : ib_ls_checker
