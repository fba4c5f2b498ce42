// ib_test_branch_perf: branch microbenchmarks (program branch_bench, results in tb_result).
//  - predicted-taken branch: a loop of 9 instructions ending in a taken backward branch against
//    the same instructions unrolled with the branch replaced by a no-op; bubbles per taken
//    branch = loop cycles per iteration - unrolled cycles per group, each from the difference of
//    two run lengths (fixed costs and the mispredicted loop exit cancel); requirement <= 1.
//  - mispredict: a loop branching on pseudo-random bits (xorshift32 words, which the gshare
//    cannot learn) against the same instructions on alternating bits (which it learns); cost =
//    extra cycles / extra mispredicts, the mispredicts counted by mhpmcounter3 programmed with
//    the mispredict event; requirement <= 4 cycles. The random run must mispredict on 25..75% of
//    its branches, or the predictor was not defeated and the figure is not valid.
// Result words: 0 unrolled cycles, 1 groups, 2 loop cycles, 3 iterations, 4 random-run cycles,
// 5 its mispredicts, 6 alternating-run cycles, 7 its mispredicts, 8 bit branches per run.
class ib_test_branch_perf extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("branch_perf", vifs);
    max_cycles = 1_000_000;
  endfunction

  task body();
    int              code;
    real             straight;
    real             looped;
    real             bubbles;
    real             cost;
    longint unsigned extra_mis;
    reset_dut();
    void'(load_program("branch_bench"));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    straight = real'(result(0)) / real'(result(1));
    looped   = real'(result(2)) / real'(result(3));
    bubbles  = looped - straight;
    note($sformatf(
         "taken branch: loop %.3f cycles/iteration, unrolled %.3f: %.3f bubbles",
         looped,
         straight,
         bubbles
         ));
    check(bubbles <= 1.0, $sformatf(
          "predicted-taken branch costs %.3f bubbles, more than 1", bubbles));
    extra_mis = longint'(result(5)) - longint'(result(7));
    note($sformatf(
         "random branch: %0d cycles, %0d mispredicts; alternating: %0d cycles, %0d %s",
         result(
             4
         ),
         result(
             5
         ),
         result(
             6
         ),
         result(
             7
         ),
         "mispredicts"
         ));
    check(
        result(5) * 4 >= result(8) && result(5) * 4 <= 3 * result(8), $sformatf(
        "random loop mispredicted %0d of %0d branches: predictor not defeated", result(5), result(8)
        ));
    if (extra_mis > 0) begin
      cost = real'(longint'(result(4)) - longint'(result(6))) / real'(extra_mis);
      note($sformatf("mispredict cost %.3f cycles", cost));
      check(cost <= 4.0, $sformatf("mispredict costs %.3f cycles, more than 4", cost));
    end else begin
      fail("no extra mispredicts in the random loop");
    end
  endtask

endclass : ib_test_branch_perf
