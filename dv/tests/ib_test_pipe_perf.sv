// ib_test_pipe_perf: pipeline latencies (program pipe_lat, results in tb_result), measured in
// cycles per instruction of straight-line blocks, less the empty block's cycles. Checks against
// the architecture's latencies (bubbles seen by a dependent instruction): dependent ALU chain
// <= 1.1 cycles per instruction (no bubble); independent ALU instructions <= 0.6 (dual issue);
// dependent loads <= 2.1 (one bubble); dependent multiplies <= 2.1 (one bubble); divisions by
// zero <= 3 each (at most two cycles plus issue); small-operand divisions faster than
// large-quotient ones (early out); intra-pair RAW pairs <= 1.1 per instruction (no dual issue,
// no bubble); load + independent ALU pairs <= 0.6 per instruction (paired).
class ib_test_pipe_perf extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("pipe_perf", vifs);
    max_cycles = 200_000;
  endfunction

  function real per_insn(int unsigned i);
    real empty = real'(result(14));
    return (real'(result(i)) - empty) / real'(result(i + 1));
  endfunction

  function void expect_at_most(string what, int unsigned i, real limit);
    real v = per_insn(i);
    note($sformatf("%-34s %6.3f cycles per instruction (limit %.2f)", what, v, limit));
    check(v <= limit, $sformatf("%s: %.3f cycles per instruction, more than %.2f", what, v, limit));
  endfunction

  task body();
    int code;
    reset_dut();
    void'(load_program("pipe_lat"));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    expect_at_most("dependent ALU chain", 0, 1.1);
    expect_at_most("independent ALU (dual issue)", 2, 0.6);
    expect_at_most("dependent loads (load-use)", 4, 2.1);
    expect_at_most("dependent multiplies", 6, 2.1);
    expect_at_most("division by zero", 12, 3.0);
    expect_at_most("intra-pair RAW pairs", 15, 1.1);
    expect_at_most("load + ALU pairs", 17, 0.6);
    note(
        $sformatf(
        "divisions: small operands %.2f, large quotient %.2f cycles each", per_insn(8), per_insn(10)
        ));
    check(per_insn(8) < per_insn(10), "small-operand division not faster (no early out)");
  endtask

endclass : ib_test_pipe_perf
