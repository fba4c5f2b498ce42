// ib_test_mispred_cost: cycles lost per mispredict, measured as the difference of runs of the
// same loop on different data (program mispred_cost; requirement 1: at most 4 cycles).
// Sixteen copies of a loop of 256 iterations (forward BEQZ on one pattern bit over four ALU
// instructions, backward BNEZ): 32-bit and compressed code, the BEQZ in slot 0 and in slot 1 of
// its pair, the loop head (and so the BEQZ's target and fall-through) at halfword offsets 0..3
// of its fetch block. Each copy runs on five pattern sets with k one bits of 256: random (k =
// 128), all zero (always taken), all one (never taken), sparse and dense. With the two
// predictable runs as the reference, a run's figure is
//   (cycles - ref_cycles) / (mispredicts - ref_mispredicts),
//   ref_x = x(zero) + (x(one) - x(zero)) * k / 256,
// for the random set the requirement's measure as the issue of it states it: (random-loop
// cycles - mean of the two predictable loops) / (its mispredicts - their mean). The sparse and
// dense sets weight the two directions differently (the gshare's history makes about half of
// their BEQZ mispredicts fall on the common direction, so neither isolates one direction); the
// BEQZ mispredicts of each run by direction and their per-mispredict trace figure (successor
// retirement after the branch's, less one) are printed. Every figure is printed and checked
// <= 4.0; the worst is printed last. Mispredicts are counted by mhpmcounter3 with event selector
// 8 (CSR chapter, event table).
// The figures are valid only when (checked for each copy and set): the retirement trace
// (ib_branch_monitor) sees the five runs of each copy, with the cycles of the program's mcycle
// differences and the counter's mispredicts (branches whose successor retires MispredictGap or
// more cycles later); every run retires exactly ref_insn = n(zero) + (n(one) - n(zero)) * k / 256
// instructions (the same work as the reference); the BEQZ retires in its copy's slot; the
// figure's denominator is at least 16 mispredicts. The offset of the BEQZ's mispredicted
// successors in the fetch block is printed for each copy.
class ib_test_mispred_cost extends ib_test_base;

  localparam int unsigned NumCopies = 16;
  localparam int unsigned NumSets = 5;
  localparam int unsigned Bits = 256;
  localparam int unsigned MinMispredicts = 16;
  localparam string SetName[NumSets] = '{"random", "zero", "one", "sparse", "dense"};

  ib_branch_monitor mon[NumCopies];
  bit [31:0] br_pc[NumCopies];

  function new(ib_tb_vifs vifs);
    super.new("mispred_cost", vifs);
    max_cycles = 1_500_000;
  endfunction

  // Mispredicted BEQZ of copy v, run p: count by direction, and the trace figure's sums.
  local function void beqz_mis(int unsigned v, int unsigned p, output int unsigned n_tk,
                               output int unsigned n_nt, output longint unsigned s_tk,
                               output longint unsigned s_nt, output string offs);
    int unsigned off_hist[int];
    n_tk = 0;
    n_nt = 0;
    s_tk = 0;
    s_nt = 0;
    offs = "";
    foreach (mon[v].br[i]) begin
      if (mon[v].br[i].run != p || mon[v].br[i].pc != br_pc[v]) continue;
      if (!mon[v].mispredicted(i)) continue;
      off_hist[int'(mon[v].br[i].succ_off)/2]++;
      if (mon[v].br[i].taken) begin
        n_tk++;
        s_tk += mon[v].gap(i) - 1;
      end else begin
        n_nt++;
        s_nt += mon[v].gap(i) - 1;
      end
    end
    foreach (off_hist[o]) offs = {offs, $sformatf(" %0d:%0d", o, off_hist[o])};
  endfunction

  // Mispredicts of run p of copy v by the retirement trace (every conditional branch).
  local function int unsigned trace_mis(int unsigned v, int unsigned p);
    int unsigned n = 0;
    foreach (mon[v].br[i]) if (mon[v].br[i].run == p && mon[v].mispredicted(i)) n++;
    return n;
  endfunction

  // Slot the BEQZ of copy v retired in (most often) over all its runs; -1 when it never retired.
  local function int beqz_slot(int unsigned v, output int unsigned n0, output int unsigned n1);
    n0 = 0;
    n1 = 0;
    foreach (mon[v].br[i]) begin
      if (mon[v].br[i].pc != br_pc[v]) continue;
      if (mon[v].br[i].slot == 0) n0++;
      else n1++;
    end
    if (n0 + n1 == 0) return -1;
    return (n1 > n0) ? 1 : 0;
  endfunction

  task body();
    ib_mem_image img;
    int          code;
    real         worst = 0.0;
    string       worst_at = "none";
    int unsigned k                 [NumSets];
    reset_dut();
    img = load_program("mispred_cost");
    if (errors.size() != 0) return;
    env.sb.result_base  = img.sym("mp_result");
    env.sb.result_words = 2 * NumCopies * NumSets + 2;
    for (int v = 0; v < NumCopies; v++) begin
      mon[v]          = new(vifs.probe);
      mon[v].start_pc = img.sym($sformatf("mp_start_%0d", v));
      mon[v].stop_pc  = img.sym($sformatf("mp_stop_%0d", v));
      br_pc[v]        = img.sym($sformatf("mp_br_%0d", v));
    end
    foreach (mon[v]) begin
      automatic int vv = v;
      fork
        mon[vv].run();
      join_none
    end
    run_program(max_cycles - 10_000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    k[0] = Bits / 2;
    k[1] = 0;
    k[2] = Bits;
    k[3] = result(2 * NumCopies * NumSets);
    k[4] = result(2 * NumCopies * NumSets + 1);
    note($sformatf("one bits of 256: random %0d, sparse %0d, dense %0d", k[0], k[3], k[4]));
    for (int v = 0; v < NumCopies; v++) begin
      string copy = $sformatf(
          "copy %0d (%s, BEQZ in slot %0d, loop head at halfword %0d)",
          v,
          v >= 8 ? "compressed" : "32-bit",
          (v % 8) / 4,
          v % 4
      );
      int unsigned n0;
      int unsigned n1;
      int slot;
      real c[NumSets];
      real m[NumSets];
      if (mon[v].runs() != NumSets) begin
        fail($sformatf(
             "%s: %0d runs on the retirement port, %0d expected", copy, mon[v].runs(), NumSets));
        continue;
      end
      slot = beqz_slot(v, n0, n1);
      check(slot == (v % 8) / 4, $sformatf(
            "%s: the BEQZ retired %0d times in slot 0 and %0d in slot 1: not the copy's case",
            copy,
            n0,
            n1
            ));
      for (int p = 0; p < NumSets; p++) begin
        longint unsigned tcyc = mon[v].t_stop[p] - mon[v].t_start[p];
        c[p] = real'(result(2 * (NumSets * v + p)));
        m[p] = real'(result(2 * (NumSets * v + p) + 1));
        check(tcyc == result(2 * (NumSets * v + p)), $sformatf(
              "%s, %s: %0d cycles on the retirement port, mcycle difference %0d",
              copy,
              SetName[p],
              tcyc,
              result(
                  2 * (NumSets * v + p)
              )
              ));
        check(trace_mis(v, p) == result(2 * (NumSets * v + p) + 1), $sformatf(
              "%s, %s: counter %0d mispredicts, retirement trace %0d",
              copy,
              SetName[p],
              result(
                  2 * (NumSets * v + p) + 1
              ),
              trace_mis(
                  v, p
              )
              ));
      end
      note($sformatf(
           "%s: cycles/mispredicts random %0d/%0d zero %0d/%0d one %0d/%0d sparse %0d/%0d %s",
           copy,
           int'(c[0]),
           int'(m[0]),
           int'(c[1]),
           int'(m[1]),
           int'(c[2]),
           int'(m[2]),
           int'(c[3]),
           int'(m[3]),
           $sformatf(
               "dense %0d/%0d", int'(c[4]), int'(m[4])
           )
           ));
      for (int p = 0; p < NumSets; p++) begin
        real             ref_c;
        real             ref_m;
        real             fig;
        longint unsigned ref_n;
        int unsigned     n_tk;
        int unsigned     n_nt;
        longint unsigned s_tk;
        longint unsigned s_nt;
        string           offs;
        if (p == 1 || p == 2) continue;
        ref_c = c[1] + (c[2] - c[1]) * real'(k[p]) / real'(Bits);
        ref_m = m[1] + (m[2] - m[1]) * real'(k[p]) / real'(Bits);
        // Same work: the instructions retired are linear in the one bits (4 per one bit).
        ref_n = mon[v].n_insn[1] + (mon[v].n_insn[2] - mon[v].n_insn[1]) * k[p] / Bits;
        check(mon[v].n_insn[p] == ref_n && (mon[v].n_insn[2] - mon[v].n_insn[1]) * k[p] % Bits == 0,
              $sformatf(
              "%s, %s: %0d instructions retired, %0d expected from the zero and one runs",
              copy,
              SetName[p],
              mon[v].n_insn[p],
              ref_n
              ));
        beqz_mis(v, p, n_tk, n_nt, s_tk, s_nt, offs);
        if (m[p] - ref_m < real'(MinMispredicts)) begin
          fail($sformatf(
               "%s, %s: %.1f extra mispredicts, fewer than %0d: figure not valid",
               copy,
               SetName[p],
               m[p] - ref_m,
               MinMispredicts
               ));
          continue;
        end
        fig = (c[p] - ref_c) / (m[p] - ref_m);
        note($sformatf(
             "%s, %s: %.3f cycles lost per mispredict (%.1f extra cycles, %.1f extra %s%s",
             copy,
             SetName[p],
             fig,
             c[p] - ref_c,
             m[p] - ref_m,
             "mispredicts)",
             fig > 4.0 ? " ABOVE 4" : ""
             ));
        note($sformatf(
             "  BEQZ mispredicts: %0d taken (trace %.2f each), %0d not taken (trace %.2f %s%s%s",
             n_tk,
             n_tk == 0 ? 0.0 : real'(s_tk) / real'(n_tk),
             n_nt,
             n_nt == 0 ? 0.0 : real'(s_nt) / real'(n_nt),
             "each);",
             " successor halfword:count",
             offs
             ));
        check(fig <= 4.0, $sformatf(
              "%s, %s: a mispredict costs %.3f cycles, more than 4", copy, SetName[p], fig));
        if (fig > worst) begin
          worst    = fig;
          worst_at = $sformatf("%s, %s", copy, SetName[p]);
        end
      end
    end
    note($sformatf("worst figure: %.3f cycles lost per mispredict (%s)", worst, worst_at));
  endtask

endclass : ib_test_mispred_cost
