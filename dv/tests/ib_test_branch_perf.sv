// ib_test_branch_perf: branch microbenchmarks (program branch_bench, results in tb_result).
//  - predicted-taken branch: a loop of 9 instructions ending in a taken backward branch against
//    the same instructions unrolled with the branch replaced by a no-op; bubbles per taken
//    branch = loop cycles per iteration - unrolled cycles per group, each from the difference of
//    two run lengths (fixed costs and the mispredicted loop exit cancel); requirement <= 1.
//  - mispredict: a loop branching on the bits of random words (which the gshare cannot learn)
//    against the same loop on alternating bits (which it learns); both have the same number of
//    one bits, so every instruction executes equally often in both runs and only the predictor's
//    outcome differs. Cost = extra cycles / extra mispredicts, the mispredicts counted by
//    mhpmcounter3 programmed with the mispredict event; requirement <= 4 cycles. The random run
//    must mispredict on 25..75% of its branches (predictor defeated) and the alternating run on
//    at most 1/8 (pattern learned), or the figure is not valid.
// The taken-branch and run-difference figures are checked in the ftl configuration; in channel
// they are printed (its 64-entry gshare aliases the loop's branches, so the alternating run is
// not learned and the difference of the two runs mixes kinds of mispredict). The per-mispredict
// figures below need no learned pattern and are checked in both configurations.
// The measured runs are also taken from the retirement trace (ib_branch_monitor, window from
// bit_loop_start to bit_loop_stop): their cycles must equal the program's mcycle differences;
// the mispredicts, counted independently as branches whose successor retires MispredictGap or
// more cycles later, must equal the counter's; both runs must retire the same number of
// instructions and take each branch equally often. The breakdown per branch, direction, slot
// and successor offset (histogram of branch-to-successor retirement cycles, and the cycles to
// the next branch against those of the same branch predicted right) shows which case costs
// more; it is printed always and marked when the cost exceeds 4.
// Cost of each mispredict: from the retirement trace, the cycles from a mispredicted branch's
// retirement to its successor's, less one (the architecture's cost: the target is in F1 the
// cycle after the branch's EX and in EX four cycles later; the one cycle is the branch's own
// redirect cycle); the worst over the mispredicts of both measured runs and their mean must each
// be at most 4 (both configurations: every mispredict of both runs is measured on its own, so
// the unlearned alternating run of channel only adds mispredicts). The breakdown also prints,
// per branch, direction, slot and successor offset, the extra cycles to the next conditional
// branch against the same branch predicted right: a branch in slot 0 whose predicted-right
// successor shares its pair loses one cycle more there (the pair), which the architecture's
// measure does not count (that successor retires with the branch when predicted right).
// Return-stack restore (checked in both configurations): the call loop branches at random
// right before each return of rs_g, and the wrong path behind a mispredict returns and calls again
// (overwriting the return-stack top entry) before the branch resolves. From the retirement
// trace of its second run (call_loop_start to call_loop_stop): the mispredicted branches must
// be at least 1/8 of the branches (the case is exercised), and the mispredicted returns at most
// 1/8 of the mispredicted branches (with the pointer restored alone, the wrong path's call
// leaves its own return address where rs_g's was, and rs_g's return predicts that).
// Result words: 0 unrolled cycles, 1 groups, 2 loop cycles, 3 iterations, 4 random-run cycles,
// 5 its mispredicts, 6 alternating-run cycles, 7 its mispredicts, 8 bit branches per run, 9 call
// loop mispredicts (branches and returns, second run). With the code in AXI memory
// (axi-branch_perf) ib_test_base's instruction-fetch region check runs (region_check).
class ib_test_branch_perf extends ib_test_base;

  ib_branch_monitor bmon;
  ib_branch_monitor cmon;  // call loop, with returns

  function new(ib_tb_vifs vifs);
    super.new("branch_perf", vifs);
    max_cycles   = 1_000_000;
    region_check = 1'b1;
  endfunction

  local function int unsigned mispredicts(int unsigned run);
    int unsigned n = 0;
    foreach (bmon.br[i]) if (bmon.br[i].run == run && bmon.mispredicted(i)) n++;
    return n;
  endfunction

  // Same instructions in both runs: retired count and taken count per branch.
  local function void check_same_work(int unsigned ra, int unsigned rb);
    int unsigned taken[bit [31:0]][2];
    check(bmon.n_insn[ra] == bmon.n_insn[rb], $sformatf(
          "the runs retired %0d and %0d instructions", bmon.n_insn[ra], bmon.n_insn[rb]));
    foreach (bmon.br[i]) begin
      if (bmon.br[i].run == ra && bmon.br[i].taken) taken[bmon.br[i].pc][0]++;
      if (bmon.br[i].run == rb && bmon.br[i].taken) taken[bmon.br[i].pc][1]++;
    end
    foreach (taken[pc]) begin
      check(taken[pc][0] == taken[pc][1], $sformatf(
            "branch %h taken %0d and %0d times in the two runs", pc, taken[pc][0], taken[pc][1]));
    end
  endfunction

  // Call loop: branches, mispredicted branches, returns and mispredicted returns of run r.
  local task check_call_loop(int unsigned r, bit chk);
    int unsigned n_br = 0;
    int unsigned n_br_mis = 0;
    int unsigned n_ret = 0;
    int unsigned n_ret_mis = 0;
    if (cmon.runs() != 2) begin
      fail($sformatf("%0d call-loop runs seen on the retirement port, 2 expected", cmon.runs()));
      return;
    end
    foreach (cmon.br[i]) begin
      if (cmon.br[i].run != r) continue;
      if (cmon.br[i].is_ret) begin
        n_ret++;
        if (cmon.mispredicted(i)) n_ret_mis++;
      end else begin
        n_br++;
        if (cmon.mispredicted(i)) n_br_mis++;
      end
    end
    note($sformatf(
         "call loop: %0d branches, %0d mispredicted; %0d returns, %0d mispredicted%s",
         n_br,
         n_br_mis,
         n_ret,
         n_ret_mis,
         $sformatf(
             " (counter: %0d mispredicts)", result(9)
         )
         ));
    if (!chk) return;
    check(n_br_mis * 8 >= n_br && n_br_mis > 0, $sformatf(
          "call loop: %0d of %0d branches mispredicted, too few to test the restore", n_br_mis, n_br
          ));
    check(
        n_ret_mis * 8 <= n_br_mis, $sformatf(
        "call loop: %0d returns mispredicted behind %0d mispredicted branches", n_ret_mis, n_br_mis
        ));
    check(
        n_br_mis + n_ret_mis == result(9), $sformatf(
        "call loop: counter %0d mispredicts, retirement trace %0d", result(9), n_br_mis + n_ret_mis
        ));
  endtask

  // Per-mispredict cost from the trace: worst and mean of (branch-to-successor cycles - 1) over
  // the mispredicts of runs ra and rb; worst_at names the worst one.
  local function void trace_cost(int unsigned ra, int unsigned rb, output longint unsigned worst,
                                 output real mean, output int unsigned n, output string worst_at);
    longint unsigned sum = 0;
    worst    = 0;
    n        = 0;
    worst_at = "none";
    foreach (bmon.br[i]) begin
      longint unsigned c;
      if (bmon.br[i].run != ra && bmon.br[i].run != rb) continue;
      if (!bmon.mispredicted(i)) continue;
      c = bmon.gap(i) - 1;
      sum += c;
      n++;
      if (c > worst) begin
        worst = c;
        worst_at = $sformatf(
            "branch %h %s, slot %0d, successor at +%0d",
            bmon.br[i].pc,
            bmon.br[i].taken ? "taken" : "not-taken",
            bmon.br[i].slot,
            bmon.br[i].succ_off
        );
      end
    end
    mean = (n == 0) ? 0.0 : real'(sum) / real'(n);
  endfunction

  // Breakdown of the mispredicts of both runs by branch, direction, slot and successor offset.
  local function void breakdown(int unsigned ra, int unsigned rb, bit over);
    string           key;
    int unsigned     hist        [string]                                                [int];
    int unsigned     n_mis       [string];
    longint unsigned span_mis    [string];
    int unsigned     n_span      [string];
    longint unsigned ok_span     [string];  // same branch and direction, predicted right
    int unsigned     n_ok        [string];
    string           prefix      [string];  // key -> branch and direction
    real             total = 0.0;
    int unsigned     n_total = 0;
    foreach (bmon.br[i]) begin
      ib_branch_monitor::br_t b = bmon.br[i];
      string                  k2 = $sformatf("%h %s", b.pc, b.taken ? "taken" : "not-taken");
      if (b.run != ra && b.run != rb) continue;
      if (!bmon.mispredicted(i)) begin
        if (bmon.span(i) != 0) begin
          ok_span[k2] += bmon.span(i);
          n_ok[k2]++;
        end
        continue;
      end
      key         = $sformatf("%s slot %0d successor at +%0d", k2, b.slot, b.succ_off);
      prefix[key] = k2;
      hist[key][int'(bmon.gap(i))]++;
      n_mis[key]++;
      if (bmon.span(i) != 0) begin
        span_mis[key] += bmon.span(i);
        n_span[key]++;
      end
    end
    note($sformatf(
         "mispredict breakdown%s (branch pc, direction, slot, successor offset: count;",
         over ? " (cost above 4)" : ""
         ));
    note("  branch-to-successor retirement cycles: count; cycles to the next branch");
    note("  against the same branch and direction predicted right):");
    foreach (n_mis[k]) begin
      string h = "";
      string k2 = prefix[k];
      string extra = "";
      foreach (hist[k][g]) h = {h, $sformatf(" %0d:%0d", g, hist[k][g])};
      if (n_span[k] != 0 && n_ok.exists(k2) && n_ok[k2] != 0) begin
        real m = real'(span_mis[k]) / real'(n_span[k]);
        real o = real'(ok_span[k2]) / real'(n_ok[k2]);
        extra = $sformatf("; to the next branch %.2f against %.2f: %.2f extra cycles", m, o, m - o);
        total += (m - o) * n_span[k];
        n_total += n_span[k];
      end
      note($sformatf("  %s: %0d; gaps%s%s", k, n_mis[k], h, extra));
    end
    if (n_total != 0) begin
      note($sformatf(
           "  trace estimate: %.3f extra cycles per mispredict (%0d mispredicts)",
           total / real'(n_total),
           n_total
           ));
    end
  endfunction

  task body();
    ib_mem_image     img;
    int              code;
    real             straight;
    real             looped;
    real             bubbles;
    real             cost = 0.0;
    longint unsigned extra_mis;
    int unsigned     ra = 1;  // measured runs: random (second call), alternating (fourth call)
    int unsigned     rb = 3;
    bit              ftl = env.cfg_id == 0;
    bit              valid;
    reset_dut();
    img = load_program("branch_bench");
    if (errors.size() != 0) return;
    bmon          = new(vifs.probe);
    bmon.start_pc = img.sym("bit_loop_start");
    bmon.stop_pc  = img.sym("bit_loop_stop");
    cmon          = new(vifs.probe);
    cmon.start_pc = img.sym("call_loop_start");
    cmon.stop_pc  = img.sym("call_loop_stop");
    cmon.returns  = 1'b1;
    fork
      bmon.run();
      cmon.run();
    join_none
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
    if (ftl) begin
      check(bubbles <= 1.0, $sformatf(
            "predicted-taken branch costs %.3f bubbles, more than 1", bubbles));
    end
    note($sformatf(
         "random branch: %0d cycles, %0d mispredicts; alternating: %0d cycles, %0d mispredicts",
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
         )
         ));
    valid = result(5) * 4 >= result(8) && result(5) * 4 <= 3 * result(8) &&
        result(7) * 8 <= result(8);
    extra_mis = longint'(result(5)) - longint'(result(7));
    if (extra_mis > 0) begin
      cost = real'(longint'(result(4)) - longint'(result(6))) / real'(extra_mis);
      note($sformatf("mispredict cost %.3f cycles%s", cost, valid ? "" : " (not valid)"));
    end
    if (ftl) begin
      check(valid, $sformatf(
            "random run mispredicted %0d, alternating run %0d of %0d branches: figure not valid",
            result(
                5
            ),
            result(
                7
            ),
            result(
                8
            )
            ));
      check(extra_mis > 0, "no extra mispredicts in the random loop");
      check(cost <= 4.0, $sformatf("mispredict costs %.3f cycles, more than 4", cost));
    end
    // The same measurement from the retirement trace.
    if (bmon.runs() != 4) begin
      fail($sformatf("%0d bit-loop runs seen on the retirement port, 4 expected", bmon.runs()));
      return;
    end
    check(bmon.t_stop[ra] - bmon.t_start[ra] == result(4
          ) && bmon.t_stop[rb] - bmon.t_start[rb] == result(6), $sformatf(
          "run cycles on the retirement port %0d and %0d, mcycle differences %0d and %0d",
          bmon.t_stop[ra] - bmon.t_start[ra],
          bmon.t_stop[rb] - bmon.t_start[rb],
          result(
              4
          ),
          result(
              6
          )
          ));
    note($sformatf(
         "retirement trace: %0d and %0d mispredicts (branches with the successor %0d or more %s",
         mispredicts(
             ra
         ),
         mispredicts(
             rb
         ),
         ib_branch_monitor::MispredictGap,
         "cycles later)"
         ));
    check(mispredicts(ra) == result(5) && mispredicts(rb) == result(7), $sformatf(
          "mispredicts: counter %0d and %0d, retirement trace %0d and %0d",
          result(
              5
          ),
          result(
              7
          ),
          mispredicts(
              ra
          ),
          mispredicts(
              rb
          )
          ));
    check_same_work(ra, rb);
    begin
      longint unsigned worst;
      real             mean;
      int unsigned     n;
      string           worst_at;
      trace_cost(ra, rb, worst, mean, n, worst_at);
      note($sformatf(
           "mispredict cost per mispredict (trace, %0d mispredicts): %s %s",
           n,
           $sformatf(
               "worst %0d cycles (%s),", worst, worst_at
           ),
           $sformatf(
               "mean %.3f", mean
           )
           ));
      check(n > 0, "no mispredict in the measured runs");
      check(worst <= 4, $sformatf("the worst single mispredict costs %0d cycles, more than 4", worst
            ));
      check(mean <= 4.0, $sformatf("mispredicts cost %.3f cycles each (trace), more than 4", mean));
      breakdown(ra, rb, cost > 4.0 || worst > 4);
    end
    check_call_loop(1, 1'b1);
  endtask

endclass : ib_test_branch_perf
